// Group edge pairing and derandomizer

`include "rbt_assert.svh"

module rbt_derandomizer
  import rbt_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 flush_i,
    // the fast domain is blocked for a reset, after which its count restarts at 0
    input  logic                                 restart_i,
    input  edge_lane_t [GROUP_CHANNELS-1:0][1:0] lanes_i,
    input  chan_cfg_t  [GROUP_CHANNELS-1:0]      cfg_i,
    input  orphan_t                              orphan_timeout_i,
    input  coarse_t                              now_i,
    // Ready by default, so that a stage without backpressure needs no tie-off
    input  logic                                 ready_i = 1'b1,
    output logic                                 hit_valid_o,
    output logic                                 loss_valid_o,
    output raw_hit_t                             hit_o,
    output coarse_t                              watermark_o,
    output logic       [GROUP_CHANNELS-1:0]      orphan_o,
    output logic       [GROUP_CHANNELS-1:0]      unpaired_trailing_o,
    output logic       [GROUP_CHANNELS-1:0]      queue_loss_o,
    output logic                                 tmr_error_o
);

  localparam int unsigned SPAN_W = ORPHAN_W + POS_W;

  typedef logic [SPAN_W-1:0] span_t;

  typedef struct packed {
    logic     mark;
    raw_hit_t hit;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef struct packed {
    logic       enable;
    edge_mode_e mode;
    orphan_t    orphan_timeout;
  } pair_cfg_t;

  logic     [               1:0] warm_q;
  logic                          warm_mismatch;
  logic                          clear;
  logic     [GROUP_CHANNELS-1:0] leaf_valid;
  logic     [GROUP_CHANNELS-1:0] leaf_mark;
  raw_hit_t [GROUP_CHANNELS-1:0] leaf_hit;
  key_t     [GROUP_CHANNELS-1:0] leaf_bound;
  logic     [GROUP_CHANNELS-1:0] leaf_pop;
  logic     [GROUP_CHANNELS-1:0] queue_tmr_error;
  logic                          merge_tmr_error;
  logic                          tmr_error_q;

  // Treat the two cycles after reset as a flush, so that every bound starts
  // from a registered now - CAPTURE_BOUND and not from its reset value.
  rbt_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_warm (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({warm_q[0], 1'b0}),
      .q_o       (warm_q),
      .mismatch_o(warm_mismatch)
  );

  assign clear = flush_i || (warm_q != '0);

  // Register the capture bound beside the slices' lanes, one copy per group
  (* keep = "true", dont_touch = "true" *)coarse_t now_bound_q;
  coarse_t now_bound_d;

  assign now_bound_d = now_i - coarse_t'(CAPTURE_BOUND);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_bound_q <= '0;
    end else begin
      now_bound_q <= now_bound_d;
    end
  end

  // Start the stream after a reset from the earliest key that can still come: 0 after a fast
  // reset, where the restarted count begins, and C at the core edge at which a core reset
  // ended, which now shows in the second warm cycle. A flush loads the merge with the later
  // of this floor and now - CAPTURE_BOUND, taking the floor's next value, because the last
  // warm cycle loads the merge before the floor has settled. The pair slices drop the edges
  // keyed before the floor while it is live, until now - CAPTURE_BOUND has reached it, so
  // their compare never spans half a turn.
  typedef struct packed {
    logic    live;
    coarse_t key;
  } floor_t;

  floor_t  floor_d;
  floor_t  floor_q;
  logic    floor_mismatch;
  coarse_t restart_bound;

  always_comb begin
    floor_d = floor_q;
    if (restart_i) begin
      floor_d = '{live: 1'b1, key: '0};
    end else if (warm_q == 2'b10) begin
      floor_d = '{live: 1'b1, key: now_i};
    end else if (!time_before(now_bound_d, floor_q.key)) begin
      floor_d.live = 1'b0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(floor_t))
  ) u_floor (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (floor_d),
      .q_o       (floor_q),
      .mismatch_o(floor_mismatch)
  );

  assign restart_bound = time_before(now_bound_q, floor_d.key) ? floor_d.key : now_bound_q;

  // One slice, one queue and one pending loss mark per channel
  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_channel
    logic                                       hit_valid;
    raw_hit_t                                   hit;
    logic                                       extra_valid;
    raw_hit_t                                   extra;
    logic                                       open_valid;
    key_t                                       open_key;
    logic                                       capture_loss;
    key_t                                       capture_loss_key;
    coarse_t                                    capture_loss_last;
    raw_hit_t                                   capture_loss_hit;
    logic                                       direct_mark;
    raw_hit_t                                   cycle_mark_hit;
    logic                                       full;
    logic                                       empty;
    entry_t                                     head;
    logic                                       mark_push;
    logic                                       hit_push;
    logic                                       push;
    entry_t                                     push_entry;
    logic                                       hit_lost;
    logic                                       cycle_loss;
    raw_hit_t                                   cycle_first;
    coarse_t                                    cycle_last;
    logic      [                           1:0] cycle_count;
    logic                                       loss_valid_d;
    logic                                       loss_valid_q;
    raw_hit_t                                   loss_hit_d;
    raw_hit_t                                   loss_hit_q;
    coarse_t                                    loss_last_d;
    coarse_t                                    loss_last_q;
    coarse_t                                    loss_span;
    raw_hit_t                                   mark_hit;
    logic      [                           2:0] loss_total;
    logic      [                           1:0] loss_carry_d;
    logic      [                           1:0] loss_carry_q;
    logic                                       queue_loss_q;
    key_t                                       floor_key;
    key_t                                       now_key;
    key_t                                       bound_q;
    logic      [$clog2(CHAN_QUEUE_DEPTH+1)-1:0] unused_fill;
    chan_cfg_t                                  slice_cfg;

    // Copy the configuration next to the slice. The active configuration only changes at an
    // apply, so the cycle it adds is harmless, and the copies keep the fan-out off the voters.
    (* keep = "true", dont_touch = "true" *)pair_cfg_t                                  cfg_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q <= '{enable: 1'b0, mode: MODE_OFF, orphan_timeout: '0};
      end else begin
        cfg_q <= '{
            enable: cfg_i[c].enable,
            mode: cfg_i[c].mode,
            orphan_timeout: orphan_timeout_i
        };
      end
    end

    // Dead time and glitch width act in capture
    logic unused_cfg;
    assign unused_cfg = ^{cfg_i[c].dead_time, cfg_i[c].glitch};

    always_comb begin
      slice_cfg        = '0;
      slice_cfg.enable = cfg_q.enable;
      slice_cfg.mode   = cfg_q.mode;
    end

    rbt_pair_slice #(
        .SLICE(slice_t'(c))
    ) u_slice (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .flush_i              (clear),
        .lanes_i              (lanes_i[c]),
        .now_bound_i          (now_bound_q),
        .now_bound_next_i     (now_bound_d),
        .floor_live_i         (floor_q.live),
        .floor_key_i          (floor_q.key),
        .cfg_i                (slice_cfg),
        .orphan_timeout_i     (cfg_q.orphan_timeout),
        .orphan_timeout_next_i(orphan_timeout_i),
        .hit_valid_o          (hit_valid),
        .hit_o                (hit),
        .extra_valid_o        (extra_valid),
        .extra_o              (extra),
        .open_valid_o         (open_valid),
        .open_key_o           (open_key),
        .loss_valid_o         (capture_loss),
        .loss_key_o           (capture_loss_key),
        .loss_last_o          (capture_loss_last),
        .orphan_o             (orphan_o[c]),
        .unpaired_trailing_o  (unpaired_trailing_o[c])
    );

    // A lost hit leaves a loss mark that waits here, behind the queue, until the
    // queue has room. Hits lost while it waits join the mark, which keeps the key
    // of the first of them and the coarse time of the last. A hit lost in the
    // cycle the mark enters the queue starts the next mark.
    assign mark_push = loss_valid_q && !full;
    assign hit_push  = hit_valid && !loss_valid_q && !full && !capture_loss;
    assign push      = mark_push || direct_mark || hit_push;
    assign hit_lost  = hit_valid && !hit_push;

    always_comb begin
      if (mark_push) begin
        push_entry = '{mark: 1'b1, hit: mark_hit};
      end else if (direct_mark) begin
        push_entry = '{mark: 1'b1, hit: cycle_mark_hit};
      end else begin
        push_entry = '{mark: 1'b0, hit: hit};
      end
    end

    // Edges lost in capture come as a span that starts at the cycle's first hit, if any, and
    // the hits of that cycle join it. The run counts as one loss when the cycle has no hit.
    // With nothing waiting and room in the queue, the span is queued as its mark at once, so
    // that a steady hit rate does not keep a mark waiting.
    assign direct_mark = capture_loss && !loss_valid_q && !full;

    always_comb begin
      capture_loss_hit       = '0;
      capture_loss_hit.key   = capture_loss_key;
      capture_loss_hit.slice = slice_t'(c);
    end

    // Losses of this cycle, where the second hit is never queued
    always_comb begin
      cycle_loss  = hit_lost || extra_valid || capture_loss;
      cycle_first = hit_lost ? hit : extra;
      cycle_last  = extra_valid ? extra.key.coarse : hit.key.coarse;
      cycle_count = 2'(hit_lost) + 2'(extra_valid);
      if (capture_loss) begin
        cycle_first = capture_loss_hit;
        cycle_last  = capture_loss_last;
        cycle_count = hit_valid ? 2'(1) + 2'(extra_valid) : 2'(1);
      end
      cycle_mark_hit = capture_loss_hit;
      {cycle_mark_hit.tot_coarse, cycle_mark_hit.tot_pos} = span_t'(capture_loss_last);
    end

    always_comb begin
      loss_valid_d = loss_valid_q;
      loss_hit_d   = loss_hit_q;
      loss_last_d  = loss_last_q;
      if (mark_push || !loss_valid_q) begin
        loss_valid_d = cycle_loss && !direct_mark;
        loss_hit_d   = cycle_first;
        loss_last_d  = cycle_last;
      end else if (cycle_loss && !time_before(cycle_last, loss_last_q)) begin
        loss_last_d = cycle_last;
      end
    end

    // The mark carries the low bits of its last coarse time in the ToT fields, which
    // a mark does not use, and the fine-time stage turns them into the span. A run
    // ends within an orphan timeout and the capture bound, far inside the field.
    assign loss_span = loss_last_q - loss_hit_q.key.coarse;

    always_comb begin
      mark_hit = loss_hit_q;
      {mark_hit.tot_coarse, mark_hit.tot_pos} = span_t'(loss_last_q);
    end

    // Count every loss; a second loss in one cycle is carried to a later cycle
    assign loss_total = 3'(cycle_count) + 3'(loss_carry_q);

    always_comb begin
      loss_carry_d = '0;
      if (loss_total > 3'd4) loss_carry_d = 2'd3;
      else if (loss_total != '0) loss_carry_d = 2'(loss_total - 3'd1);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loss_valid_q <= 1'b0;
        loss_hit_q   <= '0;
        loss_last_q  <= '0;
        loss_carry_q <= '0;
        queue_loss_q <= 1'b0;
      end else if (clear) begin
        loss_valid_q <= 1'b0;
        loss_hit_q   <= '0;
        loss_last_q  <= '0;
        loss_carry_q <= '0;
        queue_loss_q <= 1'b0;
      end else begin
        loss_valid_q <= loss_valid_d;
        loss_hit_q   <= loss_hit_d;
        loss_last_q  <= loss_last_d;
        loss_carry_q <= loss_carry_d;
        queue_loss_q <= loss_total != '0;
      end
    end

    rbt_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(CHAN_QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear),
        .push_i     (push),
        .wdata_i    (push_entry),
        .full_o     (full),
        .pop_i      (leaf_pop[c]),
        .rdata_o    (head),
        .empty_o    (empty),
        .fill_o     (unused_fill),
        .tmr_error_o(queue_tmr_error[c])
    );

    // The channel's bound: its pending mark, else its open leading edge, else
    // now - CAPTURE_BOUND, whichever is older. A pending mark is never after the
    // open edge, so one compare covers all three.
    assign now_key   = '{coarse: now_bound_q, pos: '0};
    assign floor_key = loss_valid_q ? loss_hit_q.key : open_valid ? open_key : now_key;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q <= '0;
      end else if (clear) begin
        bound_q <= now_key;
      end else begin
        bound_q <= key_not_after(floor_key, now_key) ? floor_key : now_key;
      end
    end

    assign leaf_valid[c]   = !empty;
    assign leaf_mark[c]    = head.mark;
    assign leaf_hit[c]     = head.hit;
    assign leaf_bound[c]   = bound_q;
    assign queue_loss_o[c] = queue_loss_q;

    // Channel bound covers every entry queued after it
    `RBT_ASSERT(ChannelBoundHolds,
                push && !$past(clear) |-> key_not_after(bound_q, push_entry.hit.key), clk_i, rst_ni)
    `RBT_ASSERT(MarkNotAfterOpen,
                loss_valid_q && open_valid |-> key_not_after(loss_hit_q.key, open_key), clk_i,
                rst_ni)
    `RBT_ASSERT(SecondHitOnlyWithFirst, extra_valid |-> hit_valid, clk_i, rst_ni)
    `RBT_ASSERT(MarkSpanFits, loss_valid_q |-> loss_span < coarse_t'(1 << SPAN_W), clk_i, rst_ni)
    `RBT_ASSERT(CaptureSpanFits,
                capture_loss |-> coarse_t'(capture_loss_last - capture_loss_key.coarse)
                                 < coarse_t'(1 << SPAN_W),
                clk_i, rst_ni)
    `RBT_COVER(CaptureLossQueued, direct_mark, clk_i, rst_ni)
    `RBT_ASSERT(LossCountKept, loss_total <= 3'd4, clk_i, rst_ni)
    `RBT_COVER(QueueOverflow, hit_lost, clk_i, rst_ni)
    `RBT_COVER(MarkWaitsForRoom, loss_valid_q && full, clk_i, rst_ni)
    `RBT_COVER(LongLossRun, mark_push && (loss_span >> BUCKET_SHIFT) != '0, clk_i, rst_ni)
    `RBT_COVER(TwoLossesOneCycle, hit_lost && extra_valid, clk_i, rst_ni)

`ifndef SYNTHESIS
    // Entries of one channel are queued in key order. The last key is forgotten a quarter
    // turn of the count after it, because the next key of a channel quiet for half a turn
    // compares as before it.
    localparam coarse_t ORDER_REACH = coarse_t'(1) << (COARSE_W - 2);
    key_t last_push_q;
    logic last_push_valid_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        last_push_valid_q <= 1'b0;
        last_push_q       <= '0;
      end else if (clear) begin
        last_push_valid_q <= 1'b0;
      end else if (push) begin
        last_push_valid_q <= 1'b1;
        last_push_q       <= push_entry.hit.key;
      end else if (coarse_t'(now_i - last_push_q.coarse) >= ORDER_REACH) begin
        last_push_valid_q <= 1'b0;
      end
    end
    `RBT_ASSERT(QueueInKeyOrder,
                push && last_push_valid_q |-> key_not_after(last_push_q, push_entry.hit.key), clk_i,
                rst_ni)
`endif
  end

  rbt_merge u_merge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (clear),
      .restart_bound_i(restart_bound),
      .ready_i        (ready_i),
      .leaf_valid_i   (leaf_valid),
      .leaf_mark_i    (leaf_mark),
      .leaf_hit_i     (leaf_hit),
      .leaf_bound_i   (leaf_bound),
      .leaf_pop_o     (leaf_pop),
      .hit_valid_o    (hit_valid_o),
      .loss_valid_o   (loss_valid_o),
      .hit_o          (hit_o),
      .watermark_o    (watermark_o),
      .tmr_error_o    (merge_tmr_error)
  );

  // Collect the voter mismatches for counting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_error_q <= 1'b0;
    end else begin
      tmr_error_q <= warm_mismatch || floor_mismatch || (|queue_tmr_error) || merge_tmr_error;
    end
  end

  assign tmr_error_o = tmr_error_q;

  `RBT_COVER(RestartFromFloor, clear && time_before(now_bound_q, floor_d.key), clk_i, rst_ni)
  `RBT_ASSERT(StreamOneKind, !(hit_valid_o && loss_valid_o), clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(CountersKnown, {orphan_o, unpaired_trailing_o, queue_loss_o}, clk_i, rst_ni)

endmodule
