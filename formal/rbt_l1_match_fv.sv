// Matching proof harness: level-1 buffer and matching engine

module rbt_l1_match_fv
  import rbt_pkg::*;
#(
    parameter int unsigned LATENCY_MAX_FV = 224,
    parameter int unsigned WINDOW_MAX_FV = 128,
    parameter int unsigned WM_LAG_MAX = 128,
    // walk reach of the engine in ticks, small to keep the waits short
    parameter int unsigned REACH_FV = 2,
    // sweep reach of the trigger FIFO in ticks
    parameter int unsigned SWEEP_TICKS = 2 * (TRIG_FIFO_DEPTH + 4)
) (
    input logic          clk_i,
    input coarse_t       now_i,
    input latency_t      latency_i,
    input walk_stream_t  stream_i,
    input logic          req_new_i,
    input request_t      req_new_entry_i,
    input logic          req_expire_i,
    input logic          status_pop_i,
    input logic          frag_pop_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  logic                           rst_ni;
  logic                           boot_q = 1'b0;
  logic                           flush;
  logic                           req_valid_q;
  request_t                       req_q;
  logic                           req_pop;
  logic                           hold_valid;
  logic                           oldest_valid_q;
  coarse_t                        oldest_start_q;
  coarse_t                        hold_start;
  logic                           ring_rd_req;
  logic      [         PTR_W-1:0] ring_rd_ptr;
  logic                           ring_rd_gnt;
  logic                           ring_rd_valid;
  walk_hit_t                      ring_rd_hit;
  logic                           ring_rd_error;
  logic                           index_rd_req;
  bucket_t                        index_rd_bucket;
  logic                           index_rd_gnt;
  logic                           index_rd_valid;
  logic      [         PTR_W-1:0] index_rd_ptr;
  logic                           index_rd_error;
  bucket_t                        loss_bucket;
  logic                           loss_bit;
  logic                           started;
  coarse_t                        ring_wm;
  bucket_t                        fill_bucket;
  bucket_t                        freed_bucket;
  coarse_t                        freed_key;
  assign freed_bucket = bucket_t'(freed_key >> BUCKET_SHIFT);
  logic      [         PTR_W-1:0] head;
  logic      [         PTR_W-1:0] tail;
  logic      [               1:0] ecc_corrected;
  logic      [               1:0] ecc_uncorrectable;
  logic      [GROUP_CHANNELS-1:0] ring_loss;
  logic                           buffer_tmr_error;
  logic                           status_valid;
  status_t                        status;
  logic                           frag_valid;
  walk_fragment_t                 frag;
  fill_t                          frag_fill;
  logic                           engine_tmr_error;
  coarse_t                        req_age;
  coarse_t                        new_age;

  // Reset in the first cycle; flushes are left to the age-out proof
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;
  assign flush  = 1'b0;

  always_comb begin
    assume (latency_i >= latency_t'(LATENCY_MIN));
    assume (latency_i <= latency_t'(LATENCY_MAX_FV));
  end

  rbt_stream_env #(
      .WM_LAG_MAX(WM_LAG_MAX),
      .REACH     (REACH_FV)
  ) u_env (
      .clk_i   (clk_i),
      .flush_i (flush),
      .now_i   (now_i),
      .stream_i(stream_i)
  );

  // Hits with equal keys come in ascending slice order, and fine time follows the tap position
  key_t   last_key_q;
  slice_t last_slice_q;
  logic   last_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (stream_i.hit_valid) begin
      last_valid_q <= 1'b1;
      last_key_q   <= stream_i.hit.hit.key;
      last_slice_q <= stream_i.hit.hit.slice;
    end
  end

`ifdef RBT_FV_NARROW
  // Latency holds still, and hits differ only in key, slice and correction, because kind and
  // ToT pass the ring as plain data. A correction of whole tap steps keeps the low fine bits.
  // This narrows the search for the deep bounded check.
  latency_t latency_q;

  always_ff @(posedge clk_i) latency_q <= latency_i;

  always_comb begin
    if (rst_ni) assume (latency_i == latency_q);
    assume (stream_i.hit.hit.kind == hit_kind_e'(0));
    assume (stream_i.hit.hit.tot == '0);
    assume (stream_i.hit.correction[3:0] == '0);
  end
`endif

  always_comb begin
    if (stream_i.hit_valid) begin
      assume (stream_i.hit.hit.fine == fine_t'({stream_i.hit.hit.key.pos, 4'd8}));
      if (last_valid_q && stream_i.hit.hit.key == last_key_q)
        assume (stream_i.hit.hit.slice > last_slice_q);
    end
  end

  // A loss span ends behind now, runs forward and reaches no further ahead of the index fill
  // than the buffer clears, as the buffer's LossSpanForward and LossSpanAheadOfClear
  // assertions require of its input. At this index depth that is one bucket, less than the
  // stream's reach, so the loss watch needs it.
  always_comb begin
    if (stream_i.loss_valid) begin
      assume (stream_i.loss_span <= coarse_t'(now_i - stream_i.hit.hit.key.coarse));
    end
    if (rst_ni && u_buffer.loss_set) begin
      assume (!time_before(u_buffer.beat_last_q, u_buffer.beat_key_q.coarse));
      if (u_buffer.state_q.started) begin
        assume (time_before({u_buffer.last_bucket, BUCKET_SHIFT'(0)},
                            {fill_bucket + bucket_t'(INDEX_DEPTH / 8), BUCKET_SHIFT'(0)}));
      end
    end
  end

  // Request at the head of the trigger FIFO: stable until popped, expired bit sticky
  assign req_age = now_i - req_q.window_start;
  assign new_age = now_i - req_new_entry_i.window_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_valid_q) begin
      req_valid_q <= !req_pop;
    end else begin
      req_valid_q <= req_new_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!req_valid_q) begin
      req_q <= req_new_entry_i;
    end else if (req_expire_i) begin
      req_q.expired <= 1'b1;
    end
  end

  // The trigger FIFO exports the request a cycle later as the oldest one not popped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= 1'b0;
    end else begin
      oldest_valid_q <= req_valid_q && !req_pop && !req_q.is_run && !req_q.flags.time_invalid &&
                        !req_q.expired;
    end
  end

  always_ff @(posedge clk_i) oldest_start_q <= req_q.window_start;

  always_comb begin
    if (!req_valid_q && req_new_i) begin
      assume (!req_new_entry_i.expired);
      assume (req_new_entry_i.window_len >= window_t'(WINDOW_MIN));
      assume (req_new_entry_i.window_len <= window_t'(WINDOW_MAX_FV));
      if (!req_new_entry_i.is_run) begin
        assume (new_age >= coarse_t'(LATENCY_MIN));
        assume (new_age <= coarse_t'(EXPIRY_TICKS));
      end
    end
    if (req_valid_q && !req_q.is_run && !req_q.expired) begin
      if (req_expire_i) assume (req_age > coarse_t'(EXPIRY_TICKS));
      if (req_age > coarse_t'(EXPIRY_TICKS + SWEEP_TICKS)) assume (req_expire_i);
    end
    if (!status_valid) assume (!status_pop_i);
    if (!frag_valid) assume (!frag_pop_i);
  end

  rbt_l1_buffer u_buffer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .now_i              (now_i),
      .latency_i          (latency_i),
      .stream_i           (stream_i),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid_q),
      .oldest_start_i     (oldest_start_q),
      .ring_rd_req_i      (ring_rd_req),
      .ring_rd_ptr_i      (ring_rd_ptr),
      .ring_rd_gnt_o      (ring_rd_gnt),
      .ring_rd_valid_o    (ring_rd_valid),
      .ring_rd_hit_o      (ring_rd_hit),
      .ring_rd_error_o    (ring_rd_error),
      .index_rd_req_i     (index_rd_req),
      .index_rd_bucket_i  (index_rd_bucket),
      .index_rd_gnt_o     (index_rd_gnt),
      .index_rd_valid_o   (index_rd_valid),
      .index_rd_ptr_o     (index_rd_ptr),
      .index_rd_error_o   (index_rd_error),
      .loss_bucket_i      (loss_bucket),
      .loss_bit_o         (loss_bit),
      .started_o          (started),
      .ring_wm_o          (ring_wm),
      .fill_bucket_o      (fill_bucket),
      .freed_key_o        (freed_key),
      .head_o             (head),
      .tail_o             (tail),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ring_loss_o        (ring_loss),
      .tmr_error_o        (buffer_tmr_error)
  );

  rbt_match_engine #(
      .REACH(REACH_FV)
  ) u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .req_valid_i      (req_valid_q),
      .req_i            (req_q),
      .req_pop_o        (req_pop),
      .req_stale_i      (1'b0),
      .hold_valid_o     (hold_valid),
      .hold_start_o     (hold_start),
      .ring_rd_req_o    (ring_rd_req),
      .ring_rd_ptr_o    (ring_rd_ptr),
      .ring_rd_gnt_i    (ring_rd_gnt),
      .ring_rd_valid_i  (ring_rd_valid),
      .ring_rd_hit_i    (ring_rd_hit),
      .ring_rd_error_i  (ring_rd_error),
      .index_rd_req_o   (index_rd_req),
      .index_rd_bucket_o(index_rd_bucket),
      .index_rd_gnt_i   (index_rd_gnt),
      .index_rd_valid_i (index_rd_valid),
      .index_rd_ptr_i   (index_rd_ptr),
      .index_rd_error_i (index_rd_error),
      .loss_bucket_o    (loss_bucket),
      .loss_bit_i       (loss_bit),
      .started_i        (started),
      .ring_wm_i        (ring_wm),
      .fill_bucket_i    (fill_bucket),
      .freed_key_i      (freed_key),
      .head_i           (head),
      .tail_i           (tail),
      .status_valid_o   (status_valid),
      .status_o         (status),
      .status_pop_i     (status_pop_i),
      .status_corrected_o(),
      .status_uncorrectable_o(),
      .frag_valid_o     (frag_valid),
      .frag_o           (frag),
      .frag_pop_i       (frag_pop_i),
      .frag_fill_o      (frag_fill),
      .tmr_error_o      (engine_tmr_error)
  );

  rbt_match_props #(
      .REACH(REACH_FV)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .now_i         (now_i),
      .stream_i      (stream_i),
      .head_i        (head),
      .freed_bucket_i(freed_bucket),
      .started_i     (started),
      .ring_wm_i     (ring_wm),
      .req_valid_i   (req_valid_q),
      .req_i         (req_q),
      .req_pop_i     (req_pop),
      .frag_push_i   (u_engine.emit),
      .frag_i        (u_engine.frag_in),
      .frag_key_i    (u_engine.s2_hit_q.hit.key),
      .status_push_i (u_engine.status_push),
      .status_i      (u_engine.status_in),
      .ring_rd_gnt_i (ring_rd_gnt),
      .ring_rd_valid_i(ring_rd_valid),
      .ring_rd_hit_i (ring_rd_hit),
      .ring_rd_error_i(ring_rd_error),
      .engine_state_i(u_engine.ctrl_q.state),
      .inflight_i    (u_engine.ctrl_q.inflight),
      .compare_valid_i({u_engine.s2_valid_q, u_engine.s1_valid_q}),
      .count_i       (u_engine.ctrl_q.count),
      .request_tag_i (u_engine.ctrl_q.request_tag)
  );

  // Invariants that carry the wait rule's induction: the engine keeps the reach end of the
  // request it holds and leaves the wait only after the watermark has reached it
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ReachEndHeld :
      assert (u_engine.ctrl_q.state == 3'd0 || u_engine.ctrl_q.reach_end == u_props.reach_end);
      WaitEndsPastReach : assert (!u_engine.wm_ok_q || u_props.reach_seen_q);
      ReadsPastReach :
      assert (!(u_engine.ctrl_q.state inside {3'd2, 3'd3, 3'd4}) || u_props.reach_seen_q);
    end
  end

  // Ring start after the reset: the stream's first watermark, before which every key counts
  // as freed. It is retired a quarter turn later, before the compare could wrap.
  logic    ring_start_live_q = 1'b0;
  logic    ring_start_taken_q = 1'b0;
  coarse_t ring_start_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !ring_start_taken_q) begin
      ring_start_taken_q <= 1'b1;
      ring_start_live_q  <= 1'b1;
      ring_start_q       <= stream_i.watermark;
    end else if (coarse_t'(now_i - ring_start_q) >= coarse_t'(1 << (COARSE_W - 2))) begin
      ring_start_live_q <= 1'b0;
    end
  end

  // Note whether the request's window start lay behind the ring's start or its freed key when
  // the request arrived, and whether it did at any time while the request was pending
  logic start_behind;
  logic behind_at_arrival;
  logic behind_ever;
  logic req_seen_q = 1'b0;
  logic behind_at_arrival_q;
  logic behind_ever_q;
  logic reads_ring;

  assign start_behind = (ring_start_live_q && time_before(req_q.window_start, ring_start_q)) ||
                        (started && time_before(req_q.window_start, freed_key));
  assign behind_at_arrival = req_seen_q ? behind_at_arrival_q : start_behind;
  assign behind_ever = (req_seen_q && behind_ever_q) || start_behind;
  assign reads_ring = !req_q.is_run && !req_q.flags.time_invalid && !req_q.uncorrectable;

  always_ff @(posedge clk_i) begin
    req_seen_q          <= rst_ni && req_valid_q;
    behind_at_arrival_q <= behind_at_arrival;
    behind_ever_q       <= behind_ever;
  end

  // A window that starts behind the freed key leaves incomplete unless it expired first, and
  // one whose start the ring held throughout leaves complete
  always_ff @(posedge clk_i) begin
    if (rst_ni && u_engine.status_push && reads_ring) begin
      BehindFreedFlagged :
      assert (!behind_at_arrival || u_engine.status_in.incomplete || u_engine.status_in.expired);
      HeldNotFlagged : assert (behind_ever || !u_engine.status_in.incomplete);
    end
  end

  // No error is reported without an upset
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoFalseError :
      assert (!(ring_rd_valid && ring_rd_error) && !buffer_tmr_error && !engine_tmr_error);
    end
  end

  // Reach a request that sends the watched hit without a flag, one that sends it from a key
  // at or after the window end, a step back in corrected time, reads behind a stopping hit, a
  // loss keyed at or after the window end that sets the loss bit, and windows that start in
  // the bucket of a ring start off the bucket's first key, before it and at or after it
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CleanHit :
      cover (u_engine.status_push && u_props.watch_q && u_props.matches_q == 2'd1 && u_props.clean);
      ReachHitSent :
      cover (u_engine.emit && u_props.frag_is_hit &&
             !time_before(u_engine.s2_hit_q.hit.key.coarse,
                          req_q.window_start + coarse_t'(req_q.window_len)));
      FragmentStepsBack :
      cover (u_engine.emit && u_props.emitted_any_q &&
             u_engine.frag_in.rel_coarse < u_props.last_rel_q);
      ReadsBehindStop :
      cover (u_props.stop_seen_q &&
             u_props.issued_q == u_props.stop_index_q + 2);
      LossPastEndFlagged :
      cover (u_engine.status_push && u_props.loss_watch_q && u_props.read_in_full &&
             u_props.loss_offset >= coarse_t'(req_q.window_len) &&
             u_props.loss_offset < coarse_t'(req_q.window_len) + coarse_t'(REACH_FV) &&
             u_engine.status_in.loss);
      StartMidBucketFlagged :
      cover (u_engine.status_push && reads_ring && ring_start_live_q &&
             ring_start_q[BUCKET_SHIFT-1:0] != '0 &&
             bucket_t'(req_q.window_start >> BUCKET_SHIFT) ==
             bucket_t'(ring_start_q >> BUCKET_SHIFT) &&
             time_before(req_q.window_start, ring_start_q) && u_engine.status_in.incomplete);
      StartMidBucketHeld :
      cover (u_engine.status_push && reads_ring && ring_start_live_q &&
             ring_start_q[BUCKET_SHIFT-1:0] != '0 &&
             bucket_t'(req_q.window_start >> BUCKET_SHIFT) ==
             bucket_t'(ring_start_q >> BUCKET_SHIFT) &&
             !time_before(req_q.window_start, ring_start_q) && u_props.clean &&
             u_engine.status_in.hit_count != '0);
    end
  end

endmodule
