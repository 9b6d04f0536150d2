// Parameter-range corner scenarios

  // Expected hits (a channel mask per key tick) and window starts, copied from the reference
  // model before it prunes them
  bit                          corner_archive_on;
  logic [NUM_CHANNELS-1:0]     corner_hits[longint];
  logic [NUM_CHANNELS-1:0]     corner_soft[longint];
  longint                      corner_start[int unsigned];
  rbt_ref_model_pkg::rbt_ref_trigger corner_newest;

  // Copy every hit the model holds, with its doubt
  function automatic void corner_scan();
    longint key;
    int channel;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < u_checker.model.store[g].size(); i++) begin
        channel = u_checker.model.store[g][i].channel;
        key = u_checker.model.store[g][i].key;
        if (!corner_hits.exists(key)) begin
          corner_hits[key] = '0;
          corner_soft[key] = '0;
        end
        corner_hits[key][channel] = 1'b1;
        if (u_checker.model.soft_key(channel, key)) corner_soft[key][channel] = 1'b1;
      end
    end
  endfunction

  // Record each new trigger and scan the rings every 256 core cycles. The model drops a hit
  // only once it is LATENCY_REACH ticks old, so no hit escapes the scan. This runs as a forked
  // thread, not an always block, because a new static process would reseed the random
  // streams of every other scenario.
  task automatic corner_follow();
    while (corner_archive_on) begin
      @(negedge clk_core_i);
      if (u_checker.model.pending.size() > 0 && u_checker.model.pending[$] != corner_newest) begin
        corner_newest = u_checker.model.pending[$];
        corner_start[corner_newest.number] = corner_newest.start;
      end
      if ((core_cycles & 255) == 0) corner_scan();
    end
  endtask

  // Every hit of every clean window once, unless its group's loss bit is set; those count
  // once each as lost on their channel
  task automatic corner_count_losses(output longint lost[NUM_CHANNELS], output longint checked,
                                     output longint unflagged, output longint flagged_events);
    logic [NUM_CHANNELS-1:0] seen[longint];
    logic [NUM_CHANNELS-1:0] missing;
    logic [NUM_CHANNELS-1:0] counted[longint];
    longint start;
    longint key;
    bit clean;
    foreach (lost[c]) lost[c] = 0;
    checked = 0;
    unflagged = 0;
    flagged_events = 0;
    foreach (u_sink.events[e]) begin
      if (u_sink.events[e].request_flags.lost || u_sink.events[e].request_flags.time_invalid)
        continue;
      if (!corner_start.exists(u_sink.events[e].number)) continue;
      clean = u_sink.events[e].data_flags == 0;
      if (!clean) begin
        flagged_events++;
        continue;
      end
      start = corner_start[u_sink.events[e].number];
      seen.delete();
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = start + longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (!seen.exists(key)) seen[key] = '0;
        seen[key][u_sink.hits[u_sink.events[e].first_hit + h].channel] = 1'b1;
      end
      for (key = start; key < start + longint'(u_sink.events[e].window_len); key++) begin
        if (!corner_hits.exists(key)) continue;
        missing = corner_hits[key] & ~corner_soft[key];
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (!missing[c]) continue;
          checked++;
          if (seen.exists(key) && seen[key][c]) continue;
          if (!u_sink.events[e].loss_mask[c / GROUP_CHANNELS]) unflagged++;
          else if (!counted.exists(key) || !counted[key][c]) begin
            if (!counted.exists(key)) counted[key] = '0;
            counted[key][c] = 1'b1;
            lost[c]++;
          end
        end
      end
    end
  endtask

  // Consecutive event numbers, gaps only where events were dropped
  function automatic longint corner_number_gaps(output int backwards);
    longint gaps;
    event_num_t step;
    gaps = 0;
    backwards = 0;
    for (int e = 1; e < u_sink.events.size(); e++) begin
      step = u_sink.events[e].number - u_sink.events[e-1].number;
      if (step == 0 || step[EVENT_NUM_W-1]) backwards++;
      else gaps += longint'(step) - 1;
    end
    return gaps;
  endfunction

  // All channels at 2 MHz, 2 MHz triggers and a stalling sink at one corner of the range
  task automatic run_corner_full();
    int latency;
    int window;
    int dead;
    int hit_limit;
    int bursts;
    string mode_name;
    real trigger_us;
    edge_mode_e mode;
    apb_data_t value;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    apb_data_t dropped;
    longint lost[NUM_CHANNELS];
    longint channel_losses[NUM_CHANNELS];
    longint checked;
    longint unflagged;
    longint flagged_events;
    longint lost_hits;
    longint loss_total;
    int undercounted;
    int backwards;
    int events_before;
    int late_bad;

    if (!$value$plusargs("latency=%d", latency)) latency = 16;
    if (!$value$plusargs("window=%d", window)) window = 1;
    if (!$value$plusargs("dead=%d", dead)) dead = 2;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "mix";
    if (!$value$plusargs("trigger_us=%f", trigger_us)) trigger_us = 25.0;
    if (!$value$plusargs("hit_limit=%d", hit_limit)) hit_limit = 2047;
    $display("corner: latency %0d, window %0d, dead time %0d, mode %s, hit limit %0d, %0.0f us of triggers",
             latency, window, dead, mode_name, hit_limit, trigger_us);

    // Configure every channel in the chosen mode
    bring_up(latency, window, hit_limit);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      case (mode_name)
        "leading": mode = MODE_LEADING;
        "trailing": mode = MODE_TRAILING;
        "paired": mode = MODE_PAIRED;
        default: mode = edge_mode_e'($urandom_range(2));
      endcase
      set_channels(c, 1, 1, mode, dead,
                   (mode_name == "mix" && $urandom_range(3) == 0) ? $urandom_range(16) : 0);
    end
    start_run();
    corner_archive_on = 1;
    fork
      corner_follow();
    join_none

    // Start Poisson hits with short and long pulses and bubbles, and stall the sink
    u_macro.width_min_ns = 0.5;
    u_macro.width_max_ns = 60.0;
    u_macro.long_width_ns = 600.0;
    u_macro.long_width_ppm = 5000;
    u_macro.bubble_ppm = 5000;
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    u_sink.keep_hits = 1;
    u_sink.ready_percent = 75;
    u_sink.stall_ppm = 200;
    u_sink.stall_max_cycles = 3000;

    // Wait one latency, so that the first window holds traffic
    wait_ns(latency * TickNs + 2000.0);
    $display("[%0.0f ns] triggers at 2 MHz", $realtime / 1000.0);
    u_timing.source(2.0, 0);

    // Fill one group's queues every 3 us with 40 pulses 2 ticks apart
    bursts = $rtoi(trigger_us / 3.0);
    for (int k = 0; k < bursts; k++) begin
      wait_ns(3000.0);
      for (int p = 0; p < 40; p++) begin
        for (int c = 0; c < GROUP_CHANNELS; c++)
          void'(u_macro.inject((k % NUM_GROUPS) * GROUP_CHANNELS + c, 10.0 + 2.0 * p, 1.0));
      end
    end
    wait_ns(trigger_us * 1000.0 - 3000.0 * bursts);
    u_timing.source(0.0, 0);
    wait_ns(window * TickNs + 1000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    drain(250.0);
    corner_scan();

    // Trigger again after the overload
    events_before = u_sink.events.size();
    for (int k = 0; k < 3; k++) begin
      u_timing.trigger();
      wait_ns(2000.0);
    end
    wait_ns((latency + window) * TickNs + 5000.0);
    late_bad = 0;
    for (int e = events_before; e < u_sink.events.size(); e++) begin
      late_bad += u_sink.events[e].request_flags.lost || u_sink.events[e].data_flags.expired;
    end
    check(u_sink.events.size() - events_before == 3 && late_bad == 0,
          $sformatf("%0d of 3 triggers after the overload left, %0d lost or expired",
                    u_sink.events.size() - events_before, late_bad));
    corner_archive_on = 0;

    // Compare the event counters with the events received
    read_counter(CNT_TRIGGERS, value);
    check(value == u_timing.triggers_taken,
          $sformatf("TRIGGERS %0d, %0d taken", value, u_timing.triggers_taken));
    read_counter(CNT_EVENTS, value);
    check(value == u_sink.events.size(),
          $sformatf("EVENTS %0d, %0d received", value, u_sink.events.size()));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(value == u_sink.lost_events,
          $sformatf("LOST_TRIGGERS %0d, %0d lost events", value, u_sink.lost_events));
    read_counter(CNT_EXPIRED, value);
    check(value == u_sink.expired_events,
          $sformatf("EXPIRED %0d, %0d expired events", value, u_sink.expired_events));
    read_counter(CNT_TRUNCATED, value);
    check(value == u_sink.truncated_events,
          $sformatf("TRUNCATED %0d, %0d truncated events", value, u_sink.truncated_events));
    read_counter(CNT_DROPPED_EVENTS, dropped);
    check(longint'(dropped) + u_sink.events.size() == u_timing.triggers_taken,
          $sformatf("DROPPED_EVENTS %0d and %0d events for %0d triggers", dropped,
                    u_sink.events.size(), u_timing.triggers_taken));

    // Check trigger order and consecutive numbers
    check(corner_number_gaps(backwards) == longint'(dropped) && backwards == 0,
          $sformatf("event numbers consecutive except %0d dropped (%0d gaps, %0d backwards)",
                    dropped, corner_number_gaps(backwards), backwards));

    // Compare hits lost inside clean windows with the loss counters
    corner_count_losses(lost, checked, unflagged, flagged_events);
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    loss_total = 0;
    lost_hits = 0;
    undercounted = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_LOSSES, c), value);
      channel_losses[c] = value;
      loss_total += value;
      lost_hits += lost[c];
      if (lost[c] > channel_losses[c]) begin
        undercounted++;
        if (undercounted <= 5)
          $display("  channel %0d: %0d hits missing under the loss mask, CHAN_LOSSES %0d", c,
                   lost[c], channel_losses[c]);
      end
    end
    $display("  %0d hits of %0d clean events compared, %0d missing under the loss mask, %0d events with data flags",
             checked, u_sink.events.size() - u_sink.lost_events - flagged_events, lost_hits,
             flagged_events);
    $display("  QUEUE_LOSSES %0d, RING_LOSSES %0d, CHAN_LOSSES total %0d", queue_losses,
             ring_losses, loss_total);
    check(checked > 0 || window == 1, $sformatf("%0d expected hits compared", checked));
    check(unflagged == 0, $sformatf("%0d hits missing from clean windows with no loss bit", unflagged));
    check(undercounted == 0,
          $sformatf("%0d channels lost more hits in windows than CHAN_LOSSES counts", undercounted));
    check(loss_total == longint'(queue_losses) + longint'(ring_losses),
          $sformatf("CHAN_LOSSES total %0d, QUEUE_LOSSES + RING_LOSSES %0d", loss_total,
                    longint'(queue_losses) + longint'(ring_losses)));

    // Check that each sticky bit follows its cause
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[3] == (u_sink.lost_events > 0) && value[4] == (dropped > 0) &&
          value[5] == (queue_losses + ring_losses > 0) && value[9] == (u_sink.expired_events > 0) &&
          value[10] == (u_sink.truncated_events > 0),
          $sformatf("STICKY 0x%04h follows the lost, dropped, hit loss, expired and truncated counts",
                    value));
    check((value & 32'hffff_f1c7) == 0, $sformatf("STICKY 0x%08h has no bit without a cause", value));
    $display("corner result: latency %0d window %0d dead %0d mode %s: %0d triggers, %0d events, %0d lost, %0d expired, %0d dropped, %0d hit losses",
             latency, window, dead, mode_name, u_timing.triggers_taken, u_sink.events.size(),
             u_sink.lost_events, u_sink.expired_events, dropped, queue_losses + ring_losses);
  endtask

  task automatic dispatch_corners(input string name, output bit found);
    found = 1'b1;
    case (name)
      "corner_full": run_corner_full();
      default: found = 1'b0;
    endcase
  endtask
