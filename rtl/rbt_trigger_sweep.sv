// Trigger FIFO expiry sweep

`include "rbt_assert.svh"

module rbt_trigger_sweep
  import rbt_pkg::*;
#(
    parameter  int unsigned DEPTH  = TRIG_FIFO_DEPTH,
    parameter  int unsigned EXPIRY = EXPIRY_TICKS,
    localparam int unsigned IndexW = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  coarse_t              now_i,
    output logic    [IndexW-1:0] read_index_o,
    input  coarse_t              read_window_start_i,
    input  logic                 read_is_run_i,
    input  logic                 write_i,
    input  logic    [IndexW-1:0] write_index_i,
    input  logic    [IndexW-1:0] tail_index_i,
    input  logic    [  IndexW:0] fill_i,
    output logic                 set_o,
    output logic    [IndexW-1:0] set_index_o,
    output logic                 tmr_error_o
);

  // One entry per cycle, so every entry is visited every DEPTH core cycles (64 ticks at
  // depth 32). An entry first looks old at an age of EXPIRY + 1 ticks and would look young
  // again only at 2^COARSE_W ticks, 40,960 ticks later at the default sizes, so it is always
  // caught long before the modular range turns.
  `RBT_ASSERT_INIT(SweepFastEnough, 2 * DEPTH + 8 < (1 << COARSE_W) - EXPIRY)

  logic    [IndexW-1:0] index_d;
  logic    [IndexW-1:0] index_q;
  logic                 read_valid_q;
  logic    [IndexW-1:0] read_index_q;
  coarse_t              read_start_q;
  logic                 age_valid_q;
  logic    [IndexW-1:0] age_index_q;
  coarse_t              age_q;
  logic    [IndexW-1:0] offset;
  logic                 live;

  // step the read index
  assign index_d = index_q + 1'b1;

  rbt_tmr_reg #(
      .WIDTH(IndexW),
      .RESET_VALUE('0)
  ) u_index (
      .clk_i,
      .rst_ni,
      .d_i(index_d),
      .q_o(index_q),
      .mismatch_o(tmr_error_o)
  );

  assign read_index_o = index_q;

  // an entry rewritten while in the sweep pipeline is left alone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      age_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= !read_is_run_i && !(write_i && write_index_i == index_q);
      age_valid_q  <= read_valid_q && !(write_i && write_index_i == read_index_q);
    end
  end

  // take the age of the window start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
      age_index_q  <= '0;
    end else begin
      read_index_q <= index_q;
      age_index_q  <= read_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_start_q <= read_window_start_i;
    age_q <= now_i - read_start_q;
  end

  // mark only entries still held
  assign offset = age_index_q - tail_index_i;
  assign live = {1'b0, offset} < fill_i;

  assign set_o = age_valid_q && live && (age_q > coarse_t'(EXPIRY))
      && !(write_i && write_index_i == age_index_q);
  assign set_index_o = age_index_q;

  `RBT_ASSERT_KNOWN(SetKnown, set_o, clk_i, rst_ni)

endmodule
