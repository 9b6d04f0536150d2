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
  // Capture hand-off queue overflow after a fast reset
  //--------------------------------------------------------------------------------------

  localparam int LossLatency = 500;
  localparam int LossWindow = 400;
  localparam int LossDense = 3;
  localparam int LossQuiet = 4;
  localparam int LossProbes = 5;
  localparam real LossRateMhz = 2.0;

  // channels pulsed every 2 ticks from C = 1, their modes and pulse counts
  int         loss_dense[LossDense] = '{2, 37, 69};
  edge_mode_e loss_modes[LossDense] = '{MODE_PAIRED, MODE_LEADING, MODE_TRAILING};
  int         loss_pulses[LossDense] = '{20, 14, 32};

  // channels with one directed pulse each, keyed at a known C, beside random traffic
  int         loss_quiet[LossQuiet] = '{3, 38, 70, 97};
  int         loss_quiet_at[LossQuiet] = '{3, 11, 25, 41};

  // window starts, in C after the fast reset, of the directed triggers
  int         loss_starts[LossProbes] = '{0, 48, 100, 160, 260};

  typedef struct {
    event_num_t number;
    longint     start;
  } loss_probe_t;

  // every group used holds one dense channel, except group 6, which has none
  function automatic bit loss_group_used(int group);
    return group == 0 || group == 2 || group == 4 || group == 6;
  endfunction

  function automatic int loss_find_event(event_num_t number);
    foreach (u_sink.events[e]) if (u_sink.events[e].number == number) return e;
    return -1;
  endfunction

  // hits of a channel in an event, by C of their key
  function automatic int loss_hits_at(int event_index, longint start, int channel, longint key);
    int count;
    count = 0;
    for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
      if (u_sink.hits[u_sink.events[event_index].first_hit + h].channel == channel &&
          start + longint'(u_sink.hits[u_sink.events[event_index].first_hit + h].rel_coarse) == key)
        count++;
    end
    return count;
  endfunction

  function automatic int loss_hits_of(int event_index, int channel);
    int count;
    count = 0;
    for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
      if (u_sink.hits[u_sink.events[event_index].first_hit + h].channel == channel) count++;
    end
    return count;
  endfunction

  task automatic loss_read_counts(output apb_data_t queue, output apb_data_t ring,
                                  output apb_data_t per_channel[NUM_CHANNELS]);
    read_counter(CNT_QUEUE_LOSSES, queue);
    read_counter(CNT_RING_LOSSES, ring);
    foreach (per_channel[c]) per_channel[c] = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (loss_group_used(c / GROUP_CHANNELS))
        u_apb.read_ok(ADDR_CHAN_LOSSES + apb_addr_t'(4 * c), per_channel[c]);
    end
  endtask

  task automatic loss_traffic(real mhz);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (loss_group_used(g)) u_macro.set_rate(g * GROUP_CHANNELS + 8, 8, mhz);
    end
  endtask

  // One fast reset with dense channels from the advance; returns the hits lost in loss spans
  task automatic loss_round(int round, bit with_reset, real release_offset_ps, int delay_max,
                            output int lost_seen);
    apb_data_t queue_before;
    apb_data_t ring_before;
    apb_data_t chan_before[NUM_CHANNELS];
    apb_data_t queue_after;
    apb_data_t ring_after;
    apb_data_t chan_after[NUM_CHANNELS];
    apb_data_t sticky;
    longint low_before[LossDense];
    longint high_before[LossDense];
    int sure_before[LossDense];
    loss_probe_t probes[$];
    realtime sampled;
    event_num_t number;
    longint trigger_tick;
    longint start;
    longint low;
    longint high;
    int event_index;
    int covering;
    int delivered;
    int missing;
    int behind;
    int queue_lost;
    longint key;
    int repeated;
    int count;
    int sure;
    longint chan_sum;
    longint other_losses;
    bit lost_here;
    lost_seen = 0;

    // quiet inputs and counts before the reset
    loss_traffic(0.0);
    wait_ns(1_000.0);
    loss_read_counts(queue_before, ring_before, chan_before);
    foreach (loss_dense[i]) begin
      low_before[i]  = u_checker.handoff_count_low(loss_dense[i]);
      high_before[i] = u_checker.handoff_count_high(loss_dense[i]);
      sure_before[i] = u_checker.handoff_sure_spans(loss_dense[i]);
    end

    // fast reset, released at the given offset after a core edge, or the start of a bucket
    u_macro.delay_max = delay_max;
    if (with_reset) begin
      @(negedge clk_fast_i);
      rst_fast_ni = 1'b0;
      wait_core(ResetsHoldCycles);
      @(posedge clk_core_i);
      #(release_offset_ps);
      rst_fast_ni = 1'b1;
      wait (coarse_tag_o != 0);
    end else begin
      // let the macro model take the edge first, so its count is that of the period ended
      do begin
        @(posedge clk_fast_i);
        #1;
      end while (u_macro.coarse_now % BUCKET_TICKS != 0);
    end
    resets_advance = $realtime;

    // pulses every 2 ticks from C = 1, one pulse per quiet channel, random traffic
    foreach (loss_dense[i]) begin
      for (int k = 0; k < loss_pulses[i]; k++) void'(u_macro.inject(loss_dense[i], 0.3 + 2.0 * k, TickNs));
    end
    foreach (loss_quiet[i]) void'(u_macro.inject(loss_quiet[i], loss_quiet_at[i] - 1 + 0.4, 4.0));
    loss_traffic(LossRateMhz);
    if (with_reset)
      $display("[%0.0f ns] round %0d: fast reset released %0.0f ps after a core edge, snapshot delay 1 to %0d, %0d dense channels pulsed from C = 1",
               $realtime / 1000.0, round, release_offset_ps, delay_max, LossDense);
    else
      $display("[%0.0f ns] round %0d: no reset, snapshot delay 1 to %0d, %0d dense channels pulsed from the start of a bucket, taken as C = 1",
               $realtime / 1000.0, round, delay_max, LossDense);

    // valid time, then triggers whose windows start at the chosen C
    wait_core(ResetsBlockCycles + 8);
    if (with_reset) u_timing.begin_spill();
    foreach (loss_starts[s]) begin
      // a trigger queued after core edge n is taken at n + 2, so queue it for the first edge
      // at or past the chosen C
      forever begin
        @(posedge clk_core_i);
        if (1 + longint'($floor(($realtime + 2 * CorePeriod - resets_advance) / FastPeriod + 0.5)) >=
            LossLatency + loss_starts[s])
          break;
      end
      @(negedge clk_core_i);
      number = u_timing.next_number;
      u_timing.trigger();
      wait_core(4);
      sampled = resets_trigger_sampled(number);
      trigger_tick = 1 + longint'($floor((sampled - resets_advance) / FastPeriod + 0.5));
      probes.push_back('{number, trigger_tick - LossLatency});
    end
    u_macro.delay_max = MAX_TAP_DELAY;
    wait_ns(4_000.0);
    loss_read_counts(queue_after, ring_after, chan_after);
    u_apb.read_ok(ADDR_STICKY, sticky);

    // the window from C = 0 covers every dense pulse
    covering = -1;
    foreach (probes[p]) begin
      event_index = loss_find_event(probes[p].number);
      $display("[%0.0f ns] round %0d: trigger %0d window from C = %0d: event %0d, loss mask 0x%02h, flags 0x%02h/0x%02h",
               $realtime / 1000.0, round, probes[p].number, probes[p].start, event_index,
               event_index < 0 ? 0 : u_sink.events[event_index].loss_mask,
               event_index < 0 ? 0 : u_sink.events[event_index].request_flags,
               event_index < 0 ? 0 : u_sink.events[event_index].data_flags);
      check(event_index >= 0 && probes[p].start >= loss_starts[p] && probes[p].start <= loss_starts[p] + 1,
            $sformatf("trigger %0d left an event, window from C = %0d", probes[p].number,
                      probes[p].start));
      if (p == 0) covering = event_index;
    end
    if (covering < 0) return;
    start = probes[0].start;
    check(start >= 0 && start <= 1, $sformatf("covering window starts at C = %0d", start));
    check(!u_sink.events[covering].request_flags.time_invalid && !u_sink.events[covering].request_flags.lost &&
          !u_sink.events[covering].data_flags.incomplete && !u_sink.events[covering].data_flags.expired,
          $sformatf("covering event %0d is valid and complete by its flags (0x%02h/0x%02h)",
                    u_sink.events[covering].number, u_sink.events[covering].request_flags,
                    u_sink.events[covering].data_flags));

    // dense channels: each pulse once at most, a loss flagged and counted
    chan_sum = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) chan_sum += longint'(chan_after[c] - chan_before[c]);
    foreach (loss_dense[i]) begin
      delivered = 0;
      repeated = 0;
      behind = 0;
      queue_lost = 0;
      for (int k = 0; k < loss_pulses[i]; k++) begin
        key = loss_modes[i] == MODE_TRAILING ? 2 + 2 * k : 1 + 2 * k;
        count = loss_hits_at(covering, start, loss_dense[i], key);
        if (count > 0) delivered++;
        if (count > 1) repeated++;
        if (count == 0 && !(with_reset && u_checker.handoff_in_span(loss_dense[i], key))) behind++;
        else if (count == 0 && u_checker.overrun_in_reach(loss_dense[i], key)) queue_lost++;
      end
      missing = loss_pulses[i] - delivered;
      lost_here = missing > 0;
      lost_seen += missing - behind;
      count = int'(chan_after[loss_dense[i]] - chan_before[loss_dense[i]]);
      low  = u_checker.handoff_count_low(loss_dense[i]) - low_before[i];
      high = u_checker.handoff_count_high(loss_dense[i]) - high_before[i];
      sure = u_checker.handoff_sure_spans(loss_dense[i]) - sure_before[i];
      $display("[%0.0f ns] round %0d: channel %0d (%s, %0d pulses): %0d delivered, %0d lost (%0d outside the loss span), CHAN_LOSSES +%0d, model %0d to %0d, %0s",
               $realtime / 1000.0, round, loss_dense[i], loss_modes[i].name(), loss_pulses[i],
               delivered, missing, behind, count, low, high,
               !with_reset ? "no capture loss in normal operation" :
               sure > 0 ? "capture loss certain" : "capture loss possible");
      check(repeated == 0 && loss_hits_of(covering, loss_dense[i]) == delivered,
            $sformatf("channel %0d: no hit repeated or off the pulses (%0d hits, %0d delivered)",
                      loss_dense[i], loss_hits_of(covering, loss_dense[i]), delivered));
      if (sure > 0)
        check(lost_here, $sformatf("channel %0d loses edges at its full hand-off queue", loss_dense[i]));
      if (lost_here) begin
        check(u_sink.events[covering].loss_mask[loss_dense[i] / GROUP_CHANNELS],
              $sformatf("covering event flags group %0d, which lost %0d hits of channel %0d",
                        loss_dense[i] / GROUP_CHANNELS, missing, loss_dense[i]));
        check(count >= 1, $sformatf("CHAN_LOSSES of channel %0d counts the loss (+%0d)",
                                    loss_dense[i], count));
      end else begin
        check(count == 0, $sformatf("CHAN_LOSSES of channel %0d unchanged without a loss (+%0d)",
                                    loss_dense[i], count));
      end
      // Hits lost outside the loss span found the derandomizer queue full and count one each.
      // A hit lost inside the span near the highest edge rate can also have been lost at the
      // derandomizer queue and then counts one more, and every count past a run's first is a
      // lost hit.
      check(longint'(count - behind) >= low && longint'(count - behind) <= high + queue_lost &&
            longint'(count - behind) <= longint'(missing - behind) + high / 2,
            $sformatf("CHAN_LOSSES of channel %0d +%0d, %0d of them for hits lost outside the loss span, model allows %0d to %0d for the capture loss and up to %0d for hits of the span lost at the derandomizer queue",
                      loss_dense[i], count, behind, low, high, queue_lost));
    end

    // quiet channels: the directed pulse once, nothing counted
    foreach (loss_quiet[i]) begin
      count = loss_hits_at(covering, start, loss_quiet[i], loss_quiet_at[i]);
      check(count == 1, $sformatf("channel %0d: pulse keyed at C = %0d delivered once (%0d)",
                                  loss_quiet[i], loss_quiet_at[i], count));
    end
    other_losses = chan_sum;
    foreach (loss_dense[i]) other_losses -= longint'(chan_after[loss_dense[i]] - chan_before[loss_dense[i]]);
    check(other_losses == 0, $sformatf("CHAN_LOSSES of the other channels +%0d", other_losses));
    check(!u_sink.events[covering].loss_mask[6], "covering event does not flag group 6, which has no dense channel");

    // counters: no ring loss, and the per-channel counts add up
    $display("[%0.0f ns] round %0d: QUEUE_LOSSES +%0d, RING_LOSSES +%0d, CHAN_LOSSES +%0d, STICKY 0x%04h",
             $realtime / 1000.0, round, queue_after - queue_before, ring_after - ring_before,
             chan_sum, sticky);
    check(ring_after == ring_before, "RING_LOSSES unchanged");
    check(longint'(queue_after - queue_before) == chan_sum,
          $sformatf("QUEUE_LOSSES +%0d equals the CHAN_LOSSES sum +%0d", queue_after - queue_before,
                    chan_sum));
    if (chan_sum > 0) check(sticky[5], "sticky hit_lost set");
  endtask

  task automatic run_reset_capture_loss();
    real offsets[4] = '{FastHalf, 5.0, FastPeriod + 5.0, 0.0};
    int delays[4] = '{1, 1, MAX_TAP_DELAY, 1};
    bit resets[4] = '{1, 1, 1, 0};
    int lost;
    int total;
    int fast_resets;
    bring_up(LossLatency, LossWindow);
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (loss_group_used(g)) set_channels(g * GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    end
    foreach (loss_dense[i]) set_channels(loss_dense[i], 1, 1, loss_modes[i], 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    loss_traffic(LossRateMhz);
    u_timing.source(0.3, 1);
    wait_ns(5_000.0);

    total = 0;
    fast_resets = 0;
    foreach (offsets[r]) begin
      loss_round(r, resets[r], offsets[r], delays[r], lost);
      total += lost;
      fast_resets += resets[r];
      wait_ns(2_000.0);
    end
    check(total > 0, $sformatf("%0d hits lost at full capture hand-off queues over %0d fast resets",
                               total, fast_resets));
    loss_traffic(0.0);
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

  //--------------------------------------------------------------------------------------
  // Ring start after a core reset alone
  //--------------------------------------------------------------------------------------

  localparam int RingStartTrials = 12;
  localparam int RingStartLatency = int'(LATENCY_RESET);

  // A write presented during a core reset enables channel 0, which pulses every two ticks or
  // so, and a begin-of-spill copies it at the edge at which busy_o falls (edge 3 after the
  // reset ends) or once busy_o shows the end. Windows of the reset latency then start 7 and 1
  // ticks before the edge at which the reset ends and 1 tick after it. Hit retention makes
  // that edge's C the ring's start, so the first two leave incomplete, the third does not, and
  // no event holds a hit keyed before it.
  task automatic resets_ring_start_trial(int bos_edge, inout int busy_edges, output int failed);
    int offsets[3] = '{-7, -1, 1};
    event_num_t numbers[3];
    apb_data_t rdata;
    bit error;
    int edges;
    int edge_index;
    int target;
    int event_index;
    int trigger;
    longint reset_end;
    longint start;
    longint key;
    longint earliest;
    failed = 0;
    u_macro.set_rate(0, 1, 400.0);
    wait_ns(500.0);

    // core reset, the write presented during it and the begin-of-spill held for the core
    @(negedge clk_core_i);
    rst_core_ni = 1'b0;
    wait_core(20);
    @(negedge clk_core_i);
    fork
      u_apb.transfer(1, ADDR_CHAN_CFG, chan_word(1, MODE_LEADING, 2, 0), 4'hF, rdata, error, 1);
    join_none
    u_timing.hold_until_ready = 1;
    u_timing.take_after_edges = bos_edge == 0 ? 0 : busy_edges + bos_edge - 5;
    u_timing.begin_spill();
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = u_sink.events.size();

    // busy_o falls two edges after the reset ends and shows low from the edge after
    edges = 0;
    do begin
      @(posedge clk_core_i);
      edges++;
    end while (busy_o !== 1'b0 && edges < 64);
    if (busy_edges == 0) busy_edges = edges;
    check(edges == busy_edges, $sformatf("busy_o low %0d edges after the pin rose (%0d before)",
                                         edges, busy_edges));
    reset_end = period_at($realtime - 3 * CorePeriod);
    edge_index = 4;

    // Count spill time from the edge at which the held begin-of-spill was sampled, which the
    // driver took as the edge after it was first driven during the reset
    while (u_timing.hold_until_ready) begin
      @(posedge clk_core_i);
      edge_index++;
    end
    u_timing.take_after_edges = 0;
    @(negedge clk_core_i);
    if (u_timing.spill_log.size() > 0 && u_timing.spill_log[$].kind == MSG_BOS)
      u_timing.bos_cycle = u_timing.cycle -
          longint'($floor(($realtime - u_timing.spill_log[$].sampled) / CorePeriod));

    // stop the pulses some 120 ticks after the reset ends
    while (edge_index < 64) begin
      @(posedge clk_core_i);
      edge_index++;
    end
    u_macro.set_rate(0, 1, 0.0);

    // triggers sampled at edge (offset + latency) / 2 + 1 after the reset ends
    foreach (offsets[i]) begin
      target = (offsets[i] + RingStartLatency) / 2 + 1;
      while (edge_index < target - 2) begin
        @(posedge clk_core_i);
        edge_index++;
      end
      @(negedge clk_core_i);
      numbers[i] = u_timing.next_number;
      u_timing.trigger();
    end
    wait_ns(3000.0);

    foreach (numbers[i]) begin
      trigger = find_trigger(numbers[i]);
      event_index = -1;
      foreach (u_sink.events[e]) if (u_sink.events[e].number == numbers[i]) event_index = e;
      if (trigger < 0 || event_index < 0) begin
        check(0, $sformatf("trigger %0d left an event", numbers[i]));
        failed++;
        continue;
      end
      start = period_at(u_timing.sent[trigger].sampled) - longint'(RingStartLatency) - reset_end;
      earliest = longint'(RingStartLatency);
      for (int h = 0; h < u_sink.events[event_index].hit_count; h++) begin
        key = start + longint'(u_sink.hits[u_sink.events[event_index].first_hit + h].rel_coarse);
        if (key < earliest) earliest = key;
      end
      $display("[%0.0f ns] begin-of-spill %s: window %0d ticks from the reset end, %0d hits from tick %0d, flags 0x%02h/0x%02h",
               $realtime / 1000.0, bos_edge == 0 ? "once busy_o shows the end" :
               $sformatf("at edge %0d", bos_edge), start, u_sink.events[event_index].hit_count,
               earliest, u_sink.events[event_index].request_flags, u_sink.events[event_index].data_flags);
      if (u_sink.events[event_index].request_flags.time_invalid ||
          (start < 0) != u_sink.events[event_index].data_flags.incomplete || earliest < 0) begin
        failed++;
      end
      check(!u_sink.events[event_index].request_flags.time_invalid &&
            (start < 0) == u_sink.events[event_index].data_flags.incomplete,
            $sformatf("window %0d ticks from the core reset's end %s incomplete", start,
                      start < 0 ? "leaves" : "does not leave"));
      check(earliest >= 0, $sformatf("window %0d ticks from the core reset's end holds no hit keyed before that end (earliest %0d)",
                                     start, earliest));
    end
  endtask

  task automatic run_reset_core_ring_start();
    int bos_edges[3] = '{0, 3, 3};
    int busy_edges;
    int failed;
    int failed_trials;
    bring_up(400, 300);
    set_channels(0, 1, 1, MODE_LEADING, 2, 0);
    start_run();
    u_sink.keep_hits = 1;
    u_macro.width_min_ns = 1.75;
    u_macro.width_max_ns = 1.75;
    u_macro.gap_min_ns = 1.75;
    busy_edges = 0;
    failed_trials = 0;
    wait_ns(2_000.0);
    for (int trial = 0; trial < RingStartTrials; trial++) begin
      resets_ring_start_trial(bos_edges[trial % 3], busy_edges, failed);
      if (failed != 0) failed_trials++;
      wait_ns(2_000.0);
    end
    $display("%0d of %0d core resets left a window with a wrong flag or an early hit", failed_trials,
             RingStartTrials);
    drain(40.0);
  endtask

  task automatic dispatch_resets(input string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_fast_edges": run_reset_fast_edges();
      "reset_fast_edges_stream": run_reset_fast_edges_stream();
      "reset_fast_first_hits": run_reset_fast_first_hits();
      "reset_core_cut": run_reset_core_cut();
      "reset_capture_loss": run_reset_capture_loss();
      "reset_core_ring_start": run_reset_core_ring_start();
      default: found = 1'b0;
    endcase
  endtask
