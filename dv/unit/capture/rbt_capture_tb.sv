// Capture group testbench

`timescale 1ps / 1ps

module rbt_capture_tb;

  import rbt_pkg::*;

  localparam int unsigned CH = GROUP_CHANNELS;
  localparam int unsigned HALF_FAST = 800;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam longint ROLLOVER = 65536;
  localparam longint START_TICK = 3 * 65536 - 2500;

  // Stimulus kinds
  typedef enum int {
    STIM_RANDOM,
    STIM_SWEEP_ONE,
    STIM_SWEEP_TWO,
    STIM_PULSES,
    STIM_DR3,
    STIM_LAST_BIN,
    STIM_LATE_END,
    STIM_BUBBLES,
    STIM_RESET
  } stim_e;

  typedef struct {
    bit     rising;
    longint tick;
    int     pos;
    bit     loss_after;
  } edge_rec_t;

  typedef struct {
    longint     deliver;
    longint     period;
    tap_cycle_t tag;
    snapshot_t  taps;
    bit         in_period;
    bit         last_only;
    bit         bubbles_only;
    logic       start_level;
    logic       end_level;
    bit         settles;
  } snap_rec_t;

  // Clocks and reset
  logic clk_fast = 1'b0;
  logic clk_core = 1'b0;
  logic rst_fast_n = 1'b0;
  logic core_in_reset = 1'b1;
  logic core_taking = 1'b1;

  initial begin
    #(HALF_FAST);
    clk_fast = 1'b1;
    forever #(HALF_FAST) clk_fast = ~clk_fast;
  end

  initial begin
    #(HALF_FAST);
    clk_core = 1'b1;
    forever #(2 * HALF_FAST) clk_core = ~clk_core;
  end

  // Time: tick counts fast periods and never restarts. The count C shown to the group is
  // tick - origin, and 0 while a fast reset is applied; origin moves to the period before the
  // count advances at each fast reset.
  longint  tick = START_TICK;
  longint  origin = 0;
  bit      fast_resetting = 1'b0;
  coarse_t now_c;
  logic    core_toggle = 1'b0;

  always @(posedge clk_fast) tick <= tick + 1;

  assign now_c = fast_resetting ? '0 : coarse_t'(tick - origin);

  always @(posedge clk_core) begin
    if (core_in_reset) core_toggle <= 1'b0;
    else core_toggle <= ~core_toggle;
  end

  // DUT
  logic       [CH-1:0]      tap_valid = '0;
  snapshot_t  [CH-1:0]      tap_snapshot = '0;
  tap_cycle_t [CH-1:0]      tap_cycle = '0;
  chan_cfg_t  [CH-1:0]      chan_cfg;
  edge_lane_t [CH-1:0][1:0] lanes;
  logic       [CH-1:0]      glitch;
  logic       [CH-1:0]      dead_drop;
  logic       [CH-1:0]      repair;
  logic                     tmr_error;

  rbt_capture_group dut (
      .clk_fast_i     (clk_fast),
      .rst_fast_ni    (rst_fast_n),
      .core_toggle_i  (core_toggle),
      .core_in_reset_i(core_in_reset),
      .core_taking_i  (core_taking),
      .tap_valid_i    (tap_valid),
      .tap_snapshot_i (tap_snapshot),
      .tap_cycle_i    (tap_cycle),
      .now_fast_i     (now_c),
      .chan_cfg_i     (chan_cfg),
      .lanes_o        (lanes),
      .glitch_o       (glitch),
      .dead_drop_o    (dead_drop),
      .repair_o       (repair),
      .tmr_error_o    (tmr_error)
  );

  // Phase settings
  stim_e     stim;
  int        delay_min         [CH];
  int        delay_max         [CH];
  int        bubble_pct;
  int        bubble_last;
  int        snap_pct;
  bit        generate_on;
  int        gap_min           [CH];
  int        gap_max           [CH];
  int        width_min         [CH];
  int        width_max         [CH];
  int        sweep_index       [CH];
  bit        delay_sweep;
  int        delay_step        [CH];

  // Macro model state
  logic      level_in          [CH];
  longint    transitions       [CH] [$];
  snap_rec_t in_flight         [CH] [$];
  longint    last_deliver      [CH];

  // Reference model state
  logic      ref_level         [CH];
  bit        ref_doubt         [CH];
  int        ref_repairs       [CH];
  int        seen_repairs      [CH];
  int        ref_group_repairs [CH];
  int        seen_group_repairs[CH];
  int        late_ends         [CH];
  bit        ref_muted         [CH];
  bit        ref_pending       [CH];
  edge_rec_t ref_rise          [CH];
  bit        ref_accepted_once [CH];
  longint    ref_ta            [CH];
  int        ref_glitches      [CH];
  int        ref_dead_drops    [CH];
  edge_rec_t expected          [CH] [$];
  int        seen_glitches     [CH];
  int        seen_dead_drops   [CH];
  edge_rec_t delivered         [CH] [$];
  int        max_latency;
  longint    edges_checked;
  int        last_only_seen;
  int        bubbles_only_seen;
  int        settled_seen;
  int        errors;
  bit        skip_open         [CH];
  longint    skip_from         [CH];
  int        lost_edges;
  int        loss_reports;
  string     scenario;

  // Fast-reset plan: the reset is applied in periods reset_start to reset_zero - 1, and
  // reset_zero is the period with C = 0 before the count advances. Generated pulses keep out
  // of [keep_from, keep_to) in bins, where the directed transitions of the plan go instead.
  longint    reset_start = -1000;
  longint    reset_zero = -1000;
  bit        zero_delivery_allowed = 1'b1;
  longint    keep_from[CH];
  longint    keep_to[CH];
  longint    directed[CH][$];
  longint    want_deliver[CH][longint];
  int        stale_zero_snapshots;
  int        stale_before_snapshots;
  int        ignored_snapshots;
  int        early_snapshots;
  longint    watch_rise[CH];
  bit        watch_seen[CH];

  // Decode one snapshot by the port rules, giving the edges, the new tracked level and doubt
  function automatic void decode(input snapshot_t taps, input logic level, input bit doubt,
                                 output int count, output bit rising[2], output int pos[2],
                                 output logic next_level, output bit next_doubt,
                                 output bit repaired);
    int ones;
    int first;
    int last;
    bit differ[TAPS];
    logic end_level;
    logic start;
    count = 0;
    next_doubt = taps[30] != taps[31];

    // rule 1: a doubtful level is repaired by the start of the next snapshot
    repaired = doubt && taps[0] != level && taps[1] != level;
    start = level;
    if (repaired) begin
      pos[0] = 0;
      rising[0] = !level;
      count = 1;
      start = !level;
    end

    // rules 2 and 3: one edge when the end level differs
    end_level = (taps[29] + taps[30] + taps[31]) >= 2;
    next_level = end_level;
    if (end_level != start) begin
      ones = 0;
      for (int i = 0; i < TAPS; i++) if (taps[i] == start) ones++;
      pos[count] = ones;
      rising[count] = end_level;
      count++;
      return;
    end

    // rule 4: a pulse or gap, kept only without a repair
    for (int i = 0; i < TAPS; i++) differ[i] = taps[i] != start;
    first = -1;
    last  = -1;
    for (int i = 0; i <= 30; i++) begin
      if (differ[i] && differ[i+1]) begin
        if (first < 0) first = i;
      end
    end
    for (int j = 1; j <= 31; j++) begin
      if (differ[j] && differ[j-1]) last = j;
    end
    if (first >= 0) begin
      if (!repaired) begin
        count = 2;
        pos[0] = first;
        rising[0] = !start;
        pos[1] = last + 1;
        rising[1] = start;
      end
    end else if (differ[TAPS-1]) begin
      // rule 5: change in the last bin
      pos[count] = TAPS - 1;
      rising[count] = !start;
      count++;
      next_level = !start;
    end
  endfunction

  // Pulse filters of the reference: enable at the rising edge, glitch, then dead time
  function automatic void ref_edge(int c, edge_rec_t e);
    longint width;
    int dead;
    if (e.rising) begin
      if (!chan_cfg[c].enable || chan_cfg[c].mode == MODE_OFF || core_in_reset) begin
        ref_muted[c] = 1;
      end else begin
        ref_muted[c] = 0;
        ref_pending[c] = 1;
        ref_rise[c] = e;
      end
      return;
    end
    if (ref_muted[c]) begin
      ref_muted[c] = 0;
      return;
    end
    if (!ref_pending[c]) begin
      $error("model: falling edge without a pulse on channel %0d", c);
      errors++;
      return;
    end
    ref_pending[c] = 0;
    width = (e.tick * 32 + e.pos) - (ref_rise[c].tick * 32 + ref_rise[c].pos);
    if (chan_cfg[c].glitch != 0 && width < longint'(chan_cfg[c].glitch)) begin
      ref_glitches[c]++;
      return;
    end
    // The dead-time compare reaches 128 ticks of elapsed time
    dead = int'(chan_cfg[c].dead_time);
    if (ref_accepted_once[c] && ref_rise[c].tick - ref_ta[c] < 128
        && ((ref_rise[c].tick - ref_ta[c]) & 16'hFFFF) < dead) begin
      ref_dead_drops[c]++;
      return;
    end
    ref_accepted_once[c] = 1;
    ref_ta[c] = ref_rise[c].tick;
    expected[c].push_back(ref_rise[c]);
    expected[c].push_back(e);
  endfunction

  function automatic void ref_snapshot(int c, snap_rec_t s);
    int count;
    bit rising[2];
    int pos[2];
    logic next_level;
    bit next_doubt;
    bit repaired;
    edge_rec_t e;
    decode(s.taps, ref_level[c], ref_doubt[c], count, rising, pos, next_level, next_doubt,
           repaired);
    if (repaired) ref_repairs[c]++;
    if (repaired && !core_in_reset) ref_group_repairs[c]++;
    if (stim == STIM_DR3 && s.in_period && count != 2) begin
      $error("DR-3: in-period pulse on channel %0d decoded as %0d edges (taps %h)", c, count,
             s.taps);
      errors++;
    end

    // Check the stimulus against its intent, where the tracked level follows the input
    if (s.last_only && ref_level[c] == s.start_level) begin
      last_only_seen++;
      if (count != 1 || pos[0] != TAPS - 1) begin
        $error("channel %0d: lone change of tap 31 decoded as %0d edges (taps %h)", c, count,
               s.taps);
        errors++;
      end
    end
    if (s.bubbles_only) begin
      bubbles_only_seen++;
      if (count != 0 || next_level != ref_level[c]) begin
        $error("channel %0d: bubble-only snapshot decoded as %0d edges (taps %h)", c, count,
               s.taps);
        errors++;
      end
    end

    // A snapshot clear of doubt leaves the tracked level at the input's level
    if (s.settles && !next_doubt) begin
      settled_seen++;
      if (next_level != s.end_level) begin
        $error("channel %0d: tracked level %0d after a clean snapshot, input %0d (taps %h)", c,
               next_level, s.end_level, s.taps);
        errors++;
      end
    end

    ref_level[c] = next_level;
    ref_doubt[c] = next_doubt;
    for (int k = 0; k < count; k++) begin
      e.rising = rising[k];
      e.tick = s.period;
      e.pos = pos[k];
      ref_edge(c, e);
    end
  endfunction

  // Flip one to three isolated taps among 0 to 30 of a steady level
  function automatic snapshot_t bubbles_only(logic level);
    snapshot_t out;
    int i;
    out = {TAPS{level}};
    out[$urandom_range(30)] = ~level;
    repeat ($urandom_range(
        2
    )) begin
      i = $urandom_range(30);
      if ((i == 0 || out[i-1] == level) && out[i+1] == level) out[i] = ~level;
    end
    return out;
  endfunction

  // Add isolated bubbles to a snapshot
  function automatic snapshot_t add_bubbles(snapshot_t taps);
    snapshot_t out;
    int tries;
    int i;
    out = taps;
    if ($urandom_range(99) >= bubble_pct) return out;
    tries = $urandom_range(1, 3);
    repeat (tries) begin
      i = $urandom_range(1, bubble_last);
      if (taps[i-1] == taps[i] && taps[i+1] == taps[i] && out[i-1] == taps[i-1]
          && out[i+1] == taps[i+1]) begin
        out[i] = ~taps[i];
      end
    end
    return out;
  endfunction

  // Append the next pulse of the phase's pattern to a channel's waveform
  function automatic void next_pulse(int c);
    longint last;
    longint base;
    int idx;
    int p1;
    int p2;
    last = transitions[c].size() > 0 ? transitions[c][$] : (tick + 4) * 32;
    idx  = sweep_index[c]++;
    case (stim)
      STIM_SWEEP_ONE: begin
        base = (last / 32 + 3) * 32;
        transitions[c].push_back(base + (idx % 32));
        transitions[c].push_back(base + 64 + ((idx / 32 + c) % 32));
      end
      STIM_SWEEP_TWO: begin
        p1   = (idx / 2 + c * 7) % 31;
        p2   = p1 + 1 + ((idx / 62 + c) % (31 - p1));
        base = (last / 32 + 3) * 32;
        if (idx % 2 == 0) begin
          transitions[c].push_back(base + p1);
          transitions[c].push_back(base + p2);
        end else begin
          transitions[c].push_back(base + $urandom_range(31));
          transitions[c].push_back(base + 96 + p1);
          transitions[c].push_back(base + 96 + p2);
          transitions[c].push_back(base + 192 + $urandom_range(31));
        end
      end
      STIM_DR3: begin
        base = (last / 32 + 3) * 32;
        if (idx % 2 == 0) begin
          transitions[c].push_back(base + 10);
          transitions[c].push_back(base + 20);
        end else begin
          transitions[c].push_back(base + $urandom_range(30));
          transitions[c].push_back(base + 96 + 10);
          transitions[c].push_back(base + 96 + 20);
          transitions[c].push_back(base + 192 + $urandom_range(30));
        end
      end
      STIM_LAST_BIN: begin
        base = (last / 32 + 3) * 32;
        case (idx % 5)
          0: begin
            transitions[c].push_back(base + 31);
            transitions[c].push_back(base + 64 + 31);
          end
          1: begin
            transitions[c].push_back(base + 31);
            transitions[c].push_back(base + 32 + $urandom_range(30));
          end
          2: begin
            transitions[c].push_back(base + $urandom_range(30));
            transitions[c].push_back(base + 64 + 31);
          end
          3: begin
            transitions[c].push_back(base + 31);
            transitions[c].push_back(base + 32 + 31);
          end
          default: begin
            transitions[c].push_back(base + 31);
            transitions[c].push_back(base + 32);
          end
        endcase
      end
      STIM_LATE_END: begin
        // A pulse or gap that ends in the last bin of the period it began in, then the next
        // change alone or as a pulse or gap inside a later period
        base = (last / 32 + 3) * 32;
        p1 = $urandom_range(29);
        transitions[c].push_back(base + p1);
        transitions[c].push_back(base + 31);
        late_ends[c]++;
        base = base + 32 * $urandom_range(1, 4);
        case (idx % 3)
          0: transitions[c].push_back(base + $urandom_range(2, 30));
          1: begin
            p2 = $urandom_range(2, 20);
            transitions[c].push_back(base + p2);
            transitions[c].push_back(base + p2 + $urandom_range(2, 9));
          end
          default: begin
            transitions[c].push_back(base + $urandom_range(2, 30));
            transitions[c].push_back(base + 32 * $urandom_range(1, 3) + $urandom_range(2, 30));
          end
        endcase
      end
      STIM_RESET: begin
        // Random pulses clear of the keep-out, the plan's own transitions in place of the
        // first pulse that would reach it
        longint fall;
        base = last + $urandom_range(gap_min[c], gap_max[c]);
        fall = base + $urandom_range(width_min[c], width_max[c]);
        if (directed[c].size() > 0 && fall >= keep_from[c]) begin
          while (directed[c].size() > 0) transitions[c].push_back(directed[c].pop_front());
        end else begin
          if (fall >= keep_from[c] && base < keep_to[c]) begin
            base = keep_to[c] + $urandom_range(gap_min[c], gap_max[c]);
            fall = base + $urandom_range(width_min[c], width_max[c]);
          end
          transitions[c].push_back(base);
          transitions[c].push_back(fall);
        end
      end
      default: begin
        base = last + $urandom_range(gap_min[c], gap_max[c]);
        transitions[c].push_back(base);
        transitions[c].push_back(base + $urandom_range(width_min[c], width_max[c]));
      end
    endcase
  endfunction

  // Sample one period of a channel's input
  function automatic bit sample_period(int c, longint period, output snapshot_t taps);
    bit changed;
    changed = 0;
    for (int i = 0; i < TAPS; i++) begin
      while (transitions[c].size() > 0 && transitions[c][0] <= period * 32 + i) begin
        void'(transitions[c].pop_front());
        level_in[c] = ~level_in[c];
        changed = 1;
      end
      taps[i] = level_in[c];
    end
    return changed;
  endfunction

  // A snapshot brought while the reset is applied or in the period before the count advances
  // is not taken. Nor is one of a period before the advance, whose edges read as keyed at
  // C = 0 or before and must be dropped.
  function automatic void take_snapshot(int c, snap_rec_t s);
    if (s.deliver >= reset_start && s.deliver <= reset_zero) begin
      ignored_snapshots++;
      if (s.deliver == reset_zero) early_snapshots++;
    end else if (s.deliver > reset_zero && s.period <= reset_zero) begin
      if (s.period >= reset_start) stale_zero_snapshots++;
      else stale_before_snapshots++;
    end else begin
      ref_snapshot(c, s);
    end
  endfunction

  // Macro model: snapshot of the period that just ended, delivered in order 1 to 8 later
  always @(posedge clk_fast) begin
    snap_rec_t s;
    snapshot_t taps;
    bit changed;
    longint period;
    period = tick;
    for (int c = 0; c < CH; c++) begin
      changed = 0;
      s.last_only = 0;
      s.bubbles_only = 0;
      s.settles = 0;
      if (stim == STIM_RANDOM) begin
        if (generate_on && $urandom_range(99) < snap_pct) begin
          taps = {$urandom(), $urandom()};
          if ($urandom_range(1)) taps = taps | (taps << 1);
          changed = 1;
          s.in_period = 0;
        end
      end else begin
        if (generate_on && transitions[c].size() < 2) next_pulse(c);
        s.start_level = level_in[c];
        changed = sample_period(c, period, taps);
        s.end_level = level_in[c];
        s.in_period = taps[0] == taps[TAPS-1] && taps != '0 && taps != '1;
        s.last_only = taps[TAPS-1] != s.start_level
                    && taps[TAPS-2:0] == {(TAPS - 1){s.start_level}};
        begin
          snapshot_t clean;
          clean = taps;
          taps  = add_bubbles(taps);
          // A bubble in tap 29 turns the vote, and the rules then read one edge at 30
          if (taps[TAPS-3] != clean[TAPS-3]) s.last_only = 0;
          s.settles = taps[TAPS-1:TAPS-3] == clean[TAPS-1:TAPS-3];
          // Flip tap 31 alone now and then, which reads as an edge or hides one
          if (stim == STIM_LATE_END && $urandom_range(99) < 10 && clean[TAPS-2] == clean[TAPS-1]) begin
            taps[TAPS-1] = !taps[TAPS-1];
            s.settles = 0;
            s.last_only = 0;
          end
        end
        if (stim == STIM_BUBBLES && !changed && generate_on && $urandom_range(99) < 10) begin
          taps = bubbles_only(level_in[c]);
          s.bubbles_only = 1;
          changed = 1;
        end
      end
      if (changed) begin
        s.period = period;
        s.tag    = tap_cycle_t'(now_c);
        s.taps   = taps;
        if (delay_sweep) begin
          // Delays fall from 8 to 1 and rise again, bunching deliveries together
          s.deliver = period + 1 + (delay_step[c] < 8 ? 7 - delay_step[c] : delay_step[c] - 8);
          delay_step[c] = (delay_step[c] + 1) % 16;
        end else begin
          s.deliver = period + $urandom_range(delay_min[c], delay_max[c]);
        end
        if (want_deliver[c].exists(period)) s.deliver = want_deliver[c][period];
        if (s.deliver <= last_deliver[c]) s.deliver = last_deliver[c] + 1;
        if (s.deliver > period + MAX_TAP_DELAY) $fatal(1, "macro model broke its delay");
        if (s.deliver == reset_zero && !zero_delivery_allowed)
          $fatal(1, "macro model delivers in the period before the advance");
        last_deliver[c] = s.deliver;
        in_flight[c].push_back(s);
      end
      if (in_flight[c].size() > 0 && in_flight[c][0].deliver == period + 1) begin
        s = in_flight[c].pop_front();
        tap_valid[c] <= 1'b1;
        tap_snapshot[c] <= s.taps;
        tap_cycle[c] <= s.tag;
        take_snapshot(c, s);
      end else begin
        tap_valid[c] <= 1'b0;
        tap_snapshot[c] <= {$urandom(), $urandom()};
        tap_cycle[c] <= tap_cycle_t'($urandom());
      end
    end
  end

  // Lanes hold between core edges
  edge_lane_t [CH-1:0][1:0] lanes_last;
  bit core_phase;

  always @(posedge clk_fast) begin
    if (rst_fast_n && !core_in_reset && core_phase && lanes !== lanes_last) begin
      $error("lanes changed between core edges");
      errors++;
    end
    lanes_last <= lanes;
  end

  always @(posedge clk_core) core_phase <= 1'b0;
  always @(negedge clk_core) core_phase <= 1'b1;

  // Lanes sampled at a core edge were loaded at the one before, from what the core said in the
  // cycle before that
  logic taking_before = 1'b1;

  always @(posedge clk_core) begin
    if (rst_fast_n && !taking_before) begin
      for (int c = 0; c < CH; c++) begin
        if (lanes[c][0].valid || lanes[c][1].valid) begin
          $error("lane valid on channel %0d where the core drops it", c);
          errors++;
        end
      end
    end
    taking_before <= core_taking;
  end

  // Collect delivered edges at core edges and compare in order per channel
  always @(posedge clk_core) begin
    edge_rec_t e;
    edge_rec_t x;
    longint now_core;
    coarse_t age;
    int latency;
    now_core = tick + 1;
    if (rst_fast_n) begin
      for (int c = 0; c < CH; c++) begin
        if (core_in_reset && (lanes[c][0].valid || lanes[c][1].valid)) begin
          $error("lane valid on channel %0d while the core is in reset", c);
          errors++;
        end
        if (lanes[c][1].valid && !lanes[c][0].valid) begin
          $error("lane 1 without lane 0 on channel %0d", c);
          errors++;
        end
        for (int l = 0; l < 2; l++) begin
          if (lanes[c][l].valid) begin
            age = coarse_t'(now_core - origin) - lanes[c][l].edge_data.coarse;
            latency = int'(age);
            if (latency > max_latency) max_latency = latency;
            if (latency > CAPTURE_BOUND) begin
              $error("channel %0d edge at %0d delivered %0d ticks late, bound %0d", c,
                     lanes[c][l].edge_data.coarse, latency, CAPTURE_BOUND);
              errors++;
            end
            e.rising = lanes[c][l].edge_data.rising;
            e.tick = now_core - latency;
            e.pos = lanes[c][l].edge_data.pos;
            e.loss_after = lanes[c][l].loss_after;
            if (e.rising && e.tick == watch_rise[c] / 32) watch_seen[c] = 1;
            delivered[c].push_back(e);
          end
        end
        if (glitch[c]) seen_glitches[c]++;
        if (dead_drop[c]) seen_dead_drops[c]++;
        if (repair[c]) seen_group_repairs[c]++;
        while (delivered[c].size() > 0 && expected[c].size() > 0) begin
          e = delivered[c].pop_front();

          // Pass over the edges lost after the last delivered one, up to this edge
          if (skip_open[c]) begin
            int skipped;
            skipped = 0;
            while (expected[c].size() > 0 && !same_edge(expected[c][0], e)) begin
              x = expected[c].pop_front();
              skip_lost(c, x);
              skipped++;
            end
            if (expected[c].size() == 0) begin
              delivered[c].push_front(e);
              break;
            end
            skip_open[c] = 0;
            if (skipped == 0) begin
              $error("channel %0d: loss reported after %0d but no edge missing", c, skip_from[c]);
              errors++;
            end
          end
          x = expected[c].pop_front();
          edges_checked++;
          if (e.rising != x.rising || e.tick != x.tick || e.pos != x.pos) begin
            $error("channel %0d: got %s at %0d.%0d, expected %s at %0d.%0d", c,
                   e.rising ? "rise" : "fall", e.tick, e.pos, x.rising ? "rise" : "fall", x.tick,
                   x.pos);
            errors++;
          end
          if (e.loss_after) begin
            loss_reports++;
            skip_open[c] = 1;
            skip_from[c] = e.tick;
          end
        end
      end
    end
  end

  function automatic bit same_edge(edge_rec_t a, edge_rec_t b);
    return a.rising == b.rising && a.tick == b.tick && a.pos == b.pos;
  endfunction

  // An edge lost in capture lies after the edge that reports it and within the capture bound
  // of that edge's time
  function automatic void skip_lost(int c, edge_rec_t x);
    lost_edges++;
    if (x.tick < skip_from[c] || x.tick > skip_from[c] + CAPTURE_BOUND) begin
      $error("channel %0d: edge at %0d lost outside the reported span from %0d", c, x.tick,
             skip_from[c]);
      errors++;
    end
  endfunction

  // Level repairs seen at the slices
  always @(posedge clk_fast) begin
    if (rst_fast_n) begin
      for (int c = 0; c < CH; c++) if (dut.slice_repair[c]) seen_repairs[c]++;
    end
  end

  // Deepest hand-off queue seen
  int max_fill = 0;

  for (genvar c = 0; c < CH; c++) begin : gen_fill
    always @(posedge clk_fast) begin
      if (rst_fast_n && int'(dut.gen_channel[c].fill) > max_fill)
        max_fill = int'(dut.gen_channel[c].fill);
    end
  end

  initial begin
    static int n = 0;
    forever begin
      @(posedge clk_fast);
      n++;
      if (n > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
    end
  end

  // Fresh-count upsets: one copy of the group's flag (target FRESH_TARGETS - 1) or of one
  // set's copy is flipped, away from the clock edge. The flip must change no edge and raise
  // tmr_error_o within FLAG_WINDOW fast cycles, and the flag must not rise at any other time.
  localparam int unsigned FRESH_TARGETS = 5;
  localparam int unsigned FLAG_WINDOW = 12;

  int          fresh_target = -1;
  int unsigned since_upset = 1000;
  bit          upset_flagged = 1'b1;
  int          fresh_upsets = 0;
  int          fresh_upsets_met = 0;
  logic [CH-1:0] pushing;

  for (genvar c = 0; c < CH; c++) begin : gen_pushing
    assign pushing[c] = |dut.gen_channel[c].edge_valid;
  end

  always @(posedge clk_fast) begin
    if (rst_fast_n) begin
      if (since_upset == 0 && fresh_target >= 0 && fresh_target < int'(dut.FRESH_SETS)) begin
        for (int c = 0; c < CH; c++) begin
          if (c / int'(dut.FRESH_SET_CHANNELS) == fresh_target && pushing[c]) begin
            fresh_upsets_met++;
            break;
          end
        end
      end
      if (tmr_error) begin
        if (since_upset > FLAG_WINDOW) begin
          $error("tmr_error_o raised %0d fast cycles after the last upset", since_upset);
          errors++;
        end
        upset_flagged = 1'b1;
      end
      if (since_upset == FLAG_WINDOW && !upset_flagged) begin
        $error("upset of fresh-count target %0d not flagged", fresh_target);
        errors++;
      end
      if (since_upset <= FLAG_WINDOW) since_upset++;
    end
  end

  task automatic upset_fresh(int target, int copy);
    case (target)
      0: dut.gen_fresh_set[0].u_fresh.upset(copy, 0);
      1: dut.gen_fresh_set[1].u_fresh.upset(copy, 0);
      2: dut.gen_fresh_set[2].u_fresh.upset(copy, 0);
      3: dut.gen_fresh_set[3].u_fresh.upset(copy, 0);
      default: dut.u_fresh.upset(copy, 0);
    endcase
    fresh_target = target;
    since_upset = 0;
    upset_flagged = 1'b0;
    fresh_upsets++;
  endtask

  // Flip copies while pulses run; the coarse count has its top bit set, so every edge would
  // read as stale to a copy upset to 1
  task automatic fresh_upset_phase();
    string name;
    name = "upsets of the fresh-count copies";
    if (dut.FRESH_SETS + 1 != FRESH_TARGETS) $fatal(1, "%s: the testbench knows 4 sets", name);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 10, 60, 20, 200);
    fork
      begin : upsets
        forever begin
          repeat ($urandom_range(20, 40)) @(posedge clk_fast);
          @(negedge clk_fast);
          upset_fresh($urandom_range(FRESH_TARGETS - 1), $urandom_range(2));
        end
      end
    join_none
    run_phase(name, STIM_PULSES, 2000);
    disable upsets;
    $display("  %0d upsets, %0d of them on a set whose channels pushed an edge", fresh_upsets,
             fresh_upsets_met);
    if (fresh_upsets_met == 0) begin
      $error("%s: no upset met a pushed edge", name);
      errors++;
    end
  endtask

  // Phase tasks
  task automatic set_all(int enable, edge_mode_e mode, int dead, int glitch_bins, int dmin,
                         int dmax);
    for (int c = 0; c < CH; c++) begin
      chan_cfg[c].enable = 1'(enable);
      chan_cfg[c].mode = mode;
      chan_cfg[c].dead_time = dead_time_t'(dead);
      chan_cfg[c].glitch = glitch_t'(glitch_bins);
      delay_min[c] = dmin;
      delay_max[c] = dmax;
      sweep_index[c] = 0;
    end
  endtask

  task automatic set_pulses(int c, int gmin, int gmax, int wmin, int wmax);
    gap_min[c]   = gmin;
    gap_max[c]   = gmax;
    width_min[c] = wmin;
    width_max[c] = wmax;
  endtask

  // Stop new pulses and bring every channel low, in the model too. Two changes late in one
  // period can leave the tracked level apart from the input until the next change, so a short
  // pulse or a falling edge clear of tap 31 settles both.
  task automatic finish_phase(string name);
    bit busy;
    generate_on = 0;
    if (stim == STIM_RANDOM) begin
      for (int c = 0; c < CH; c++) level_in[c] = 0;
    end
    stim = STIM_PULSES;
    do begin
      @(posedge clk_fast);
      busy = 0;
      for (int c = 0; c < CH; c++) begin
        if (transitions[c].size() != 0 || in_flight[c].size() != 0) busy = 1;
      end
    end while (busy);
    for (int c = 0; c < CH; c++) begin
      if (level_in[c]) begin
        transitions[c].push_back((tick + 2) * 32 + 5);
      end else if (ref_level[c]) begin
        transitions[c].push_back((tick + 2) * 32 + 10);
        transitions[c].push_back((tick + 2) * 32 + 20);
      end
    end
    repeat (120) @(posedge clk_fast);
    for (int c = 0; c < CH; c++) begin
      if (skip_open[c] && delivered[c].size() == 0) begin
        while (expected[c].size() > 0) skip_lost(c, expected[c].pop_front());
        skip_open[c] = 0;
      end
      if (expected[c].size() != 0 || delivered[c].size() != 0 || ref_pending[c]) begin
        $error("%s: channel %0d left %0d expected and %0d delivered edges", name, c,
               expected[c].size(), delivered[c].size());
        errors++;
      end
      if (seen_repairs[c] != ref_repairs[c]) begin
        $error("%s: channel %0d level repairs %0d, expected %0d", name, c, seen_repairs[c],
               ref_repairs[c]);
        errors++;
      end
      if (seen_group_repairs[c] != ref_group_repairs[c]) begin
        $error("%s: channel %0d repair pulses %0d, expected %0d", name, c, seen_group_repairs[c],
               ref_group_repairs[c]);
        errors++;
      end
      if (seen_glitches[c] != ref_glitches[c] || seen_dead_drops[c] != ref_dead_drops[c]) begin
        $error("%s: channel %0d glitches %0d/%0d, dead-time drops %0d/%0d (seen/expected)", name,
               c, seen_glitches[c], ref_glitches[c], seen_dead_drops[c], ref_dead_drops[c]);
        errors++;
      end
      expected[c].delete();
      delivered[c].delete();
    end
    $display("[%0t] %s done: %0d edges checked so far, worst latency %0d ticks, %0d errors", $time,
             name, edges_checked, max_latency, errors);
  endtask

  // Append one pulse of 40 bins starting in the given period
  function automatic void push_pulse(int c, longint period);
    longint rise;
    rise = period * 32 + $urandom_range(31);
    transitions[c].push_back(rise);
    transitions[c].push_back(rise + 40);
  endfunction

  // Dead time 63: pulses 127 and 128 ticks after t_a, then one after a quiet spell of
  // 65,536 * k + d ticks with d below the dead time, then one d ticks after that
  task automatic dead_time_reach();
    string  name;
    longint start;
    longint rise;
    int     drops_before[CH];
    name = "dead-time reach across rollovers";
    $display("[%0t] %s", $time, name);
    set_all(1, MODE_PAIRED, 63, 0, 1, 8);
    stim = STIM_PULSES;
    generate_on = 0;
    start = tick + 4;
    for (int c = 0; c < CH; c++) begin
      drops_before[c] = ref_dead_drops[c];
      rise = start;
      push_pulse(c, rise);
      rise = rise + 127 + c % 2;
      push_pulse(c, rise);
      rise = rise + ROLLOVER * (1 + c % 2) + (c * 4) % 63;
      push_pulse(c, rise);
      rise = rise + 3 + (c * 5) % 60;
      push_pulse(c, rise);
    end
    finish_phase(name);
    for (int c = 0; c < CH; c++) begin
      if (ref_dead_drops[c] - drops_before[c] != 1) begin
        $error("%s: model dropped %0d pulses on channel %0d, one intended", name,
               ref_dead_drops[c] - drops_before[c], c);
        errors++;
      end
    end
  endtask

  // Pulses every two ticks that start while the core takes no lanes and go on across a wait
  // as long as the one after a fast-domain reset. The hand-off queue starts empty, as after
  // the reset. Every edge must be delivered, or be lost behind a delivered edge that reports
  // the loss.
  localparam int unsigned RESET_WAIT_CORE = 13;
  localparam int unsigned RESET_WAIT_ROUNDS = 8;

  task automatic reset_wait();
    string name;
    name = "pulses every two ticks across the wait after a fast reset";
    $display("[%0t] %s, %0d core cycles", $time, name, RESET_WAIT_CORE);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 48, 48, 16, 16);
    for (int round = 0; round < RESET_WAIT_ROUNDS; round++) begin
      @(posedge clk_core);
      core_taking <= 1'b0;
      stim = STIM_PULSES;
      generate_on = 1;

      // Count the wait from the first pulse, which starts five ticks in
      repeat (3 + RESET_WAIT_CORE) @(posedge clk_core);
      core_taking <= 1'b1;
      repeat (400) @(posedge clk_fast);
      finish_phase($sformatf("wait round %0d", round));
    end
  endtask

  // Fast resets. The model forgets the channel state and the edges not yet delivered, and the
  // counts on their way to the core, which the reset clears. Every edge delivered before it
  // must have been expected, but the rising edge of a pulse still open in the model, and
  // every expected edge keyed more than the capture bound before it must have been delivered.
  dead_time_t plan_dead[CH];
  glitch_t    plan_glitch[CH];

  function automatic void ref_fast_reset();
    edge_rec_t e;
    for (int c = 0; c < CH; c++) begin
      while (delivered[c].size() > 0) begin
        e = delivered[c].pop_front();
        if (!(delivered[c].size() == 0 && ref_pending[c] && same_edge(e, ref_rise[c]))) begin
          $error("channel %0d: %s at %0d.%0d delivered before the fast reset, not expected", c,
                 e.rising ? "rise" : "fall", e.tick, e.pos);
          errors++;
        end
      end
      foreach (expected[c][i]) begin
        if (expected[c][i].tick + CAPTURE_BOUND + 2 < reset_start) begin
          $error("channel %0d: %s at %0d.%0d not delivered before the fast reset", c,
                 expected[c][i].rising ? "rise" : "fall", expected[c][i].tick, expected[c][i].pos);
          errors++;
        end
      end
      if (seen_glitches[c] > ref_glitches[c] || seen_dead_drops[c] > ref_dead_drops[c]
          || seen_group_repairs[c] > ref_group_repairs[c]) begin
        $error("channel %0d: more glitches, dead-time drops or repairs than expected before the fast reset",
               c);
        errors++;
      end
      expected[c].delete();
      skip_open[c] = 0;
      ref_level[c] = 0;
      ref_doubt[c] = 0;
      ref_muted[c] = 0;
      ref_pending[c] = 0;
      ref_accepted_once[c] = 0;
      ref_glitches[c] = seen_glitches[c];
      ref_dead_drops[c] = seen_dead_drops[c];
      ref_repairs[c] = seen_repairs[c];
      ref_group_repairs[c] = seen_group_repairs[c];
    end
  endfunction

  // Plan a reset of the given length about 100 periods ahead. An aligned reset ends where the
  // low four bits of the restarted count match those of the old one, so the tags of the last
  // periods before it name their periods in the restarted count (C below 0).
  function automatic void plan_reset(int length, bit aligned);
    longint start;
    start = tick + 100 + $urandom_range(15);
    if (aligned) start += (16 - ((start + length - origin) % 16)) % 16;
    reset_start = start;
    reset_zero  = start + length;
    for (int c = 0; c < CH; c++) begin
      keep_from[c] = (reset_start - 14) * 32;
      keep_to[c]   = (reset_zero + 4) * 32;
      directed[c].delete();
      want_deliver[c].delete();
      plan_dead[c]   = chan_cfg[c].dead_time;
      plan_glitch[c] = chan_cfg[c].glitch;
      watch_rise[c]  = -1;
      watch_seen[c]  = 0;
    end
  endfunction

  // Apply the planned reset: asserted in period reset_start, released in period reset_zero,
  // lanes taken again from the core edge at C = 21 or 22 on. The configuration of the plan is
  // loaded while the reset is applied.
  task automatic apply_fast_reset();
    do begin
      @(posedge clk_fast);
      #10;
    end while (tick < reset_start);
    rst_fast_n = 1'b0;
    fast_resetting = 1'b1;
    core_taking <= 1'b0;
    ref_fast_reset();
    for (int c = 0; c < CH; c++) begin
      chan_cfg[c].dead_time = plan_dead[c];
      chan_cfg[c].glitch = plan_glitch[c];
    end
    do begin
      @(posedge clk_fast);
      #10;
    end while (tick < reset_zero);
    rst_fast_n = 1'b1;
    fast_resetting = 1'b0;
    origin = reset_zero;
    do begin
      @(posedge clk_core);
      #10;
    end while (tick - origin < 21);
    core_taking <= 1'b1;
  endtask

  // A pulse of the plan, its snapshots delivered after the period before the advance
  function automatic void plan_pulse(int c, longint rise, longint fall, bit late);
    longint period;
    directed[c].push_back(rise);
    directed[c].push_back(fall);
    if (late) begin
      period = rise / 32;
      want_deliver[c][period] = reset_zero + 1;
      if (fall / 32 != period) begin
        want_deliver[c][fall/32] = reset_zero + 1 + $urandom_range(1, fall / 32 + 7 - reset_zero);
      end else begin
        want_deliver[c][period] = reset_zero + 1 + $urandom_range(period + 7 - reset_zero);
      end
    end
  endfunction

  // Roles of a channel at a reset: 0 a pulse from the first advanced period, 1 a pulse
  // before the advance keyed at C = 0, 2 one keyed below 0 before an aligned reset, 3 a pulse
  // open across the reset, whose falling snapshot reads from level 0 as a pulse at position 0
  localparam int unsigned FAST_RESETS = 8;

  task automatic fast_reset_phase();
    string name;
    int    role;
    int    length;
    bit    aligned;
    longint rise;
    longint zero;
    longint start;
    name = "fast resets under traffic";
    $display("[%0t] %s", $time, name);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      set_pulses(c, 300, 1600, 20, 300);
      chan_cfg[c].dead_time = dead_time_t'($urandom_range(2, 63));
    end
    zero_delivery_allowed = 0;
    stim = STIM_RESET;
    generate_on = 1;

    // Keep bubbles off tap 30, where one would leave a stale snapshot in doubt. The slice
    // decodes the snapshots whose edges it drops, so the next snapshot could count a repair
    // that the model, which takes no stale snapshot, does not make.
    bubble_last = 28;
    for (int k = 0; k < FAST_RESETS; k++) begin
      aligned = k % 2 == 1;
      length  = aligned ? $urandom_range(2, 5) : $urandom_range(8, 14);
      plan_reset(length, aligned);
      start = reset_start;
      zero  = reset_zero;
      $display("  reset %0d: %0d periods, C = 0 in period %0d", k, length, zero);
      for (int c = 0; c < CH; c++) begin
        role = $urandom_range(aligned ? 3 : 2);
        if (!aligned && role == 2) role = 3;
        plan_dead[c] = dead_time_t'($urandom_range(2, 63));
        plan_glitch[c] = '0;
        case (role)
          1: begin
            plan_dead[c] = dead_time_t'(2);
            if ($urandom_range(1)) begin
              plan_glitch[c] = glitch_t'($urandom_range(8));
              rise = zero * 32 + $urandom_range(16);
              plan_pulse(c, rise, rise + $urandom_range(10, 14), 1);
            end else begin
              rise = (zero - $urandom_range(1, 5)) * 32 + $urandom_range(30);
              plan_pulse(c, rise, zero * 32 + $urandom_range(30), 1);
            end
            rise = (zero + 2) * 32 + $urandom_range(30);
            plan_pulse(c, rise, rise + $urandom_range(40, 200), 0);
          end
          2: begin
            plan_dead[c] = dead_time_t'(2);
            if (length <= 4 && $urandom_range(1)) begin
              plan_pulse(c, (start - 2) * 32 + $urandom_range(30),
                         (start - 1) * 32 + $urandom_range(30), 1);
            end else begin
              rise = (start - 1) * 32 + $urandom_range(16);
              plan_pulse(c, rise, rise + $urandom_range(10, 14), 1);
            end
            rise = (zero + 1) * 32 + $urandom_range(24);
            plan_pulse(c, rise, rise + $urandom_range(40, 200), 0);
          end
          3: begin
            plan_pulse(c, (start - 12) * 32 + $urandom_range(31),
                       (zero + 3) * 32 + $urandom_range(2, 30), 0);
          end
          default: begin
            plan_glitch[c] = glitch_t'($urandom_range(30));
            if (length >= 10) begin
              rise = (start + 1) * 32 + $urandom_range(16);
              plan_pulse(c, rise, rise + $urandom_range(10, 14), 0);
            end
            rise = (zero + 1) * 32 + $urandom_range(24);
            plan_pulse(c, rise, rise + $urandom_range(40, 200), 0);
          end
        endcase
      end
      apply_fast_reset();
      repeat (150) @(posedge clk_fast);
    end
    finish_phase(name);
    zero_delivery_allowed = 1;
    bubble_last = 30;
    $display("  %0d snapshots of periods before the advance dropped (%0d keyed at C = 0, %0d below), %0d brought in reset",
             stale_zero_snapshots + stale_before_snapshots, stale_zero_snapshots,
             stale_before_snapshots, ignored_snapshots);
    if (stale_zero_snapshots == 0 || stale_before_snapshots == 0 || ignored_snapshots == 0) begin
      $error("%s: no stale snapshot keyed at C = 0, none keyed below it or none brought in reset",
             name);
      errors++;
    end
  endtask

  // A pulse keyed before the advance and a pulse from the first advanced periods on, within
  // the dead time of the first. Only the second is taken after the reset, so it is the first
  // pulse and must be accepted. Dead times 2, 63 and 20 with the second pulse at C = 1, 1 to
  // 46 and 19, and a pulse at C = 2 with dead time 2 to compare, after a reset of 10 periods
  // (first pulse at C = 0) and an aligned one of 3 (first pulse at C = -4).
  task automatic stale_dead_time();
    string  name;
    int     dead;
    int     key;
    longint rise;
    int     missing;
    name = "pulses within the dead time of a pulse keyed before the advance";
    $display("[%0t] %s", $time, name);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    stim = STIM_PULSES;
    generate_on = 0;
    zero_delivery_allowed = 0;
    missing = 0;
    for (int k = 0; k < 2; k++) begin
      plan_reset(k == 0 ? 10 : 3, k == 1);
      for (int c = 0; c < CH; c++) begin
        case (c % 4)
          0: begin
            dead = 2;
            key  = 1;
          end
          1: begin
            dead = 63;
            key  = 1 + (c / 4) * 15;
          end
          2: begin
            dead = 20;
            key  = 19;
          end
          default: begin
            dead = 2;
            key  = 2;
          end
        endcase
        plan_dead[c] = dead_time_t'(dead);
        rise = (k == 0 ? reset_zero : reset_start - 1) * 32 + $urandom_range(16);
        plan_pulse(c, rise, rise + $urandom_range(10, 14), 1);
        rise = (reset_zero + key) * 32 + $urandom_range(30);
        plan_pulse(c, rise, rise + 40, 0);
        watch_rise[c] = rise;
        while (directed[c].size() > 0) transitions[c].push_back(directed[c].pop_front());
      end
      apply_fast_reset();
      repeat (120) @(posedge clk_fast);
      for (int c = 0; c < CH; c++) begin
        if (!watch_seen[c]) begin
          $display("  channel %0d: pulse at C = %0d lost behind the one at C = %0d, dead time %0d",
                   c, watch_rise[c] / 32 - reset_zero, k == 0 ? 0 : reset_start - 1 - reset_zero,
                   chan_cfg[c].dead_time);
          missing++;
        end
      end
    end
    finish_phase(name);
    zero_delivery_allowed = 1;
    if (missing != 0) begin
      $error("%s: %0d pulses lost", name, missing);
      errors++;
    end
  endtask

  // Snapshots of periods in reset brought in the period before the advance are not taken,
  // and a pulse at C = 8 to 23 follows on each channel
  task automatic early_snapshot();
    string  name;
    longint rise;
    longint period;
    name = "snapshots brought in the period before the advance";
    $display("[%0t] %s", $time, name);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    stim = STIM_PULSES;
    generate_on = 0;
    zero_delivery_allowed = 1;
    plan_reset(10, 0);
    for (int c = 0; c < CH; c++) begin
      period = reset_zero - 1 - c % 4;
      rise = period * 32 + $urandom_range(16);
      transitions[c].push_back(rise);
      transitions[c].push_back(rise + $urandom_range(10, 14));
      want_deliver[c][period] = reset_zero;
      rise = (reset_zero + 8 + c) * 32 + $urandom_range(30);
      transitions[c].push_back(rise);
      transitions[c].push_back(rise + 40);
    end
    apply_fast_reset();
    finish_phase(name);
    $display("  %0d snapshots brought in the period before the advance", early_snapshots);
    if (early_snapshots != CH) begin
      $error("%s: %0d snapshots brought there, %0d planned", name, early_snapshots, CH);
      errors++;
    end
  endtask

  task automatic run_phase(string name, stim_e kind, int periods);
    $display("[%0t] %s", $time, name);
    stim = kind;
    generate_on = 1;
    repeat (periods) @(posedge clk_fast);
    finish_phase(name);
  endtask

  // Sequence
  initial begin
    errors = 0;
    lost_edges = 0;
    loss_reports = 0;
    stale_zero_snapshots = 0;
    stale_before_snapshots = 0;
    ignored_snapshots = 0;
    early_snapshots = 0;
    settled_seen = 0;
    edges_checked = 0;
    last_only_seen = 0;
    bubbles_only_seen = 0;
    max_latency = 0;
    bubble_pct = 30;
    bubble_last = 30;
    snap_pct = 30;
    generate_on = 0;
    delay_sweep = 0;
    stim = STIM_PULSES;
    for (int c = 0; c < CH; c++) begin
      skip_open[c] = 0;
      skip_from[c] = 0;
      delay_step[c] = c;
      level_in[c] = 0;
      ref_level[c] = 0;
      ref_doubt[c] = 0;
      ref_repairs[c] = 0;
      seen_repairs[c] = 0;
      ref_group_repairs[c] = 0;
      seen_group_repairs[c] = 0;
      late_ends[c] = 0;
      ref_muted[c] = 0;
      ref_pending[c] = 0;
      ref_accepted_once[c] = 0;
      ref_ta[c] = 0;
      ref_glitches[c] = 0;
      ref_dead_drops[c] = 0;
      seen_glitches[c] = 0;
      seen_dead_drops[c] = 0;
      last_deliver[c] = 0;
      keep_from[c] = 0;
      keep_to[c] = 0;
      watch_rise[c] = -1;
      watch_seen[c] = 0;
      set_pulses(c, 40, 400, 20, 300);
    end
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);

    repeat (5) @(posedge clk_fast);
    rst_fast_n = 1'b1;
    repeat (6) @(posedge clk_fast);
    @(posedge clk_core);
    core_in_reset = 1'b0;
    repeat (10) @(posedge clk_fast);

    // Run one scenario alone when asked
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "all";
    if (scenario != "all") begin
      case (scenario)
        "reset_wait": begin
          reset_wait();
          $display("  %0d edges lost in capture, reported by %0d lanes", lost_edges,
                   loss_reports);
          if (max_fill < int'(dut.QUEUE_DEPTH) - 4) begin
            $error("deepest queue %0d never reached the room limit", max_fill);
            errors++;
          end
        end
        "fast_reset": fast_reset_phase();
        "stale_dead_time": stale_dead_time();
        "early_snapshot": early_snapshot();
        default: $fatal(1, "unknown scenario %s", scenario);
      endcase
      if (errors != 0) $fatal(1, "capture test FAILED with %0d errors", errors);
      $display("capture test PASSED: %0d edges checked, worst latency %0d ticks (bound %0d), deepest queue %0d",
               edges_checked, max_latency, CAPTURE_BOUND, max_fill);
      $finish;
    end

    // Copies of the fresh-count flag upset while the coarse count's top bit is set
    fresh_upset_phase();

    // Random snapshots, random dead time, filter off
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) chan_cfg[c].dead_time = dead_time_t'($urandom_range(2, 63));
    run_phase("random snapshots with bubbles", STIM_RANDOM, 3000);

    // One transition per snapshot at every rising and falling position
    set_all(1, MODE_LEADING, 2, 0, 1, 8);
    run_phase("one transition at every position", STIM_SWEEP_ONE, 1024 * 6);

    // Two transitions in one snapshot, pulses and gaps, every pair of positions
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    run_phase("two transitions at every pair of positions", STIM_SWEEP_TWO, 7000);

    // Every fixed delay, eight channels a delay, across the coarse rollover
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      delay_min[c] = c % 8 + 1;
      delay_max[c] = c % 8 + 1;
      set_pulses(c, 40, 200, 20, 200);
    end
    run_phase("tag extension at every delay", STIM_PULSES, 2000);

    // Glitch widths 0, 1, 63 and 64 with pulses just below, at and above the width
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      int g;
      g = (c % 4 == 0) ? 0 : (c % 4 == 1) ? 1 : (c % 4 == 2) ? 63 : 64;
      chan_cfg[c].glitch = glitch_t'(g);
      set_pulses(c, 70, 300, g > 1 ? g - 1 : 1, g + 1);
    end
    run_phase("glitch width boundaries", STIM_PULSES, 3000);

    // Dead time 2 and 63 with pulses at dead_time - 1 and dead_time ticks
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      int d;
      d = (c % 2 == 0) ? 2 : 63;
      chan_cfg[c].dead_time = dead_time_t'(d);
      set_pulses(c, (d - 1) * 32 - 10, d * 32 + 10, 8, 10);
    end
    run_phase("dead time boundaries", STIM_PULSES, 4000);

    // Disabled channels, and enable changed while a pulse is open
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      set_pulses(c, 40, 200, 20, 200);
      if (c % 4 == 1) chan_cfg[c].enable = 1'b0;
      if (c % 4 == 2) chan_cfg[c].mode = MODE_OFF;
    end
    run_phase("disabled channels", STIM_PULSES, 2000);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      chan_cfg[c].enable = 1'(c % 2);
      transitions[c].push_back((tick + 3) * 32 + 7);
    end
    repeat (40) @(posedge clk_fast);
    for (int c = 0; c < CH; c++) begin
      chan_cfg[c].enable = 1'(!chan_cfg[c].enable);
      transitions[c].push_back((tick + 3) * 32 + 9);
    end
    finish_phase("enable changed inside a pulse");

    // DR-2: largest glitch width, delay 8, densest pulses the filters let through
    set_all(1, MODE_PAIRED, 2, 64, 8, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 1, 40, 64, 90);
    run_phase("DR-2 glitch width 64 and delay 8", STIM_PULSES, 3000);

    // Densest traffic with delays that jump between 1 and 8
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 1, 40, 1, 40);
    run_phase("densest traffic, random delays", STIM_PULSES, 3000);
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 40, 52, 8, 14);
    run_phase("pulses every two ticks, random delays", STIM_PULSES, 3000);
    delay_sweep = 1;
    for (int c = 0; c < CH; c++) set_pulses(c, 50, 52, 10, 12);
    run_phase("pulses every two ticks, delays swept 8 to 1 and back", STIM_PULSES, 3000);
    delay_sweep = 0;
    set_all(1, MODE_PAIRED, 2, 64, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 1, 70, 60, 100);
    run_phase("densest traffic, glitch width 64, random delays", STIM_PULSES, 3000);

    // DR-3: ten-tap pulses and gaps inside a period, with bubbles
    bubble_pct = 60;
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    run_phase("DR-3 in-period pulses and gaps", STIM_DR3, 3000);

    // Edges in the last bin, alone or beside an edge elsewhere, with bubbles
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) begin
      delay_min[c] = c % 8 + 1;
      delay_max[c] = c % 8 + 1;
    end
    run_phase("edges in the last bin at every delay", STIM_LAST_BIN, 3000);
    set_all(1, MODE_PAIRED, 2, 2, 1, 8);
    run_phase("edges in the last bin, glitch width 2, random delays", STIM_LAST_BIN, 3000);
    bubble_pct = 30;
    if (last_only_seen == 0) begin
      $error("no snapshot with a lone change of tap 31 was sent");
      errors++;
    end

    // Pulses and gaps that end in the last bin of their own period, at every delay, with
    // bubbles and with tap 31 flipped alone now and then
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    run_phase("pulses and gaps ending in the last bin", STIM_LATE_END, 4000);
    set_all(1, MODE_TRAILING, 2, 3, 1, 8);
    run_phase("pulses and gaps ending in the last bin, glitch width 3", STIM_LATE_END, 3000);
    begin
      int repairs;
      int late;
      repairs = 0;
      late = 0;
      for (int c = 0; c < CH; c++) begin
        repairs += ref_repairs[c];
        late += late_ends[c];
      end
      $display("  %0d pulses and gaps ended in the last bin, %0d level repairs, %0d clean snapshots checked",
               late, repairs, settled_seen);
      if (repairs == 0 || late == 0) begin
        $error("no level repair was exercised");
        errors++;
      end
    end

    // Snapshots of a steady level with isolated bubbles, between wide pulses
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 40, 200, 40, 200);
    run_phase("bubble-only snapshots", STIM_BUBBLES, 3000);
    $display("  %0d lone tap-31 changes and %0d bubble-only snapshots decoded", last_only_seen,
             bubbles_only_seen);
    if (bubbles_only_seen == 0) begin
      $error("no bubble-only snapshot was sent");
      errors++;
    end

    dead_time_reach();

    // Core reset: pulses during the reset are dropped, tracked levels stay right
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 40, 200, 20, 200);
    @(posedge clk_core);
    core_in_reset = 1'b1;
    repeat (20) @(posedge clk_fast);
    run_phase("pulses during a core reset", STIM_PULSES, 1000);
    begin
      int held;
      held = 0;
      for (int c = 0; c < CH; c++) held -= ref_repairs[c];
      run_phase("pulses and gaps ending in the last bin during a core reset", STIM_LATE_END, 1500);
      for (int c = 0; c < CH; c++) held += ref_repairs[c];
      $display("  %0d level repairs during the core reset, none passed on", held);
      if (held == 0) begin
        $error("no level repair was made during the core reset");
        errors++;
      end
    end
    @(posedge clk_core);
    core_in_reset = 1'b0;
    run_phase("pulses after the core reset", STIM_PULSES, 1000);

    // The core drops lanes for three cycles at a time; edges wait in the queues
    fork
      begin : drop_lanes
        forever begin
          repeat ($urandom_range(10, 30)) @(posedge clk_core);
          core_taking <= 1'b0;
          repeat (3) @(posedge clk_core);
          core_taking <= 1'b1;
        end
      end
    join_none
    set_all(1, MODE_PAIRED, 2, 0, 1, 8);
    for (int c = 0; c < CH; c++) set_pulses(c, 10, 60, 20, 200);
    run_phase("pulses while the core drops lanes now and then", STIM_PULSES, 3000);
    disable drop_lanes;
    @(posedge clk_core);
    core_taking <= 1'b1;

    // Fast resets last, because the count restarts at 0
    fast_reset_phase();

    // Every phase above stays within the queues
    if (lost_edges != 0 || loss_reports != 0) begin
      $error("%0d edges lost in capture, reported by %0d lanes", lost_edges, loss_reports);
      errors++;
    end

    if (errors != 0) $fatal(1, "capture test FAILED with %0d errors", errors);
    $display(
        "capture test PASSED: %0d edges checked, worst latency %0d ticks (bound %0d), deepest queue %0d",
        edges_checked, max_latency, CAPTURE_BOUND, max_fill);
    $finish;
  end

endmodule
