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
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input coarse_t                       now_i,
    // buffer input and state
    // Only the hit of the stream and some request and status fields are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input group_stream_t                 stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [RING_ADDR_W:0] head_i,
    input bucket_t                       freed_bucket_i,
    // engine request and the write sides of its FIFOs
    input logic                          req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t                      req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          req_pop_i,
    input logic                          frag_push_i,
    input fragment_t                     frag_i,
    input logic                          status_push_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input status_t                       status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // ring read port and engine state behind the invariants
    input logic                          ring_rd_gnt_i,
    input logic                          ring_rd_valid_i,
    input logic          [          2:0] engine_state_i,
    input logic          [          2:0] inflight_i,
    input logic          [          1:0] compare_valid_i,
    input hit_limit_t                    count_i,
    input request_tag_t                  request_tag_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  // Engine state codes, as rbt_match_engine encodes them
  localparam logic [2:0] EngineIdle = 3'd0;
  localparam logic [2:0] EngineRead = 3'd4;
  localparam logic [2:0] EngineStatus = 3'd5;

  typedef logic [PTR_W-1:0] ptr_t;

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

`ifdef FORMAL
  (* anyseq *) logic pick_hit;
`else
  logic pick_hit;

  always_ff @(posedge clk_i) pick_hit <= ($urandom_range(0, 3) == 0);
`endif

  hit_t    beat_hit_q;
  hit_t    write_hit_q;
  ptr_t    head_q;
  logic    history_q;
  logic    hit_written;
  logic    watch_q;
  hit_t    hit_q;
  logic    hit_live;
  coarse_t expiry_floor;
  coarse_t offset;
  logic    in_window;
  logic    frag_matches;
  logic    clean;
  logic    reads_hits;
  logic [1:0] matches_q;
  hit_limit_t emitted_q;
  logic    emitted_any_q;
  window_t last_rel_q;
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
      expiry_floor, hit_q.key.coarse
  ) && bucket_not_after(
      freed_bucket_i, bucket_of(hit_q.key.coarse)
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

  // Where the watched hit falls in the window of the request at the engine
  assign offset = hit_q.key.coarse - req_i.window_start;
  assign in_window = offset < coarse_t'(req_i.window_len);
  assign frag_matches = frag_i.channel[SLICE_W-1:0] == hit_q.slice && frag_i.kind == hit_q.kind &&
                        frag_i.rel_coarse == window_t'(offset) && frag_i.fine == hit_q.fine &&
                        frag_i.tot == hit_q.tot;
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
      if (watch_q && frag_matches && matches_q != 2'd3) matches_q <= matches_q + 2'd1;
      emitted_q     <= emitted_q + hit_limit_t'(1);
      emitted_any_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frag_push_i) last_rel_q <= frag_i.rel_coarse;
  end

  // Count the requests taken since the reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (req_pop_i) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Fragments belong to the request at the engine, inside its window, in time order
  `RBT_PROP(FragmentOnlyForRequest, !frag_push_i || (req_valid_i && reads_hits))
  `RBT_PROP(FragmentTag, !frag_push_i || frag_i.request_tag == taken_q)
  `RBT_PROP(FragmentInsideWindow,
            !frag_push_i || coarse_t'(frag_i.rel_coarse) < coarse_t'(req_i.window_len))
  `RBT_PROP(FragmentsInOrder, !frag_push_i || !emitted_any_q || frag_i.rel_coarse >= last_rel_q)

  // One status per request, at its pop, with the count of its fragments
  `RBT_PROP(StatusAtPop, status_push_i == req_pop_i)
  `RBT_PROP(StatusCount, !status_push_i || status_i.hit_count == emitted_q)
  `RBT_PROP(StatusTag, !status_push_i || status_i.request_tag == taken_q)

  // The watched hit: never outside the window, at most once, and once in a clean request
  `RBT_PROP(HitOutsideWindowNotSent, !watch_q || !frag_push_i || !frag_matches || in_window)
  `RBT_PROP(HitAtMostOnce, matches_q <= 2'd1)
  `RBT_PROP(
      HitInWindowSentOnce,
      !(status_push_i && watch_q && reads_hits && in_window && clean) || matches_q == 2'd1 || (frag_push_i && frag_matches && matches_q == '0))

  // Invariants that carry the induction: every read in flight is counted, reads happen only in
  // the read state of a request that reads hits, and count and tag follow the fragments and pops
  logic issued_q;
  logic busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= ring_rd_gnt_i;
    end
  end

  assign busy = engine_state_i != EngineIdle && engine_state_i != EngineStatus;

  `RBT_PROP(ReadsCounted,
            inflight_i == 3'(issued_q) + 3'(ring_rd_valid_i) + 3'(compare_valid_i[0]) +
            3'(compare_valid_i[1]))
  `RBT_PROP(ReadsOnlyInReadState, engine_state_i == EngineRead || inflight_i == '0)
  `RBT_PROP(RequestHeldByEngine, engine_state_i == EngineIdle || req_valid_i)
  `RBT_PROP(BusyOnlyForHits, !busy || reads_hits)
  `RBT_PROP(CountFollowsFragments,
            engine_state_i == EngineIdle ? emitted_q == '0 : count_i == emitted_q)
  `RBT_PROP(TagFollowsPops, request_tag_i == taken_q)

endmodule

`undef RBT_PROP
