// Capture slice for one channel

`include "rbt_assert.svh"

module rbt_capture_slice
  import rbt_pkg::*;
#(
    localparam int unsigned GLITCH_SPAN_W = $clog2(GLITCH_MAX_BINS)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           tap_valid_i,
    input  snapshot_t                      tap_snapshot_i,
    input  tap_cycle_t                     tap_cycle_i,
    input  coarse_t                        now_i,
    input  logic                           enable_i,
    input  logic                           glitch_on_i,
    input  logic       [GLITCH_SPAN_W-1:0] glitch_span_i,
    input  dead_time_t                     dead_time_i,
    input  logic                           flush_i,
    input  logic                           fresh_i,
    output logic       [              1:0] edge_valid_o,
    output edge_t      [              1:0] edge_o,
    output logic                           glitch_o,
    output logic                           dead_drop_o,
    output logic                           repair_o,
    output logic                           tmr_error_o
);

  // Tap groups for the split popcount and pair encoders
  localparam int unsigned PART_TAPS = 8;
  localparam int unsigned PARTS = TAPS / PART_TAPS;
  localparam int unsigned PART_IDX_W = $clog2(PART_TAPS);
  localparam int unsigned PART_CNT_W = $clog2(PART_TAPS + 1);
  localparam int unsigned COUNT_W = $clog2(TAPS + 1);

  // Delivery lag: stage 2 sees now one period after delivery, stage 4 two periods later
  localparam int unsigned LAG_W = TAP_CYCLE_W + 1;
  localparam int unsigned LAG_MIN = 2;
  localparam int unsigned LAG_MAX = MAX_TAP_DELAY + 1;
  localparam int unsigned LAG_STAGE4 = 2;

  // Glitch hold: stage 6 sees snapshots five periods after delivery
  localparam int unsigned TIME_LOW_W = 5;
  localparam int unsigned STAMP_W = TIME_LOW_W + POS_W;
  localparam int unsigned REL_W = 6;
  localparam int unsigned RELEASE_WAIT = MAX_TAP_DELAY + 5;
  localparam int unsigned HOLD_MAX = RELEASE_WAIT + 3;

  // Dead-time reach: the compare against t_a holds for 128 ticks of elapsed time
  localparam int unsigned REACH = 128;
  localparam int unsigned REACH_W = $clog2(REACH);
  localparam int unsigned DECIDE_MAX = REACH - DEAD_TIME_MAX - 2;

  typedef enum logic [1:0] {
    PULSE_IDLE  = 2'd0,
    PULSE_HELD  = 2'd1,
    PULSE_OPEN  = 2'd2,
    PULSE_MUTED = 2'd3
  } pulse_e;

  typedef struct packed {
    logic   level;
    pulse_e pulse;
    logic   accepted;
    logic   armed;
    logic   fall_pass;
    logic   doubt;
  } state_t;

  state_t     state_d;
  state_t     state_q;
  pulse_e     pulse_d;
  logic       fall_pass_d;

  // Stage 1: input registers
  logic       s1_valid_q;
  snapshot_t  s1_snap_q;
  tap_cycle_t s1_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= tap_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_snap_q  <= tap_snapshot_i;
    s1_cycle_q <= tap_cycle_i;
  end

  // Stale test. While fresh_i is high, now is below 16 in the periods that can still bring a
  // snapshot keyed at C = 0 or before, and such a snapshot carries tag 0 or a tag at or above
  // the low bits of now. A tag equal to them, a lag of 0 that never occurs in operation, is
  // taken as 16 periods, so every snapshot brought in the period before the advance is stale
  // as well. A stale snapshot is dropped before it can touch the channel state.
  logic stale;
  logic take;

  assign stale = fresh_i && now_i[COARSE_W-1:TAP_CYCLE_W] == '0
              && (s1_cycle_q == '0 || s1_cycle_q >= now_i[TAP_CYCLE_W-1:0]);
  assign take = s1_valid_q && !stale;

  // Stage 2: end level, differing taps, partial counts and pair encoders
  logic                                  repair;
  logic                                  level_start;
  logic                                  end_level;
  snapshot_t                             differ;
  logic      [ TAPS-1:0]                 pair;
  logic                                  last_bin;
  logic                                  level_next;
  logic      [PARTS-1:0]                 part_any;
  logic      [PARTS-1:0][PART_IDX_W-1:0] part_low;
  logic      [PARTS-1:0][PART_IDX_W-1:0] part_high;
  logic      [PARTS-1:0][PART_CNT_W-1:0] part_count;

  assign end_level = (s1_snap_q[TAPS-1] & s1_snap_q[TAPS-2]) |
                     (s1_snap_q[TAPS-1] & s1_snap_q[TAPS-3]) |
                     (s1_snap_q[TAPS-2] & s1_snap_q[TAPS-3]);

  // A lone tap 31 may have been a bubble or an edge. When the next snapshot starts at the
  // other level, the tracked level was wrong: take the start level and put an edge at tap 0.
  assign repair = state_q.doubt && (s1_snap_q[0] != state_q.level) &&
                  (s1_snap_q[1] != state_q.level);
  assign level_start = state_q.level ^ repair;

  assign differ = s1_snap_q ^ {TAPS{level_start}};
  assign pair = {1'b0, differ[TAPS-1:1] & differ[TAPS-2:0]};

  // A lone change of tap 31 is an edge in the last bin, which flips the tracked level
  assign last_bin = end_level == level_start && pair == '0 && differ[TAPS-1];
  assign level_next = end_level ^ last_bin;

  // Encode the taps against both start levels and pick one late, so the vote of the tracked
  // level and the repair stay off the 622 MHz popcount and pair encoders
  logic [1:0][PARTS-1:0]                 both_any;
  logic [1:0][PARTS-1:0][PART_IDX_W-1:0] both_low;
  logic [1:0][PARTS-1:0][PART_IDX_W-1:0] both_high;
  logic [1:0][PARTS-1:0][PART_CNT_W-1:0] both_count;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      snapshot_t            away;
      logic      [TAPS-1:0] away_pair;
      away = s1_snap_q ^ {TAPS{l[0]}};
      away_pair = {1'b0, away[TAPS-1:1] & away[TAPS-2:0]};
      for (int p = 0; p < PARTS; p++) begin
        both_any[l][p]   = 1'b0;
        both_low[l][p]   = '0;
        both_high[l][p]  = '0;
        both_count[l][p] = '0;
        for (int i = PART_TAPS - 1; i >= 0; i--) begin
          if (away_pair[p*PART_TAPS+i]) begin
            both_low[l][p] = PART_IDX_W'(i);
          end
        end
        for (int i = 0; i < PART_TAPS; i++) begin
          both_any[l][p]   = both_any[l][p] | away_pair[p*PART_TAPS+i];
          both_count[l][p] = both_count[l][p] + PART_CNT_W'(away[p*PART_TAPS+i]);
          if (away_pair[p*PART_TAPS+i]) begin
            both_high[l][p] = PART_IDX_W'(i);
          end
        end
      end
    end
  end

  assign part_any   = both_any[level_start];
  assign part_low   = both_low[level_start];
  assign part_high  = both_high[level_start];
  assign part_count = both_count[level_start];

  logic                                   s2_valid_q;
  logic                                   s2_repair_q;
  logic                                   s2_one_q;
  logic                                   s2_last_q;
  logic                                   s2_level_q;
  logic [      PARTS-1:0]                 s2_any_q;
  logic [      PARTS-1:0][PART_IDX_W-1:0] s2_low_q;
  logic [      PARTS-1:0][PART_IDX_W-1:0] s2_high_q;
  logic [      PARTS-1:0][PART_CNT_W-1:0] s2_count_q;
  logic [TAP_CYCLE_W-1:0]                 s2_lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_repair_q <= 1'b0;
    end else begin
      s2_valid_q  <= take;
      s2_repair_q <= take && repair;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_one_q   <= end_level != level_start;
    s2_last_q  <= last_bin;
    s2_level_q <= state_q.level;
    s2_any_q   <= part_any;
    s2_low_q   <= part_low;
    s2_high_q  <= part_high;
    s2_count_q <= part_count;
    s2_lag_q   <= now_i[TAP_CYCLE_W-1:0] - s1_cycle_q;
  end

  // Stage 3: edge positions and polarity
  logic [COUNT_W-1:0] count;
  pos_t               level_taps;
  logic               any_pair;
  pos_t               first;
  pos_t               last;

  always_comb begin
    count    = '0;
    any_pair = 1'b0;
    first    = '0;
    last     = '0;
    for (int p = 0; p < PARTS; p++) begin
      count = count + COUNT_W'(s2_count_q[p]);
    end
    for (int p = PARTS - 1; p >= 0; p--) begin
      if (s2_any_q[p]) begin
        first = pos_t'(p * PART_TAPS) + pos_t'(s2_low_q[p]);
      end
    end
    for (int p = 0; p < PARTS; p++) begin
      if (s2_any_q[p]) begin
        any_pair = 1'b1;
        last     = pos_t'(p * PART_TAPS) + pos_t'(s2_high_q[p]);
      end
    end
  end

  assign level_taps = POS_W'(COUNT_W'(TAPS) - count);

  logic [      1:0] s3_valid_q;
  logic             s3_rising_q;
  pos_t             s3_pos0_q;
  pos_t             s3_pos1_q;
  logic [LAG_W-1:0] s3_lag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= '0;
    end else begin
      s3_valid_q[0] <= s2_valid_q && (s2_repair_q || s2_one_q || s2_last_q || any_pair);
      s3_valid_q[1] <= s2_valid_q &&
                       (s2_repair_q ? (s2_one_q || s2_last_q) : (!s2_one_q && any_pair));
    end
  end

  // The first edge always leads away from the tracked level. After a repair at tap 0 only one
  // more edge fits in the two lanes, so a pulse or gap found behind it is not kept.
  always_ff @(posedge clk_i) begin
    s3_rising_q <= !s2_level_q;
    if (s2_repair_q) begin
      s3_pos0_q <= '0;
      s3_pos1_q <= s2_last_q ? pos_t'(TAPS - 1) : level_taps;
    end else begin
      s3_pos0_q <= s2_last_q ? pos_t'(TAPS - 1) : s2_one_q ? level_taps : first;
      s3_pos1_q <= last + pos_t'(2);
    end
    s3_lag_q <= LAG_W'(s2_lag_q) + LAG_W'(LAG_STAGE4);
  end

  // Stage 4: coarse stamp, in-period width, hold span of the rising edge
  pos_t             rise_pos;
  logic [POS_W+1:0] rise_end;

  assign rise_pos = s3_rising_q ? s3_pos0_q : s3_pos1_q;
  assign rise_end = (POS_W + 2)'(rise_pos) + (POS_W + 2)'(glitch_span_i);

  logic    [1:0] s4_valid_q;
  logic          s4_rising_q;
  pos_t          s4_pos0_q;
  pos_t          s4_pos1_q;
  pos_t          s4_rise_pos_q;
  coarse_t       s4_coarse_q;
  pos_t          s4_width_q;
  logic    [1:0] s4_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_rising_q   <= s3_rising_q;
    s4_pos0_q     <= s3_pos0_q;
    s4_pos1_q     <= s3_pos1_q;
    s4_rise_pos_q <= rise_pos;
    s4_coarse_q   <= now_i - COARSE_W'(s3_lag_q);
    s4_width_q    <= s3_pos1_q - s3_pos0_q;
    s4_carry_q    <= 2'(rise_end >> POS_W);
  end

  // Stage 5: glitch deadline and release tick of the rising edge
  logic    [        1:0] s5_valid_q;
  logic                  s5_rising_q;
  pos_t                  s5_pos0_q;
  pos_t                  s5_pos1_q;
  coarse_t               s5_coarse_q;
  logic    [STAMP_W-1:0] s5_deadline_q;
  logic    [  REL_W-1:0] s5_release_q;
  logic                  s5_narrow_q;
  logic                  s5_glitch_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_rising_q <= s4_rising_q;
    s5_pos0_q <= s4_pos0_q;
    s5_pos1_q <= s4_pos1_q;
    s5_coarse_q <= s4_coarse_q;
    s5_deadline_q <= {s4_coarse_q[TIME_LOW_W-1:0], s4_rise_pos_q} + STAMP_W'(glitch_span_i);
    s5_release_q   <= glitch_on_i
                    ? s4_coarse_q[REL_W-1:0] + REL_W'(s4_carry_q) + REL_W'(RELEASE_WAIT)
                    : s4_coarse_q[REL_W-1:0];
    s5_narrow_q    <= glitch_on_i && ((GLITCH_SPAN_W + 1)'(s4_width_q)
                                      <= (GLITCH_SPAN_W + 1)'(glitch_span_i));
    s5_glitch_on_q <= glitch_on_i;
  end

  // Stage 6: enable and glitch filter
  coarse_t               pend_coarse_q;
  pos_t                  pend_pos_q;
  logic    [STAMP_W-1:0] pend_deadline_q;
  logic    [  REL_W-1:0] pend_release_q;
  logic                  pend_glitch_on_q;
  logic                  pend_load;
  logic                  pend_from_slot1;

  edge_t                 slot0;
  edge_t                 slot1;
  edge_t                 pend_edge;
  pulse_e                pulse_in;
  logic                  enable;
  logic                  close_glitch;
  logic    [  REL_W-1:0] hold_age;
  logic                  hold_due;
  logic                  lone_rise;
  logic                  lone_from_slot1;
  logic                  rise_from_hold;
  logic    [        1:0] s6_valid_d;
  edge_t   [        1:0] s6_edge_d;
  logic                  s6_glitch_d;

  assign slot0 = '{rising: s5_rising_q, coarse: s5_coarse_q, pos: s5_pos0_q};
  assign slot1 = '{rising: !s5_rising_q, coarse: s5_coarse_q, pos: s5_pos1_q};
  assign pend_edge = '{rising: 1'b1, coarse: pend_coarse_q, pos: pend_pos_q};
  assign enable = enable_i && !flush_i;

  // A flush mutes the pulse in progress so that its falling edge is dropped too
  assign pulse_in = (flush_i && state_q.pulse inside {PULSE_HELD, PULSE_OPEN})
                  ? PULSE_MUTED : state_q.pulse;

  // The falling edge is a glitch when it lies within the span after the held rising edge. The
  // test runs while the falling edge is in stage 5, against the held edge and against the edge
  // that stage 6 may be taking into the hold at that time.
  logic [STAMP_W-1:0] fall_stamp;
  logic [STAMP_W-1:0] gap_held;
  logic [STAMP_W-1:0] gap_taken;
  logic               s5_narrow_held_q;
  logic               s5_narrow_taken_q;
  logic               pend_fresh_q;

  assign fall_stamp = {s4_coarse_q[TIME_LOW_W-1:0], s4_pos0_q};
  assign gap_held   = pend_deadline_q - fall_stamp;
  assign gap_taken  = s5_deadline_q - fall_stamp;

  always_ff @(posedge clk_i) begin
    s5_narrow_held_q  <= (gap_held >> GLITCH_SPAN_W) == '0;
    s5_narrow_taken_q <= (gap_taken >> GLITCH_SPAN_W) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_fresh_q <= 1'b0;
    end else begin
      pend_fresh_q <= pend_load;
    end
  end

  assign close_glitch = pend_glitch_on_q && (pend_fresh_q ? s5_narrow_taken_q : s5_narrow_held_q);

  // The held edge is released once every snapshot that could end it as a glitch has passed
  assign hold_age = now_i[REL_W-1:0] - pend_release_q;
  assign hold_due = !hold_age[REL_W-1];

  always_comb begin
    s6_valid_d      = '0;
    s6_edge_d       = '0;
    s6_glitch_d     = 1'b0;
    pulse_d         = pulse_in;
    lone_rise       = 1'b0;
    lone_from_slot1 = 1'b0;
    rise_from_hold  = 1'b0;

    if (s5_valid_q[0] && !s5_rising_q) begin
      // Falling edge ends the pulse in progress, a rising edge may follow
      unique case (pulse_in)
        PULSE_HELD: begin
          if (close_glitch) begin
            s6_glitch_d = 1'b1;
          end else begin
            s6_valid_d     = 2'b11;
            s6_edge_d      = {slot0, pend_edge};
            rise_from_hold = 1'b1;
          end
        end
        PULSE_OPEN: begin
          s6_valid_d   = 2'b01;
          s6_edge_d[0] = slot0;
        end
        default: ;
      endcase
      pulse_d         = PULSE_IDLE;
      lone_rise       = s5_valid_q[1];
      lone_from_slot1 = 1'b1;
    end else if (s5_valid_q[0] && s5_valid_q[1]) begin
      // Pulse inside one period
      if (enable && !s5_narrow_q) begin
        s6_valid_d = 2'b11;
        s6_edge_d  = {slot1, slot0};
      end
      s6_glitch_d = enable && s5_narrow_q;
      pulse_d = PULSE_IDLE;
    end else if (s5_valid_q[0]) begin
      lone_rise = 1'b1;
    end else if (pulse_in == PULSE_HELD && hold_due) begin
      s6_valid_d     = 2'b01;
      s6_edge_d[0]   = pend_edge;
      rise_from_hold = 1'b1;
      pulse_d        = PULSE_OPEN;
    end

    // A rising edge that opens a pulse goes out at once only with the filter off and a lane
    // free, otherwise it is held.
    if (lone_rise) begin
      if (!enable) begin
        pulse_d = PULSE_MUTED;
      end else if (!s5_glitch_on_q && !s6_valid_d[1]) begin
        pulse_d = PULSE_OPEN;
        if (s6_valid_d[0]) begin
          s6_valid_d[1] = 1'b1;
          s6_edge_d[1]  = slot1;
        end else begin
          s6_valid_d[0] = 1'b1;
          s6_edge_d[0]  = lone_from_slot1 ? slot1 : slot0;
        end
      end else begin
        pulse_d = PULSE_HELD;
      end
    end
  end

  // The hold registers take every rising edge that leaves the level high; they are read only
  // while a pulse is held, and a held edge is always resolved before the next rising edge.
  assign pend_load = s5_valid_q[0] && (s5_rising_q ? !s5_valid_q[1] : s5_valid_q[1]);
  assign pend_from_slot1 = !s5_rising_q;

  always_ff @(posedge clk_i) begin
    if (pend_load) begin
      pend_coarse_q    <= s5_coarse_q;
      pend_pos_q       <= pend_from_slot1 ? s5_pos1_q : s5_pos0_q;
      pend_deadline_q  <= s5_deadline_q;
      pend_release_q   <= s5_release_q;
      pend_glitch_on_q <= s5_glitch_on_q;
    end
  end

  logic    [1:0] s6_valid_q;
  edge_t   [1:0] s6_edge_q;
  logic          s6_glitch_q;
  logic          s6_rise_q;
  coarse_t       s6_rise_coarse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q  <= '0;
      s6_glitch_q <= 1'b0;
      s6_rise_q   <= 1'b0;
    end else begin
      s6_valid_q <= s6_valid_d;
      s6_glitch_q <= s6_glitch_d;
      s6_rise_q <= (s6_valid_d[0] && s6_edge_d[0].rising) || (s6_valid_d[1] && s6_edge_d[1].rising);
    end
  end

  // Only a released held edge comes from the hold register, every other rising edge from stage 5
  always_ff @(posedge clk_i) begin
    s6_edge_q        <= s6_edge_d;
    s6_rise_coarse_q <= rise_from_hold ? pend_coarse_q : s5_coarse_q;
  end

  // Stage 7: distance of the opening edge to the last accepted pulse and to the pulse ahead
  coarse_t       ta_q;

  logic    [1:0] s7_valid_q;
  edge_t   [1:0] s7_edge_q;
  logic          s7_rise_q;
  coarse_t       s7_rise_coarse_q;
  coarse_t       s7_since_ta_q;
  coarse_t       s7_since_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= '0;
      s7_rise_q  <= 1'b0;
    end else begin
      s7_valid_q <= s6_valid_q;
      s7_rise_q  <= s6_rise_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_edge_q        <= s6_edge_q;
    s7_rise_coarse_q <= s6_rise_coarse_q;
    s7_since_ta_q    <= s6_rise_coarse_q - ta_q;
    s7_since_prev_q  <= s6_rise_coarse_q - s7_rise_coarse_q;
  end

  // Age of t_a, one cycle late
  coarse_t ta_age_q;
  logic    ta_far;

  always_ff @(posedge clk_i) begin
    ta_age_q <= now_i - ta_q;
  end

  assign ta_far = (ta_age_q >> REACH_W) != '0;

  // Stage 8: dead time. The pulse decided in the last cycle, if accepted, is the new t_a.
  logic       dead_prev;
  logic       dead_ta;
  logic       in_dead;
  logic       accept;
  logic [1:0] pass;
  logic       dead_drop;
  logic       armed_d;

  // Both compares come from registers, and the voted state only selects between them
  assign dead_prev = (s7_since_prev_q[COARSE_W-1:DEAD_TIME_W] == '0)
                   && (s7_since_prev_q[DEAD_TIME_W-1:0] < dead_time_i);
  assign dead_ta   = (s7_since_ta_q[COARSE_W-1:DEAD_TIME_W] == '0)
                   && (s7_since_ta_q[DEAD_TIME_W-1:0] < dead_time_i);
  assign in_dead = state_q.armed && (state_q.accepted ? dead_prev : dead_ta);
  assign accept = s7_rise_q && !in_dead;

  // Disarm once now is 128 ticks past t_a, so that the modular compare cannot match again after
  // a rollover. A pulse that starts less than 63 ticks after t_a is decided within DECIDE_MAX
  // ticks of its start, long before the flag clears. The age read in the cycle after an accept
  // still belongs to the old t_a and is ignored.
  assign armed_d = accept || (state_q.armed && (state_q.accepted || !ta_far));

  always_comb begin
    fall_pass_d = state_q.fall_pass;
    pass        = '0;
    dead_drop   = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (s7_valid_q[i]) begin
        if (s7_edge_q[i].rising) begin
          pass[i]     = !in_dead;
          dead_drop   = in_dead;
          fall_pass_d = !in_dead;
        end else begin
          pass[i] = fall_pass_d;
        end
      end
    end
  end

  assign state_d = '{
          level: take ? level_next : state_q.level,
          doubt: take ? s1_snap_q[TAPS-1] ^ s1_snap_q[TAPS-2] : state_q.doubt,
          pulse: pulse_d,
          accepted: accept,
          armed: armed_d,
          fall_pass: fall_pass_d
      };

  // Dead-time reference and channel state
  coarse_t ta_d;
  logic    ta_mismatch;
  logic    state_mismatch;

  assign ta_d = accept ? s7_rise_coarse_q : ta_q;

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_reference (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ta_d),
      .q_o       (ta_q),
      .mismatch_o(ta_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  assign tmr_error_o = ta_mismatch || state_mismatch;

  logic [1:0] kept;

  assign kept = pass;

  // Output registers, slot 0 filled first
  logic  [1:0] s8_valid_q;
  edge_t [1:0] s8_edge_q;
  logic        s8_dead_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q     <= '0;
      s8_dead_drop_q <= 1'b0;
    end else begin
      s8_valid_q     <= {&kept, |kept};
      s8_dead_drop_q <= dead_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    s8_edge_q[0] <= kept[0] ? s7_edge_q[0] : s7_edge_q[1];
    s8_edge_q[1] <= s7_edge_q[1];
  end

  assign edge_valid_o = s8_valid_q;
  assign edge_o       = s8_edge_q;
  assign glitch_o     = s6_glitch_q;
  assign dead_drop_o  = s8_dead_drop_q;
  assign repair_o     = s2_repair_q;

  // Snapshots come one to eight periods after their capture period
  logic [TAP_CYCLE_W-1:0] lag_now;
  assign lag_now = now_i[TAP_CYCLE_W-1:0] - s1_cycle_q;

  // A snapshot latched before a fast reset ended can still arrive in the first cycles after it,
  // with the tag shown during the reset, so the check starts once the longest delay has passed.
`ifndef SYNTHESIS
  int unsigned cycles_since_reset;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset <= MAX_TAP_DELAY) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end
`endif

  `RBT_ASSERT(
      TapDelayInRange,
      s1_valid_q && cycles_since_reset > MAX_TAP_DELAY + 1 |-> lag_now >= TAP_CYCLE_W'(LAG_MIN) && lag_now <= TAP_CYCLE_W'(LAG_MAX),
      clk_i, rst_ni)

  // Edges alternate: a falling edge ends a pulse, a rising edge starts one
  `RBT_ASSERT(FallInsidePulse, s5_valid_q[0] && !s5_rising_q |-> state_q.pulse != PULSE_IDLE,
              clk_i, rst_ni)
  `RBT_ASSERT(RiseOutsidePulse, s5_valid_q[0] && s5_rising_q |-> state_q.pulse == PULSE_IDLE,
              clk_i, rst_ni)
  `RBT_ASSERT(TwoEdgesAlternate, s5_valid_q[1] |-> s5_valid_q[0], clk_i, rst_ni)

  // A held edge is released within the glitch span plus the largest delivery delay
  `RBT_ASSERT(
      HoldBounded,
      state_q.pulse == PULSE_HELD |-> coarse_t'(now_i - pend_coarse_q) <= coarse_t'(HOLD_MAX),
      clk_i, rst_ni)

  // At most one pulse opens per cycle, so dead time decides one pulse a cycle
  `RBT_ASSERT(OneRisePerCycle,
              !(s6_valid_q[0] && s6_edge_q[0].rising && s6_valid_q[1] && s6_edge_q[1].rising),
              clk_i, rst_ni)
  // Every pulse is decided early enough for the armed flag to cover its dead time
  `RBT_ASSERT(DecidedWithinReach,
              s7_rise_q |-> coarse_t'(now_i - s7_rise_coarse_q) <= coarse_t'(DECIDE_MAX), clk_i,
              rst_ni)
  `RBT_ASSERT(OutputsCompact, edge_valid_o[1] |-> edge_valid_o[0], clk_i, rst_ni)
  `RBT_ASSERT(OutputsAlternate, &edge_valid_o |-> edge_o[0].rising != edge_o[1].rising, clk_i,
              rst_ni)
  `RBT_ASSERT_KNOWN(EdgeValidKnown, edge_valid_o, clk_i, rst_ni)

endmodule
