// Orphan hold and fast-reset scenarios at the shortest latency

  localparam int LateLatency = 16;
  localparam int LateChannels = 32;

  // orphan hold
  localparam int LateOrphanTimeout = 1023;
  localparam int LateTileWindow = 200;
  localparam int LateTileTriggers = 15;
  localparam int LateGapTicks = LateOrphanTimeout + 1500;
  localparam real LateEdgeDelay = 20.3;

  // requests across a fast reset
  localparam int LateResetWindow = 1991;
  localparam real LateResetRate = 0.8;
  localparam int LateResetHoldCycles = 16;
  localparam int LateQuietTicks = 100;
  localparam int LateBaitTicks = 1000;
  localparam int LateCaptureSlack = 16;
  localparam int LateStallTriggers = 8;
  localparam int LateStallSpacing = 500;
  localparam int LateStallReset = 34_000;
  localparam int LateSweepMargin = 4096;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // event indices with a given number
  function automatic void late_events_of(event_num_t number, ref int found[$]);
    found.delete();
    foreach (u_sink.events[e]) if (u_sink.events[e].number == number) found.push_back(e);
  endfunction

  // window start of an event's trigger, in macro periods, -1 when the trigger is unknown
  function automatic longint late_window_start(int event_index, int latency);
    int trigger;
    trigger = find_trigger(u_sink.events[event_index].number);
    if (trigger < 0) return -1;
    return period_at(u_timing.sent[trigger].sampled) - longint'(latency);
  endfunction

  // true when the macro logged a rising edge of the channel in the period
  function automatic bit late_rise_at(int channel, longint period);
    for (int i = first_rise(period); i < u_macro.rise_log.size() && u_macro.rise_log[i].period == period; i++) begin
      if (int'(u_macro.rise_log[i].channel) == channel) return 1;
    end
    return 0;
  endfunction

  // Wait for the end of the period with coarse count 'target', as coarse_tag_o shows it. A
  // target already passed fails at once, because the count would take 105 us to come back.
  task automatic late_wait_coarse(int target);
    if (int'(u_macro.coarse_now) > target) begin
      check(0, $sformatf("coarse count %0d already past %0d", u_macro.coarse_now, target));
      return;
    end
    while (u_macro.coarse_now != coarse_t'(target)) @(posedge clk_fast_i);
  endtask

  task automatic late_wait_period(longint target);
    while (u_macro.period < target) @(posedge clk_fast_i);
  endtask

  // one counter, with a line in the log
  task automatic late_counter(counter_e index, string name, output apb_data_t value);
    read_counter(index, value);
    $display("[%0.0f ns] %s %0d", $realtime / 1000.0, name, value);
  endtask

  //--------------------------------------------------------------------------------------
  // Orphan hold at latency 16 with a trigger-free gap longer than the timeout
  //--------------------------------------------------------------------------------------

  typedef struct {
    string     label;
    int        channel;
    longint    key;
    int        width_ticks;
    bit        covered;
    hit_kind_e kind;
    int        trigger;
  } late_pulse_t;

  late_pulse_t late_pulses[$];

  // Take the time of each channel's last hit word. The header of an event can leave before
  // its window is read, so only the hit word shows when a pulse was decided.
  realtime late_hit_time[int];
  always @(posedge clk_core_i) begin
    hit_word_t word;
    word = m_axis_tdata_o;
    if (rst_core_ni === 1'b1 && m_axis_tvalid_o === 1'b1 && m_axis_tready_i === 1'b1 &&
        word.tag == TAG_HIT)
      late_hit_time[int'(word.channel)] = $realtime;
  end

  // triggers whose windows tile time
  task automatic late_tile(int count);
    for (int k = 0; k < count; k++) begin
      u_timing.trigger();
      wait_core(LateTileWindow / 2);
    end
  endtask

  // Tile, let the last window close, then raise one channel and hold every trigger back for
  // longer than the orphan timeout. With 'covered' set, one trigger right after the edge
  // opens a window over it. A width of 0 never falls.
  task automatic late_orphan_round(string label, int channel, bit covered, int width_ticks,
                                   hit_kind_e kind);
    late_pulse_t pulse;
    apb_data_t orphans_before;
    apb_data_t unpaired_before;
    apb_data_t value;
    longint now;

    $display("[%0.0f ns] round %s: %0d tiled triggers", $realtime / 1000.0, label, LateTileTriggers);
    late_tile(LateTileTriggers);
    wait_ns((LateTileWindow + 100) * TickNs);
    late_counter(CNT_ORPHANS, "ORPHANS", orphans_before);
    late_counter(CNT_UNPAIRED_TRAILING, "UNPAIRED_TRAILING", unpaired_before);

    // raise the channel, and open a window over it when covered
    now = u_macro.period;
    pulse.label = label;
    pulse.channel = channel;
    pulse.key = now + longint'($floor(LateEdgeDelay));
    pulse.width_ticks = width_ticks;
    pulse.covered = covered;
    pulse.kind = kind;
    pulse.trigger = -1;
    check(u_macro.inject(channel, LateEdgeDelay, real'(width_ticks) * TickNs),
          $sformatf("round %s: pulse on channel %0d placed", label, channel));
    if (covered) begin
      pulse.trigger = int'(u_timing.next_number);
      u_timing.trigger();
    end
    $display("[%0.0f ns] round %s: channel %0d rises in period %0d, %s, %s, no trigger for %0d ticks",
             $realtime / 1000.0, label, channel, pulse.key,
             width_ticks == 0 ? "never falls" : $sformatf("falls %0d ticks later", width_ticks),
             covered ? $sformatf("covered by trigger %0d", pulse.trigger) : "in no window",
             LateGapTicks);
    late_pulses.push_back(pulse);

    // count no orphan halfway to the timeout and one soon after it
    late_wait_period(pulse.key + LateOrphanTimeout / 2);
    late_counter(CNT_ORPHANS, "ORPHANS halfway to the timeout", value);
    check(value == orphans_before, $sformatf("round %s: no orphan counted halfway to the timeout", label));
    late_wait_period(pulse.key + LateOrphanTimeout + 300);
    late_counter(CNT_ORPHANS, "ORPHANS past the timeout", value);
    check(value == orphans_before + (kind == KIND_ORPHAN ? 1 : 0),
          $sformatf("round %s: ORPHANS %0d past the timeout, %0d before", label, value, orphans_before));

    // wait out the gap, then count the unpaired trailing edge
    late_wait_period(pulse.key + LateGapTicks);
    late_counter(CNT_UNPAIRED_TRAILING, "UNPAIRED_TRAILING after the gap", value);
    check(value == unpaired_before + (kind == KIND_ORPHAN && width_ticks > 0 ? 1 : 0),
          $sformatf("round %s: UNPAIRED_TRAILING %0d after the gap, %0d before", label, value,
                    unpaired_before));
  endtask

  // every pulse once in each event whose window covers its key, of the right kind, and
  // only after its pairing was decided
  task automatic late_orphan_delivery(late_pulse_t pulse);
    longint start;
    longint rel;
    int covering;
    int found;
    int stray;
    real held_ticks;
    covering = 0;
    found = 0;
    stray = 0;
    check(late_rise_at(pulse.channel, pulse.key),
          $sformatf("round %s: rising edge of channel %0d logged in period %0d", pulse.label,
                    pulse.channel, pulse.key));
    foreach (u_sink.events[e]) begin
      int here;
      start = late_window_start(e, LateLatency);
      if (start < 0) continue;
      rel = pulse.key - start;
      here = 0;
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        if (int'(u_sink.hits[u_sink.events[e].first_hit + h].channel) != pulse.channel) continue;
        if (longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse) == rel &&
            u_sink.hits[u_sink.events[e].first_hit + h].kind == pulse.kind) here++;
        else stray++;
      end
      if (rel >= 0 && rel < longint'(u_sink.events[e].window_len)) begin
        covering++;
        check(here == 1, $sformatf("round %s: event %0d holds the hit of channel %0d %0d times",
                                   pulse.label, u_sink.events[e].number, pulse.channel, here));
        held_ticks = late_hit_time.exists(pulse.channel) ?
            (late_hit_time[pulse.channel] - u_macro.first_edge) / FastPeriod - real'(pulse.key) : -1.0;
        check(held_ticks >= real'(pulse.kind == KIND_ORPHAN ? LateOrphanTimeout : pulse.width_ticks),
              $sformatf("round %s: hit word of event %0d leaves %0.0f ticks after the leading edge",
                        pulse.label, u_sink.events[e].number, held_ticks));
      end else begin
        stray += here;
      end
      found += here;
    end
    check(stray == 0, $sformatf("round %s: %0d other hits of channel %0d", pulse.label, stray,
                                pulse.channel));
    check(covering == (pulse.covered ? 1 : 0),
          $sformatf("round %s: %0d windows cover the leading edge", pulse.label, covering));
    $display("round %s: channel %0d delivered %0d time(s) as kind %0d", pulse.label, pulse.channel,
             found, pulse.kind);
  endtask

  task automatic run_dr4_orphan_hold();
    int pulse_channels[5] = '{13, 14, 29, 30, 15};
    apb_data_t value;
    longint lost;
    longint duplicated;
    int counted;
    int flagged;
    bring_up(LateLatency, LateTileWindow, 2047, LateOrphanTimeout);
    set_channels(0, LateChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    u_macro.set_rate(0, LateChannels, 2.0);
    foreach (pulse_channels[i]) u_macro.set_rate(pulse_channels[i], 1, 0.0);
    wait_ns(2000.0);

    // raise edges that never fall or fall after the timeout, in and out of a window
    late_orphan_round("A", 13, 0, 0, KIND_ORPHAN);
    late_orphan_round("B", 14, 1, 0, KIND_ORPHAN);
    late_orphan_round("C", 29, 0, LateOrphanTimeout + 400, KIND_ORPHAN);
    late_orphan_round("D", 30, 1, LateOrphanTimeout + 400, KIND_ORPHAN);

    // pair a pulse that falls before the timeout, however long it is
    late_orphan_round("E", 15, 1, LateOrphanTimeout - 123, KIND_PAIRED);

    $display("[%0.0f ns] tiled triggers after the last gap", $realtime / 1000.0);
    late_tile(LateTileTriggers);
    u_macro.set_rate(0, LateChannels, 0.0);
    drain(40.0);

    foreach (late_pulses[i]) late_orphan_delivery(late_pulses[i]);

    // check every hit around the edges, with nothing lost or flagged
    count_hits(0, u_sink.events.size(), LateLatency, lost, duplicated, counted);
    check(counted == u_sink.events.size() && counted > 5 * LateTileTriggers,
          $sformatf("%0d of %0d events counted", counted, u_sink.events.size()));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit once in its event (%0d missing, %0d repeated)", lost, duplicated));
    flagged = 0;
    foreach (u_sink.events[e]) begin
      if (u_sink.events[e].data_flags != '0 || u_sink.events[e].loss_mask != '0 ||
          u_sink.events[e].request_flags.lost)
        flagged++;
    end
    check(flagged == 0, $sformatf("%0d events lost or flagged", flagged));
    late_counter(CNT_ORPHANS, "ORPHANS", value);
    check(value == 4, $sformatf("ORPHANS %0d after 4 orphans", value));
    late_counter(CNT_UNPAIRED_TRAILING, "UNPAIRED_TRAILING", value);
    check(value == 2, $sformatf("UNPAIRED_TRAILING %0d after 2 late trailing edges", value));
    late_counter(CNT_RING_LOSSES, "RING_LOSSES", value);
    check(value == 0, "no ring loss");
    late_counter(CNT_QUEUE_LOSSES, "QUEUE_LOSSES", value);
    check(value == 0, "no queue loss");
    u_apb.read_ok(ADDR_STICKY, value);
    check(!value[5], $sformatf("sticky hit_lost clear (STICKY 0x%08h)", value));
  endtask

  //--------------------------------------------------------------------------------------
  // Requests pending across a fast reset at latency 16 and window 1,991
  //--------------------------------------------------------------------------------------

  typedef enum int {
    LATE_READ_FULL,
    LATE_PENDING,
    LATE_INVALID,
    LATE_AFTER,
    LATE_STALLED
  } late_role_e;

  typedef struct {
    event_num_t number;
    late_role_e role;
    longint     fall_period;
    string      round;
  } late_request_t;

  late_request_t late_requests[$];

  function automatic void late_note(event_num_t number, late_role_e role, longint fall_period,
                                    string round);
    late_requests.push_back('{number, role, fall_period, round});
  endfunction

  // A trigger sampled at about coarse count 'target'; the driver takes two core edges, so it
  // is queued four ticks ahead
  task automatic late_trigger_at(int target, string round, output event_num_t number);
    late_wait_coarse(target - 4);
    number = u_timing.next_number;
    u_timing.trigger();
    $display("[%0.0f ns] round %s: trigger %0d queued at C = %0d for a window from about C = %0d",
             $realtime / 1000.0, round, number, u_macro.coarse_now + 1, target - LateLatency);
  endtask

  // wait until every taken trigger has left as an event
  task automatic late_settle();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    while (u_sink.events.size() < triggers_since_reset()) wait_core(16);
  endtask

  // restart the coarse count with a fast reset, then make time valid again
  task automatic late_restart_count();
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    wait_core(LateResetHoldCycles);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    wait (coarse_tag_o != 0);
    wait_core(24);
    begin_spill();
  endtask

  // Drop the fast reset pin 'fall_ps' into the period after reset_at, with one trigger while
  // the pin is low and one before the next begin-of-spill. The sources stop at the fall and
  // resume at coarse count 'quiet_until', then triggers run until 'bait_until'.
  task automatic late_reset_resume(string round, int reset_at, real fall_ps, bit hold,
                                   int quiet_until, int bait_until);
    longint fall_period;
    late_wait_coarse(reset_at);
    #(fall_ps);
    rst_fast_ni = 1'b0;
    fall_period = period_at($realtime);
    u_macro.set_rate(0, LateChannels, 0.0);
    $display("[%0.0f ns] round %s: fast reset pin falls in period %0d, C = %0d", $realtime / 1000.0,
             round, fall_period, reset_at + 1);
    foreach (late_requests[i]) if (late_requests[i].round == round) late_requests[i].fall_period = fall_period;
    wait_core(6);
    late_note(u_timing.next_number, LATE_INVALID, fall_period, round);
    u_timing.trigger();
    wait_core(LateResetHoldCycles - 6);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    wait (coarse_tag_o != 0);
    $display("[%0.0f ns] round %s: fast reset released", $realtime / 1000.0, round);
    wait_core(4);
    late_note(u_timing.next_number, LATE_INVALID, fall_period, round);
    u_timing.trigger();

    // resume hits and valid time
    late_wait_coarse(quiet_until);
    u_macro.set_rate(0, LateChannels, LateResetRate);
    begin_spill();
    if (hold) begin
      u_sink.hold_low = 0;
      $display("[%0.0f ns] round %s: output released", $realtime / 1000.0, round);
    end
    $display("[%0.0f ns] round %s: traffic and time valid again at C = %0d, triggers until C = %0d",
             $realtime / 1000.0, round, u_macro.coarse_now, bait_until);
    while (int'(u_macro.coarse_now) < bait_until) begin
      late_note(u_timing.next_number, LATE_AFTER, fall_period, round);
      u_timing.trigger();
      wait_core(500);
    end
  endtask

  // One round: a trigger whose window is read in full before the reset (when full_at is 0
  // or more), 'queued' triggers from first_at, spacing ticks apart, and the fast reset after
  // reset_at. Hits resume once the new count has passed the count at the fall, so every hit
  // in the pending windows' range of the new count is keyed after the reset, and triggers
  // run until the new count is well past the pending windows' ends.
  task automatic late_reset_round(string round, int full_at, int first_at, int queued,
                                  int spacing, int reset_at, real fall_ps, bit hold);
    event_num_t number;
    int last_end;
    late_settle();
    late_restart_count();
    $display("[%0.0f ns] round %s: count restarted, C = %0d", $realtime / 1000.0, round,
             u_macro.coarse_now);
    if (full_at >= 0) begin
      late_trigger_at(full_at, round, number);
      late_note(number, LATE_READ_FULL, 0, round);
      if (hold) begin
        u_sink.hold_low = 1;
        $display("[%0.0f ns] round %s: output held", $realtime / 1000.0, round);
      end
    end
    for (int k = 0; k < queued; k++) begin
      late_trigger_at(first_at + k * spacing, round, number);
      late_note(number, LATE_PENDING, 0, round);
    end
    last_end = first_at + (queued - 1) * spacing - LateLatency + LateResetWindow;
    late_reset_resume(round, reset_at, fall_ps, hold, reset_at + LateQuietTicks,
                      last_end + LateBaitTicks);
  endtask

  // Output held for longer than the expiry age, with requests queued behind the full readout
  // and fragment FIFOs, then a fast reset. Returns EXPIRED just before the reset.
  task automatic late_expiry_round(string round, output apb_data_t expired_before);
    event_num_t number;
    late_settle();
    late_restart_count();
    $display("[%0.0f ns] round %s: count restarted, C = %0d, output held", $realtime / 1000.0,
             round, u_macro.coarse_now);
    u_sink.hold_low = 1;
    for (int k = 0; k < LateStallTriggers; k++) begin
      late_trigger_at(300 + k * LateStallSpacing, round, number);
      late_note(number, LATE_STALLED, 0, round);
    end
    late_wait_coarse(LateStallReset - 400);
    late_counter(CNT_EXPIRED, "EXPIRED before the fast reset", expired_before);

    // Resume hits soon after the release, inside the stalled windows' range of the new count.
    // A stale hit in a stalled event then maps to a period with no logged rising edge.
    late_reset_resume(round, LateStallReset, 300.0, 1, LateQuietTicks,
                      LateQuietTicks + 3 * LateBaitTicks);
  endtask

  // A stalled request carries expired only when its window start passed the expiry age
  // before the reset, and then leaves as Expiry describes, without incomplete. One left unread
  // far past that age must have expired. One that is neither was read in full and holds every
  // hit.
  task automatic late_stalled_check(late_request_t request, int e, string name);
    longint age;
    longint lost;
    longint duplicated;
    int counted;
    age = request.fall_period - late_window_start(e, LateLatency);
    check(!u_sink.events[e].request_flags.time_invalid, $sformatf("%s not time_invalid", name));
    if (u_sink.events[e].data_flags.expired) begin
      check(age > longint'(EXPIRY_TICKS),
            $sformatf("%s expired, window start %0d ticks behind at the reset", name, age));
      check(!u_sink.events[e].data_flags.incomplete,
            $sformatf("%s expired before the reset leaves unchanged, without incomplete", name));
    end else if (u_sink.events[e].data_flags.incomplete) begin
      check(age <= longint'(EXPIRY_TICKS + LateSweepMargin),
            $sformatf("%s incomplete but not expired, window start %0d ticks behind at the reset",
                      name, age));
    end else begin
      count_hits(e, e + 1, LateLatency, lost, duplicated, counted);
      check(lost == 0 && duplicated == 0,
            $sformatf("%s read in full before the reset holds every hit once (%0d missing, %0d repeated)",
                      name, lost, duplicated));
    end
  endtask

  // flags and hits of one request against Resets
  task automatic late_reset_check(late_request_t request);
    int found[$];
    int e;
    longint start;
    longint key;
    longint lost;
    longint duplicated;
    int counted;
    int after;
    string name;
    late_events_of(request.number, found);
    name = $sformatf("round %s: trigger %0d", request.round, request.number);
    check(found.size() == 1, $sformatf("%s left %0d events", name, found.size()));
    if (found.size() == 0) return;
    e = found[0];
    $display("%s, %s: window from period %0d, fast reset in period %0d, %0d hits, request flags 0x%02h, data flags 0x%02h",
             name, request.role.name(), late_window_start(e, LateLatency), request.fall_period,
             u_sink.events[e].hit_count, u_sink.events[e].request_flags, u_sink.events[e].data_flags);
    check(!u_sink.events[e].request_flags.lost, $sformatf("%s not lost", name));
    if (request.role != LATE_STALLED)
      check(!u_sink.events[e].data_flags.expired, $sformatf("%s not expired", name));
    case (request.role)
      LATE_READ_FULL: begin
        check(!u_sink.events[e].request_flags.time_invalid && !u_sink.events[e].data_flags.incomplete,
              $sformatf("%s read in full before the reset leaves unchanged", name));
        count_hits(e, e + 1, LateLatency, lost, duplicated, counted);
        check(counted == 1 && lost == 0 && duplicated == 0,
              $sformatf("%s holds every hit of its window once (%0d missing, %0d repeated)", name,
                        lost, duplicated));
      end
      LATE_PENDING, LATE_STALLED: begin
        start = late_window_start(e, LateLatency);
        if (request.role == LATE_PENDING) begin
          check(!u_sink.events[e].request_flags.time_invalid && u_sink.events[e].data_flags.incomplete,
                $sformatf("%s pending at the reset leaves incomplete, not time_invalid", name));
        end else begin
          late_stalled_check(request, e, name);
        end
        after = 0;
        for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
          key = start + longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
          if (key > request.fall_period + LateCaptureSlack ||
              !late_rise_at(u_sink.hits[u_sink.events[e].first_hit + h].channel, key)) begin
            after++;
            $display("%s: hit of channel %0d at window time %0d is no rising edge before the reset",
                     name, u_sink.hits[u_sink.events[e].first_hit + h].channel,
                     u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
          end
        end
        check(after == 0, $sformatf("%s holds no hit keyed after the reset (%0d of %0d)", name,
                                    after, u_sink.events[e].hit_count));
      end
      LATE_INVALID: begin
        check(u_sink.events[e].request_flags.time_invalid && u_sink.events[e].hit_count == 0,
              $sformatf("%s taken while time is invalid leaves time_invalid with no hits", name));
      end
      default: begin
        check(!u_sink.events[e].request_flags.time_invalid,
              $sformatf("%s after the begin-of-spill is not time_invalid", name));
        if (!u_sink.events[e].data_flags.incomplete) begin
          count_hits(e, e + 1, LateLatency, lost, duplicated, counted);
          check(lost == 0 && duplicated == 0,
                $sformatf("%s holds every hit of its window once (%0d missing, %0d repeated)",
                          name, lost, duplicated));
        end
      end
    endcase
  endtask

  task automatic late_reset_bring_up();
    bring_up(LateLatency, LateResetWindow);
    set_channels(0, LateChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    u_macro.set_rate(0, LateChannels, LateResetRate);
    wait_ns(2000.0);
  endtask

  // Check every request and that every taken trigger left once, and count the expired events
  task automatic late_reset_finish(output int expired);
    int found[$];
    int missing;
    late_settle();
    u_macro.set_rate(0, LateChannels, 0.0);
    drain(40.0);
    foreach (late_requests[i]) late_reset_check(late_requests[i]);
    missing = 0;
    expired = 0;
    foreach (u_timing.sent[i]) begin
      if (!u_timing.sent[i].taken) continue;
      late_events_of(u_timing.sent[i].number, found);
      if (found.size() != 1) begin
        missing++;
        $display("trigger %0d left %0d events", u_timing.sent[i].number, found.size());
      end else if (u_sink.events[found[0]].data_flags.expired) begin
        expired++;
      end
    end
    check(missing == 0, $sformatf("every one of %0d triggers left exactly one event (%0d did not)",
                                  u_timing.triggers_taken, missing));
  endtask

  task automatic run_reset_fast_cr4();
    apb_data_t value;
    int expired;
    late_reset_bring_up();

    // reproduce the finding: window [284, 2275) and two queued behind it, reset at C = 310
    late_reset_round("A", -1, 300, 3, 3, 309, 5.0, 0);

    // hold a window read in full on the output, then leave three pending
    late_reset_round("B", 300, 3700, 3, 4, 3719, 700.0, 1);

    // end windows partly elapsed at the reset, with hits keyed before it
    late_reset_round("C", -1, 1000, 3, 200, 2499, 1300.0, 0);

    late_reset_finish(expired);
    late_counter(CNT_EXPIRED, "EXPIRED", value);
    check(expired == 0 && value == 0, $sformatf("no request expired (%0d flagged, EXPIRED %0d)",
                                                expired, value));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11] && !value[9], $sformatf("sticky time_invalid set, expired clear (STICKY 0x%08h)",
                                           value));
  endtask

  // requests stalled past the expiry age, then a fast reset
  task automatic run_reset_fast_cr4_expiry();
    apb_data_t value;
    apb_data_t expired_before;
    int expired;
    late_reset_bring_up();
    late_expiry_round("D", expired_before);
    late_reset_finish(expired);

    // count each expired request once and none by the reset
    late_counter(CNT_EXPIRED, "EXPIRED", value);
    check(expired > 0, $sformatf("%0d stalled requests expired", expired));
    check(value == apb_data_t'(expired),
          $sformatf("EXPIRED %0d, %0d events flagged expired, %0d counted before the reset", value,
                    expired, expired_before));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11] && value[9], $sformatf("sticky time_invalid and expired set (STICKY 0x%08h)",
                                          value));
  endtask

  task automatic dispatch_review_late(input string name, output bit found);
    found = 1'b1;
    case (name)
      "dr4_orphan_hold": run_dr4_orphan_hold();
      "reset_fast_cr4": run_reset_fast_cr4();
      "reset_fast_cr4_expiry": run_reset_fast_cr4_expiry();
      default: found = 1'b0;
    endcase
  endtask
