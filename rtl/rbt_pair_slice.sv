// Edge pairing for one channel

`include "rbt_assert.svh"

module rbt_pair_slice
  import rbt_pkg::*;
#(
    parameter slice_t SLICE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  edge_lane_t [1:0] lanes_i,
    input  coarse_t          now_bound_i,
    input  coarse_t          now_bound_next_i,
    // edges keyed before the floor were ended by a reset
    input  logic             floor_live_i,
    input  coarse_t          floor_key_i,
    input  chan_cfg_t        cfg_i,
    input  orphan_t          orphan_timeout_i,
    input  orphan_t          orphan_timeout_next_i,
    output logic             hit_valid_o,
    output raw_hit_t         hit_o,
    output logic             extra_valid_o,
    output raw_hit_t         extra_o,
    output logic             open_valid_o,
    output key_t             open_key_o,
    output logic             loss_valid_o,
    output key_t             loss_key_o,
    output coarse_t          loss_last_o,
    output logic             orphan_o,
    output logic             unpaired_trailing_o
);

  localparam int unsigned LANES = 2;

  // What the falling edge of the last pulse does once no leading edge is open
  typedef enum logic [1:0] {
    FALL_IGNORE   = 2'd0,
    FALL_TRAILING = 2'd1,
    FALL_UNPAIRED = 2'd2
  } fall_e;

  edge_lane_t [LANES-1:0] lanes_q;
  logic       [LANES-1:0] lane_valid;
  logic       [LANES-1:0] lane_dropped;
  logic                   open_valid_d;
  logic                   open_valid_q;
  key_t                   open_key_d;
  key_t                   open_key_q;
  logic                   orphan_d;
  logic                   orphan_q;
  logic                   unpaired_d;
  logic                   unpaired_q;
  fall_e                  fall_d;
  fall_e                  fall_q;
  logic                   loss_valid;
  key_t                   loss_key;
  coarse_t                loss_last;
  logic                   expired_d;
  logic                   expired;
  coarse_t                open_age;
  logic       [      1:0] hit_count;
  raw_hit_t   [      1:0] hits;
  logic                   unused_cfg;

  // Dead time and glitch width act in capture
  assign unused_cfg = ^{cfg_i.dead_time, cfg_i.glitch};

  // Register the lanes so that now_bound_i, registered beside them, is the
  // bound they were delivered under.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_q <= '0;
    end else if (flush_i) begin
      lanes_q <= '0;
    end else begin
      lanes_q <= lanes_i;
    end
  end

  // Drop the edges keyed before the floor. Capture can still judge a snapshot from before a
  // core reset's end under a configuration copied just after it, and the reset ended every
  // pulse open there. The compare sits behind the lane registers, off the crossing.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_floor
    assign lane_dropped[lane] = lanes_q[lane].valid && floor_live_i && time_before(
        lanes_q[lane].edge_data.coarse, floor_key_i
    );
    assign lane_valid[lane] = lanes_q[lane].valid && !lane_dropped[lane];
  end

  // Check the open edge against the timeout a cycle ahead, from the open edge, the bound and
  // the timeout that the next cycle holds, so that the subtraction does not sit in front of the
  // walk below and the loss marks behind it.
  assign open_age = now_bound_next_i - open_key_d.coarse;
  assign expired_d = open_valid_d && !open_age[COARSE_W-1]
                   && (open_age[COARSE_W-2:0] > (COARSE_W - 1)'(orphan_timeout_next_i));

  // Modular order of two keys: a strictly before b
  function automatic logic key_before(key_t a, key_t b);
    key_t diff;
    diff = b - a;
    return (diff != '0) && !diff[$bits(key_t)-1];
  endfunction

  // Build a hit from its key edge
  function automatic raw_hit_t make_hit(key_t key, hit_kind_e kind, logic [ORPHAN_W-1:0] tot_coarse,
                                        pos_t tot_pos);
    raw_hit_t hit;
    hit.key        = key;
    hit.slice      = SLICE;
    hit.kind       = kind;
    hit.tot_coarse = tot_coarse;
    hit.tot_pos    = tot_pos;
    return hit;
  endfunction

  // Walk the expiry, then both lanes in time order
  always_comb begin
    logic    enabled;
    coarse_t span;
    key_t    edge_key;
    raw_hit_t hit;
    logic    emit;

    enabled      = cfg_i.enable && (cfg_i.mode != MODE_OFF);
    open_valid_d = open_valid_q;
    open_key_d   = open_key_q;
    orphan_d     = 1'b0;
    unpaired_d   = 1'b0;
    fall_d       = fall_q;
    loss_valid   = 1'b0;
    loss_key     = '0;
    loss_last    = '0;
    hit_count    = '0;
    hits         = '0;

    // expire the open edge
    if (expired) begin
      hits[0]      = make_hit(open_key_q, KIND_ORPHAN, '0, '0);
      hit_count    = 2'd1;
      open_valid_d = 1'b0;
      orphan_d     = 1'b1;
    end

    for (int lane = 0; lane < LANES; lane++) begin
      emit     = 1'b0;
      hit      = '0;
      edge_key = '{coarse: lanes_q[lane].edge_data.coarse, pos: lanes_q[lane].edge_data.pos};
      span     = lanes_q[lane].edge_data.coarse - open_key_d.coarse;
      if (lane_valid[lane]) begin
        if (lanes_q[lane].edge_data.rising) begin
          // Take the pulse's enable and mode here, so that its falling edge follows them
          fall_d = FALL_IGNORE;
          if (enabled && cfg_i.mode == MODE_LEADING) begin
            emit = 1'b1;
            hit  = make_hit(edge_key, KIND_LEADING, '0, '0);
          end else if (enabled && cfg_i.mode == MODE_TRAILING) begin
            fall_d = FALL_TRAILING;
          end else if (enabled && cfg_i.mode == MODE_PAIRED) begin
            // A channel switched off and on again inside the timeout can show two
            // leading edges in a row, so the older one leaves as an orphan.
            if (open_valid_d) begin
              emit     = 1'b1;
              hit      = make_hit(open_key_d, KIND_ORPHAN, '0, '0);
              orphan_d = 1'b1;
            end
            open_valid_d = 1'b1;
            open_key_d   = edge_key;
            fall_d       = FALL_UNPAIRED;
          end
        end else if (open_valid_d) begin
          // close the open edge whatever the mode is now
          emit = 1'b1;
          if (span[COARSE_W-1:ORPHAN_W] == '0 && span[ORPHAN_W-1:0] <= orphan_timeout_i) begin
            hit =
                make_hit(open_key_d, KIND_PAIRED, span[ORPHAN_W-1:0], lanes_q[lane].edge_data.pos);
          end else begin
            hit        = make_hit(open_key_d, KIND_ORPHAN, '0, '0);
            orphan_d   = 1'b1;
            unpaired_d = 1'b1;
          end
          open_valid_d = 1'b0;
          fall_d       = FALL_IGNORE;
        end else begin
          // end a pulse whose leading edge was taken in TRAILING mode or left as an orphan
          if (fall_d == FALL_TRAILING) begin
            emit = 1'b1;
            hit  = make_hit(edge_key, KIND_TRAILING, '0, '0);
          end else if (fall_d == FALL_UNPAIRED) begin
            unpaired_d = 1'b1;
          end
          fall_d = FALL_IGNORE;
        end
      end
      if (emit) begin
        hits[hit_count[0]] = hit;
        hit_count          = hit_count + 2'd1;
      end

      // Edges after this one were lost in capture, keyed before this edge's time plus the
      // capture bound. The open edge may have lost its end, so it leaves with the loss. A
      // falling edge before the next rising one ends a pulse whose leading edge was lost, so
      // it is taken in the mode in force at the loss and is no error in PAIRED mode. The loss
      // starts at the first hit of the cycle, which the derandomizer puts into it.
      if (lane_valid[lane] && lanes_q[lane].loss_after) begin
        if (!loss_valid) begin
          loss_key = hit_count != '0 ? hits[0].key : open_valid_d ? open_key_d : edge_key;
        end
        loss_valid   = 1'b1;
        loss_last    = lanes_q[lane].edge_data.coarse + coarse_t'(CAPTURE_BOUND);
        open_valid_d = 1'b0;
        fall_d       = enabled && cfg_i.mode == MODE_TRAILING ? FALL_TRAILING : FALL_IGNORE;
      end
    end
  end

  assign hit_valid_o   = hit_count != '0;
  assign hit_o         = hits[0];
  assign extra_valid_o = hit_count == 2'd2;
  assign extra_o       = hits[1];
  assign open_valid_o  = open_valid_q;
  assign open_key_o    = open_key_q;
  assign loss_valid_o  = loss_valid;
  assign loss_key_o    = loss_key;
  assign loss_last_o   = loss_last;

  // Pairing state and counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_key_q   <= '0;
      expired      <= 1'b0;
      orphan_q     <= 1'b0;
      unpaired_q   <= 1'b0;
      fall_q       <= FALL_IGNORE;
    end else if (flush_i) begin
      open_valid_q <= 1'b0;
      open_key_q   <= '0;
      expired      <= 1'b0;
      orphan_q     <= 1'b0;
      unpaired_q   <= 1'b0;
      fall_q       <= FALL_IGNORE;
    end else begin
      open_valid_q <= open_valid_d;
      open_key_q   <= open_key_d;
      expired      <= expired_d;
      orphan_q     <= orphan_d;
      unpaired_q   <= unpaired_d;
      fall_q       <= fall_d;
    end
  end

  assign orphan_o            = orphan_q;
  assign unpaired_trailing_o = unpaired_q;

  // Capture delivers every edge within its bound and in time order
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    `RBT_ASSERT(LaneWithinBound,
                lanes_q[lane].valid |-> !time_before(lanes_q[lane].edge_data.coarse, now_bound_i),
                clk_i, rst_ni)
    `RBT_ASSERT_KNOWN(LaneValidKnown, lanes_q[lane].valid, clk_i, rst_ni)
  end

  `RBT_COVER(EdgeBeforeFloor, |lane_dropped, clk_i, rst_ni)
  `RBT_ASSERT(LanesInOrder, lanes_q[0].valid && lanes_q[1].valid |-> key_before(
                            {lanes_q[0].edge_data.coarse, lanes_q[0].edge_data.pos}, {
                            lanes_q[1].edge_data.coarse, lanes_q[1].edge_data.pos}), clk_i, rst_ni)
`ifndef SYNTHESIS
  // The timeout compare taken a cycle ahead equals the one on this cycle's values
  coarse_t check_age;
  assign check_age = now_bound_i - open_key_q.coarse;
  `RBT_ASSERT(
      ExpiredFromAge,
      expired == (open_valid_q && !check_age[COARSE_W-1] && (check_age[COARSE_W-2:0] > (COARSE_W - 1)'(orphan_timeout_i))),
      clk_i, rst_ni)
`endif
  `RBT_ASSERT(ExpiredEdgeLeaves, expired && !flush_i |=> !open_valid_q || open_key_q != $past
                                 (open_key_q), clk_i, rst_ni)
  `RBT_ASSERT(OutputsKnown, !$isunknown({hit_valid_o, extra_valid_o, orphan_o, unpaired_trailing_o}
                                           ), clk_i, rst_ni)
  // An open leading edge was taken in PAIRED mode, so its falling edge counts if it expires
  `RBT_ASSERT(OpenEdgeFromPaired, open_valid_q |-> fall_q == FALL_UNPAIRED, clk_i, rst_ni)
  `RBT_ASSERT(FallStateValid, fall_q inside {FALL_IGNORE, FALL_TRAILING, FALL_UNPAIRED}, clk_i,
              rst_ni)
  `RBT_COVER(
      TrailingAfterModeChange,
      hit_valid_o && hit_o.kind == KIND_TRAILING && !(cfg_i.enable && cfg_i.mode == MODE_TRAILING),
      clk_i, rst_ni)
  `RBT_COVER(LossFromCapture, loss_valid_o, clk_i, rst_ni)
  `RBT_COVER(TwoHitsOneCycle, extra_valid_o, clk_i, rst_ni)
  `RBT_COVER(OrphanAtTimer, expired, clk_i, rst_ni)

endmodule
