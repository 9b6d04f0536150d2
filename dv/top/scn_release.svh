// Ring double-bit error and busy hysteresis scenarios

  localparam int ReleaseEccLatency = 2000;
  localparam int ReleaseEccWindow = 300;
  localparam int ReleaseEccChannels = 4;
  localparam int ReleaseBurstHits = 10;

  // busy thresholds at reset and their limits: trigger FIFO, fragment FIFO, readout FIFO
  localparam int ReleaseTriggerHigh = rbt_ref_regs_pkg::SPEC_BUSY_HIGH[0];
  localparam int ReleaseTriggerLow = rbt_ref_regs_pkg::SPEC_BUSY_LOW[0];
  localparam int ReleaseTriggerDepth = rbt_ref_regs_pkg::SPEC_BUSY_LIMIT[0];
  localparam int ReleaseFragmentLimit = rbt_ref_regs_pkg::SPEC_BUSY_LIMIT[1];
  localparam int ReleaseReadoutHigh = rbt_ref_regs_pkg::SPEC_BUSY_HIGH[2];
  localparam int ReleaseReadoutLow = rbt_ref_regs_pkg::SPEC_BUSY_LOW[2];
  localparam int ReleaseReadoutLimit = rbt_ref_regs_pkg::SPEC_BUSY_LIMIT[2];

  localparam int ReleaseReadoutEvents = 80;
  localparam int ReleaseReadoutGap = 60;
  localparam int ReleaseTriggerLimit = 700;
  localparam int ReleaseTriggerGap = 32;
  localparam int ReleaseLostTriggers = 5;

  // Hits of a group whose ring words took a double-bit error. Every hit of the group keyed in
  // the span was written before the error, and the group is quiet from the burst to the error.
  typedef struct {
    int     group;
    longint first_period;
    longint last_period;
    bit     during_read;
  } release_span_t;

  release_span_t release_spans[$];

  // busy_o seen half a core period after each edge
  bit      release_busy_level = 1'b1;
  int      release_busy_rises;
  int      release_busy_falls;
  realtime release_busy_rose;
  realtime release_busy_fell;

  always @(negedge clk_core_i) begin
    if (rst_core_ni === 1'b1 && busy_o === 1'b1 && !release_busy_level) begin
      release_busy_rises++;
      release_busy_rose = $realtime - CorePeriod / 2;
    end
    if (rst_core_ni === 1'b1 && busy_o === 1'b0 && release_busy_level) begin
      release_busy_falls++;
      release_busy_fell = $realtime - CorePeriod / 2;
    end
    release_busy_level = busy_o === 1'b1;
  end

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // ring RAM of a group, -1 when none is registered
  function automatic int release_ring(int group);
    foreach (ram_paths[i]) begin
      if (path_has(ram_paths[i], $sformatf("gen_group[%0d].", group)) &&
          path_has(ram_paths[i], "u_l1_buffer.u_ring.")) return i;
    end
    return -1;
  endfunction

  // span of a rising edge of a channel, -1 when it lies in none
  function automatic int release_span_of(int channel, longint period);
    foreach (release_spans[s]) begin
      if (channel / GROUP_CHANNELS == release_spans[s].group &&
          period >= release_spans[s].first_period && period <= release_spans[s].last_period)
        return s;
    end
    return -1;
  endfunction

  // The doc's busy rule for one fill: raise above high, release at or below low
  function automatic bit release_busy_next(bit state, int fill, int high, int low);
    return state ? fill > low : fill > high;
  endfunction

  function automatic apb_data_t release_busy_word(int high, int low);
    return apb_data_t'((high << 16) | low);
  endfunction

  // one trigger, then a settled busy_o after a gap
  task automatic release_trigger(int gap, output realtime sampled, output bit busy_taken,
                                 output bit busy_after);
    u_timing.trigger();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    sampled = u_timing.sent[u_timing.sent.size()-1].sampled;
    busy_taken = release_busy_level;
    wait_core(gap);
    busy_after = busy_o;
  endtask

  // ready high for one core cycle, so at most one word leaves; returns the handshake edge
  task automatic release_one_word(output realtime taken, output bit moved);
    longint words_before;
    words_before = u_sink.words;
    @(negedge clk_core_i);
    u_sink.hold_low = 0;
    @(negedge clk_core_i);
    u_sink.hold_low = 1;
    @(posedge clk_core_i);
    taken = $realtime;
    #1;
    moved = u_sink.words != words_before;
  endtask

  // words one at a time until one more event has left
  task automatic release_one_event(output realtime last_taken);
    int events_before;
    bit moved;
    int tries;
    events_before = u_sink.events.size();
    tries = 0;
    while (u_sink.events.size() == events_before && tries < 4096) begin
      release_one_word(last_taken, moved);
      tries++;
    end
    if (u_sink.events.size() == events_before)
      check(0, $sformatf("no event left after %0d single-word cycles", tries));
  endtask

  //--------------------------------------------------------------------------------------
  // Double-bit errors in level-1 rings
  //--------------------------------------------------------------------------------------

  // Quiet a group, put a burst of hits into the next window, corrupt every ring word with two
  // bits before the trigger or just after it, and resume the group's traffic
  task automatic release_ecc_round(int group, bit during_read, output int burst);
    int      target;
    int      channel;
    longint  first;
    longint  last;
    longint  trigger_at;
    target = release_ring(group);
    u_macro.set_rate(GROUP_CHANNELS * group, ReleaseEccChannels, 0.0);
    wait_ns(1200.0);

    // burst inside the window, round robin so that no channel meets its dead time
    first = u_macro.period;
    burst = 0;
    for (int k = 0; k < ReleaseBurstHits; k++) begin
      channel = GROUP_CHANNELS * group + k % ReleaseEccChannels;
      burst += u_macro.inject(channel, 20.0 + 15.0 * k + $urandom_range(5),
                              3.0 + $urandom_range(12));
    end
    trigger_at = first + ReleaseEccLatency - 40;

    // corrupt once the burst is written, or once the trigger is taken
    if (!during_read) begin
      wait_ns(1300.0 + 200.0 * TickNs);
      last = u_macro.period;
      upset_words(target, 0, $urandom, 1, 1);
    end
    while (u_macro.period < trigger_at) @(posedge clk_fast_i);
    u_timing.trigger();
    if (during_read) begin
      while (u_timing.pending() > 0) wait_core(1);
      wait_core($urandom_range(1, 30));
      last = u_macro.period;
      upset_words(target, 0, $urandom, 1, 1);
    end
    release_spans.push_back('{group, first - 1100, last, during_read});
    $display("[%0.0f ns] group %0d: %0d burst hits, ring corrupted %s the trigger",
             $realtime / 1000.0, group, burst, during_read ? "after" : "before");
    u_macro.set_rate(GROUP_CHANNELS * group, ReleaseEccChannels, 2.0);

    // three more windows past the burst, where the group is quiet and the others are not
    for (int k = 0; k < 3; k++) begin
      while (u_macro.period < trigger_at + 350 + 250 * k) @(posedge clk_fast_i);
      u_timing.trigger();
    end
  endtask

  // Every hit against the delivered rising edges: a corrupted hit is never sent and its event is
  // flagged, every other hit is sent once, and no event is flagged without a dropped hit
  task automatic release_ecc_compare(output int dropped, output int events_hit,
                                     output int counted);
    int trigger;
    longint start;
    int key;
    int span;
    int clean[int];
    int corrupted[int];
    bit read_race[int];
    int missing;
    int extra;
    int sent_corrupted;
    int flagged_clean;
    int unflagged;
    int event_dropped;
    dropped = 0;
    events_hit = 0;
    counted = 0;
    missing = 0;
    extra = 0;
    sent_corrupted = 0;
    flagged_clean = 0;
    unflagged = 0;
    foreach (u_sink.events[e]) begin
      if (u_sink.events[e].request_flags.lost) continue;
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      counted++;
      start = period_at(u_timing.sent[trigger].sampled) - longint'(ReleaseEccLatency);
      clean.delete();
      corrupted.delete();
      read_race.delete();

      // expected hits, split by the spans
      for (int rise = first_rise(start);
           rise < u_macro.rise_log.size() &&
           u_macro.rise_log[rise].period < start + longint'(u_sink.events[e].window_len);
           rise++) begin
        key = int'(u_macro.rise_log[rise].channel) * 4096 +
            int'(u_macro.rise_log[rise].period - start);
        span = release_span_of(u_macro.rise_log[rise].channel, u_macro.rise_log[rise].period);
        if (span < 0) begin
          clean[key] = clean.exists(key) ? clean[key] + 1 : 1;
        end else begin
          corrupted[key] = corrupted.exists(key) ? corrupted[key] + 1 : 1;
          read_race[key] = release_spans[span].during_read;
        end
      end

      // seen hits
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = int'(u_sink.hits[u_sink.events[e].first_hit + h].channel) * 4096 +
            int'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (clean.exists(key) && clean[key] > 0) begin
          clean[key]--;
        end else if (corrupted.exists(key) && corrupted[key] > 0) begin
          corrupted[key]--;
          if (!read_race[key]) begin
            sent_corrupted++;
            $display("  event %0d: hit channel %0d time %0d sent from a corrupted ring word",
                     u_sink.events[e].number, key / 4096, key % 4096);
          end
        end else begin
          extra++;
          $display("  event %0d: unexpected hit channel %0d time %0d", u_sink.events[e].number,
                   key / 4096, key % 4096);
        end
      end

      // what is left was dropped
      event_dropped = 0;
      foreach (clean[k]) begin
        missing += clean[k];
        if (clean[k] > 0)
          $display("  event %0d: hit channel %0d time %0d missing", u_sink.events[e].number,
                   k / 4096, k % 4096);
      end
      foreach (corrupted[k]) event_dropped += corrupted[k];
      dropped += event_dropped;
      if (corrupted.size() > 0)
        $display("  event %0d: %0d of %0d corrupted hits dropped, ecc_error %0d",
                 u_sink.events[e].number, event_dropped, corrupted.size(),
                 u_sink.events[e].data_flags.ecc_error);
      if (event_dropped > 0) begin
        events_hit++;
        if (!u_sink.events[e].data_flags.ecc_error) begin
          unflagged++;
          $display("  event %0d: %0d hits dropped without ecc_error", u_sink.events[e].number,
                   event_dropped);
        end
      end else if (u_sink.events[e].data_flags.ecc_error) begin
        flagged_clean++;
        $display("  event %0d: ecc_error with no corrupted hit in its window",
                 u_sink.events[e].number);
      end
    end
    check(missing == 0 && extra == 0,
          $sformatf("hits outside the corrupted words all sent once (%0d missing, %0d extra)",
                    missing, extra));
    check(sent_corrupted == 0,
          $sformatf("no hit sent from a word corrupted before its trigger (%0d sent)",
                    sent_corrupted));
    check(unflagged == 0, $sformatf("every event that lost a hit flagged ecc_error (%0d not)",
                                    unflagged));
    check(flagged_clean == 0,
          $sformatf("ecc_error only on events that lost a hit (%0d others)", flagged_clean));
  endtask

  // Double-bit errors in every group's ring while triggers read it, then compare
  task automatic run_release_ecc_double_ring();
    apb_data_t value;
    int order[];
    int burst;
    int dropped;
    int events_hit;
    int counted;
    int rounds;
    bring_up(ReleaseEccLatency, ReleaseEccWindow);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int k = 0; k < ReleaseEccChannels; k++) begin
        set_channels(GROUP_CHANNELS * g + k, 1, 1, k % 2 ? MODE_LEADING : MODE_PAIRED, 2, 0);
      end
    end
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    u_sink.ready_percent = 90;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check(release_ring(g) >= 0, $sformatf("ring RAM of group %0d found", g));
      u_macro.set_rate(GROUP_CHANNELS * g, ReleaseEccChannels, 2.0);
    end
    wait_ns(4000.0);

    // every group once with the error before its trigger, then four with it during the read
    order = new[NUM_GROUPS];
    foreach (order[g]) order[g] = g;
    order.shuffle();
    rounds = 0;
    foreach (order[i]) begin
      release_ecc_round(order[i], 0, burst);
      rounds++;
    end
    order.shuffle();
    for (int i = 0; i < 4; i++) begin
      release_ecc_round(order[i], 1, burst);
      rounds++;
    end
    wait_ns(4000.0);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      u_macro.set_rate(GROUP_CHANNELS * g, ReleaseEccChannels, 0.0);
    end
    drain(40.0);

    // hits, flags and counters
    release_ecc_compare(dropped, events_hit, counted);
    $display("  %0d rounds, %0d events compared, %0d corrupted hits dropped in %0d events",
             rounds, counted, dropped, events_hit);
    check(u_sink.lost_events == 0, $sformatf("%0d events lost", u_sink.lost_events));
    check(events_hit >= NUM_GROUPS,
          $sformatf("%0d events lost corrupted hits, at least %0d expected", events_hit,
                    NUM_GROUPS));
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    check(value == apb_data_t'(dropped),
          $sformatf("ECC_UNCORRECTABLE %0d, %0d corrupted hits read", value, dropped));
    read_counter(CNT_ECC_CORRECTED, value);
    check(value == 0, $sformatf("ECC_CORRECTED %0d after double-bit errors only", value));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[7], "sticky ecc_uncorrectable set");
    check(!value[6], "sticky ecc_corrected clear");
  endtask

  //--------------------------------------------------------------------------------------
  // Busy with hysteresis
  //--------------------------------------------------------------------------------------

  // Readout FIFO: empty events of three words under a full stall, then words one at a time
  task automatic release_busy_readout();
    realtime sampled[ReleaseReadoutEvents+1];
    realtime taken;
    realtime crossing;
    bit busy_taken;
    bit busy_after;
    bit expected;
    bit moved;
    int wrong;
    int rises;
    int falls;
    int fill;
    int first_high;
    apb_data_t value;

    // fill by three words per trigger
    $display("[%0.0f ns] readout: output stalled, %0d empty events", $realtime / 1000.0,
             ReleaseReadoutEvents);
    u_sink.hold_low = 1;
    wait_core(8);
    rises = release_busy_rises;
    falls = release_busy_falls;
    expected = 0;
    wrong = 0;
    first_high = 0;
    for (int n = 1; n <= ReleaseReadoutEvents; n++) begin
      release_trigger(ReleaseReadoutGap, sampled[n], busy_taken, busy_after);
      expected = release_busy_next(expected, 3 * n, ReleaseReadoutHigh, ReleaseReadoutLow);
      if (busy_after && first_high == 0) first_high = n;
      if (busy_after != expected) begin
        wrong++;
        $display("  trigger %0d: readout fill %0d, busy_o %0d, expected %0d", n, 3 * n,
                 busy_after, expected);
      end
      if (n % 20 == 0)
        $display("[%0.0f ns] readout: %0d events held, busy_o %0d", $realtime / 1000.0, n,
                 busy_after);
    end
    check(wrong == 0 && first_high == ReleaseReadoutHigh / 3 + 1,
          $sformatf("busy_o rose with event %0d, fill %0d over high %0d (%0d triggers wrong)",
                    first_high, 3 * first_high, ReleaseReadoutHigh, wrong));
    check(release_busy_rises == rises + 1 && release_busy_falls == falls,
          $sformatf("busy_o rose once and held under a stall (%0d rises, %0d falls)",
                    release_busy_rises - rises, release_busy_falls - falls));
    if (first_high > 0) begin
      $display("  busy_o rose %0.0f core cycles after trigger %0d was taken",
               (release_busy_rose - sampled[first_high]) / CorePeriod, first_high);
      check(release_busy_rose > sampled[first_high], "busy_o rose after the crossing trigger");
    end
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[2], $sformatf("STATUS.busy set under the stall (0x%08h)", value));

    // drain a word at a time; busy_o must hold until the fill reaches the low threshold
    $display("[%0.0f ns] readout: words one at a time", $realtime / 1000.0);
    rises = release_busy_rises;
    falls = release_busy_falls;
    fill = 3 * ReleaseReadoutEvents;
    crossing = 0;
    wrong = 0;
    while (fill > 0) begin
      release_one_word(taken, moved);
      if (!moved) begin
        check(0, $sformatf("no word left with %0d words held", fill));
        break;
      end
      fill--;
      if (fill == ReleaseReadoutLow) crossing = taken;
      wait_core(5);
      if (fill > ReleaseReadoutLow && !busy_o) wrong++;
      if (fill <= ReleaseReadoutLow && busy_o) wrong++;
    end
    check(wrong == 0 && release_busy_falls == falls + 1 && release_busy_rises == rises,
          $sformatf("busy_o held over low %0d and fell once (%0d samples wrong, %0d falls)",
                    ReleaseReadoutLow, wrong, release_busy_falls - falls));
    if (crossing > 0) begin
      $display("  busy_o fell %0.0f core cycles after the word that left %0d held",
               (release_busy_fell - crossing) / CorePeriod, ReleaseReadoutLow);
      check(release_busy_fell >= crossing && release_busy_fell - crossing <= 3 * CorePeriod + 1,
            "busy_o fell within three core cycles of the fill reaching the low threshold");
    end
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[2], $sformatf("STATUS.busy clear after the drain (0x%08h)", value));
  endtask

  // Trigger FIFO alone: the other fills can never pass their thresholds, so busy_o follows
  // the trigger FIFO, which holds 32 requests
  task automatic release_busy_trigger();
    realtime sampled[$];
    bit busy_taken[$];
    bit busy_after[$];
    realtime moment;
    realtime last_taken;
    bit taken_level;
    bit after_level;
    apb_data_t value;
    int first_lost;
    int first_high;
    int lost_seen;
    int lost_low;
    int wrong;
    int falls;
    int fill;
    int trigger;
    bit expected;
    int fell_at;

    $display("[%0.0f ns] trigger FIFO: thresholds %0d/%0d, fragment 64/64, readout 256/256",
             $realtime / 1000.0, ReleaseTriggerHigh, ReleaseTriggerLow);
    u_timing.end_spill();
    wait_core(12);
    u_apb.write_ok(ADDR_BUSY_TRIGGER, release_busy_word(ReleaseTriggerHigh, ReleaseTriggerLow));
    u_apb.write_ok(ADDR_BUSY_FRAGMENT,
                   release_busy_word(ReleaseFragmentLimit, ReleaseFragmentLimit));
    u_apb.write_ok(ADDR_BUSY_READOUT, release_busy_word(ReleaseReadoutLimit, ReleaseReadoutLimit));
    apply();
    begin_spill();
    wait_core(16);

    // fill until a trigger is lost, read LOST_TRIGGERS after each
    u_sink.hold_low = 1;
    wait_core(8);
    first_lost = 0;
    for (int n = 1; n <= ReleaseTriggerLimit; n++) begin
      release_trigger(ReleaseTriggerGap, moment, taken_level, after_level);
      sampled.push_back(moment);
      busy_taken.push_back(taken_level);
      busy_after.push_back(after_level);
      if (first_lost == 0) begin
        read_counter(CNT_LOST_TRIGGERS, value);
        if (value != 0) begin
          first_lost = n;
          $display("[%0.0f ns] trigger FIFO: trigger %0d lost, busy_o %0d", $realtime / 1000.0,
                   n, taken_level);
        end
      end
      if (n % 50 == 0)
        $display("[%0.0f ns] trigger FIFO: %0d triggers, busy_o %0d", $realtime / 1000.0, n,
                 after_level);
      if (first_lost > 0 && n == first_lost + ReleaseLostTriggers - 1) break;
    end
    check(first_lost > 0, $sformatf("a trigger lost within %0d triggers", ReleaseTriggerLimit));
    if (first_lost == 0) return;

    // With equal empty events the stages behind the FIFO hold a fixed K requests under the
    // stall, so the FIFO holds n - K after trigger n and trigger K + 33 is the first lost.
    // busy_o must therefore rise exactly 32 - high triggers before the first loss.
    first_high = 0;
    foreach (busy_after[i]) if (busy_after[i] && first_high == 0) first_high = i + 1;
    check(first_high == first_lost - (ReleaseTriggerDepth - ReleaseTriggerHigh),
          $sformatf("busy_o rose with trigger %0d, %0d before the first lost trigger %0d (%0d %s)",
                    first_high, first_lost - first_high, first_lost,
                    ReleaseTriggerDepth - ReleaseTriggerHigh, "expected"));
    wrong = 0;
    for (int i = first_high; i < busy_after.size(); i++) wrong += !busy_after[i];
    check(wrong == 0, $sformatf("busy_o held while the FIFO filled (%0d samples low)", wrong));
    if (first_high > 0) begin
      $display("  busy_o rose %0.0f core cycles after trigger %0d was taken",
               (release_busy_rose - sampled[first_high-1]) / CorePeriod, first_high);
    end
    lost_low = 0;
    for (int i = first_lost - 1; i < busy_taken.size(); i++) lost_low += !busy_taken[i];
    check(lost_low == 0, $sformatf("busy_o high when each lost trigger was taken (%0d low)",
                                   lost_low));
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[2], $sformatf("STATUS.busy set with the FIFO full (0x%08h)", value));

    // One event out lets one request leave the FIFO; the first makes room for the lost run's
    // entry, so the fill after event m is 33 - m
    $display("[%0.0f ns] trigger FIFO: events one at a time", $realtime / 1000.0);
    falls = release_busy_falls;
    wrong = 0;
    fell_at = 0;
    expected = 1;
    for (int m = 1; m <= ReleaseTriggerDepth; m++) begin
      release_one_event(last_taken);
      wait_core(ReleaseTriggerGap);
      fill = ReleaseTriggerDepth + 1 - m;
      expected = release_busy_next(expected, fill, ReleaseTriggerHigh, ReleaseTriggerLow);
      if (busy_o != expected) begin
        wrong++;
        $display("  event %0d out: trigger FIFO fill %0d, busy_o %0d, expected %0d", m, fill,
                 busy_o, expected);
      end
      if (!busy_o && fell_at == 0) begin
        fell_at = m;
        $display("  busy_o fell %0.0f core cycles after the last word of event %0d",
                 (release_busy_fell - last_taken) / CorePeriod, m);
      end
    end
    check(wrong == 0 && fell_at == ReleaseTriggerDepth + 1 - ReleaseTriggerLow,
          $sformatf("busy_o fell with event %0d out, fill %0d at low %0d (%0d samples wrong)",
                    fell_at, ReleaseTriggerDepth + 1 - fell_at, ReleaseTriggerLow, wrong));
    check(release_busy_falls == falls + 1,
          $sformatf("busy_o fell once (%0d falls)", release_busy_falls - falls));

    // every trigger from the first lost one left flagged lost
    u_sink.hold_low = 0;
    drain(60.0);
    lost_seen = 0;
    wrong = 0;
    foreach (u_sink.events[e]) begin
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      if (u_timing.sent[trigger].sampled >= sampled[first_lost-1]) begin
        lost_seen++;
        wrong += !u_sink.events[e].request_flags.lost;
      end else begin
        wrong += u_sink.events[e].request_flags.lost;
      end
    end
    check(lost_seen == ReleaseLostTriggers && wrong == 0,
          $sformatf("the %0d triggers taken with the FIFO full left lost (%0d seen, %0d wrong)",
                    ReleaseLostTriggers, lost_seen, wrong));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(value == apb_data_t'(ReleaseLostTriggers), $sformatf("LOST_TRIGGERS %0d", value));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[3], "sticky trigger_lost set");
    check(!busy_o, "busy_o low after the drain");
  endtask

  task automatic run_release_busy_hysteresis();
    apb_data_t value;
    bring_up(200, 50);
    start_run();
    wait_ns(2000.0);
    check(!busy_o, "busy_o low with the output running");
    u_apb.read_ok(ADDR_BUSY_READOUT + ACTIVE_OFFSET, value);
    check(value == release_busy_word(ReleaseReadoutHigh, ReleaseReadoutLow),
          $sformatf("active BUSY_READOUT 0x%08h", value));
    release_busy_readout();
    u_sink.hold_low = 0;
    drain(40.0);
    release_busy_trigger();
  endtask

  task automatic dispatch_release(input string name, output bit found);
    found = 1'b1;
    case (name)
      "ecc_double_ring": run_release_ecc_double_ring();
      "busy_hysteresis": run_release_busy_hysteresis();
      default: found = 1'b0;
    endcase
  endtask
