// Fast-domain reset scenarios

  localparam int ResetsChannels = 8;
  localparam int ResetsLatency = 400;
  localparam int ResetsWindow = 300;
  localparam int ResetsHoldCycles = 16;
  localparam int ResetsBlockCycles = 16;
  localparam int ResetsLead = 4;

  // Forked processes write their results here, because a forked copy of an automatic
  // variable is never seen by its parent in Verilator.
  realtime resets_fall;
  realtime resets_advance;
  realtime resets_release;

  // probes kept for the final comparison
  typedef struct {
    string      label;
    event_num_t number;
    int         expect_invalid;
  } resets_probe_t;

  resets_probe_t resets_probes[$];
  int            resets_outcomes[string];

  // core edge, counted from the pin fall, at which a message sampled at 'sampled' was taken
  function automatic int resets_edge_index(realtime sampled, realtime fall, real before_edge_ps);
    return $rtoi($floor((sampled - fall - before_edge_ps) / CorePeriod + 0.5)) + 1;
  endfunction

  // sampling time of a trigger, or of the last spill message of a kind, 0 when none
  function automatic realtime resets_trigger_sampled(event_num_t number);
    for (int i = u_timing.sent.size() - 1; i >= 0; i--) begin
      if (u_timing.sent[i].number == number) return u_timing.sent[i].sampled;
    end
    return 0;
  endfunction

  function automatic realtime resets_spill_sampled(logic [2:0] kind);
    return u_timing.spill_log.size() > 0 && u_timing.spill_log[$].kind == kind ?
        u_timing.spill_log[$].sampled : 0;
  endfunction

  // tally an outcome at an edge where the specification leaves the order free
  function automatic void resets_free(string label, bit outcome);
    string key;
    key = $sformatf("%s=%0d", label, outcome);
    if (resets_outcomes.exists(key)) resets_outcomes[key]++;
    else resets_outcomes[key] = 1;
    $display("free order: %s", key);
  endfunction

  // Drop the fast reset pin 'before_edge_ps' ahead of a core edge and have the message queued
  // of 'kind' sampled at core edge 'edge_index' counted from the fall (0 is the edge before it).
  // A message queued after core edge n is driven at n + 1 and sampled at n + 2.
  task automatic resets_fall_at(real before_edge_ps, int edge_index, logic [2:0] kind,
                                output event_num_t number);
    number = u_timing.next_number;
    @(posedge clk_core_i);
    fork
      begin
        #(3 * CorePeriod - before_edge_ps);
        rst_fast_ni = 1'b0;
        resets_fall = $realtime;
      end
      begin
        repeat (edge_index + 1) @(negedge clk_core_i);
        if (kind == MSG_TRIGGER) u_timing.trigger_bad_ref();
        else u_timing.end_spill();
      end
    join
    wait_core(ResetsHoldCycles);
  endtask

  // Release the fast pin at a fast falling edge half a fast period after the core edge
  // ResetsLead edges on, queue a begin-of-spill 'bos_queue_delay' after the first of those
  // edges when it is not 0, and return at the coarse advance
  task automatic resets_release_with_bos(realtime bos_queue_delay);
    @(posedge clk_core_i);
    fork
      begin
        #(ResetsLead * CorePeriod + FastHalf);
        rst_fast_ni = 1'b1;
        resets_release = $realtime;
        wait (coarse_tag_o != 0);
        resets_advance = $realtime;
      end
      if (bos_queue_delay > 0) begin
        #(bos_queue_delay);
        u_timing.begin_spill();
      end
    join
  endtask

  // restore valid time well after the blocking window
  task automatic resets_restore();
    wait_core(ResetsBlockCycles + 8);
    begin_spill();
    wait_core(8);
  endtask

  // one trigger placed in mid-traffic, outside every probe
  task automatic resets_background_trigger();
    u_timing.trigger();
    wait_core(40);
  endtask

  //--------------------------------------------------------------------------------------
  // Start of a fast reset: messages and triggers at each core edge after the pin falls
  //--------------------------------------------------------------------------------------

  task automatic resets_start_sweep(real before_edge_ps);
    event_num_t number;
    apb_data_t count_before;
    apb_data_t count_after;
    int seen;
    int counted;
    for (int k = 0; k <= 5; k++) begin
      resets_background_trigger();
      read_counter(CNT_RESYNC_ERRORS, count_before);
      resets_fall_at(before_edge_ps, k, MSG_TRIGGER, number);
      seen = resets_edge_index(resets_trigger_sampled(number), resets_fall, before_edge_ps);
      check(seen == k, $sformatf("probe trigger %0d sampled at core edge %0d after the fall (%0d wanted)",
                                 number, seen, k));
      resets_release_with_bos(0);
      read_counter(CNT_RESYNC_ERRORS, count_after);
      counted = int'(count_after - count_before);
      $display("[%0.0f ns] fall %0.0f ps before a core edge, bad-ref trigger %0d at edge %0d: RESYNC_ERRORS +%0d",
               $realtime / 1000.0, before_edge_ps, number, k, counted);

      // resync check of the message: edges 2 and earlier count, 4 and later do not
      if (k <= 2) check(counted == 1, $sformatf("message at edge %0d checked before the reset (+%0d)", k, counted));
      else if (k >= 4) check(counted == 0, $sformatf("message at edge %0d not checked (+%0d)", k, counted));
      else resets_free($sformatf("message_edge_3_counted@%0.0f", before_edge_ps), counted == 1);

      // time_invalid of the trigger: 2 and earlier clear, 4 and later set
      resets_probes.push_back('{$sformatf("trigger_edge_%0d@%0.0f", k, before_edge_ps), number,
                                k <= 2 ? 0 : k >= 4 ? 1 : -1});
      resets_restore();
    end
  endtask

  //--------------------------------------------------------------------------------------
  // End of a fast reset: begin-of-spill at each core edge around the coarse advance
  //--------------------------------------------------------------------------------------

  // fast cycles from the pin release to the advance, seen on a plain reset
  realtime resets_advance_delay;

  task automatic resets_end_probe(int edge_index);
    realtime first_core;
    realtime target;
    realtime sampled;
    realtime queue_delay;
    apb_data_t status;
    event_num_t number;
    real cycles_after;
    bit valid;

    // fall with no message, then predict the advance from the measured delay
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    wait_core(ResetsHoldCycles);

    // first core edge at or after the predicted advance, from the reference edge
    first_core = ResetsLead * CorePeriod + FastHalf + resets_advance_delay;
    first_core = $ceil(first_core / CorePeriod - 0.001) * CorePeriod;
    target = first_core + edge_index * CorePeriod;
    queue_delay = target - 2 * CorePeriod + CorePeriod / 2;
    if (queue_delay <= 0) begin
      check(0, $sformatf("begin-of-spill at edge %0d of the advance cannot be queued", edge_index));
      rst_fast_ni = 1'b1;
      return;
    end
    resets_release_with_bos(queue_delay);
    wait_core(ResetsBlockCycles + 4);
    sampled = resets_spill_sampled(MSG_BOS);
    cycles_after = (sampled - resets_advance) / CorePeriod;
    u_apb.read_ok(ADDR_STATUS, status);
    valid = status[1];
    number = u_timing.next_number;
    u_timing.trigger();
    wait_core(8);
    $display("[%0.0f ns] begin-of-spill %0.2f core cycles after the coarse advance: time valid %0d",
             $realtime / 1000.0, cycles_after, valid);

    // refused before the advance, counted from 16 core cycles after it
    if (sampled < resets_advance) begin
      check(!valid, $sformatf("begin-of-spill %0.2f core cycles before the advance leaves time invalid",
                              -cycles_after));
      resets_probes.push_back('{$sformatf("bos_%0.2f", cycles_after), number, 1});
    end else if (cycles_after >= real'(ResetsBlockCycles) - 0.001) begin
      check(valid, $sformatf("begin-of-spill %0.2f core cycles after the advance makes time valid",
                             cycles_after));
      resets_probes.push_back('{$sformatf("bos_%0.2f", cycles_after), number, 0});
    end else begin
      resets_free($sformatf("bos_valid_at_%0.2f", cycles_after), valid);
      resets_probes.push_back('{$sformatf("bos_%0.2f", cycles_after), number, valid ? 0 : 1});
    end
    if (!valid) resets_restore();
  endtask

  task automatic resets_end_sweep();
    // measure the delay from release to advance on one plain reset
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    wait_core(ResetsHoldCycles);
    resets_release_with_bos(0);
    resets_advance_delay = resets_advance - resets_release;
    $display("[%0.0f ns] coarse advance %0.1f fast cycles after the pin release",
             $realtime / 1000.0, resets_advance_delay / FastPeriod);
    resets_restore();
    for (int j = -2; j <= ResetsBlockCycles + 1; j++) begin
      resets_background_trigger();
      resets_end_probe(j);
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Streaming: an end-of-spill at each core edge after the pin falls
  //--------------------------------------------------------------------------------------

  task automatic resets_stream_sweep(real before_edge_ps);
    event_num_t number;
    int mark;
    int closing;
    bit by_message;
    bit by_reset;
    for (int k = 0; k <= 4; k++) begin
      wait_frame_phase(150);
      mark = u_sink.events.size();
      resets_fall_at(before_edge_ps, k, MSG_EOS, number);
      check(resets_edge_index(resets_spill_sampled(MSG_EOS), resets_fall, before_edge_ps) == k,
            $sformatf("end-of-spill sampled at core edge %0d after the fall", k));
      resets_release_with_bos(0);
      resets_restore();
      wait_core(200);

      // the open frame ends by the message or by the reset, never both
      closing = -1;
      for (int e = mark; e < u_sink.events.size(); e++) begin
        if (u_sink.events[e].frame && u_sink.events[e].request_flags.short_frame) begin
          closing = e;
          break;
        end
      end
      if (closing < 0) begin
        check(0, $sformatf("no short frame after end-of-spill at edge %0d", k));
        continue;
      end
      by_reset = u_sink.events[closing].request_flags.time_invalid &&
          u_sink.events[closing].window_len == 0 && u_sink.events[closing].hit_count == 0;
      by_message = !u_sink.events[closing].request_flags.time_invalid &&
          u_sink.events[closing].window_len > 0;
      $display("[%0.0f ns] end-of-spill at edge %0d: frame %0d length %0d, time_invalid %0d, %0d hits",
               $realtime / 1000.0, k, u_sink.events[closing].number, u_sink.events[closing].window_len,
               u_sink.events[closing].request_flags.time_invalid, u_sink.events[closing].hit_count);
      if (k <= 1) check(by_message, $sformatf("end-of-spill at edge %0d ends the frame the reset ends", k));
      else if (k >= 3) check(by_reset, $sformatf("end-of-spill at edge %0d comes after the reset ended the frame", k));
      else resets_free($sformatf("eos_edge_2_ends_frame@%0.0f", before_edge_ps), by_message);
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Hits keyed from the first period after a fast reset
  //--------------------------------------------------------------------------------------

  localparam int FirstHitsLatency = 500;
  localparam int FirstHitsWindow = 400;
  localparam int FirstHitsChannels = 16;
  localparam int FirstHitsIgnored = 8;
  real first_hit_delays[FirstHitsChannels] = '{0.3, 1.3, 2.3, 3.3, 4.3, 5.3, 6.3, 7.3, 8.3, 9.3,
                                               10.3, 11.3, 13.3, 16.3, 40.3, 300.3};

  task automatic resets_first_hits_probe(real release_offset_ps);
    realtime target;
    realtime sampled;
    event_num_t number;
    longint trigger_tick;
    longint start;
    int event_index;
    int key;
    bit found;
    int missing;
    int ignored;

    // fall, pulses on the next channels while the pin is low, then release at the given
    // offset after a core edge; every snapshot of those pulses arrives before the release
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    wait_core(2);
    for (int c = 0; c < FirstHitsIgnored; c++) begin
      void'(u_macro.inject(FirstHitsChannels + c, 0.3 + 2.0 * c, 4.0));
    end
    wait_core(ResetsHoldCycles - 2);
    @(posedge clk_core_i);
    #(release_offset_ps);
    rst_fast_ni = 1'b1;
    wait (coarse_tag_o != 0);
    resets_advance = $realtime;

    // one pulse per channel, the first in the period of the advance (C = 1)
    for (int c = 0; c < FirstHitsChannels; c++) void'(u_macro.inject(c, first_hit_delays[c], 4.0));

    // valid time, then a trigger whose window starts at C = -1 or 0
    wait_core(ResetsBlockCycles + 8);
    u_timing.begin_spill();
    target = resets_advance + (FirstHitsLatency - 2) * FastPeriod;
    target = resets_advance + $ceil((target - resets_advance) / FastPeriod - 0.001) * FastPeriod;
    while ($realtime < target - 1.5 * CorePeriod - FastPeriod) @(posedge clk_fast_i);
    @(negedge clk_core_i);
    number = u_timing.next_number;
    u_timing.trigger();
    wait_core(4);
    sampled = resets_trigger_sampled(number);
    trigger_tick = 1 + longint'($floor((sampled - resets_advance) / FastPeriod + 0.5));
    start = trigger_tick - FirstHitsLatency;
    $display("[%0.0f ns] release %0.0f ps after a core edge: trigger %0d at C = %0d, window starts at C = %0d",
             $realtime / 1000.0, release_offset_ps, number, trigger_tick, start);
    check(start >= -1 && start <= 0, $sformatf("window of trigger %0d starts at C = %0d", number, start));
    wait_ns(3000.0);

    // every pulse keyed at C = 1 + floor(delay) must be in the event
    event_index = -1;
    foreach (u_sink.events[e]) if (u_sink.events[e].number == number) event_index = e;
    if (event_index < 0) begin
      check(0, $sformatf("trigger %0d left no event", number));
      return;
    end
    missing = 0;
    for (int c = 0; c < FirstHitsChannels; c++) begin
      key = 1 + $rtoi($floor(first_hit_delays[c]));
      found = 0;
      for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
        if (u_sink.hits[u_sink.events[event_index].first_hit + h].channel == c &&
            longint'(u_sink.hits[u_sink.events[event_index].first_hit + h].rel_coarse) == longint'(key) - start)
          found = 1;
      end
      if (!found) begin
        missing++;
        $display("hit of channel %0d keyed at C = %0d missing", c, key);
      end
    end
    if (missing != 0) begin
      for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
        $display("hit of channel %0d keyed at C = %0d present",
                 u_sink.hits[u_sink.events[event_index].first_hit + h].channel,
                 start + longint'(u_sink.hits[u_sink.events[event_index].first_hit + h].rel_coarse));
      end
    end
    ignored = 0;
    for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
      if (u_sink.hits[u_sink.events[event_index].first_hit + h].channel >= FirstHitsChannels) ignored++;
    end
    check(ignored == 0, $sformatf("trigger %0d holds no hit of the %0d snapshots sent during the reset (%0d seen)",
                                  number, FirstHitsIgnored, ignored));
    check(missing == 0 && !u_sink.events[event_index].request_flags.time_invalid,
          $sformatf("trigger %0d holds every hit keyed from C = 1 after the fast reset (%0d of %0d missing, %0d hits, flags 0x%02h/0x%02h)",
                    number, missing, FirstHitsChannels, u_sink.events[event_index].hit_count,
                    u_sink.events[event_index].request_flags, u_sink.events[event_index].data_flags));
  endtask

  task automatic run_reset_fast_first_hits();
    real offsets[4] = '{FastHalf, FastHalf + FastPeriod, 5.0, FastPeriod + 5.0};
    bring_up(FirstHitsLatency, FirstHitsWindow);
    set_channels(0, FirstHitsChannels + FirstHitsIgnored, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    wait_ns(2_000.0);
    foreach (offsets[i]) begin
      resets_first_hits_probe(offsets[i]);
      wait_ns(2_000.0);
    end
    drain(40.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Core reset with an event cut on the output
  //--------------------------------------------------------------------------------------

  // Stall the sink inside an event, reset the core with the stall held, and raise ready in
  // the first cycle after the reset. The cut event is never resumed, and the first word
  // after the reset is header word 0 of an event taken after it.
  task automatic resets_core_cut(real before_edge_ps);
    longint unsigned words_at_fall;
    longint unsigned partial_before;
    int valid_in_reset;
    int cycles_low;
    int first_event;
    event_num_t number;
    logic [3:0] first_tag;
    bit first_seen;

    // an event with hits, stalled after its first words
    trigger_over(200);
    while (!u_sink.in_event) @(posedge clk_core_i);
    u_sink.hold_low = 1;
    wait_core(8);
    check(u_sink.in_event, "event held in progress by the sink");
    partial_before = u_sink.partial_events;

    // core reset alone, ready high from the first cycle after it
    @(negedge clk_core_i);
    #(CorePeriod / 2 - before_edge_ps);
    rst_core_ni = 1'b0;
    words_at_fall = u_sink.words;
    valid_in_reset = 0;
    cycles_low = 0;
    repeat (20) begin
      @(posedge clk_core_i);
      cycles_low++;
      if (cycles_low > 4 && m_axis_tvalid_o !== 1'b0) valid_in_reset++;
    end
    number = u_timing.next_number;
    u_timing.hold_until_ready = 1;
    u_timing.trigger();
    u_sink.hold_low = 0;
    @(negedge clk_fast_i);
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = u_sink.events.size();
    first_event = u_sink.events.size();

    // first word taken after the reset
    first_seen = 0;
    repeat (4000) begin
      @(posedge clk_core_i);
      if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i === 1'b1) begin
        first_tag = m_axis_tdata_o[63:60];
        first_seen = 1;
        break;
      end
    end
    check(valid_in_reset == 0, $sformatf("m_axis_tvalid_o low from the fifth cycle of the core reset (%0d high)",
                                         valid_in_reset));
    check(u_sink.partial_events == partial_before + 1,
          $sformatf("the stalled event cut once by the core reset (%0d cut)",
                    u_sink.partial_events - partial_before));
    check(first_seen && first_tag == 4'(TAG_HEADER0),
          $sformatf("first word after the core reset is header word 0 (tag 0x%h)", first_tag));
    wait_ns(3000.0);
    check(u_sink.events.size() > first_event && u_sink.events[first_event].number == number,
          $sformatf("first event after the core reset is trigger %0d from its first cycle", number));

    // program again and resume
    set_channels(0, ResetsChannels, 1, MODE_PAIRED, 2, 0);
    configure(ResetsLatency, ResetsWindow);
    begin_spill();
    wait_ns(3000.0);
  endtask

  task automatic run_reset_core_cut();
    real phases[2] = '{5.0, 1300.0};
    bring_up(ResetsLatency, ResetsWindow);
    set_channels(0, ResetsChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, ResetsChannels, 8.0);
    u_sink.ready_percent = 100;
    wait_ns(3_000.0);
    foreach (phases[p]) begin
      $display("[%0.0f ns] core reset %0.0f ps before a core edge with an event cut", $realtime / 1000.0,
               phases[p]);
      resets_core_cut(phases[p]);
    end
    u_macro.set_rate(0, ResetsChannels, 0.0);
    drain(40.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Scenario
  //--------------------------------------------------------------------------------------

  task automatic run_reset_fast_edges();
    real phases[4] = '{5.0, 1600.0, 1615.0, 3210.0};
    int event_index;
    bit invalid;
    bring_up(ResetsLatency, ResetsWindow);
    set_channels(0, ResetsChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, ResetsChannels, 2.0);
    u_sink.ready_percent = 80;
    wait_ns(5_000.0);

    foreach (phases[p]) begin
      $display("[%0.0f ns] start sweep, pin falls %0.0f ps before a core edge", $realtime / 1000.0,
               phases[p]);
      resets_start_sweep(phases[p]);
    end
    $display("[%0.0f ns] end sweep", $realtime / 1000.0);
    resets_end_sweep();
    drain(40.0);

    // trigger flags against the rule of each probe
    foreach (resets_probes[i]) begin
      event_index = -1;
      foreach (u_sink.events[e]) if (u_sink.events[e].number == resets_probes[i].number) event_index = e;
      if (event_index < 0) begin
        check(0, $sformatf("%s: trigger %0d left no event", resets_probes[i].label,
                           resets_probes[i].number));
        continue;
      end
      invalid = u_sink.events[event_index].request_flags.time_invalid;
      if (resets_probes[i].expect_invalid < 0) resets_free(resets_probes[i].label, invalid);
      else check(invalid == resets_probes[i].expect_invalid[0],
                 $sformatf("%s: trigger %0d time_invalid %0d", resets_probes[i].label,
                           resets_probes[i].number, invalid));
    end

    foreach (resets_outcomes[key]) $display("free-order outcome %s seen %0d times", key, resets_outcomes[key]);
  endtask

  // streaming frames ended by the message or by the reset
  task automatic run_reset_fast_edges_stream();
    real phases[4] = '{5.0, 1600.0, 1615.0, 3210.0};
    bring_up(ResetsLatency, ResetsWindow);
    set_channels(0, ResetsChannels, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 500);
    start_run();
    u_macro.set_rate(0, ResetsChannels, 2.0);
    u_sink.ready_percent = 80;
    wait_ns(5_000.0);
    foreach (phases[p]) begin
      $display("[%0.0f ns] stream sweep, pin falls %0.0f ps before a core edge", $realtime / 1000.0,
               phases[p]);
      resets_stream_sweep(phases[p]);
    end
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, ResetsChannels, 0.0);
    stream_drain(40.0);

    foreach (resets_outcomes[key]) $display("free-order outcome %s seen %0d times", key, resets_outcomes[key]);
  endtask

  task automatic dispatch_resets(input string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_fast_edges": run_reset_fast_edges();
      "reset_fast_edges_stream": run_reset_fast_edges_stream();
      "reset_fast_first_hits": run_reset_fast_first_hits();
      "reset_core_cut": run_reset_core_cut();
      default: found = 1'b0;
    endcase
  endtask
