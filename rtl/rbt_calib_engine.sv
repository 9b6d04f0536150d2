// Bin-center engine

`include "rbt_assert.svh"

module rbt_calib_engine
  import rbt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // channels whose histograms are complete, and the runs the engine owns
    input  logic         [GROUP_CHANNELS-1:0] ready_i,
    input  logic         [GROUP_CHANNELS-1:0] engine_phase_i,
    input  logic         [GROUP_CHANNELS-1:0] kill_i,
    input  calib_log2_t  [GROUP_CHANNELS-1:0] log2_i,
    // swap in flight, and a swap taking effect this cycle
    input  logic                              hold_i,
    input  logic                              restart_i,
    output logic         [GROUP_CHANNELS-1:0] take_o,
    // histogram reads, answered the cycle after the grant
    output logic                              rd_req_o,
    output slice_t                            slice_o,
    output pos_t                              rd_bin_o,
    input  logic                              rd_gnt_i,
    input  calib_count_t                      rd_count_i,
    input  logic                              rd_uncorrectable_i,
    // centers into the inactive bank
    output logic                              wr_valid_o,
    output pos_t                              wr_bin_o,
    output fine_t                             wr_center_o,
    output logic                              done_o,
    output logic                              tmr_error_o
);

  localparam int unsigned BINS = 1 << POS_W;
  localparam int unsigned BIN_COUNT_W = POS_W + 1;
  localparam int unsigned WIDE_W = CALIB_COUNT_W + 2;
  localparam int unsigned SHIFT_W = $clog2(CALIB_LOG2_MAX);
  // 1/16 bin per count of 2^N over twice the bin, so centers scale by 2^8
  localparam int unsigned CENTER_SHIFT = 8;
  localparam fine_t CENTER_MAX = '1;

  typedef logic [BIN_COUNT_W-1:0] bin_count_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  typedef struct packed {
    logic        active;
    slice_t      slice;
    calib_log2_t log2;
    bin_count_t  next_bin;
    logic        issued;
  } control_t;

  control_t                          control_d;
  control_t                          control_q;
  logic                              control_mismatch;
  logic         [GROUP_CHANNELS-1:0] pick;
  logic                              abort;
  logic                              squash;
  logic                              issue;

  logic                              read_valid_q;
  pos_t                              read_bin_q;
  logic                              count_valid_q;
  pos_t                              count_bin_q;
  calib_count_t                      count_q;
  wide_t                             sum_q;
  logic                              twice_valid_q;
  pos_t                              twice_bin_q;
  wide_t                             twice_q;
  logic                              round_valid_q;
  pos_t                              round_bin_q;
  wide_t                             round_q;
  wide_t                             half_step;
  shift_t                            shift;
  wide_t                             shifted;
  logic                              last_write;

  // Take the lowest complete channel when idle
  always_comb begin
    pick = '0;
    for (int c = GROUP_CHANNELS - 1; c >= 0; c--) begin
      if (ready_i[c]) pick = GROUP_CHANNELS'(1) << c;
    end
  end

  assign take_o = control_q.active ? '0 : pick;

  // Stop when the run is stopped or restarted elsewhere
  assign abort = control_q.active && (kill_i[control_q.slice] || !engine_phase_i[control_q.slice]);
  assign squash = abort || restart_i;

  // Read the bins in order, at most every other cycle so the table port has room for the window
  assign issue = control_q.active && !control_q.next_bin[POS_W] && !control_q.issued && !hold_i &&
      !squash;
  assign rd_req_o = issue;
  assign slice_o = control_q.slice;
  assign rd_bin_o = control_q.next_bin[POS_W-1:0];

  assign last_write = round_valid_q && round_bin_q == pos_t'(BINS - 1) && !squash;

  always_comb begin
    control_d = control_q;
    control_d.issued = issue && rd_gnt_i;
    if (!control_q.active) begin
      if (pick != '0) begin
        control_d.active   = 1'b1;
        control_d.next_bin = '0;
        for (int c = 0; c < GROUP_CHANNELS; c++) begin
          if (pick[c]) begin
            control_d.slice = slice_t'(c);
            control_d.log2  = log2_i[c];
          end
        end
      end
    end else if (abort) begin
      control_d.active = 1'b0;
    end else if (restart_i) begin
      control_d.next_bin = '0;
    end else if (last_write) begin
      control_d.active = 1'b0;
    end else if (issue && rd_gnt_i) begin
      control_d.next_bin = control_q.next_bin + bin_count_t'(1);
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Count, running sum, 2 S + n, then (2 S + n + 2^(N-9)) >> (N-8), which is the exact center
  assign half_step = wide_t'(1) << (control_q.log2 - calib_log2_t'(CENTER_SHIFT + 1));
  assign shift = shift_t'(control_q.log2 - calib_log2_t'(CENTER_SHIFT));
  assign shifted = round_q >> shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      count_valid_q <= 1'b0;
      twice_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      sum_q         <= '0;
    end else if (squash || !control_q.active) begin
      read_valid_q  <= 1'b0;
      count_valid_q <= 1'b0;
      twice_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      sum_q         <= '0;
    end else begin
      read_valid_q  <= issue && rd_gnt_i;
      count_valid_q <= read_valid_q && !rd_uncorrectable_i;
      twice_valid_q <= count_valid_q;
      round_valid_q <= twice_valid_q;
      if (count_valid_q) begin
        sum_q <= sum_q + wide_t'(count_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_bin_q  <= rd_bin_o;
    count_bin_q <= read_bin_q;
    count_q     <= rd_count_i;
    twice_bin_q <= count_bin_q;
    twice_q     <= {sum_q[WIDE_W-2:0], 1'b0} + wide_t'(count_q);
    round_bin_q <= twice_bin_q;
    round_q     <= twice_q + half_step;
  end

  // Write the clamped center
  assign wr_valid_o  = round_valid_q && !squash;
  assign wr_bin_o    = round_bin_q;
  assign wr_center_o = (shifted > wide_t'(CENTER_MAX)) ? CENTER_MAX : fine_t'(shifted);
  assign done_o      = last_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_error_o <= 1'b0;
    end else begin
      tmr_error_o <= control_mismatch;
    end
  end

  `RBT_ASSERT(OneTake, $onehot0(take_o), clk_i, rst_ni)
  `RBT_ASSERT(TakeOnlyReady, (take_o & ~ready_i) == '0, clk_i, rst_ni)
  `RBT_ASSERT(WriteOnlyActive, wr_valid_o |-> control_q.active, clk_i, rst_ni)
  `RBT_ASSERT(
      Log2InRange,
      control_q.active |-> control_q.log2 >= calib_log2_t'(CALIB_LOG2_MIN) && control_q.log2 <= calib_log2_t'(CALIB_LOG2_MAX),
      clk_i, rst_ni)
  `RBT_ASSERT(SumWithinRun, control_q.active |-> sum_q <= (wide_t'(1) << control_q.log2), clk_i,
              rst_ni)
  `RBT_COVER(CenterClamped, wr_valid_o && shifted > wide_t'(CENTER_MAX), clk_i, rst_ni)
  `RBT_COVER(EngineRestarted, control_q.active && restart_i, clk_i, rst_ni)

endmodule
