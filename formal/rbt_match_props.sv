// Matching engine properties, with the level-1 buffer that feeds it

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_i, rst_ni)
`endif

module rbt_match_props
  import rbt_pkg::*;
#(
    // the engine's REACH
    parameter int unsigned REACH = WALK_REACH,
    // reads the engine issues after a read before that read's hit is compared
    parameter int unsigned PIPE_READS = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input coarse_t                       now_i,
    // buffer input and state
    // Only the hit of the stream and some request and status fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_stream_t                  stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [RING_ADDR_W:0] head_i,
    input bucket_t                       freed_bucket_i,
    input logic                          started_i,
    input coarse_t                       ring_wm_i,
    // engine request and the write sides of its FIFOs
    input logic                          req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t                      req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          req_pop_i,
    input logic                          frag_push_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_fragment_t                frag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // raw key of the hit behind the pushed fragment
    input key_t                          frag_key_i,
    input logic                          status_push_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t                       status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ring read port and engine state behind the invariants
    input logic                          ring_rd_gnt_i,
    input logic                          ring_rd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_hit_t                     ring_rd_hit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          ring_rd_error_i,
    input logic          [          2:0] engine_state_i,
    input logic          [          2:0] inflight_i,
    input logic          [          1:0] compare_valid_i,
    input hit_limit_t                    count_i,
    input request_tag_t                  request_tag_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  localparam int unsigned STAMP_W = COARSE_W + FINE_W;
  localparam int unsigned READS_W = PTR_W + 4;

  // Engine state codes, as rbt_match_engine encodes them
  localparam logic [2:0] EngineIdle = 3'd0;
  localparam logic [2:0] EngineRead = 3'd4;
  localparam logic [2:0] EngineStatus = 3'd5;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [READS_W-1:0] reads_t;

  function automatic bucket_t bucket_of(coarse_t t);
    return bucket_t'(t >> BUCKET_SHIFT);
  endfunction

  function automatic logic bucket_before(bucket_t a, bucket_t b);
    return time_before({a, BUCKET_SHIFT'(0)}, {b, BUCKET_SHIFT'(0)});
  endfunction

  // Times half the range apart are neither before nor after each other
  function automatic logic not_after(coarse_t a, coarse_t b);
    return a == b || time_before(a, b);
  endfunction

  function automatic logic bucket_not_after(bucket_t a, bucket_t b);
    return a == b || bucket_before(a, b);
  endfunction

  // Hit time in fine units after its walk correction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stamp_t corrected_of(walk_hit_t h);
    return {h.hit.key.coarse, h.hit.fine} - stamp_t'(h.correction);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

`ifdef FORMAL
  (* anyseq *) logic pick_hit;
`else
  logic pick_hit;

  always_ff @(posedge clk_i) pick_hit <= ($urandom_range(0, 3) == 0);
`endif

  walk_hit_t    beat_hit_q;
  walk_hit_t    write_hit_q;
  ptr_t         head_q;
  logic         history_q;
  logic         hit_written;
  logic         watch_q;
  walk_hit_t    hit_q;
  logic         hit_live;
  coarse_t      expiry_floor;
  stamp_t       corrected;
  coarse_t      offset;
  coarse_t      reach_end;
  logic         in_window;
  logic         frag_is_hit;
  logic         frag_fields;
  logic         clean;
  logic         reads_hits;
  logic [1:0]   matches_q;
  hit_limit_t   emitted_q;
  logic         emitted_any_q;
  window_t      last_rel_q;
  key_t         last_key_q;
  request_tag_t taken_q;

  assign expiry_floor = now_i - coarse_t'(EXPIRY_TICKS);

  // Follow the hit that the ring writes: the beat register, then the write
  always_ff @(posedge clk_i) begin
    beat_hit_q  <= stream_i.hit;
    write_hit_q <= beat_hit_q;
    head_q      <= head_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= 1'b0;
    end else begin
      history_q <= !flush_i;
    end
  end

  assign hit_written = history_q && !flush_i && head_i != head_q;
  assign hit_live = not_after(
      expiry_floor, hit_q.hit.key.coarse
  ) && bucket_not_after(
      freed_bucket_i, bucket_of(hit_q.hit.key.coarse)
  );

  // Watch one written hit while the ring still has to hold it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= 1'b0;
    end else if (flush_i) begin
      watch_q <= 1'b0;
    end else if (!watch_q) begin
      watch_q <= pick_hit && hit_written;
    end else begin
      watch_q <= hit_live || matches_q != '0 || (req_valid_i && !req_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!watch_q) hit_q <= write_hit_q;
  end

  // Where the corrected time of the watched hit falls in the window of the request at the
  // engine. A fragment is the watched hit's when its raw key and channel are, because the
  // stream never repeats a key within a channel; its fields must then hold the corrected time.
  assign corrected = corrected_of(hit_q);
  assign offset = coarse_t'(corrected >> FINE_W) - req_i.window_start;
  assign in_window = offset < coarse_t'(req_i.window_len);
  assign reach_end = req_i.window_start + coarse_t'(req_i.window_len) + coarse_t'(REACH);
  assign frag_is_hit = watch_q && frag_key_i == hit_q.hit.key &&
                       frag_i.channel[SLICE_W-1:0] == hit_q.hit.slice;
  assign frag_fields = frag_i.kind == hit_q.hit.kind && frag_i.walk == hit_q.walk &&
                       frag_i.rel_coarse == window_t'(offset) &&
                       frag_i.fine == fine_t'(corrected) && frag_i.tot == hit_q.hit.tot;
  assign reads_hits = !req_i.is_run && !req_i.flags.time_invalid;
  assign clean = !status_i.truncated && !status_i.expired && !status_i.incomplete &&
                 !status_i.ecc_error;

  // Count the fragments of the current request, and those of the watched hit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matches_q     <= '0;
      emitted_q     <= '0;
      emitted_any_q <= 1'b0;
    end else if (req_pop_i) begin
      matches_q     <= '0;
      emitted_q     <= '0;
      emitted_any_q <= 1'b0;
    end else if (frag_push_i) begin
      if (frag_is_hit && matches_q != 2'd3) matches_q <= matches_q + 2'd1;
      emitted_q     <= emitted_q + hit_limit_t'(1);
      emitted_any_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frag_push_i) begin
      last_rel_q <= frag_i.rel_coarse;
      last_key_q <= frag_key_i;
    end
  end

  // Count the requests taken since the reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (req_pop_i) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Fragments belong to the request at the engine, inside its window, in raw key order. Their
  // corrected times can step back, but never by more than REACH ticks.
  `RBT_PROP(FragmentOnlyForRequest, !frag_push_i || (req_valid_i && reads_hits))
  `RBT_PROP(FragmentTag, !frag_push_i || frag_i.request_tag == taken_q)
  `RBT_PROP(FragmentInsideWindow,
            !frag_push_i || coarse_t'(frag_i.rel_coarse) < coarse_t'(req_i.window_len))
  `RBT_PROP(FragmentsInOrder,
            !frag_push_i || !emitted_any_q || (!time_before(
            frag_key_i.coarse, last_key_q.coarse) && (frag_key_i.coarse != last_key_q.coarse ||
                                                      frag_key_i.pos >= last_key_q.pos)))
  `RBT_PROP(FragmentsWithinReach,
            !frag_push_i || !emitted_any_q ||
            32'(frag_i.rel_coarse) + REACH >= 32'(last_rel_q))

  // One status per request, at its pop, with the count of its fragments
  `RBT_PROP(StatusAtPop, status_push_i == req_pop_i)
  `RBT_PROP(StatusCount, !status_push_i || status_i.hit_count == emitted_q)
  `RBT_PROP(StatusTag, !status_push_i || status_i.request_tag == taken_q)

  // The watched hit: never outside the window, with its corrected time, at most once, and once
  // in a clean request
  `RBT_PROP(HitOutsideWindowNotSent, !frag_push_i || !frag_is_hit || in_window)
  `RBT_PROP(HitFieldsCorrected, !frag_push_i || !frag_is_hit || frag_fields)
  `RBT_PROP(HitAtMostOnce, matches_q <= 2'd1)
  `RBT_PROP(
      HitInWindowSentOnce,
      !(status_push_i && watch_q && reads_hits && in_window && clean) || matches_q == 2'd1 || (frag_push_i && frag_is_hit && matches_q == '0))

  // Note when the ring's watermark has reached the window end plus REACH
  logic reach_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_seen_q <= 1'b0;
    end else if (req_pop_i || flush_i) begin
      reach_seen_q <= 1'b0;
    end else if (req_valid_i && started_i && !time_before(ring_wm_i, reach_end)) begin
      reach_seen_q <= 1'b1;
    end
  end

  `RBT_PROP(ReadsAfterReach, !ring_rd_gnt_i || reach_seen_q)

  // Count the reads of the request, note the first whose hit is keyed at or after the window
  // end plus REACH, and allow only the reads already on their way behind it
  logic   stop_hit;
  logic   stop_seen_q;
  reads_t issued_q;
  reads_t returned_q;
  reads_t stop_index_q;

  assign stop_hit = ring_rd_valid_i && !ring_rd_error_i &&
                    !time_before(ring_rd_hit_i.hit.key.coarse, reach_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      returned_q   <= '0;
      stop_seen_q  <= 1'b0;
      stop_index_q <= '0;
    end else if (req_pop_i) begin
      issued_q     <= '0;
      returned_q   <= '0;
      stop_seen_q  <= 1'b0;
      stop_index_q <= '0;
    end else begin
      issued_q   <= issued_q + reads_t'(ring_rd_gnt_i);
      returned_q <= returned_q + reads_t'(ring_rd_valid_i);
      if (stop_hit && !stop_seen_q) begin
        stop_seen_q  <= 1'b1;
        stop_index_q <= returned_q;
      end
    end
  end

  `RBT_PROP(ReadsEndAtReach,
            !stop_seen_q || issued_q <= stop_index_q + reads_t'(PIPE_READS + 1))
  `RBT_PROP(FragmentKeyBeforeReach, !frag_push_i || time_before(frag_key_i.coarse, reach_end))

  // Watch one loss mark of the stream while a request can still cover its key. Every request
  // read in full whose window end plus REACH lies after that key must carry the loss bit.
`ifdef FORMAL
  (* anyseq *) logic pick_loss;
`else
  logic pick_loss;

  always_ff @(posedge clk_i) pick_loss <= ($urandom_range(0, 3) == 0);
`endif

  logic    loss_watch_q;
  coarse_t loss_key_q;
  coarse_t loss_offset;
  logic    read_in_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_watch_q <= 1'b0;
    end else if (flush_i) begin
      loss_watch_q <= 1'b0;
    end else if (!loss_watch_q) begin
      loss_watch_q <= pick_loss && stream_i.loss_valid && started_i;
    end else begin
      loss_watch_q <= not_after(expiry_floor, loss_key_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!loss_watch_q) loss_key_q <= stream_i.hit.hit.key.coarse;
  end

  assign loss_offset = loss_key_q - req_i.window_start;
  assign read_in_full = reads_hits && !status_i.incomplete && !status_i.expired &&
                        !status_i.ecc_error;

  `RBT_PROP(LossInReachFlagged,
            !(status_push_i && loss_watch_q && read_in_full &&
              32'(loss_offset) < 32'(req_i.window_len) + REACH) || status_i.loss)

  // Invariants that carry the induction: every read in flight is counted, reads happen only in
  // the read state of a request that reads hits, and count and tag follow the fragments and pops
  logic issue_seen_q;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_seen_q <= 1'b0;
    end else begin
      issue_seen_q <= ring_rd_gnt_i;
    end
  end

  assign busy = engine_state_i != EngineIdle && engine_state_i != EngineStatus;

  `RBT_PROP(ReadsCounted,
            inflight_i == 3'(issue_seen_q) + 3'(ring_rd_valid_i) + 3'(compare_valid_i[0]) +
            3'(compare_valid_i[1]))
  `RBT_PROP(ReadsOnlyInReadState, engine_state_i == EngineRead || inflight_i == '0)
  `RBT_PROP(RequestHeldByEngine, engine_state_i == EngineIdle || req_valid_i)
  `RBT_PROP(BusyOnlyForHits, !busy || reads_hits)
  `RBT_PROP(CountFollowsFragments,
            engine_state_i == EngineIdle ? emitted_q == '0 : count_i == emitted_q)
  `RBT_PROP(TagFollowsPops, request_tag_i == taken_q)

endmodule

`undef RBT_PROP
