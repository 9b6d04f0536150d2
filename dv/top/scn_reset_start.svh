// Windows at the rings' start after a fast-domain reset

  localparam int StartLatency = 300;
  localparam int StartWindow = 250;
  localparam int StartOrphan = 120;
  localparam int StartChannels = 32;
  localparam int StartDead = 2;
  localparam real StartRateMhz = 6.0;
  localparam real StartWidthMinTicks = 1.25;
  localparam real StartWidthMaxTicks = 12.5;
  localparam int StartRounds = 3;
  localparam int StartHoldMin = 10;
  localparam int StartHoldMax = 20;
  localparam int StartBosMin = 60;
  localparam int StartBosMax = 100;
  localparam int StartProbeMin = 237;
  localparam int StartProbeMax = 260;
  localparam int StartFirstKeys = 7;
  localparam int StartWalkOffset = 4000;
  localparam int StartWalkBeforeMin = 3;
  localparam int StartWalkBeforeMax = 7;

  // one planned trigger of a round: window start in the restarted count, its event number
  typedef struct {
    int         start;
    string      label;
    event_num_t number;
    bit         on_time;
  } start_probe_t;

  // pulse placed on a key just after the restart
  typedef struct {
    int channel;
    int key;
    bit paired;
  } start_pulse_t;

  start_probe_t start_probes[$];
  start_pulse_t start_pulses[$];
  int           start_incomplete_seen;
  int           start_complete_seen;
  int           start_early_seen;
  int           start_wrong;

  function automatic edge_mode_e start_mode(int channel);
    case (channel % 3)
      0: return MODE_LEADING;
      1: return MODE_TRAILING;
      default: return MODE_PAIRED;
    endcase
  endfunction

  // nearest value of the wanted parity, kept inside [low, high]
  function automatic int start_parity(int value, int parity, int low, int high);
    if ((value & 1) == (parity & 1)) return value;
    return value + 1 <= high ? value + 1 : value - 1;
  endfunction

  // Queue a message for the core edge that begins period 'target'. It is queued after edge
  // target - 4 and sampled at edge target, so messages can follow on consecutive edges.
  task automatic start_message_at(longint target, bit spill, output event_num_t number,
                                  output bit on_time);
    longint edge_period;
    forever begin
      @(posedge clk_core_i);
      edge_period = period_at($realtime);
      if (edge_period >= target - 4) break;
    end
    on_time = edge_period == target - 4;
    @(negedge clk_core_i);
    number = u_timing.next_number;
    if (spill) u_timing.begin_spill();
    else u_timing.trigger();
  endtask

  // sampling period of a taken trigger, -1 when it was not taken
  function automatic longint start_sampled(event_num_t number);
    int index;
    index = find_trigger(number);
    return index < 0 ? -1 : period_at(u_timing.sent[index].sampled);
  endfunction

  // Pulses keyed at C = 1 to StartFirstKeys on channels of one mode that have no pulse near
  // them. 'period' is the macro period of C = 1, which is the current one.
  function automatic void start_first_pulses(edge_mode_e mode, bit paired);
    int key;
    real rise;
    real width;
    bit clear;
    key = 1;
    for (int c = 0; c < StartChannels && key <= StartFirstKeys; c++) begin
      if (start_mode(c) != mode) continue;
      rise = real'(key - 1) + 0.2 + 0.6 * real'($urandom_range(1000)) / 1000.0;
      width = StartWidthMinTicks + (StartWidthMaxTicks - StartWidthMinTicks) *
          real'($urandom_range(1000)) / 1000.0;

      // leave a channel whose input is high or rises soon, so the pulse is taken whole
      clear = 1'b1;
      foreach (u_macro.pulses[c][i]) begin
        if (u_macro.pulses[c][i].rise < real'(u_macro.period) + rise + width + 4.0) clear = 1'b0;
      end
      if (!clear) continue;
      if (!u_macro.inject(c, rise, width * TickNs)) continue;
      start_pulses.push_back('{channel: c, key: key, paired: paired});
      key++;
    end
  endfunction

  // window starts of one round, in increasing order and on the parity of the core edges
  function automatic void start_plan(int parity, int probe, bit walk);
    int value;
    start_probes.delete();
    value = start_parity(probe, parity, StartProbeMin, StartProbeMax) - StartLatency;
    start_probes.push_back('{start: value, label: "reaches 40 to 63 ticks behind C = 0", number: 0,
                             on_time: 0});
    if (walk) begin
      value = $urandom_range(StartWalkBeforeMax, StartWalkBeforeMin);
      value = -start_parity(value, parity, StartWalkBeforeMin, StartWalkBeforeMax);
      start_probes.push_back('{start: value, label: "starts a few ticks before C = 0", number: 0,
                               on_time: 0});
    end
    value = start_parity(-2, parity, -2, -1);
    if (start_probes[$].start < value - 1)
      start_probes.push_back('{start: value, label: "starts just before C = 0", number: 0,
                               on_time: 0});
    value = start_parity(0, parity, 0, 1);
    start_probes.push_back('{start: value, label: "starts at C = 0 or 1", number: 0, on_time: 0});
    value = start_parity($urandom_range(120, 4), parity, 4, 120);
    start_probes.push_back('{start: value, label: "starts in the first buckets", number: 0,
                             on_time: 0});
    value = start_parity($urandom_range(1500, 300), parity, 300, 1500);
    start_probes.push_back('{start: value, label: "starts well after the reset", number: 0,
                             on_time: 0});
  endfunction

  // One fast reset in mid-traffic, then a begin-of-spill and the planned triggers
  task automatic start_round(int round, int hold, int probe, bit walk);
    realtime fall;
    realtime rise;
    realtime advance;
    longint first_period;
    longint zero;
    longint sampled;
    int bos;
    bit on_time;
    event_num_t number;
    apb_data_t status;

    // background triggers up to the fall, so that requests are pending at the reset
    u_timing.source(0.5, 1);
    wait_ns(6000.0 + $urandom_range(3000));

    // Fall in the first or second fast period of a core cycle, chosen so that the pin rises
    // in alternate phases from round to round. The restarted count then has C = 0 and C = -1
    // on core edges in turn, and the triggers reach both parities of window start.
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    if (((round + hold) & 1) != 0) @(negedge clk_fast_i);
    u_timing.source(0.0, 0);
    rst_fast_ni = 1'b0;
    fall = $realtime;
    repeat (hold) @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    rise = $realtime;

    // the count restarts: C = 1 in the period that begins now
    wait (coarse_tag_o != 0);
    advance = $realtime;
    first_period = period_at(advance);
    zero = first_period - 1;
    start_pulses.delete();
    start_first_pulses(MODE_LEADING, 1'b0);
    if (walk) start_first_pulses(MODE_PAIRED, 1'b1);
    $display("[%0.0f ns] round %0d: fast reset held %0d fast cycles, count restarted %0.1f fast cycles after the pin rose, C = 0 in period %0d, %0d pulses placed on C = 1 to %0d",
             $realtime / 1000.0, round, hold, (advance - rise) / FastPeriod, zero,
             start_pulses.size(), StartFirstKeys);
    check(u_macro.period == first_period,
          $sformatf("round %0d: macro period %0d at the count's advance, expected %0d", round,
                    u_macro.period, first_period));
    while (u_timing.pending() > 0) wait_core(1);

    // valid time again
    bos = start_parity($urandom_range(StartBosMax, StartBosMin), int'(zero & 1), StartBosMin,
                       StartBosMax);
    start_message_at(zero + bos, 1'b1, number, on_time);
    wait_core(4);
    sampled = period_at(u_timing.bos_sampled);
    check(on_time && sampled == zero + bos,
          $sformatf("round %0d: begin-of-spill taken at C = %0d, planned %0d", round,
                    sampled - zero, bos));

    // triggers on the planned window starts
    start_plan(int'(zero & 1), probe, walk);
    foreach (start_probes[i]) begin
      start_message_at(zero + start_probes[i].start + StartLatency, 1'b0, start_probes[i].number,
                       start_probes[i].on_time);
    end
    wait_core(4);
    foreach (start_probes[i]) begin
      sampled = start_sampled(start_probes[i].number);
      start_probes[i].on_time &= sampled == zero + start_probes[i].start + StartLatency;
      $display("[%0.0f ns] round %0d: trigger %0d at C = %0d, window from C = %0d (%0d), %s",
               $realtime / 1000.0, round, start_probes[i].number, sampled - zero,
               (sampled - zero - StartLatency) & 16'hffff, sampled - zero - StartLatency,
               start_probes[i].label);
      check(start_probes[i].on_time,
            $sformatf("round %0d: trigger %0d taken on its planned edge", round,
                      start_probes[i].number));
    end
    u_apb.read_ok(ADDR_STATUS, status);
    check(status[1], $sformatf("round %0d: time valid after the begin-of-spill", round));

    // let the last window close and its event leave
    wait_ns((start_probes[$].start + StartLatency + StartWindow) * TickNs + 3000.0);
    start_expect(round, zero, walk);
  endtask

  // hit of a placed pulse in an event, by channel and time from C = 0
  function automatic bit start_has_hit(int e, int channel, int start, int low, int high);
    int relative;
    for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
      if (u_sink.hits[u_sink.events[e].first_hit+h].channel != channel) continue;
      relative = int'(u_sink.hits[u_sink.events[e].first_hit+h].rel_coarse) + start;
      if (relative >= low && relative <= high) return 1;
    end
    return 0;
  endfunction

  // Check each planned event: windows that start before C = 0 are flagged incomplete, the
  // others carry no data flag and no loss and hold the hits placed just after the restart
  task automatic start_expect(int round, longint zero, bit walk);
    int e;
    int early_hits;
    int placed;
    int found;
    string name;
    foreach (start_probes[i]) begin
      name = $sformatf("round %0d: event %0d, window from C = %0d", round, start_probes[i].number,
                       start_probes[i].start);
      e = -1;
      foreach (u_sink.events[k]) if (u_sink.events[k].number == start_probes[i].number) e = k;
      if (e < 0) begin
        check(0, $sformatf("%s left no event", name));
        start_wrong++;
        continue;
      end

      // hits of the event before C = 0, which only the reset can have left there
      early_hits = 0;
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        if (int'(u_sink.hits[u_sink.events[e].first_hit+h].rel_coarse) + start_probes[i].start < 0)
          early_hits++;
      end
      $display("%s: %0d hits, %0d of them before C = 0, request flags 0x%02h, data flags 0x%02h, loss mask 0x%02h",
               name, u_sink.events[e].hit_count, early_hits, u_sink.events[e].request_flags,
               u_sink.events[e].data_flags, u_sink.events[e].loss_mask);
      if (u_sink.events[e].request_flags != '0) begin
        check(0, $sformatf("%s: request flags 0x%02h", name, u_sink.events[e].request_flags));
        start_wrong++;
        continue;
      end

      if (start_probes[i].start < 0) begin
        start_incomplete_seen++;
        if (!u_sink.events[e].data_flags.incomplete) start_wrong++;
        check(u_sink.events[e].data_flags.incomplete,
              $sformatf("%s, %0d ticks before C = 0, flagged incomplete", name,
                        -start_probes[i].start));

        // paired hits keyed just after the restart and corrected into this window are held
        if (walk && start_probes[i].start > -StartWalkBeforeMax - 1) begin
          placed = 0;
          found = 0;
          foreach (start_pulses[p]) begin
            if (!start_pulses[p].paired) continue;
            if (start_pulses[p].key - int'(REF_WALK_REACH) < start_probes[i].start) continue;
            placed++;
            found += start_has_hit(e, start_pulses[p].channel, start_probes[i].start,
                                   start_pulses[p].key - int'(REF_WALK_REACH), start_pulses[p].key);
          end
          start_early_seen += found;
          check(found == placed,
                $sformatf("%s holds %0d of the %0d paired hits keyed on C = 1 to %0d whose correction cannot take them out of it",
                          name, found, placed, StartFirstKeys));
        end
      end else begin
        start_complete_seen++;
        if (u_sink.events[e].data_flags != '0 || u_sink.events[e].loss_mask != '0) start_wrong++;
        check(u_sink.events[e].data_flags == '0 && u_sink.events[e].loss_mask == '0,
              $sformatf("%s: complete, data flags 0x%02h, loss mask 0x%02h", name,
                        u_sink.events[e].data_flags, u_sink.events[e].loss_mask));

        // the leading hits placed on C = 1 to 7 are in the window that starts at C = 0 or 1
        if (start_probes[i].start <= 1) begin
          placed = 0;
          found = 0;
          foreach (start_pulses[p]) begin
            if (start_pulses[p].paired || start_pulses[p].key < start_probes[i].start) continue;
            placed++;
            found += start_has_hit(e, start_pulses[p].channel, start_probes[i].start,
                                   start_pulses[p].key, start_pulses[p].key);
          end
          check(placed > 0 && found == placed,
                $sformatf("%s holds %0d of the %0d leading hits placed on C = %0d to %0d", name,
                          found, placed, start_probes[i].start > 1 ? start_probes[i].start : 1,
                          StartFirstKeys));
        end
      end
    end
  endtask

  task automatic start_bring_up(bit walk);
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    bring_up(StartLatency, StartWindow, 2047, StartOrphan);
    for (int c = 0; c < StartChannels; c++) begin
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c),
                     chan_word(1, start_mode(c), StartDead, 0) |
                     (apb_data_t'(walk && start_mode(c) == MODE_PAIRED) << CHAN_CFG_WALK_BIT));
    end

    // Load one flat correction a little under 8 ticks, so that a paired hit keyed up to
    // 7 ticks after the restart moves to before C = 0
    if (walk) begin
      foreach (entries[s]) entries[s] = '{offset: StartWalkOffset, slope: 0};
      walk_set_shift(WalkShift);
      walk_load_range(0, StartChannels, entries);
      walk_request_swap(8'h03);
    end
    start_run();
    if (walk) walk_wait_settled(20.0);
    u_macro.width_min_ns = StartWidthMinTicks * TickNs;
    u_macro.width_max_ns = StartWidthMaxTicks * TickNs;
    u_macro.set_rate(0, StartChannels, StartRateMhz);
    u_sink.ready_percent = 100;
    u_sink.keep_hits = 1;
    wait_ns(3000.0);
  endtask

  // Fast resets held StartHoldMin to StartHoldMax fast cycles, or +start_hold, with the
  // window that reaches behind C = 0 at +start_probe or a random C in its range
  task automatic run_reset_start(bit walk);
    int hold;
    int probe;
    int fixed_hold;
    int fixed_probe;
    apb_data_t value;
    longint required_before;
    if (!$value$plusargs("start_hold=%d", fixed_hold)) fixed_hold = 0;
    if (!$value$plusargs("start_probe=%d", fixed_probe)) fixed_probe = 0;
    start_incomplete_seen = 0;
    start_complete_seen = 0;
    start_early_seen = 0;
    start_wrong = 0;
    start_bring_up(walk);
    required_before = u_checker.model.ring_start_events;
    for (int r = 0; r < StartRounds; r++) begin
      if (fixed_hold != 0) hold = fixed_hold;
      else if (r == 0) hold = StartHoldMin;
      else if (r == 1) hold = StartHoldMax;
      else hold = $urandom_range(StartHoldMax, StartHoldMin);
      probe = fixed_probe != 0 ? fixed_probe : $urandom_range(StartProbeMax, StartProbeMin);
      start_round(r + 1, hold, probe, walk);
    end
    u_macro.set_rate(0, StartChannels, 0.0);
    drain(40.0);

    $display("[%0.0f ns] %0d windows from before C = 0 and %0d from C = 0 on checked over %0d resets, %0d wrong; %0d corrected hits keyed after the restart held",
             $realtime / 1000.0, start_incomplete_seen, start_complete_seen, StartRounds,
             start_wrong, start_early_seen);
    check(u_checker.model.ring_start_events - required_before >= start_incomplete_seen,
          $sformatf("the reference model required the incomplete flag of %0d events",
                    u_checker.model.ring_start_events - required_before));
    check(!walk || start_early_seen > 0,
          $sformatf("%0d corrected paired hits keyed after the restart seen in windows before C = 0",
                    start_early_seen));
    read_counter(CNT_EXPIRED, value);
    check(value == 0, $sformatf("EXPIRED %0d, expected 0", value));
  endtask

  task automatic dispatch_reset_start(input string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_start_fast": run_reset_start(1'b0);
      "reset_start_walk": run_reset_start(1'b1);
      default: found = 1'b0;
    endcase
  endtask
