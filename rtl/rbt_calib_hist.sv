// Calibration histograms

`include "rbt_assert.svh"

module rbt_calib_hist
  import rbt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              fast_in_reset_i,
    // run control
    input  logic         [GROUP_CHANNELS-1:0] start_i,
    input  logic         [GROUP_CHANNELS-1:0] abort_i,
    input  coarse_t                           start_time_i,
    input  calib_log2_t                       log2_i,
    // edges of one hit, and the watermark of the last beat taken
    input  logic                              edge_valid_i,
    input  slice_t                            edge_slice_i,
    input  coarse_t                           edge_coarse_i,
    input  pos_t                              edge_lead_pos_i,
    input  pos_t                              edge_trail_pos_i,
    input  logic                              edge_paired_i,
    input  coarse_t                           watermark_i,
    // bin-center engine
    input  logic         [GROUP_CHANNELS-1:0] engine_take_i,
    input  logic                              engine_done_i,
    input  slice_t                            engine_slice_i,
    input  logic                              engine_rd_req_i,
    input  pos_t                              engine_rd_bin_i,
    output logic                              engine_rd_gnt_o,
    output calib_count_t                      rd_count_o,
    output logic                              rd_uncorrectable_o,
    // window reads
    input  logic                              apb_valid_i,
    input  slice_t                            apb_slice_i,
    input  pos_t                              apb_bin_i,
    output logic                              apb_done_o,
    output calib_count_t                      apb_rdata_o,
    // channel state
    output logic         [GROUP_CHANNELS-1:0] ready_o,
    output logic         [GROUP_CHANNELS-1:0] engine_phase_o,
    output logic         [GROUP_CHANNELS-1:0] running_o,
    output logic         [GROUP_CHANNELS-1:0] skipped_o,
    output calib_log2_t  [GROUP_CHANNELS-1:0] log2_o,
    output logic         [               1:0] skip_o,
    output logic                              ecc_corrected_o,
    output logic                              ecc_uncorrectable_o,
    output logic                              tmr_error_o
);

  localparam int unsigned BINS = 1 << POS_W;
  localparam int unsigned DEPTH = GROUP_CHANNELS * BINS;
  localparam int unsigned ADDR_W = SLICE_W + POS_W;
  localparam int unsigned CODE_W = CALIB_COUNT_W + secded_check_w(CALIB_COUNT_W);
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_FILL_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_FILL_W-1:0] queue_fill_t;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_COUNT  = 3'd1,
    PHASE_DRAIN  = 3'd2,
    PHASE_READY  = 3'd3,
    PHASE_ENGINE = 3'd4
  } phase_e;

  // one channel's run
  typedef struct packed {
    phase_e       phase;
    logic         armed;
    logic         skipped;
    calib_log2_t  log2;
    calib_count_t total;
    coarse_t      start_time;
  } run_t;

  // the edges of one hit as queued, the leading edge always counted
  typedef struct packed {
    slice_t slice;
    pos_t   lead_pos;
    pos_t   trail_pos;
    logic   count_trail;
    logic   last;
  } queue_entry_t;

  typedef struct packed {
    queue_ptr_t  write_ptr;
    queue_ptr_t  read_ptr;
    queue_fill_t fill;
    logic        half;
  } queue_state_t;

  // window read waiting for the port
  typedef struct packed {
    logic   valid;
    slice_t slice;
    pos_t   bin;
  } apb_pending_t;

  // window read in flight and its answer
  typedef struct packed {
    logic         read;
    logic         done;
    calib_count_t rdata;
  } window_t;

  logic         [GROUP_CHANNELS-1:0] kill;
  run_t         [GROUP_CHANNELS-1:0] run_d;
  run_t         [GROUP_CHANNELS-1:0] run_q;
  logic                              run_mismatch;
  logic         [         DEPTH-1:0] filled_d;
  logic         [         DEPTH-1:0] filled_q;
  logic                              filled_mismatch;
  queue_state_t                      queue_d;
  queue_state_t                      queue_q;
  logic                              queue_mismatch;
  apb_pending_t                      apb_d;
  apb_pending_t                      apb_q;
  logic                              apb_mismatch;
  window_t                           window_d;
  window_t                           window_q;
  logic                              window_mismatch;

  queue_entry_t                      entries_q             [QUEUE_DEPTH];
  logic         [   QUEUE_DEPTH-1:0] live_q;
  logic         [GROUP_CHANNELS-1:0] open_run;
  logic         [GROUP_CHANNELS-1:0] one_left;
  logic         [GROUP_CHANNELS-1:0] two_left;
  calib_count_t [GROUP_CHANNELS-1:0] total_plus_one;
  calib_count_t [GROUP_CHANNELS-1:0] total_plus_two;
  logic                              counting;
  logic                              queue_full;
  logic                              push;
  queue_entry_t                      push_entry;
  queue_entry_t                      head;
  logic                              head_valid;
  logic                              head_live;
  pos_t                              head_pos;
  logic                              head_final;
  logic                              pop;

  logic                              rmw_valid_q;
  slice_t                            rmw_slice_q;
  pos_t                              rmw_pos_q;
  logic                              rmw_last_q;
  logic                              rmw_live;
  logic                              rmw_write;
  logic                              apb_gnt;
  logic                              engine_gnt;
  logic                              update_gnt;
  logic                              read_q;
  addr_t                             read_addr_q;
  logic                              ram_req;
  addr_t                             ram_addr;
  logic         [        CODE_W-1:0] ram_wdata;
  logic         [        CODE_W-1:0] ram_rdata;
  calib_count_t                      decoded;
  logic                              decoded_corrected;
  logic                              decoded_uncorrectable;
  logic                              read_filled;
  calib_count_t                      read_count;
  logic                              read_uncorrectable;
  slice_t                            read_slice;
  calib_count_t                      write_count;

  assign kill = start_i | abort_i | {GROUP_CHANNELS{fast_in_reset_i}};

  // Judge the hit against every channel's run in parallel, then pick its channel, so that no
  // carry chain follows the channel select on the way to the run registers.
  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_judge
    calib_count_t last_total;

    assign last_total = (calib_count_t'(1) << run_q[c].log2) - calib_count_t'(1);
    assign open_run[c] = run_q[c].phase == PHASE_COUNT && (run_q[c].armed || !time_before(
        edge_coarse_i, run_q[c].start_time
    ));
    assign one_left[c] = run_q[c].total == last_total;
    assign two_left[c] = run_q[c].total == last_total - calib_count_t'(1);
    assign total_plus_one[c] = run_q[c].total + calib_count_t'(1);
    assign total_plus_two[c] = run_q[c].total + calib_count_t'(2);
  end

  assign counting = edge_valid_i && open_run[edge_slice_i];
  assign queue_full = queue_q.fill == queue_fill_t'(QUEUE_DEPTH);
  assign push = counting && !queue_full;

  always_comb begin
    push_entry             = '0;
    push_entry.slice       = edge_slice_i;
    push_entry.lead_pos    = edge_lead_pos_i;
    push_entry.trail_pos   = edge_trail_pos_i;
    push_entry.count_trail = edge_paired_i && !one_left[edge_slice_i];
    push_entry.last        = one_left[edge_slice_i] || (edge_paired_i && two_left[edge_slice_i]);
  end

  // Queue the edges. Entries of a channel that restarts or stops are dropped at the head.
  assign head = entries_q[queue_q.read_ptr];
  assign head_valid = queue_q.fill != '0;
  assign head_live = head_valid && live_q[queue_q.read_ptr] && !kill[head.slice];
  assign head_pos = queue_q.half ? head.trail_pos : head.lead_pos;
  assign head_final = queue_q.half || !head.count_trail;
  assign pop = (head_valid && !head_live) || (update_gnt && head_final);

  always_comb begin
    queue_d = queue_q;
    if (push) begin
      queue_d.write_ptr = queue_q.write_ptr + queue_ptr_t'(1);
    end
    if (pop) begin
      queue_d.read_ptr = queue_q.read_ptr + queue_ptr_t'(1);
      queue_d.half     = 1'b0;
    end else if (update_gnt) begin
      queue_d.half = 1'b1;
    end
    queue_d.fill = queue_q.fill + queue_fill_t'(push) - queue_fill_t'(pop);
  end

  rbt_tmr_reg #(
      .WIDTH($bits(queue_state_t))
  ) u_queue_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (queue_d),
      .q_o       (queue_q),
      .mismatch_o(queue_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[queue_q.write_ptr] <= push_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (push && queue_q.write_ptr == queue_ptr_t'(i)) begin
          live_q[i] <= !kill[edge_slice_i];
        end else if (kill[entries_q[i].slice]) begin
          live_q[i] <= 1'b0;
        end
      end
    end
  end

  // Hold a window read until the port is free
  always_comb begin
    apb_d = apb_q;
    if (apb_valid_i) begin
      apb_d = '{valid: 1'b1, slice: apb_slice_i, bin: apb_bin_i};
    end else if (apb_gnt) begin
      apb_d.valid = 1'b0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(apb_pending_t))
  ) u_apb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (apb_d),
      .q_o       (apb_q),
      .mismatch_o(apb_mismatch)
  );

  // Share the RAM port. The write of a read-modify-write owns the cycle after its read, and
  // window reads, engine reads and edge updates take the free cycles in that order.
  assign apb_gnt = apb_q.valid && !rmw_valid_q;
  assign engine_gnt = engine_rd_req_i && !rmw_valid_q && !apb_q.valid;
  assign update_gnt = head_live && !rmw_valid_q && !apb_q.valid && !engine_rd_req_i;
  assign engine_rd_gnt_o = engine_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_valid_q <= 1'b0;
      rmw_slice_q <= '0;
      rmw_pos_q   <= '0;
      rmw_last_q  <= 1'b0;
      read_q      <= 1'b0;
      read_addr_q <= '0;
    end else begin
      rmw_valid_q <= update_gnt;
      rmw_slice_q <= head.slice;
      rmw_pos_q   <= head_pos;
      rmw_last_q  <= head.last && head_final;
      read_q      <= apb_gnt || engine_gnt || update_gnt;
      if (apb_gnt) begin
        read_addr_q <= {apb_q.slice, apb_q.bin};
      end else if (engine_gnt) begin
        read_addr_q <= {engine_slice_i, engine_rd_bin_i};
      end else begin
        read_addr_q <= {head.slice, head_pos};
      end
    end
  end

  // Decode the read. A bin not written since its channel started reads as zero.
  rbt_secded_dec #(
      .DATA_W(CALIB_COUNT_W)
  ) u_dec (
      .code_i         (ram_rdata),
      .data_o         (decoded),
      .corrected_o    (decoded_corrected),
      .uncorrectable_o(decoded_uncorrectable)
  );

  assign read_filled = filled_q[read_addr_q];
  assign read_count = read_filled ? decoded : '0;
  assign read_uncorrectable = read_q && read_filled && decoded_uncorrectable;
  assign read_slice = read_addr_q[ADDR_W-1:POS_W];
  assign rd_count_o = read_count;
  assign rd_uncorrectable_o = read_filled && decoded_uncorrectable;

  // Write back the incremented count
  assign rmw_live = rmw_valid_q && !kill[rmw_slice_q] &&
      (run_q[rmw_slice_q].phase == PHASE_COUNT || run_q[rmw_slice_q].phase == PHASE_DRAIN);
  assign rmw_write = rmw_live && !read_uncorrectable;
  assign write_count = read_count + calib_count_t'(1);

  rbt_secded_enc #(
      .DATA_W(CALIB_COUNT_W)
  ) u_enc (
      .data_i(write_count),
      .code_o(ram_wdata)
  );

  assign ram_req = rmw_write || apb_gnt || engine_gnt || update_gnt;
  always_comb begin
    if (rmw_valid_q) begin
      ram_addr = {rmw_slice_q, rmw_pos_q};
    end else if (apb_gnt) begin
      ram_addr = {apb_q.slice, apb_q.bin};
    end else if (engine_gnt) begin
      ram_addr = {engine_slice_i, engine_rd_bin_i};
    end else begin
      ram_addr = {head.slice, head_pos};
    end
  end

  rbt_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (rmw_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Mark written bins, and clear a channel's marks when it starts
  always_comb begin
    filled_d = filled_q;
    if (rmw_write) begin
      filled_d[{rmw_slice_q, rmw_pos_q}] = 1'b1;
    end
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      if (start_i[c]) begin
        filled_d[c*BINS+:BINS] = '0;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH(DEPTH)
  ) u_filled (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (filled_d),
      .q_o       (filled_q),
      .mismatch_o(filled_mismatch)
  );

  // Advance every channel's run
  always_comb begin
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      run_d[c] = run_q[c];

      // Arm once the watermark passes the start time
      if (run_q[c].phase == PHASE_COUNT && !time_before(watermark_i, run_q[c].start_time)) begin
        run_d[c].armed = 1'b1;
      end

      // Count accepted edges, and flag skipped ones
      if (edge_slice_i == slice_t'(c) && counting) begin
        if (push) begin
          run_d[c].total = push_entry.count_trail ? total_plus_two[c] : total_plus_one[c];
          if (push_entry.last) run_d[c].phase = PHASE_DRAIN;
        end else begin
          run_d[c].skipped = 1'b1;
        end
      end

      // The last edge is written, so the engine can take the channel
      if (rmw_write && rmw_last_q && rmw_slice_q == slice_t'(c) &&
          run_q[c].phase == PHASE_DRAIN) begin
        run_d[c].phase = PHASE_READY;
      end
      if (engine_take_i[c] && run_q[c].phase == PHASE_READY) begin
        run_d[c].phase = PHASE_ENGINE;
      end
      if (engine_done_i && engine_slice_i == slice_t'(c) && run_q[c].phase == PHASE_ENGINE) begin
        run_d[c].phase = PHASE_IDLE;
      end

      // A double-bit error stops the run
      if (read_uncorrectable && read_slice == slice_t'(c) && run_q[c].phase != PHASE_IDLE) begin
        run_d[c].phase   = PHASE_IDLE;
        run_d[c].skipped = 1'b1;
      end

      if (abort_i[c]) begin
        run_d[c].phase = PHASE_IDLE;
      end
      if (start_i[c]) begin
        run_d[c] = '{
            phase: PHASE_COUNT,
            armed: 1'b0,
            skipped: 1'b0,
            log2: log2_i,
            total: '0,
            start_time: start_time_i
        };
      end
      if (fast_in_reset_i) begin
        run_d[c].phase = PHASE_IDLE;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(run_t) * GROUP_CHANNELS)
  ) u_run (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (run_d),
      .q_o       (run_q),
      .mismatch_o(run_mismatch)
  );

  // Channel state out
  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_state
    assign ready_o[c]        = run_q[c].phase == PHASE_READY;
    assign engine_phase_o[c] = run_q[c].phase == PHASE_ENGINE;
    assign running_o[c]      = run_q[c].phase != PHASE_IDLE;
    assign skipped_o[c]      = run_q[c].skipped;
    assign log2_o[c]         = run_q[c].log2;
  end

  // Answer a window read the cycle after its data
  assign window_d = '{
          read: apb_gnt,
          done: window_q.read,
          rdata: window_q.read ? read_count : '0
      };

  rbt_tmr_reg #(
      .WIDTH($bits(window_t))
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(window_mismatch)
  );

  assign apb_done_o  = window_q.done;
  assign apb_rdata_o = window_q.rdata;

  // Counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_o              <= '0;
      ecc_corrected_o     <= 1'b0;
      ecc_uncorrectable_o <= 1'b0;
      tmr_error_o         <= 1'b0;
    end else begin
      skip_o <= (counting && queue_full) ? {edge_paired_i, 1'b1} : 2'b00;
      ecc_corrected_o <= read_q && read_filled && decoded_corrected;
      ecc_uncorrectable_o <= read_uncorrectable;
      tmr_error_o         <= run_mismatch || filled_mismatch || queue_mismatch || apb_mismatch ||
          window_mismatch;
    end
  end

  `RBT_ASSERT(QueueFillInRange, queue_q.fill <= queue_fill_t'(QUEUE_DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(NoPushWhenFull, push |-> !queue_full, clk_i, rst_ni)
  `RBT_ASSERT(NoPopWhenEmpty, pop |-> head_valid, clk_i, rst_ni)
  `RBT_ASSERT(FillTracksPointers,
              queue_q.write_ptr - queue_q.read_ptr == queue_ptr_t'(queue_q.fill), clk_i, rst_ni)
  `RBT_ASSERT(OneReadOwner, $onehot0({apb_gnt, engine_gnt, update_gnt}), clk_i, rst_ni)
  `RBT_ASSERT(NoReadInWriteSlot, rmw_valid_q |-> !(apb_gnt || engine_gnt || update_gnt), clk_i,
              rst_ni)
  `RBT_ASSERT(ApbAnsweredSoon, apb_q.valid |-> ##[0:2] !apb_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(
      Log2InRange,
      |start_i |-> log2_i >= calib_log2_t'(CALIB_LOG2_MIN) && log2_i <= calib_log2_t'(CALIB_LOG2_MAX),
      clk_i, rst_ni)
  `RBT_COVER(EdgeSkipped, counting && queue_full, clk_i, rst_ni)
  `RBT_COVER(QueueDropsStale, head_valid && !head_live, clk_i, rst_ni)
  `RBT_COVER(HistogramComplete, rmw_write && rmw_last_q, clk_i, rst_ni)

endmodule
