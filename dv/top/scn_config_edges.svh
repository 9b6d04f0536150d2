// Configuration changes between a pulse's edges and at latency changes

  localparam int EdgePulseLatency = 1500;
  localparam int EdgePulseWindow = 1400;
  localparam int EdgePulseOrphan = 1023;
  localparam int EdgePulseReach = 200;
  localparam int EdgePulseOrphanFall = 900;
  localparam int EdgePulseTriggers[2] = '{700, 1100};
  localparam int EdgePulseLead = 1200;
  localparam int EdgePulseBin = 12;

  localparam int AgeoutChannels[4] = '{0, 16, 32, 48};
  localparam int AgeoutSpacing = 4;
  localparam int AgeoutWindow = 50;
  localparam int AgeoutRise = 1000;
  localparam int AgeoutSettle = 2500;
  localparam int AgeoutProbeCycles = 20;
  localparam int AgeoutPastBucket = 10;
  localparam int AgeoutOffsets[5] = '{-2, -1, 0, 1, 2};

  // one pulse of a case and the hit the specification gives it
  typedef struct {
    int         channel;
    edge_mode_e mode_before;
    apb_data_t  word_after;
    int         fall_offset;
    hit_kind_e  kind;
    bit         on_fall;
  } edge_pulse_t;

  longint edge_tick_shift;
  longint edge_coarse_shift;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // measure model ticks and coarse counts against macro periods, once after the reset
  task automatic edge_scales();
    @(negedge clk_fast_i);
    edge_tick_shift = u_checker.tick_now() - u_macro.period;
    edge_coarse_shift = longint'(u_macro.coarse_now) - (u_macro.period - 1);
    $display("[%0.0f ns] model tick = period + %0d, C = period + %0d", $realtime / 1000.0,
             edge_tick_shift, edge_coarse_shift);
  endtask

  function automatic longint edge_coarse(longint period);
    return period + edge_coarse_shift;
  endfunction

  function automatic longint edge_model_tick(longint coarse);
    return coarse - edge_coarse_shift + edge_tick_shift;
  endfunction

  // C of the period that began at the last core edge, read just after that edge
  function automatic longint edge_now();
    return edge_coarse(u_macro.period);
  endfunction

  // Wait for the core edge that begins the period with coarse count 'coarse'. The count must
  // not wrap in a run, so the testbench rebuilds C since the reset without a modulus.
  task automatic edge_wait(longint coarse);
    do after_core_edge(); while (edge_now() < coarse);
    if (edge_now() != coarse)
      check(0, $sformatf("core edge at C = %0d, planned %0d", edge_now(), coarse));
    if (coarse_t'(u_macro.coarse_now + 1) != coarse_t'(edge_now()))
      check(0, $sformatf("coarse_tag_o count %0d does not follow C = %0d", u_macro.coarse_now + 1,
                         edge_now()));
  endtask

  // Copy the shadow configuration with its T at C = 'coarse': a begin-of-spill queued after
  // edge T - 4 is driven at T - 2 and taken at T, and an APPLY started after edge T - 6 is taken
  // at T, the edge that ends the first cycle of its access phase.
  task automatic edge_copy_at(bit by_apply, longint coarse, output longint seen);
    edge_wait(coarse - (by_apply ? 6 : 4));
    if (by_apply) begin
      apply();
      seen = edge_coarse(period_at(u_apb.last_done)) - 2;
    end else begin
      u_timing.begin_spill();
      while (u_timing.pending() > 0) wait_core(1);
      wait_core(2);
      seen = edge_coarse(period_at(u_timing.bos_sampled));
    end
    $display("[%0.0f ns] %s taken at C = %0d, planned %0d", $realtime / 1000.0,
             by_apply ? "CTRL.APPLY" : "begin-of-spill", seen, coarse);
  endtask

  // queue a trigger taken at the edge that begins C = 'coarse', and return its number
  task automatic edge_trigger_at(longint coarse, output event_num_t number);
    edge_wait(coarse - 4);
    number = u_timing.next_number;
    u_timing.trigger();
  endtask

  // event of a trigger number, waiting for it up to 20 us
  task automatic edge_event(event_num_t number, output int index);
    realtime limit;
    limit = $realtime + 20.0e6;
    index = -1;
    while (index < 0) begin
      for (int e = u_sink.events.size() - 1; e >= 0 && index < 0; e--)
        if (!u_sink.events[e].frame && u_sink.events[e].number == number) index = e;
      if (index >= 0 || $realtime > limit) break;
      wait_core(16);
    end
    check(index >= 0, $sformatf("event %0d left", number));
  endtask

  function automatic string edge_flags(int e);
    return $sformatf("request flags 0x%02h, data flags 0x%02h, loss mask 0x%02h",
                     u_sink.events[e].request_flags, u_sink.events[e].data_flags,
                     u_sink.events[e].loss_mask);
  endfunction

  // the model's own test of whether it checks the glitch, dead-time, unpaired and orphan counts
  function automatic bit edge_counters_exact();
    if (u_checker.model.filter_doubt_tick > u_checker.model.counters_cleared_tick) return 0;
    foreach (u_checker.model.channels[c])
      if (u_checker.model.channels[c].soft_since(u_checker.model.counters_cleared_tick)) return 0;
    return 1;
  endfunction

  task automatic edge_counter(counter_e index, string name, longint expected);
    apb_data_t value;
    read_counter(index, value);
    check(longint'(value) == expected, $sformatf("%s %0d, expected %0d", name, value, expected));
  endtask

  //--------------------------------------------------------------------------------------
  // A pulse reconfigured between its edges
  //--------------------------------------------------------------------------------------

  // The pulses of a case. Every pulse rises EdgePulseReach ticks before the copy's T.
  function automatic void edge_pulse_case(string name, ref edge_pulse_t pulses[$]);
    pulses.delete();
    case (name)
      "trailing": begin
        pulses.push_back('{0, MODE_TRAILING, chan_word(0, MODE_TRAILING, 2, 0), EdgePulseReach,
                           KIND_TRAILING, 1});
        pulses.push_back('{1, MODE_TRAILING, chan_word(1, MODE_LEADING, 2, 0), EdgePulseReach,
                           KIND_TRAILING, 1});
        pulses.push_back('{2, MODE_TRAILING, chan_word(1, MODE_PAIRED, 2, 0), EdgePulseReach,
                           KIND_TRAILING, 1});
      end
      "leading_trailing":
        pulses.push_back('{0, MODE_LEADING, chan_word(1, MODE_TRAILING, 2, 0), EdgePulseReach,
                           KIND_LEADING, 0});
      "leading_paired":
        pulses.push_back('{0, MODE_LEADING, chan_word(1, MODE_PAIRED, 2, 0), EdgePulseReach,
                           KIND_LEADING, 0});
      "orphan_trailing":
        pulses.push_back('{0, MODE_PAIRED, chan_word(1, MODE_TRAILING, 2, 0), EdgePulseOrphanFall,
                           KIND_ORPHAN, 0});
      default: check(0, $sformatf("unknown edge case %s", name));
    endcase
  endfunction

  // Channels in their first mode, a pulse on each channel from EdgePulseReach ticks before the
  // copy's T to its fall, the new CHAN_CFG copied at T by a begin-of-spill or by CTRL.APPLY
  // outside a spill, and two triggers whose windows cover both edges. The spec takes enable
  // and mode at the rising edge, so every hit, flag and counter follows the first mode.
  task automatic run_edge_pulse();
    string name;
    string copy;
    bit by_apply;
    edge_pulse_t pulses[$];
    longint start;
    longint copy_at;
    longint seen_at;
    longint rise[$];
    longint fall[$];
    longint unpaired;
    longint orphans;
    event_num_t numbers[2];
    apb_data_t value;
    if (!$value$plusargs("edge_case=%s", name)) name = "trailing";
    if (!$value$plusargs("copy=%s", copy)) copy = "bos";
    by_apply = copy == "apply";
    edge_pulse_case(name, pulses);
    $display("pulse reconfigured between its edges: case %s, copy by %s", name,
             by_apply ? "CTRL.APPLY outside a spill" : "begin-of-spill");

    // first modes, a spill open, or closed again for an APPLY
    bring_up(EdgePulseLatency, EdgePulseWindow, 2047, EdgePulseOrphan);
    foreach (pulses[i]) set_channels(pulses[i].channel, 1, 1, pulses[i].mode_before, 2, 0);
    start_run();
    if (by_apply) begin
      u_timing.end_spill();
      wait_core(16);
    end
    u_sink.keep_hits = 1;
    edge_scales();

    // The first copy changes the orphan timeout, which the model leaves open on every channel
    // until its next pulse, so each channel gets a short one before the clear
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (!u_macro.inject(c, 100.0 + bin_middle(c, EdgePulseBin), 10.0))
        check(0, $sformatf("warm-up pulse on channel %0d placed", c));
    wait_ns(400.0 * TickNs);
    u_apb.write_ok(ADDR_CTRL, apb_data_t'(1) << CTRL_CLEAR_COUNTERS);

    // shadow CHAN_CFG of the case, written before the copy
    foreach (pulses[i]) begin
      u_apb.write_ok(chan_addr(ADDR_CHAN_CFG, pulses[i].channel), pulses[i].word_after);
      $display("[%0.0f ns] channel %0d: %s now, shadow CHAN_CFG 0x%08h", $realtime / 1000.0,
               pulses[i].channel, pulses[i].mode_before.name(), pulses[i].word_after);
    end

    // pulses around the planned T of the copy
    after_core_edge();
    start = edge_now();
    copy_at = start + EdgePulseLead;
    foreach (pulses[i]) begin
      real delay;
      rise.push_back(copy_at - EdgePulseReach);
      fall.push_back(copy_at + pulses[i].fall_offset);
      delay = real'(rise[i] - edge_coarse(u_macro.period)) + bin_middle(pulses[i].channel, EdgePulseBin);
      check(u_macro.inject(pulses[i].channel, delay, real'(fall[i] - rise[i]) * TickNs),
            $sformatf("channel %0d: pulse from C = %0d to %0d placed", pulses[i].channel, rise[i],
                      fall[i]));
    end
    edge_copy_at(by_apply, copy_at, seen_at);
    check(seen_at == copy_at, $sformatf("copy taken at C = %0d, planned %0d", seen_at, copy_at));
    foreach (pulses[i]) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_CFG_ACTIVE, pulses[i].channel), value);
      check(value == pulses[i].word_after,
            $sformatf("channel %0d: active CHAN_CFG 0x%08h after the copy", pulses[i].channel, value));
    end

    // triggers whose windows hold both edges of every pulse
    for (int k = 0; k < 2; k++) begin
      edge_trigger_at(copy_at + EdgePulseTriggers[k], numbers[k]);
      $display("[%0.0f ns] trigger %0d at C = %0d, window from C = %0d for %0d ticks",
               $realtime / 1000.0, numbers[k], copy_at + EdgePulseTriggers[k],
               copy_at + EdgePulseTriggers[k] - EdgePulseLatency, EdgePulseWindow);
    end

    // every hit of the two events against the first mode of its pulse
    foreach (numbers[k]) begin
      int e;
      longint window_start;
      window_start = copy_at + EdgePulseTriggers[k] - EdgePulseLatency;
      edge_event(numbers[k], e);
      if (e < 0) continue;
      $display("[%0.0f ns] event %0d: %0d hits, %s", $realtime / 1000.0, numbers[k],
               u_sink.events[e].hit_count, edge_flags(e));
      for (int h = 0; h < u_sink.events[e].hit_count; h++)
        $display("  hit channel %0d kind %s at C = %0d", u_sink.hits[u_sink.events[e].first_hit+h].channel,
                 u_sink.hits[u_sink.events[e].first_hit+h].kind.name(),
                 window_start + u_sink.hits[u_sink.events[e].first_hit+h].rel_coarse);
      check(u_sink.events[e].request_flags == '0 && u_sink.events[e].data_flags == '0 &&
            u_sink.events[e].loss_mask == '0, $sformatf("event %0d: %s, expected none",
                                                        numbers[k], edge_flags(e)));
      check(u_sink.events[e].hit_count == pulses.size(),
            $sformatf("event %0d: %0d hits, expected %0d", numbers[k], u_sink.events[e].hit_count,
                      pulses.size()));
      foreach (pulses[i]) begin
        longint key;
        int found;
        key = pulses[i].on_fall ? fall[i] : rise[i];
        found = 0;
        for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
          if (int'(u_sink.hits[u_sink.events[e].first_hit+h].channel) == pulses[i].channel &&
              u_sink.hits[u_sink.events[e].first_hit+h].kind == pulses[i].kind &&
              longint'(u_sink.hits[u_sink.events[e].first_hit+h].rel_coarse) == key - window_start)
            found++;
        end
        check(found == 1, $sformatf("event %0d: channel %0d %s hit at C = %0d seen %0d times, expected once",
                                    numbers[k], pulses[i].channel, pulses[i].kind.name(), key, found));
      end
    end

    // counters since the clear, which the model checks as well
    unpaired = 0;
    orphans = 0;
    foreach (pulses[i]) begin
      if (pulses[i].kind == KIND_ORPHAN) begin
        unpaired++;
        orphans++;
      end
    end
    wait_core(32);
    edge_counter(CNT_UNPAIRED_TRAILING, "UNPAIRED_TRAILING", unpaired);
    edge_counter(CNT_ORPHANS, "ORPHANS", orphans);
    edge_counter(CNT_GLITCHES, "GLITCHES", 0);
    edge_counter(CNT_DEAD_TIME_DROPS, "DEAD_TIME_DROPS", 0);

    // the model decided both edges of every pulse and the counters exactly
    foreach (pulses[i])
      check(!u_checker.model.soft_key(pulses[i].channel, edge_model_tick(rise[i])) &&
            !u_checker.model.soft_key(pulses[i].channel, edge_model_tick(fall[i])),
            $sformatf("channel %0d: the model holds both edges of its pulse as certain",
                      pulses[i].channel));
    check(edge_counters_exact(), "the model checks the filter counters exactly");
    drain(20.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Age-out at a latency increase
  //--------------------------------------------------------------------------------------

  // pulses every AgeoutSpacing ticks on each channel from C = 'from' to 'to'
  task automatic ageout_pulses(longint from, longint to);
    longint base;
    base = edge_coarse(u_macro.period);
    for (int i = 0; i < 4; i++) begin
      for (longint key = from; key < to; key += AgeoutSpacing) begin
        if (!u_macro.inject(AgeoutChannels[i],
                            real'(key - base) + bin_middle(AgeoutChannels[i], EdgePulseBin),
                            1.5 * TickNs))
          check(0, $sformatf("pulse on channel %0d at C = %0d placed", AgeoutChannels[i], key));
      end
    end
  endtask

  // Check the event of a request after the increase against the bound that the spec gives.
  // Bucket k is freed only once B has passed it, B >= 64k + 64, and B is highest at the edge
  // before the new latency takes effect.
  task automatic ageout_check(event_num_t number, longint window_start, longint window_end,
                              longint first_key, string label);
    int e;
    int expected[longint];
    int missing;
    int extra;
    int older;
    int wrong;
    edge_event(number, e);
    if (e < 0) return;
    for (int r = first_rise(window_start - edge_coarse_shift);
         r < u_macro.rise_log.size() && edge_coarse(u_macro.rise_log[r].period) < window_end; r++) begin
      if (edge_coarse(u_macro.rise_log[r].period) >= first_key)
        expected[longint'(u_macro.rise_log[r].channel) * 65536 + edge_coarse(u_macro.rise_log[r].period) - window_start] = 1;
    end
    missing = expected.size();
    extra = 0;
    older = 0;
    wrong = 0;
    for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
      longint relative;
      longint key;
      relative = longint'(u_sink.hits[u_sink.events[e].first_hit+h].rel_coarse);
      key = longint'(u_sink.hits[u_sink.events[e].first_hit+h].channel) * 65536 + relative;
      if (u_sink.hits[u_sink.events[e].first_hit+h].kind != KIND_LEADING) wrong++;
      if (window_start + relative < first_key) older++;
      else if (expected.exists(key) && expected[key] == 1) begin
        expected[key] = 0;
        missing--;
      end else extra++;
    end
    $display("[%0.0f ns] %s: event %0d, %0d hits, %s; from C = %0d expected %0d, missing %0d, extra %0d; %0d hits before it",
             $realtime / 1000.0, label, number, u_sink.events[e].hit_count, edge_flags(e), first_key,
             expected.size(), missing, extra, older);
    if (missing > 0) begin
      longint first_missing;
      first_missing = window_end;
      foreach (expected[k]) if (expected[k] == 1 && window_start + k % 65536 < first_missing)
        first_missing = window_start + k % 65536;
      $display("  first missing hit keyed at C = %0d", first_missing);
    end
    check(u_sink.events[e].data_flags.incomplete && !u_sink.events[e].data_flags.expired &&
          !u_sink.events[e].data_flags.truncated && u_sink.events[e].loss_mask == '0 &&
          u_sink.events[e].request_flags == '0,
          $sformatf("%s: %s, expected incomplete alone", label, edge_flags(e)));
    check(expected.size() > 0 && missing == 0 && extra == 0 && wrong == 0,
          $sformatf("%s: every hit keyed from C = %0d to %0d present once (%0d missing, %0d extra, %0d of another kind)",
                    label, first_key, window_end - 1, missing, extra, wrong));
  endtask

  // LATENCY raised by 1,000 at the core edge n whose C(n) - L0 - 16 starts bucket b, and at
  // edges a few cycles either side, by CTRL.APPLY outside a spill or by a begin-of-spill taken
  // at n - 1. A trigger 20 core cycles later opens a window from freed buckets to 10 ticks past
  // 64b, which must hold every hit from the first bucket that B had not passed.
  task automatic run_edge_ageout();
    string copy;
    bit by_apply;
    int low;
    int high;
    longint now;
    longint bucket;
    longint change;
    longint seen_at;
    longint model_at;
    longint bound;
    longint probe;
    longint window_start;
    longint window_end;
    event_num_t number;
    if (!$value$plusargs("copy=%s", copy)) copy = "apply";
    by_apply = copy == "apply";

    // Core edges carry C of one parity, so L0 takes that parity and C(n) - L0 - 16 can be 64b
    reset_all();
    edge_scales();
    after_core_edge();
    low = (edge_now() % 2 == 1) ? 635 : 636;
    high = low + AgeoutRise;
    $display("latency %0d raised to %0d by %s, core edges at C of parity %0d", low, high,
             by_apply ? "CTRL.APPLY outside a spill" : "begin-of-spill", edge_now() % 2);
    configure(low, AgeoutWindow);
    for (int i = 0; i < 4; i++) set_channels(AgeoutChannels[i], 1, 1, MODE_LEADING, 2, 0);
    start_run();
    if (by_apply) begin
      u_timing.end_spill();
      wait_core(16);
    end
    u_sink.keep_hits = 1;
    u_macro.log_rises = 1;

    for (int round = 0; round < 5; round++) begin
      string label;
      label = $sformatf("offset %0d", AgeoutOffsets[round]);

      // plan the change past AgeoutSettle ticks of traffic at L0
      after_core_edge();
      now = edge_now();
      bucket = (now + AgeoutSettle + 200 - low - 16 + 63) / 64;
      change = 64 * bucket + low + 16 + 2 * AgeoutOffsets[round];
      probe = change + 2 * AgeoutProbeCycles;
      window_start = probe - high;
      window_end = 64 * bucket + AgeoutPastBucket;
      bound = change - 2 - low - 16;
      ageout_pulses(now + 8, probe + 64);
      u_apb.write_ok(ADDR_LATENCY, apb_data_t'(high));
      u_apb.write_ok(ADDR_WINDOW, apb_data_t'(window_end - window_start));
      $display("[%0.0f ns] %s: latency %0d from C = %0d, bucket b = %0d from C = %0d, trigger at C = %0d with window %0d",
               $realtime / 1000.0, label, high, change, bucket, 64 * bucket, probe,
               window_end - window_start);

      // triggers at L0 with window 50, done well before the change
      for (longint t = now + 600; t < change - 600; t += 600) begin
        edge_trigger_at(t, number);
        $display("[%0.0f ns] %s: trigger %0d at C = %0d", $realtime / 1000.0, label, number, t);
      end

      // the change, aimed at its edge and checked against the model
      edge_copy_at(by_apply, by_apply ? change : change - 2, seen_at);
      if (!by_apply) seen_at += 2;
      model_at = u_checker.model.latency_ticks[$] - edge_tick_shift + edge_coarse_shift;
      check(seen_at == change && model_at == change && u_checker.model.latency_values[$] == high,
            $sformatf("%s: latency %0d active from the edge at C = %0d (model %0d), planned %0d",
                      label, u_checker.model.latency_values[$], seen_at, model_at, change));
      $display("[%0.0f ns] %s: B reached C = %0d at the edge before, past buckets up to %0d",
               $realtime / 1000.0, label, bound, bound / 64 - 1);

      edge_trigger_at(probe, number);
      $display("[%0.0f ns] %s: trigger %0d at C = %0d, window C = %0d to %0d", $realtime / 1000.0,
               label, number, probe, window_start, window_end - 1);
      ageout_check(number, window_start, window_end, 64 * (bound / 64), label);

      // back to L0, by the same kind of copy
      wait_core(8);
      u_apb.write_ok(ADDR_LATENCY, apb_data_t'(low));
      u_apb.write_ok(ADDR_WINDOW, apb_data_t'(AgeoutWindow));
      if (by_apply) apply();
      else begin_spill();
      $display("[%0.0f ns] %s: latency %0d again", $realtime / 1000.0, label, low);
    end
    wait_ns(2000.0);
    drain(20.0);
  endtask

  // Scenario dispatch
  task automatic dispatch_config_edges(input string name, output bit found);
    found = 1'b1;
    case (name)
      "edge_pulse": run_edge_pulse();
      "edge_ageout": run_edge_ageout();
      default: found = 1'b0;
    endcase
  endtask
