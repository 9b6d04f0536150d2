// Level-1 buffer properties

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_i, rst_ni)
`endif

module rbt_l1_buffer_props
  import rbt_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input coarse_t                       now_i,
    input latency_t                      latency_i,
    // Only the keys and the watermark of the stream are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input walk_stream_t                  stream_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          hold_valid_i,
    input coarse_t                       hold_start_i,
    input logic                          oldest_valid_i,
    input coarse_t                       oldest_start_i,
    input logic                          started_o,
    input coarse_t                       ring_wm_o,
    input bucket_t                       fill_bucket_o,
    input coarse_t                       freed_key_o,
    input logic          [RING_ADDR_W:0] head_o,
    input logic          [RING_ADDR_W:0] tail_o
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic bucket_t bucket_of(coarse_t t);
    return bucket_t'(t >> BUCKET_SHIFT);
  endfunction

  function automatic logic bucket_before(bucket_t a, bucket_t b);
    return time_before({a, BUCKET_SHIFT'(0)}, {b, BUCKET_SHIFT'(0)});
  endfunction

  bucket_t freed_bucket;

  assign freed_bucket = bucket_of(freed_key_o);

  // Times half the range apart are neither before nor after each other, so a hold or a bound
  // protects a start only when it is clearly not after it.
  function automatic logic not_after(coarse_t a, coarse_t b);
    return a == b || time_before(a, b);
  endfunction

  function automatic logic bucket_not_after(bucket_t a, bucket_t b);
    return a == b || bucket_before(a, b);
  endfunction

  ptr_t    occupancy;
  ptr_t    head_q;
  ptr_t    tail_q;
  logic    history_q;
  coarse_t latency_bound;
  coarse_t newest_bound_q;
  logic    newest_valid_q;
  coarse_t expiry_floor;

  // Pick the watched request and hit at random in simulation
`ifdef FORMAL
  (* anyseq *) logic    pick_request;
  (* anyseq *) logic    pick_hit;
  (* anyseq *) coarse_t pick_start;
`else
  logic    pick_request;
  logic    pick_hit;
  coarse_t pick_start;

  always_ff @(posedge clk_i) begin
    pick_request <= ($urandom_range(0, 7) == 0);
    pick_hit     <= ($urandom_range(0, 3) == 0);
    pick_start   <= latency_bound + coarse_t'($urandom_range(0, 2 * BUCKET_TICKS));
  end
`endif

  assign occupancy = head_o - tail_o;
  assign latency_bound = now_i - coarse_t'(latency_i) - coarse_t'(TRIGGER_MARGIN);
  assign expiry_floor = now_i - coarse_t'(EXPIRY_TICKS);

  // Track the previous pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= 1'b0;
    end else begin
      history_q <= !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_o;
    tail_q <= tail_o;
  end

  // Ring pointers and bounds
  `RBT_PROP(TailNotPastHead, occupancy <= ptr_t'(RING_DEPTH))
  `RBT_PROP(TailInsideRing,
            !history_q || flush_i || ptr_t'(tail_o - tail_q) <= ptr_t'(head_q - tail_q))
  `RBT_PROP(HeadStepsByOne, !history_q || flush_i || ptr_t'(head_o - head_q) <= ptr_t'(1))
  `RBT_PROP(FreedNotPastWatermark, !started_o || !time_before(ring_wm_o, freed_key_o))
  `RBT_PROP(FreedNotPastIndex, !started_o || !bucket_before(fill_bucket_o, freed_bucket))

  // Note the stream's first watermark after a reset or flush, the ring's start
  logic    fresh_q;
  logic    started_q;
  coarse_t first_wm_q;
  coarse_t freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q   <= 1'b1;
      started_q <= 1'b0;
    end else begin
      fresh_q   <= flush_i;
      started_q <= started_o && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q && !flush_i) first_wm_q <= stream_i.watermark;
    freed_q <= freed_key_o;
  end

  // The ring starts at its first watermark, and its freed key never moves back
  `RBT_PROP(FreedStartsAtFirstWatermark,
            started_q || !started_o || (freed_key_o == first_wm_q && ring_wm_o == first_wm_q))
  `RBT_PROP(FreedNeverBack, !started_q || !started_o || !time_before(freed_key_o, freed_q))

  // Keep the newest latency bound that age-out has been given since the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_valid_q <= 1'b0;
    end else if (flush_i) begin
      newest_valid_q <= 1'b0;
    end else begin
      newest_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!newest_valid_q || time_before(newest_bound_q, latency_bound)) begin
      newest_bound_q <= latency_bound;
    end
  end

  // Watched request: a window start that no latency bound has passed yet, taken once the
  // ring has started at or before its bucket. It stays watched while an unexpired hold of the
  // engine or oldest pending request lies at or before it, or the latency bound has not
  // passed it, and until it expires.
  logic    request_watch_q;
  coarse_t request_start_q;
  logic    request_fresh;
  logic    request_kept;

  assign request_fresh = newest_valid_q && !flush_i && started_o && not_after(
      newest_bound_q, pick_start
  ) && not_after(
      latency_bound, pick_start
  ) && not_after(
      pick_start, now_i
  ) && bucket_not_after(
      freed_bucket, bucket_of(pick_start)
  );
  assign request_kept = !flush_i && not_after(
      expiry_floor, request_start_q
  ) && ((hold_valid_i && not_after(
      expiry_floor, hold_start_i
  ) && not_after(
      hold_start_i, request_start_q
  )) || (oldest_valid_i && not_after(
      expiry_floor, oldest_start_i
  ) && not_after(
      oldest_start_i, request_start_q
  )) || (not_after(
      newest_bound_q, request_start_q
  ) && not_after(
      latency_bound, request_start_q
  )));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_watch_q <= 1'b0;
    end else if (!request_watch_q) begin
      request_watch_q <= pick_request && request_fresh;
    end else begin
      request_watch_q <= request_kept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!request_watch_q) request_start_q <= pick_start;
  end

  `RBT_PROP(AgeoutSparesRequest, !request_watch_q || flush_i || !not_after(expiry_floor,
                                                                           request_start_q
            ) || bucket_not_after(freed_bucket, bucket_of(request_start_q)))

  // Watched hit: a hit written into the ring stays there while its bucket is held
  key_t    beat_key_q;
  // The tap position of the key does not place a hit in a bucket.
  /* verilator lint_off UNUSEDSIGNAL */
  key_t    write_key_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    hit_watch_q;
  ptr_t    hit_ptr_q;
  coarse_t hit_coarse_q;
  logic    hit_written;
  logic    hit_live;

  always_ff @(posedge clk_i) begin
    beat_key_q  <= stream_i.hit.hit.key;
    write_key_q <= beat_key_q;
  end

  assign hit_written = history_q && !flush_i && head_o != head_q;
  assign hit_live = not_after(
      expiry_floor, hit_coarse_q
  ) && bucket_not_after(
      freed_bucket, bucket_of(hit_coarse_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_watch_q <= 1'b0;
    end else if (flush_i) begin
      hit_watch_q <= 1'b0;
    end else if (!hit_watch_q) begin
      hit_watch_q <= pick_hit && hit_written;
    end else begin
      hit_watch_q <= hit_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!hit_watch_q) begin
      hit_ptr_q    <= head_q;
      hit_coarse_q <= write_key_q.coarse;
    end
  end

  `RBT_PROP(HeldHitInRing,
            !hit_watch_q || flush_i || !hit_live || ptr_t'(hit_ptr_q - tail_o) < occupancy)

endmodule

`undef RBT_PROP
