// Level-1 rings filled together

  localparam int RingsWindow = 1000;
  localparam int RingsStep = 900;
  localparam int RingsRecoveryStep = 1800;
  localparam int RingsAgeMargin = 16;
  // Ticks by which a ring may still hold keys behind its age-out bound: the bucket of 64 ticks
  // and the hits on their way through the derandomizer
  localparam longint RingsSlack = 128;
  // Fill at which the stimulus starts to place windows, a little under the depth
  localparam int unsigned RingsHighMark = RING_DEPTH - 48;
  localparam longint RingsNever = 64'sh3fff_ffff_ffff_ffff;
  localparam longint RingsBucket = longint'(BUCKET_TICKS);

  // highest ring fill of any group, sampled every 16 core cycles, against the model's tick
  longint      rings_fill_tick[$];
  int unsigned rings_fill_high[$];
  bit          rings_follow_on;
  longint      rings_recovery_first;
  longint      rings_recovery_last;
  longint      rings_keys[NUM_GROUPS][$];

  //--------------------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------------------

  // Sample the highest fill every 16 core cycles. Only the stimulus reads it, to place windows
  // over the keys that arrived while a ring was nearly full, and no expected value comes from it.
  task automatic rings_record();
    int unsigned high;
    while (rings_follow_on) begin
      repeat (16) @(negedge clk_core_i);
      high = 0;
      foreach (ring_now[i]) if (ring_now[i] > high) high = ring_now[i];
      rings_fill_tick.push_back(u_checker.tick_now());
      rings_fill_high.push_back(high);
    end
  endtask

  // true when any ring was near full at a tick in the span
  function automatic bit rings_were_full(longint first, longint last);
    int low;
    int high;
    int middle;
    low = 0;
    high = rings_fill_tick.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (rings_fill_tick[middle] < first) low = middle + 1;
      else high = middle;
    end
    for (int i = low; i < rings_fill_tick.size() && rings_fill_tick[i] <= last; i++) begin
      if (rings_fill_high[i] >= RingsHighMark) return 1;
    end
    return 0;
  endfunction

  // Place overlapping windows over every span in which a ring was near full, and sparser
  // ones over the recovery traffic
  task automatic rings_windows(int latency);
    longint start;
    longint last_start;
    last_start = -RingsNever;
    while (rings_follow_on) begin
      wait_ns(RingsStep * TickNs);
      start = u_checker.tick_now() - latency;
      if (ring_now.size() == 0 ||
          rings_were_full(start - RingsSlack, start + RingsWindow + RingsSlack)) begin
        u_timing.trigger();
        last_start = start;
      end else if (start >= rings_recovery_first && start < rings_recovery_last &&
                   start - last_start >= RingsRecoveryStep) begin
        u_timing.trigger();
        last_start = start;
      end
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Accounting
  //--------------------------------------------------------------------------------------

  // keys of a group below a tick
  function automatic int rings_below(int group, longint key);
    int low;
    int high;
    int middle;
    low = 0;
    high = rings_keys[group].size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (rings_keys[group][middle] < key) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Sort the model's hits by group, one entry per hit
  function automatic void rings_sort_keys();
    int count;
    foreach (rings_keys[g]) rings_keys[g].delete();
    foreach (corner_hits[key]) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        count = $countones(corner_hits[key][g*GROUP_CHANNELS+:GROUP_CHANNELS]);
        repeat (count) rings_keys[g].push_back(key);
      end
    end
  endfunction

  // Overfill all eight rings together, then drop the load and check recovery
  task automatic run_rings_overfill();
    int latency;
    real prefill_rate;
    real burst_rate;
    real recovery_rate;
    real prefill_us;
    real burst_us;
    real gap_us;
    real recovery_us;
    realtime origin_time;
    longint origin_tick;

    // events in trigger order: window, trigger tick and the tick of the last word
    longint start[$];
    longint finish[$];
    longint trigger_tick[$];
    longint end_tick[$];
    bit clean[$];
    int index[$];

    // merged spans of clean windows
    longint covered_first[$];
    longint covered_last[$];

    logic [NUM_CHANNELS-1:0] seen[longint];
    logic [NUM_CHANNELS-1:0] lost[longint];
    logic [NUM_CHANNELS-1:0] in_event[longint];
    logic [NUM_CHANNELS-1:0] missing;
    longint lost_keys[NUM_GROUPS][$];
    longint lost_channel[NUM_CHANNELS];
    longint lost_group[NUM_GROUPS];
    longint lost_total;
    longint unflagged;
    longint inconsistent;
    longint possible;
    longint possible_first;
    longint stray_bits;
    longint last_lost;
    longint checked;
    longint key;
    longint lower;
    longint held;
    int e;
    int found;
    int low;
    int high;
    int middle;
    int wrong_channels;
    int exact_events;
    int flagged_after;
    int loss_events;
    int expired;
    apb_data_t value;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    longint channel_losses;
    string line;
    int unsigned lowest_peak;

    if (!$value$plusargs("latency=%d", latency)) latency = LATENCY_MAX;
    if (!$value$plusargs("prefill_rate=%f", prefill_rate)) prefill_rate = 4.5;
    if (!$value$plusargs("burst_rate=%f", burst_rate)) burst_rate = 9.0;
    if (!$value$plusargs("recovery_rate=%f", recovery_rate)) recovery_rate = 2.0;
    if (!$value$plusargs("prefill_us=%f", prefill_us)) prefill_us = 28.0;
    if (!$value$plusargs("burst_us=%f", burst_us)) burst_us = 7.0;
    if (!$value$plusargs("gap_us=%f", gap_us)) gap_us = 14.0;
    if (!$value$plusargs("recovery_us=%f", recovery_us)) recovery_us = 12.0;

    bring_up(latency, RingsWindow);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;

    // follow the model's hits and triggers, the fill and the windows
    @(negedge clk_fast_i);
    origin_time = $realtime;
    origin_tick = u_checker.tick_now();
    rings_recovery_first = RingsNever;
    rings_recovery_last = -RingsNever;
    corner_archive_on = 1;
    rings_follow_on = 1;
    fork
      corner_follow();
      rings_record();
      rings_windows(latency);
    join_none

    // fill, overfill, quiet, recovery
    $display("[%0.0f ns] every channel at %0.2f MHz", $realtime / 1000.0, prefill_rate);
    u_macro.set_rate(0, NUM_CHANNELS, prefill_rate);
    wait_ns(prefill_us * 1000.0);
    $display("[%0.0f ns] every channel at %0.2f MHz", $realtime / 1000.0, burst_rate);
    u_macro.set_rate(0, NUM_CHANNELS, burst_rate);
    wait_ns(burst_us * 1000.0);
    $display("[%0.0f ns] every channel quiet", $realtime / 1000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    wait_ns(gap_us * 1000.0);
    $display("[%0.0f ns] every channel at %0.2f MHz", $realtime / 1000.0, recovery_rate);
    rings_recovery_first = u_checker.tick_now();
    u_macro.set_rate(0, NUM_CHANNELS, recovery_rate);
    wait_ns(recovery_us * 1000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    rings_recovery_last = u_checker.tick_now();
    $display("[%0.0f ns] every channel quiet, windows follow for one latency", $realtime / 1000.0);
    wait_ns((latency + RingsWindow) * TickNs + 2000.0);
    rings_follow_on = 0;
    drain(100.0);
    corner_scan();
    corner_archive_on = 0;
    rings_sort_keys();

    // collect the events with a window, in trigger order
    expired = 0;
    for (e = 0; e < u_sink.events.size(); e++) begin
      if (u_sink.events[e].request_flags.lost || u_sink.events[e].request_flags.time_invalid)
        continue;
      if (!corner_start.exists(u_sink.events[e].number)) continue;
      expired += u_sink.events[e].data_flags.expired;
      index.push_back(e);
      start.push_back(corner_start[u_sink.events[e].number]);
      finish.push_back(corner_start[u_sink.events[e].number] +
                       longint'(u_sink.events[e].window_len));
      trigger_tick.push_back(corner_start[u_sink.events[e].number] + longint'(latency));
      end_tick.push_back(origin_tick + longint'((u_sink.events[e].first_word - origin_time +
                         (u_sink.events[e].hit_count + 3 + 64) * CorePeriod) / FastPeriod));
      clean.push_back(u_sink.events[e].data_flags == 0);
    end

    // merge the clean windows
    foreach (index[i]) begin
      if (!clean[i]) continue;
      if (covered_last.size() > 0 && start[i] <= covered_last[$] + 1) begin
        if (finish[i] - 1 > covered_last[$]) covered_last[$] = finish[i] - 1;
      end else begin
        covered_first.push_back(start[i]);
        covered_last.push_back(finish[i] - 1);
      end
    end

    // hits seen in clean windows, and those missing under a loss bit
    unflagged = 0;
    checked = 0;
    foreach (index[i]) begin
      if (!clean[i]) continue;
      e = index[i];
      in_event.delete();
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = start[i] + longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (!in_event.exists(key)) in_event[key] = '0;
        in_event[key][u_sink.hits[u_sink.events[e].first_hit + h].channel] = 1'b1;
      end
      for (key = start[i]; key < finish[i]; key++) begin
        if (!corner_hits.exists(key)) continue;
        missing = corner_hits[key] & ~corner_soft[key];
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (!missing[c]) continue;
          checked++;
          if (in_event.exists(key) && in_event[key][c]) begin
            if (!seen.exists(key)) seen[key] = '0;
            seen[key][c] = 1'b1;
          end else if (u_sink.events[e].loss_mask[c/GROUP_CHANNELS]) begin
            if (!lost.exists(key)) lost[key] = '0;
            lost[key][c] = 1'b1;
          end else begin
            unflagged++;
          end
        end
      end
    end

    // a lost hit is missing from every window that holds it
    inconsistent = 0;
    lost_total = 0;
    last_lost = -RingsNever;
    foreach (lost_channel[c]) lost_channel[c] = 0;
    foreach (lost_group[g]) lost_group[g] = 0;
    foreach (lost[k]) begin
      if (seen.exists(k)) begin
        inconsistent += $countones(lost[k] & seen[k]);
        lost[k] &= ~seen[k];
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!lost[k][c]) continue;
        lost_channel[c]++;
        lost_group[c/GROUP_CHANNELS]++;
        lost_total++;
        if (lost_keys[c/GROUP_CHANNELS].size() == 0 || lost_keys[c/GROUP_CHANNELS][$] != k)
          lost_keys[c/GROUP_CHANNELS].push_back(k);
        if (k > last_lost) last_lost = k;
      end
    end

    // A key outside every clean window could only have been lost at a ring that was full when
    // it arrived. The ring holds at most the keys from its age-out bound on, which the oldest
    // request still waiting for its last word can hold back.
    possible = 0;
    possible_first = 0;
    foreach (corner_hits[k]) begin
      low = 0;
      high = covered_first.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (covered_first[middle] <= k) low = middle + 1;
        else high = middle;
      end
      if (low > 0 && k <= covered_last[low-1]) continue;
      lower = k - latency - RingsAgeMargin;
      low = 0;
      high = end_tick.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (end_tick[middle] < k) low = middle + 1;
        else high = middle;
      end
      if (low < end_tick.size() && trigger_tick[low] <= k && start[low] < lower)
        lower = start[low];
      lower -= RingsSlack;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (corner_hits[k][g*GROUP_CHANNELS+:GROUP_CHANNELS] == 0) continue;
        held = rings_below(g, k + 1) - rings_below(g, lower);
        if (held >= RING_DEPTH) begin
          if (possible == 0) possible_first = k;
          possible++;
        end
      end
    end

    // a loss bit of a window inside the clean spans needs a lost hit in a bucket that its
    // span up to the window end plus the walk reach touches
    stray_bits = 0;
    loss_events = 0;
    foreach (index[i]) begin
      if (!clean[i]) continue;
      e = index[i];
      if (u_sink.events[e].loss_mask != 0) loss_events++;
      low = 0;
      high = covered_first.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (covered_first[middle] <= start[i] - RingsBucket) low = middle + 1;
        else high = middle;
      end
      if (low == 0 || finish[i] + longint'(WALK_REACH) + RingsBucket - 1 > covered_last[low-1]) continue;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!u_sink.events[e].loss_mask[g]) continue;
        found = 0;
        for (int j = 0; j < lost_keys[g].size(); j++) begin
          if (lost_keys[g][j] >= start[i] - RingsBucket &&
              lost_keys[g][j] < finish[i] + longint'(WALK_REACH) + RingsBucket) begin
            found = 1;
            break;
          end
        end
        if (!found) begin
          stray_bits++;
          $display("  event %0d: loss bit %0d with no lost hit of the group near its window",
                   u_sink.events[e].number, g);
        end
      end
    end

    // windows after the last loss are exact again
    exact_events = 0;
    flagged_after = 0;
    foreach (index[i]) begin
      e = index[i];
      if (start[i] < rings_recovery_first || start[i] <= last_lost + 2 * RingsBucket) continue;
      if (u_sink.events[e].data_flags == 0 && u_sink.events[e].loss_mask == 0 &&
          u_sink.events[e].hit_count > 0)
        exact_events++;
      else flagged_after++;
    end

    // loss counters against the hits lost in the windows
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    wrong_channels = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_LOSSES, c), value);
      channel_losses = longint'(value);
      if (channel_losses != lost_channel[c]) begin
        wrong_channels++;
        if (wrong_channels <= 5)
          $display("  channel %0d: %0d hits lost in windows, CHAN_LOSSES %0d", c,
                   lost_channel[c], channel_losses);
      end
    end
    u_apb.read_ok(ADDR_STICKY, value);

    // report
    report_ring_fill(lowest_peak);
    line = "";
    foreach (lost_group[g]) line = {line, $sformatf(" g%0d=%0d", g, lost_group[g])};
    $display("TARGET ring_overfill lost_in_windows=%0d ring_losses=%0d queue_losses=%0d events_with_loss_bit=%0d",
             lost_total, ring_losses, queue_losses, loss_events);
    $display("TARGET ring_overfill group_lost%s", line);
    $display("  %0d hits of %0d clean windows compared, %0d clean spans, %0d keys outside them where a ring could be full (first at tick %0d)",
             checked, clean.size(), covered_first.size(), possible, possible_first);
    $display("  %0d windows after the last loss exact, %0d flagged", exact_events, flagged_after);

    check(expired == 0 && u_sink.lost_events == 0,
          $sformatf("%0d events expired and %0d lost", expired, u_sink.lost_events));
    check(unflagged == 0, $sformatf("%0d hits missing from clean windows with no loss bit",
                                    unflagged));
    check(inconsistent == 0,
          $sformatf("%0d hits missing under a loss bit were sent in another event", inconsistent));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      check(lost_group[g] > 0, $sformatf("group %0d lost %0d hits at a full ring", g,
                                         lost_group[g]));
    end
    check(longint'(ring_losses) + longint'(queue_losses) >= lost_total,
          $sformatf("every hit lost in a window counted (RING_LOSSES %0d, QUEUE_LOSSES %0d, %0d lost)",
                    ring_losses, queue_losses, lost_total));
    check(possible == 0,
          $sformatf("the clean windows cover every key at which a ring could be full (%0d outside)",
                    possible));
    if (possible == 0) begin
      check(longint'(ring_losses) + longint'(queue_losses) == lost_total,
            $sformatf("RING_LOSSES %0d and QUEUE_LOSSES %0d equal the %0d hits lost", ring_losses,
                      queue_losses, lost_total));
      check(wrong_channels == 0,
            $sformatf("CHAN_LOSSES equals the hits lost on every channel (%0d differ)",
                      wrong_channels));
    end
    check(value[5] == (lost_total > 0), $sformatf("sticky hit_lost %0d", value[5]));
    check(stray_bits == 0, $sformatf("%0d loss bits with no lost hit near the window",
                                     stray_bits));
    check(exact_events >= 3 && flagged_after == 0,
          $sformatf("%0d windows after the overfill exact, %0d flagged", exact_events,
                    flagged_after));
  endtask

  task automatic dispatch_rings(input string name, output bit found);
    found = 1'b1;
    case (name)
      "rings_overfill": run_rings_overfill();
      default: found = 1'b0;
    endcase
  endtask
