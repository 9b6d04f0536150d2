// Streaming scenarios

  // busy_o cycles, for the output figures
  longint stream_busy_cycles = 0;

  always @(posedge clk_core_i) begin
    if (busy_o === 1'b1) stream_busy_cycles++;
  end

  // shadow MODE and FRAME_LENGTH
  task automatic stream_mode(bit streaming, int length);
    u_apb.write_ok(ADDR_MODE, apb_data_t'(streaming));
    u_apb.write_ok(ADDR_FRAME_LENGTH, apb_data_t'(length));
  endtask

  // just after a core edge, once the checker has taken it
  task automatic after_core_edge();
    @(posedge clk_core_i);
    #(FastHalf / 2);
  endtask

  // Queue a begin-of-spill, or an end-of-spill, whose trigger time lands 'offset' ticks before
  // the open frame's end. A message queued now is driven at the next core edge and sampled at
  // the one after, four ticks on.
  task automatic spill_message_at_end(bit end_of_spill, int offset);
    longint end_tick;
    int guard;
    guard = 0;
    forever begin
      after_core_edge();
      end_tick = u_checker.frame_end();
      if (end_tick >= 0 && end_tick - u_checker.tick_now() - 4 == longint'(offset)) break;
      guard++;
      if (guard > 8000) begin
        check(0, $sformatf("no frame end reached for a begin-of-spill %0d ticks before it",
                           offset));
        return;
      end
    end
    if (end_of_spill) u_timing.end_spill();
    else u_timing.begin_spill();
    $display("[%0.0f ns] %s %0d ticks before a frame end", $realtime / 1000.0,
             end_of_spill ? "end-of-spill" : "begin-of-spill", offset);
    wait_core(4);
  endtask

  // wait until the open frame has run for a given number of ticks
  task automatic wait_frame_phase(int ticks);
    int guard;
    guard = 0;
    forever begin
      after_core_edge();
      if (u_checker.frame_open() &&
          u_checker.tick_now() - u_checker.frame_start() >= longint'(ticks) &&
          u_checker.tick_now() - u_checker.frame_start() < longint'(ticks) + 2)
        break;
      guard++;
      if (guard > 8000) begin
        check(0, $sformatf("no open frame reached phase %0d", ticks));
        return;
      end
    end
  endtask

  // stop the sources and wait until every request the model expects has left
  task automatic stream_drain(real timeout_us);
    realtime deadline;
    u_timing.source(0.0, 0);
    u_sink.stall_ppm = 0;
    u_sink.stall_left = 0;
    u_sink.hold_low = 0;
    u_sink.ready_percent = 100;
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    deadline = $realtime + timeout_us * 1.0e6;
    while (u_checker.outstanding() > 0) begin
      if ($realtime > deadline) begin
        check(0, $sformatf("drain: %0d expected events and frames still missing after %0.1f us",
                           u_checker.outstanding(), timeout_us));
        return;
      end
      wait_ns(500.0);
    end
    wait_core(64);
    check(1, $sformatf("every expected event and frame left (%0d frames)", u_sink.frame_events));
  endtask

  // period of the last taken spill message of a kind and spill number sampled before a time
  function automatic int spill_entry(logic [2:0] kind, spill_num_t spill, realtime latest);
    for (int i = u_timing.spill_log.size() - 1; i >= 0; i--) begin
      if (u_timing.spill_log[i].taken && u_timing.spill_log[i].kind == kind &&
          u_timing.spill_log[i].spill == spill && u_timing.spill_log[i].sampled <= latest)
        return i;
    end
    return -1;
  endfunction

  // period of the first taken spill message after a log entry, -1 when none
  function automatic longint next_spill_period(int entry);
    for (int i = entry + 1; i < u_timing.spill_log.size(); i++) begin
      if (u_timing.spill_log[i].taken) return period_at(u_timing.spill_log[i].sampled);
    end
    return -1;
  endfunction

  // A spill's frames must end where its next begin-of-spill or end-of-spill was taken
  function automatic int close_segment(int entry, longint chain_end);
    longint boundary;
    if (entry < 0 || chain_end < 0) return 0;
    boundary = next_spill_period(entry);
    if (boundary < 0 || boundary == chain_end) return 0;
    $display("spill %0d: frames end at period %0d, the next spill message at %0d",
             u_timing.spill_log[entry].spill, chain_end, boundary);
    return 1;
  endfunction

  // Check the received frames against the delivered rising edges: numbers from 0 in each
  // spill, each frame starting where the one before ended, the first at the begin-of-spill and
  // the last at the next spill message, and every rise inside them in exactly one frame.
  // Valid for clean traffic without resets. Frames that carry a flag are left out of the
  // count and reported.
  task automatic check_frames(input int first_event, output int frames, output int flagged,
                              output int gaps, output longint lost, output longint duplicated);
    int entry;
    int spill_now;
    int expected_number;
    longint expected_start;
    longint start;
    longint low[$];
    longint high[$];
    longint key;
    int seen[longint];
    bit rises[longint];
    frames = 0;
    flagged = 0;
    gaps = 0;
    lost = 0;
    duplicated = 0;
    entry = -1;
    spill_now = -1;
    expected_number = 0;
    expected_start = -1;

    for (int e = first_event; e < u_sink.events.size(); e++) begin
      if (!u_sink.events[e].frame) continue;
      frames++;

      // a new spill starts at its begin-of-spill with frame 0
      if (int'(u_sink.events[e].spill) != spill_now) begin
        gaps += close_segment(entry, expected_start);
        spill_now = u_sink.events[e].spill;
        entry = spill_entry(MSG_BOS, u_sink.events[e].spill, u_sink.events[e].first_word);
        if (entry < 0) begin
          $display("frame %0d of spill %0d: no begin-of-spill taken", u_sink.events[e].number,
                   spill_now);
          gaps++;
          expected_start = -1;
        end else begin
          expected_start = period_at(u_timing.spill_log[entry].sampled);
        end
        expected_number = 0;
      end
      if (entry < 0) continue;
      if (int'(u_sink.events[e].number) != expected_number) begin
        $display("spill %0d: frame %0d where %0d was due", spill_now, u_sink.events[e].number,
                 expected_number);
        gaps++;
      end
      expected_number = int'(u_sink.events[e].number) + 1;

      // lost frames carry no start; the chain resumes at the next placed frame
      if (u_sink.events[e].request_flags.lost || u_sink.events[e].request_flags.time_invalid) begin
        flagged++;
        expected_start = -1;
        continue;
      end
      start = period_at(u_timing.spill_log[entry].sampled) + longint'(u_sink.events[e].spill_time);
      if (expected_start >= 0 && start != expected_start) begin
        $display("spill %0d frame %0d: starts at period %0d, the frame before ended at %0d",
                 spill_now, u_sink.events[e].number, start, expected_start);
        gaps++;
      end
      expected_start = start + longint'(u_sink.events[e].window_len);
      if (u_sink.events[e].data_flags != '0 || u_sink.events[e].loss_mask != '0) begin
        flagged++;
        continue;
      end

      // count each hit once, by channel and absolute period
      low.push_back(start);
      high.push_back(expected_start);
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = (longint'(u_sink.hits[u_sink.events[e].first_hit + h].channel) << 40) + start +
            longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (seen.exists(key)) begin
          seen[key]++;
          duplicated++;
          if (debug_hits) $display("frame %0d: hit channel %0d period %0d repeated",
                                   u_sink.events[e].number, key >> 40, key & 40'hff_ffff_ffff);
        end else begin
          seen[key] = 1;
        end
      end
    end
    gaps += close_segment(entry, expected_start);

    // every delivered rise inside the counted frames, and nothing else
    foreach (low[i]) begin
      for (int r = first_rise(low[i]);
           r < u_macro.rise_log.size() && u_macro.rise_log[r].period < high[i]; r++) begin
        key = (longint'(u_macro.rise_log[r].channel) << 40) + u_macro.rise_log[r].period;
        rises[key] = 1'b1;
        if (!seen.exists(key)) begin
          lost++;
          if (debug_hits) $display("hit channel %0d period %0d in no frame",
                                   u_macro.rise_log[r].channel, u_macro.rise_log[r].period);
        end
      end
    end
    foreach (seen[k]) begin
      if (!rises.exists(k)) begin
        duplicated++;
        if (debug_hits) $display("hit channel %0d period %0d not delivered", k >> 40,
                                 k & 40'hff_ffff_ffff);
      end
    end
  endtask

  // frames, gaps and hits of a finished run
  task automatic report_frames(int first_event, bit allow_flagged);
    int frames;
    int flagged;
    int gaps;
    longint lost;
    longint duplicated;
    check_frames(first_event, frames, flagged, gaps, lost, duplicated);
    $display("frames %0d (%0d flagged), tiling faults %0d, hits in no frame %0d, hits repeated %0d",
             frames, flagged, gaps, lost, duplicated);
    check(frames > 0 && gaps == 0, $sformatf(
          "%0d frames numbered from 0 and tiling each spill without gap or overlap", frames));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit in exactly one frame (%0d missing, %0d repeated)", lost,
                    duplicated));
    if (!allow_flagged) check(flagged == 0, $sformatf("%0d frames flagged", flagged));
  endtask

  // Frames tile time across coarse rollovers and across begin-of-spill inside a frame
  task automatic run_stream_tiling(int latency, int length);
    int rollovers;
    int crossed;
    int spills;
    int offsets[4];
    longint meets;
    longint short_frames;
    coarse_t previous;
    realtime stop;
    if (!$value$plusargs("rollovers=%d", rollovers)) rollovers = 2;
    if (length % 2 == 0) offsets = '{0, 2, -2, 0};
    else offsets = '{0, 1, -1, 2};
    bring_up(latency, 62);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 16, 1, MODE_LEADING, 2, 0);
    stream_mode(1, length);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, 32, 3.0);
    u_sink.keep_hits = 1;
    u_sink.ready_percent = 80;
    u_timing.source(0.2, 1);
    $display("[%0.0f ns] streaming, latency %0d, frame length %0d", $realtime / 1000.0, latency,
             length);

    // begin-of-spill at random points and aimed at frame ends, until the rollovers are done
    crossed = 0;
    spills = 0;
    previous = u_macro.coarse_now;
    stop = $realtime + (real'(rollovers) * 65536.0 + 3000.0) * FastPeriod;
    while ($realtime < stop) begin
      wait_ns(4000.0 + real'($urandom_range(8000)));
      if (u_macro.coarse_now < previous) begin
        crossed++;
        $display("[%0.0f ns] coarse rollover %0d crossed", $realtime / 1000.0, crossed);
      end
      previous = u_macro.coarse_now;
      if (spills % 2 == 1) begin
        spill_message_at_end(0, offsets[(spills / 2) % 4]);
      end else begin
        u_timing.begin_spill();
        $display("[%0.0f ns] begin-of-spill", $realtime / 1000.0);
      end
      spills++;
    end
    if (u_macro.coarse_now < previous) crossed++;

    // end the spill exactly at a frame end, so no short frame follows
    wait_ns(2000.0);
    meets = u_checker.frame_meets();
    short_frames = u_checker.short_frames_expected();
    spill_message_at_end(1, 0);
    wait_core(8);
    check(u_checker.frame_meets() == meets + 1 &&
          u_checker.short_frames_expected() == short_frames,
          "end-of-spill landed on a frame end, so the model expects no short frame");
    wait_ns(1000.0);
    u_macro.set_rate(0, 32, 0.0);
    stream_drain(60.0);

    check(crossed >= rollovers, $sformatf("%0d coarse rollovers crossed", crossed));
    check(u_checker.frame_meets() > 0, $sformatf("%0d begin-of-spill at a frame end",
                                                 u_checker.frame_meets()));
    check(u_sink.short_events > 0, $sformatf("%0d short frames", u_sink.short_events));
    report_frames(0, 0);
  endtask

  // All channels at 2 MHz in 128-tick frames: output rate, and no hit lost or repeated
  task automatic run_stream_rated(int ready_percent);
    int frames_wanted;
    int first_event;
    longint words_start;
    longint cycles_start;
    longint busy_start;
    longint words_run;
    longint cycles_run;
    longint busy_run;
    longint frames_run;
    apb_data_t value;
    apb_data_t truncated;
    apb_data_t lost_count;
    apb_data_t ring_losses;
    apb_data_t queue_losses;
    apb_data_t expired;
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 2000;
    bring_up(7963, 62);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 128);
    apply();
    clean_traffic();
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    u_sink.keep_hits = 1;
    u_sink.ready_percent = ready_percent;
    wait_ns(2000.0);
    begin_spill();
    $display("[%0.0f ns] streaming 128-tick frames, %0d%% ready", $realtime / 1000.0,
             ready_percent);

    // measure between the first and the last counted frame
    while (u_sink.frame_events < 8) wait_core(1);
    first_event = u_sink.events.size();
    words_start = u_sink.words;
    cycles_start = core_cycles;
    busy_start = stream_busy_cycles;
    while (u_sink.frame_events < longint'(frames_wanted) + 8) begin
      wait_ns(10_000.0);
      $display("[%0.0f ns] %0d frames", $realtime / 1000.0, u_sink.frame_events);
    end
    words_run = u_sink.words - words_start;
    cycles_run = core_cycles - cycles_start;
    busy_run = stream_busy_cycles - busy_start;
    frames_run = u_sink.events.size() - first_event;

    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    stream_drain(60.0);
    read_counter(CNT_TRUNCATED, truncated);
    read_counter(CNT_LOST_TRIGGERS, lost_count);
    read_counter(CNT_RING_LOSSES, ring_losses);
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_EXPIRED, expired);
    read_counter(CNT_FRAMES, value);
    $display(
        "TARGET stream rate words_per_cycle=%0.3f words_per_frame=%0.1f frames=%0d cycles=%0d ready_percent=%0d",
        real'(words_run) / real'(cycles_run), real'(words_run) / real'(frames_run), frames_run,
        cycles_run, ready_percent);
    $display(
        "TARGET stream losses busy_fraction=%0.4f lost_frames=%0d truncated=%0d expired=%0d ring_losses=%0d queue_losses=%0d frames_counter=%0d",
        real'(busy_run) / real'(cycles_run), lost_count, truncated, expired, ring_losses,
        queue_losses, value);
    $display("TARGET stream latency frame_end_to_first_word_worst_ns=%0.1f",
             u_checker.frame_latency_worst_ns());
    check(frames_run >= longint'(frames_wanted), $sformatf("%0d frames measured", frames_run));
    if (ready_percent == 100) begin
      check(lost_count == 0 && truncated == 0 && expired == 0 && ring_losses == 0 &&
            queue_losses == 0, "no frame lost, truncated or expired and no hit lost at rated load");
      report_frames(0, 0);
    end else begin
      report_frames(0, 1);
    end
  endtask

  // Mode changes at begin-of-spill with requests pending, end-of-spill in a frame, triggers
  // in streaming mode, and APPLY with no spill open
  task automatic run_stream_mode_change();
    bit pending;
    apb_data_t value;
    int last_trigger_event;
    int first_frame_event;
    int mark;
    longint frames_before;
    if (!$value$plusargs("pending=%d", pending)) pending = 1;
    bring_up(400, 300);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 16, 1, MODE_LEADING, 2, 0);
    stream_mode(0, 200);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 80;
    u_timing.source(0.5, 1);
    wait_ns(10_000.0);

    // triggered to streaming, with events pending unless +pending=0
    $display("[%0.0f ns] triggered to streaming at begin-of-spill%s", $realtime / 1000.0,
             pending ? " with events pending" : "");
    stream_mode(1, 200);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[3] && !value[5], $sformatf("STATUS 0x%08h: shadow pending, not streaming", value));
    mark = u_sink.events.size();
    if (pending) begin
      u_sink.hold_low = 1;
      u_timing.burst(12);
      wait_ns(1500.0);
    end else begin
      u_timing.burst(12);
      u_timing.source(0.0, 0);
      wait_ns(8000.0);
    end
    u_timing.begin_spill();
    u_timing.source(0.5, 1);
    wait_ns(2000.0);
    u_sink.hold_low = 0;
    wait_ns(15_000.0);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[5], $sformatf("STATUS 0x%08h: streaming", value));
    u_apb.read_ok(ADDR_MODE + ACTIVE_OFFSET, value);
    check(value == 1, $sformatf("active MODE %0d", value));
    u_apb.read_ok(ADDR_FRAME_LENGTH + ACTIVE_OFFSET, value);
    check(value == 200, $sformatf("active FRAME_LENGTH %0d", value));
    last_trigger_event = -1;
    first_frame_event = -1;
    for (int e = mark; e < u_sink.events.size(); e++) begin
      if (!u_sink.events[e].frame) last_trigger_event = e;
      else if (first_frame_event < 0) first_frame_event = e;
    end
    check(last_trigger_event >= mark && first_frame_event > last_trigger_event,
          $sformatf("pending events (last at %0d) leave before frame 0 (at %0d)",
                    last_trigger_event, first_frame_event));

    // end-of-spill inside a frame, a quiet gap, and a new spill
    wait_frame_phase(77);
    u_timing.end_spill();
    $display("[%0.0f ns] end-of-spill inside a frame", $realtime / 1000.0);
    wait_ns(5000.0);
    begin_spill();
    wait_ns(10_000.0);

    // streaming to triggered with frames pending
    $display("[%0.0f ns] streaming to triggered at begin-of-spill", $realtime / 1000.0);
    stream_mode(0, 200);
    u_sink.hold_low = 1;
    wait_ns(1500.0);
    u_timing.begin_spill();
    wait_ns(1000.0);
    u_sink.hold_low = 0;
    wait_ns(15_000.0);
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[5], $sformatf("STATUS 0x%08h: triggered", value));

    // APPLY with no spill open: streaming at once, first frame at the next begin-of-spill
    u_timing.end_spill();
    wait_core(8);
    stream_mode(1, 1991);
    apply();
    wait_core(4);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[5] && !value[0], $sformatf("STATUS 0x%08h: streaming after APPLY, no spill",
                                           value));
    frames_before = u_checker.frames_expected();
    wait_ns(8000.0);
    check(u_checker.frames_expected() == frames_before, "no frame before the next begin-of-spill");
    begin_spill();
    wait_ns(15_000.0);
    u_timing.end_spill();
    wait_ns(2000.0);
    u_macro.set_rate(0, 32, 0.0);
    stream_drain(60.0);

    // counters against the model
    read_counter(CNT_TRIGGERS, value);
    read_counter(CNT_IGNORED_TRIGGERS, value);
    check(value > 0, $sformatf("IGNORED_TRIGGERS %0d", value));
    read_counter(CNT_FRAMES, value);
    read_counter(CNT_SHORT_FRAMES, value);
    check(value >= 3, $sformatf("SHORT_FRAMES %0d", value));
    read_counter(CNT_EVENTS, value);
    check(u_sink.short_events >= 3, $sformatf("%0d short frames", u_sink.short_events));
  endtask

  // Hold one domain in reset in mid-frame, with an APB read and a timing message lined up for
  // the first cycle after it. After a fast reset a begin-of-spill waits for the coarse count.
  task automatic stream_reset_alone(bit fast, real before_edge_ps, bit send_bos,
                                    output apb_data_t value, output bit error,
                                    output event_num_t number);
    @(negedge clk_core_i);
    #(CorePeriod / 2 - before_edge_ps);
    if (fast) rst_fast_ni = 1'b0;
    else rst_core_ni = 1'b0;
    $display("[%0.0f ns] %s reset asserted %0.0f ps before a core edge", $realtime / 1000.0,
             fast ? "fast" : "core", before_edge_ps);
    wait_core(20);

    @(negedge clk_core_i);
    number = u_timing.next_number;
    if (!fast) u_timing.hold_until_ready = 1;
    if (!send_bos) u_timing.trigger();
    else if (!fast) u_timing.begin_spill();
    fork
      if (fast) u_apb.read(ADDR_STATUS, first_read_value, first_read_error);
      else u_apb.read_at_release(ADDR_MODE + ACTIVE_OFFSET, first_read_value, first_read_error);
    join_none
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    if (fast) begin
      rst_fast_ni = 1'b1;
    end else begin
      rst_core_ni = 1'b1;
      last_core_release = $realtime;
      events_at_reset = u_sink.events.size();
    end
    if (fast && send_bos) begin
      while (u_checker.fast_reset_active()) @(posedge clk_fast_i);
      u_timing.begin_spill();
    end
    wait_core(4);
    while (u_apb.busy || u_timing.hold_until_ready || u_timing.pending() > 0) wait_core(1);
    value = first_read_value;
    error = first_read_error;
  endtask

  // A core reset alone in mid-frame
  task automatic run_stream_reset_core();
    apb_data_t value;
    bit error;
    event_num_t number;
    int trigger_event;
    bring_up(400, 62);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 500);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 70;
    u_timing.source(0.5, 1);
    wait_ns(10_000.0);

    for (int k = 0; k < 2; k++) begin
      wait_frame_phase(250);
      stream_reset_alone(0, k == 0 ? 5.0 : 1300.0, k == 1, value, error, number);
      wait_core(4);
      check(!error && release_access_timed("active MODE read") && value == 0,
            $sformatf("active MODE %0d read in the first cycle after core reset %0d", value,
                      k + 1));
      u_apb.read_ok(ADDR_STATUS, value);
      check(!value[5], $sformatf("STATUS 0x%08h: triggered after core reset", value));
      u_apb.read_ok(ADDR_FRAME_LENGTH + ACTIVE_OFFSET, value);
      check(value == 128, $sformatf("active FRAME_LENGTH %0d after core reset", value));

      // the first message after the reset: a trigger leaves in the reset configuration
      u_timing.source(0.0, 0);
      wait_ns(14_000.0);
      if (k == 0) begin
        trigger_event = -1;
        for (int e = events_at_reset; e < u_sink.events.size(); e++) begin
          if (!u_sink.events[e].frame && u_sink.events[e].number == number) trigger_event = e;
        end
        check(trigger_event >= 0, $sformatf(
              "trigger %0d in the first cycle after core reset left as an event", number));
      end

      // program again and stream
      set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
      configure(400, 62);
      stream_mode(1, 500);
      begin_spill();
      u_timing.source(0.5, 1);
      wait_ns(10_000.0);
    end
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, 32, 0.0);
    stream_drain(40.0);
    read_counter(CNT_FRAMES, value);
    read_counter(CNT_IGNORED_TRIGGERS, value);
  endtask

  // A fast reset alone in mid-frame
  task automatic run_stream_reset_fast();
    apb_data_t value;
    bit error;
    event_num_t number;
    int invalid_frames;
    int mark;
    bring_up(400, 62);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 500);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 70;
    u_timing.source(0.5, 1);
    wait_ns(10_000.0);

    for (int k = 0; k < 2; k++) begin
      mark = u_sink.events.size();
      wait_frame_phase(250);
      stream_reset_alone(1, k == 0 ? 5.0 : 700.0, k == 1, value, error, number);
      check(!error && !value[1] && value[5] && u_apb.last_waits == 0,
            $sformatf("STATUS 0x%08h in the first cycle after fast reset %0d (%0d wait states)",
                      value, k + 1, u_apb.last_waits));
      u_apb.read_ok(ADDR_STICKY, value);
      check(value[11], "sticky time_invalid set");
      wait_ns(5_000.0);

      // the open frame left empty, short and time-invalid
      invalid_frames = 0;
      for (int e = mark; e < u_sink.events.size(); e++) begin
        if (u_sink.events[e].frame && u_sink.events[e].request_flags.time_invalid &&
            u_sink.events[e].request_flags.short_frame && u_sink.events[e].window_len == 0 &&
            u_sink.events[e].hit_count == 0)
          invalid_frames++;
      end
      check(invalid_frames == 1, $sformatf("%0d empty time-invalid short frames after fast reset %0d",
                                           invalid_frames, k + 1));
      begin_spill();
      u_apb.read_ok(ADDR_STATUS, value);
      check(value[1], "time valid after begin-of-spill");
      wait_ns(10_000.0);
    end
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, 32, 0.0);
    stream_drain(40.0);
    read_counter(CNT_FRAMES, value);
    read_counter(CNT_SHORT_FRAMES, value);
    read_counter(CNT_IGNORED_TRIGGERS, value);
  endtask

  // Lost frames in a full trigger FIFO, a lost run closed by begin-of-spill, expiry and the
  // hit limit
  task automatic run_stream_overflow();
    bit expiry;
    apb_data_t value;
    if (!$value$plusargs("expiry=%d", expiry)) expiry = 1;
    bring_up(7963, 62, 12);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 128);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_timing.source(0.3, 1);
    wait_ns(5000.0);

    $display("[%0.0f ns] output stalled", $realtime / 1000.0);
    u_sink.hold_low = 1;
    wait_ns(20_000.0);
    u_sink.hold_low = 0;
    $display("[%0.0f ns] output released", $realtime / 1000.0);
    wait_ns(10_000.0);
    check(u_sink.lost_events > 0, $sformatf("%0d lost frames after a stall", u_sink.lost_events));

    $display("[%0.0f ns] output stalled across begin-of-spill", $realtime / 1000.0);
    u_sink.hold_low = 1;
    wait_ns(12_000.0);
    u_timing.begin_spill();
    wait_ns(6_000.0);
    u_sink.hold_low = 0;
    wait_ns(10_000.0);

    if (expiry) begin
      $display("[%0.0f ns] output stalled past the expiry time", $realtime / 1000.0);
      u_sink.hold_low = 1;
      wait_ns(45_000.0);
      u_sink.hold_low = 0;
      wait_ns(10_000.0);
      check(u_sink.expired_events > 0, $sformatf("%0d expired frames", u_sink.expired_events));
    end
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, 32, 0.0);
    stream_drain(60.0);

    read_counter(CNT_EXPIRED, value);
    check(longint'(value) == u_sink.expired_events,
          $sformatf("EXPIRED %0d matches %0d expired frames", value, u_sink.expired_events));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == u_sink.lost_events,
          $sformatf("LOST_TRIGGERS %0d matches %0d lost frames", value, u_sink.lost_events));
    read_counter(CNT_TRUNCATED, value);
    check(value > 0 && longint'(value) == u_sink.truncated_events,
          $sformatf("TRUNCATED %0d matches %0d truncated frames", value, u_sink.truncated_events));
    read_counter(CNT_FRAMES, value);
    read_counter(CNT_DROPPED_EVENTS, value);
  endtask

  // most logged rises in any span of a given number of ticks
  function automatic longint peak_rises(longint span);
    longint peak;
    int low;
    peak = 0;
    low = 0;
    for (int r = 0; r < u_macro.rise_log.size(); r++) begin
      while (u_macro.rise_log[r].period - u_macro.rise_log[low].period >= span) low++;
      if (longint'(r - low + 1) > peak) peak = longint'(r - low + 1);
    end
    return peak;
  endfunction

  // Begin-of-spill every second core cycle for a long run, each cutting a 4-tick frame. Every
  // frame leaves or is lost soon after its end, so age-out must follow the run. The hits of
  // one group, at a rate the ring drains easily once its frames are read, must not fill it.
  task automatic run_stream_spill_run();
    int run_cycles;
    real rate_mhz;
    int first_event;
    int loss_events;
    int counted;
    longint bos_period[int];
    longint start;
    longint read_end;
    longint span;
    longint reach;
    longint peak;
    apb_data_t ring_losses;
    apb_data_t value;
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 13_000;
    if (!$value$plusargs("rate_mhz=%f", rate_mhz)) rate_mhz = 4.0;
    bring_up(16, 62);
    set_channels(0, GROUP_CHANNELS, 1, MODE_LEADING, 2, 0);
    stream_mode(1, 128);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, GROUP_CHANNELS, rate_mhz);
    u_sink.ready_percent = 100;
    wait_ns(3000.0);
    first_event = u_sink.events.size();

    // cut the frames
    $display("[%0.0f ns] begin-of-spill every second core cycle for %0d cycles, %0.1f MHz a channel",
             $realtime / 1000.0, run_cycles, rate_mhz);
    for (int k = 0; k < run_cycles / 2; k++) begin
      u_timing.begin_spill();
      wait_core(2);
      if (k % 1000 == 999)
        $display("[%0.0f ns] %0d begin-of-spill sent, %0d events", $realtime / 1000.0, k + 1,
                 u_sink.events.size());
    end
    wait_ns(2000.0);
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, GROUP_CHANNELS, 0.0);
    stream_drain(100.0);

    // Reach of the hold that Hit retention allows: a frame is pending at most from its start
    // until the next event begins to leave, lost frames hold nothing, and age-out otherwise
    // stays the latency and the 16-tick margin behind now. Two buckets cover the rounding.
    foreach (u_timing.spill_log[i]) begin
      if (u_timing.spill_log[i].taken && u_timing.spill_log[i].kind == MSG_BOS)
        bos_period[int'(u_timing.spill_log[i].spill)] = period_at(u_timing.spill_log[i].sampled);
    end
    span = 0;
    counted = 0;
    loss_events = 0;
    for (int e = first_event; e < u_sink.events.size(); e++) begin
      if (u_sink.events[e].loss_mask != '0) loss_events++;
      if (!u_sink.events[e].frame || u_sink.events[e].request_flags.lost ||
          !bos_period.exists(int'(u_sink.events[e].spill)))
        continue;
      start = bos_period[int'(u_sink.events[e].spill)] + longint'(u_sink.events[e].spill_time);
      read_end = e + 1 < u_sink.events.size() ? period_at(u_sink.events[e+1].first_word) :
          period_at($realtime);
      if (read_end - start > span) span = read_end - start;
      counted++;
    end
    reach = span + 16 + 16 + 2 * 64;
    peak = peak_rises(reach);
    $display("frames read %0d, longest pending %0d ticks, most rises in %0d ticks %0d",
             counted, span, reach, peak);
    check(counted >= 10, $sformatf("%0d frames read", counted));
    check(peak < longint'(RING_DEPTH) / 2,
          $sformatf("at most %0d hits held by the pending frames, half the ring or less", peak));

    read_counter(CNT_RING_LOSSES, ring_losses);
    check(ring_losses == 0, $sformatf("RING_LOSSES %0d", ring_losses));
    check(loss_events == 0, $sformatf("%0d events with a loss mask", loss_events));
    read_counter(CNT_FRAMES, value);
    read_counter(CNT_LOST_TRIGGERS, value);
    read_counter(CNT_DROPPED_EVENTS, value);
  endtask

  task automatic dispatch_stream(input string name, output bit found);
    found = 1'b1;
    case (name)
      "stream_tiling_short": run_stream_tiling(16, 128);
      "stream_tiling_short_long_frames": run_stream_tiling(16, 1991);
      "stream_tiling_long": run_stream_tiling(15926, 128);
      "stream_tiling_long_long_frames": run_stream_tiling(15926, 1991);
      "stream_rated": run_stream_rated(100);
      "stream_rated_backpressure": run_stream_rated(90);
      "stream_mode_change": run_stream_mode_change();
      "stream_reset_core": run_stream_reset_core();
      "stream_reset_fast": run_stream_reset_fast();
      "stream_overflow": run_stream_overflow();
      "stream_spill_run": run_stream_spill_run();
      default: found = 1'b0;
    endcase
  endtask
