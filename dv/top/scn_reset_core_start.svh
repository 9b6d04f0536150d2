// Ring start after a core-domain reset

  //--------------------------------------------------------------------------------------
  // Windows around the key at which a core reset ends
  //--------------------------------------------------------------------------------------

  localparam int ResumeChannels = 32;
  localparam int ResumeRounds = 8;
  localparam int ResumeDeadTime = 2;
  localparam real ResumeRateLow = 3.0;
  localparam real ResumeRateHigh = 6.0;
  // pulse widths of 1.25 to 12.5 ticks
  localparam real ResumeWidthMinNs = 2.01;
  localparam real ResumeWidthMaxNs = 20.09;
  localparam int ResumeLatencyLow = 1200;
  localparam int ResumeLatencyHigh = 2600;
  localparam int ResumeWindowLow = 600;
  localparam int ResumeWindowHigh = 1400;
  // a window start this many ticks or more before the pin falls is well before the reset
  localparam int ResumeWellBefore = 64;
  // model ticks of hits kept from before each fall
  localparam int ResumeArchiveTicks = 6000;
  // core cycles from the count's advance after a fast reset until the core no longer blocks
  // the fast domain, with a margin
  localparam int ResumeBlockCycles = 24;
  // an edge keyed up to this many ticks before a copy's T may take the old configuration
  localparam int ResumeCopyDoubt = 32;
  // The checker wants the output quiet from the fifth core edge after the pin falls while the
  // pin is low, but from the pin's rise when it rises sooner. A shorter reset is therefore
  // given with no event on the output.
  localparam int ResumeQuietEdges = 4;
  // a reset this long or longer carries a STATUS read presented while the pin is low
  localparam int ResumeReadHold = 8;

  typedef enum int {
    RESUME_OPEN,
    RESUME_CLOSED,
    RESUME_MIXED,
    RESUME_BOTH
  } resume_variant_e;

  typedef enum int {
    RESUME_WELL_BEFORE,
    RESUME_JUST_BEFORE,
    RESUME_FROM_START
  } resume_place_e;

  // a trigger planned at the core edge that begins model tick time_tick
  typedef struct {
    longint        time_tick;
    longint        start;
    resume_place_e place;
    event_num_t    number;
    bit            queued;
  } resume_plan_t;

  resume_plan_t            resume_plan[$];
  logic [NUM_CHANNELS-1:0] resume_before[longint];
  int                      resume_latency;
  int                      resume_window;
  int                      resume_checked[3];
  int                      resume_flagged[3];
  longint                  resume_gone;
  longint                  resume_held;
  longint                  resume_tick_shift;
  int                      resume_either;

  // pin and busy_o times of the reset under way, shared with its forked watcher
  bit                      resume_risen;
  realtime                 resume_rise_time;
  realtime                 resume_busy_fall;

  // model tick of the fast period that holds a moment; an edge belongs to the period it begins
  function automatic longint resume_period_of(realtime moment);
    return longint'($floor((moment - u_macro.first_edge) / FastPeriod + 0.001)) + resume_tick_shift;
  endfunction

  // Measure model ticks against the macro model's periods, between two fast edges
  task automatic resume_measure(int round);
    longint shift;
    @(negedge clk_fast_i);
    shift = u_checker.tick_now() - u_macro.period;
    if (round > 0)
      check(shift == resume_tick_shift,
            $sformatf("round %0d: model tick = period + %0d as before", round, shift));
    resume_tick_shift = shift;
  endtask

  // C of a model tick, counted from the last restart of the coarse count
  function automatic longint resume_coarse_of(longint tick);
    return (tick - u_checker.model.handoff_origin) & 16'hffff;
  endfunction

  // Copy the model's hits keyed from 'from' on, before the reset empties its rings
  function automatic void resume_archive(longint from);
    longint key;
    resume_before.delete();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < u_checker.model.store[g].size(); i++) begin
        key = u_checker.model.store[g][i].key;
        if (key < from) continue;
        if (!resume_before.exists(key)) resume_before[key] = '0;
        resume_before[key][u_checker.model.store[g][i].channel] = 1'b1;
      end
    end
  endfunction

  // Plan a trigger whose window starts at 'start', moved one tick toward 'toward' when its
  // trigger time would fall between core edges. One trigger per core edge, in time order.
  function automatic void resume_add(longint start, resume_place_e place, longint edge_tick,
                                     int toward);
    resume_plan_t entry;
    int position;
    if ((((start + resume_latency - edge_tick) % 2) + 2) % 2 != 0) start += toward;
    entry.start = start;
    entry.time_tick = start + resume_latency;
    entry.place = place;
    entry.number = '0;
    entry.queued = 1'b0;
    foreach (resume_plan[i]) if (resume_plan[i].time_tick == entry.time_tick) return;
    position = resume_plan.size();
    while (position > 0 && resume_plan[position-1].time_tick > entry.time_tick) position--;
    resume_plan.insert(position, entry);
  endfunction

  task automatic resume_program(bit by_apply, output longint config_tick);
    edge_mode_e mode;
    int offset;
    offset = $urandom_range(2);
    u_apb.back_to_back = 1'b1;
    u_apb.write_ok(ADDR_LATENCY, apb_data_t'(resume_latency));
    u_apb.write_ok(ADDR_WINDOW, apb_data_t'(resume_window));
    for (int c = 0; c < ResumeChannels; c++) begin
      mode = edge_mode_e'((c + offset) % 3);
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c), chan_word(1, mode, ResumeDeadTime, 0));
    end
    cfg_latency = latency_t'(resume_latency);

    // A copy applies to edges keyed from its T on, which is no earlier than this
    config_tick = resume_period_of($realtime);
    if (by_apply) apply();
    u_apb.back_to_back = 1'b0;
  endtask

  // Queue each planned trigger at the core edge before the one that must take it
  task automatic resume_send();
    longint ahead;
    @(negedge clk_core_i);
    foreach (resume_plan[i]) begin
      forever begin
        ahead = resume_period_of($realtime + FastPeriod + CorePeriod);
        if (ahead >= resume_plan[i].time_tick) break;
        @(negedge clk_core_i);
      end
      if (ahead != resume_plan[i].time_tick) continue;
      resume_plan[i].number = u_timing.next_number;
      resume_plan[i].queued = 1'b1;
      u_timing.trigger();
    end
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
  endtask

  // Wait until every planned trigger has left and the model has compared it
  task automatic resume_wait_events(int first_event, real timeout_us);
    realtime deadline;
    int found;
    deadline = $realtime + timeout_us * 1.0e6;
    forever begin
      found = 0;
      foreach (resume_plan[i]) begin
        for (int e = first_event; e < u_sink.events.size(); e++) begin
          if (u_sink.events[e].number == resume_plan[i].number) begin
            found++;
            break;
          end
        end
      end
      if (found == resume_plan.size() || $realtime > deadline) break;
      wait_ns(500.0);
    end
    while (u_checker.events_undecided() > 0 && $realtime < deadline) wait_core(16);
    wait_core(16);
  endtask

  // Compare each planned trigger's event with the window start it was planned for: the
  // incomplete flag when the window starts before 'flag_below', none from 'ring_start' on, no
  // hit keyed before 'ring_start' or before the new configuration, and every hit of the
  // model's that is keyed from 'ring_start' on. The two starts differ only after both resets,
  // where Hit retention gives no key for the window starts between them.
  task automatic resume_check(int round, int first_event, longint fall_tick, longint flag_below,
                              longint ring_start, longint config_tick);
    string place_name[3] = '{"well before the reset", "just before the ring start",
                             "from the ring start"};
    int events_found;
    int e;
    int trigger;
    int wrong_plan;
    int wrong_flags;
    int wrong_model;
    int early_hits;
    int unset_hits;
    int missing_hits;
    int early;
    int unset;
    int missing;
    int expected_count;
    int gone;
    longint key;
    longint identity;
    longint last_key;
    bit want_incomplete;
    bit either;
    bit flags_ok;
    string wrong_list;
    int seen[longint];
    int wanted[longint];

    wrong_plan = 0;
    wrong_flags = 0;
    wrong_list = "";
    wrong_model = 0;
    early_hits = 0;
    unset_hits = 0;
    missing_hits = 0;
    foreach (resume_plan[i]) begin
      if (!resume_plan[i].queued) begin
        $display("round %0d: trigger at tick %0d missed its core edge", round,
                 resume_plan[i].time_tick);
        wrong_plan++;
        continue;
      end

      // the trigger as taken, and its window start in the model
      trigger = find_trigger(resume_plan[i].number);
      if (trigger < 0 || resume_period_of(u_timing.sent[trigger].sampled) != resume_plan[i].time_tick) begin
        $display("round %0d: trigger %0d not taken at tick %0d", round, resume_plan[i].number,
                 resume_plan[i].time_tick);
        wrong_plan++;
        continue;
      end
      if (!u_checker.model.taken.exists(resume_plan[i].number) ||
          u_checker.model.taken[resume_plan[i].number].start != resume_plan[i].start ||
          u_checker.model.taken[resume_plan[i].number].window != resume_window) begin
        $display("round %0d: trigger %0d: the model's window does not start at tick %0d", round,
                 resume_plan[i].number, resume_plan[i].start);
        wrong_model++;
      end

      events_found = 0;
      e = -1;
      for (int k = first_event; k < u_sink.events.size(); k++) begin
        if (u_sink.events[k].number == resume_plan[i].number) begin
          events_found++;
          e = k;
        end
      end
      if (events_found != 1) begin
        $display("round %0d: trigger %0d left %0d events", round, resume_plan[i].number,
                 events_found);
        wrong_flags++;
        continue;
      end

      // hits as received, by channel and tick in the window
      seen.delete();
      early = 0;
      unset = 0;
      last_key = resume_plan[i].start + resume_window;
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = resume_plan[i].start + longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        identity = longint'(u_sink.hits[u_sink.events[e].first_hit + h].channel) * 65536 +
            longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (seen.exists(identity)) seen[identity]++;
        else seen[identity] = 1;
        if (key < ring_start) early++;
        else if (key < config_tick - ResumeCopyDoubt) unset++;
      end

      // hits the model holds from the ring start on, leaving out those it is unsure of
      wanted.delete();
      expected_count = 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int k = 0; k < u_checker.model.store[g].size(); k++) begin
          key = u_checker.model.store[g][k].key;
          if (key < resume_plan[i].start || key < ring_start || key >= last_key) continue;
          if (u_checker.model.soft_key(u_checker.model.store[g][k].channel, key)) continue;
          identity = longint'(u_checker.model.store[g][k].channel) * 65536 +
              (key - resume_plan[i].start);
          if (wanted.exists(identity)) wanted[identity]++;
          else wanted[identity] = 1;
          expected_count++;
        end
      end
      missing = 0;
      foreach (wanted[id]) begin
        if (!seen.exists(id)) missing += wanted[id];
        else if (seen[id] < wanted[id]) missing += wanted[id] - seen[id];
      end

      // hits of the window keyed before the pin fell, which the reset dropped
      gone = 0;
      for (key = resume_plan[i].start; key < last_key && key <= fall_tick; key++) begin
        if (resume_before.exists(key)) gone += $countones(resume_before[key]);
      end

      want_incomplete = resume_plan[i].start < flag_below;
      either = !want_incomplete && resume_plan[i].start < ring_start;
      if (want_incomplete) flags_ok = u_sink.events[e].data_flags.incomplete;
      else if (either)
        flags_ok = (u_sink.events[e].data_flags & ~data_flags_t'(2)) == '0 &&
            u_sink.events[e].loss_mask == '0;
      else flags_ok = u_sink.events[e].data_flags == '0 && u_sink.events[e].loss_mask == '0;
      flags_ok &= !u_sink.events[e].request_flags.lost &&
          !u_sink.events[e].request_flags.time_invalid &&
          !u_sink.events[e].request_flags.no_spill &&
          u_sink.events[e].window_len == window_t'(resume_window);
      $display("round %0d: trigger %0d, window from %0d ticks %s the ring start (C %0d), %s%s: request flags 0x%02h, data flags 0x%02h, loss mask 0x%02h, %0d hits, %0d expected from the ring start, %0d missing, %0d keyed before the ring start, %0d before the configuration, %0d dropped with the reset",
               round, resume_plan[i].number,
               resume_plan[i].start < ring_start ? ring_start - resume_plan[i].start :
               resume_plan[i].start - ring_start,
               resume_plan[i].start < ring_start ? "before" : "after",
               resume_coarse_of(resume_plan[i].start), place_name[resume_plan[i].place],
               either ? ", either flag" : "", u_sink.events[e].request_flags, u_sink.events[e].data_flags,
               u_sink.events[e].loss_mask, u_sink.events[e].hit_count, expected_count, missing,
               early, unset, gone);
      resume_checked[resume_plan[i].place]++;
      resume_either += either;
      resume_flagged[resume_plan[i].place] += u_sink.events[e].data_flags.incomplete;
      if (want_incomplete) resume_gone += gone;
      resume_held += expected_count;
      if (!flags_ok) begin
        wrong_flags++;
        wrong_list = {wrong_list, $sformatf(" %0d", resume_plan[i].start - ring_start)};
      end
      early_hits += early;
      unset_hits += unset;
      missing_hits += missing;
    end

    check(wrong_plan == 0 && wrong_model == 0,
          $sformatf("round %0d: %0d triggers taken at their planned core edges with the model's window starts (%0d missed, %0d other starts)",
                    round, resume_plan.size(), wrong_plan, wrong_model));
    check(wrong_flags == 0,
          $sformatf("round %0d: incomplete exactly on the windows that start before the ring start, the others complete (%0d wrong%s)",
                    round, wrong_flags,
                    wrong_flags > 0 ? {", starting at ring start", wrong_list} : ""));
    check(early_hits == 0,
          $sformatf("round %0d: no hit keyed before the core reset ended (%0d sent)", round,
                    early_hits));
    check(unset_hits == 0,
          $sformatf("round %0d: no hit keyed before the new configuration (%0d sent)", round,
                    unset_hits));
    check(missing_hits == 0,
          $sformatf("round %0d: every hit the model holds from the ring start on was sent (%0d missing)",
                    round, missing_hits));
  endtask

  // One core reset, alone or with the fast reset, whose pin is low across 'hold' core edges,
  // then the configuration written again and triggers planned around the ring start
  task automatic resume_round(int round, int hold, bit spill_open, bit by_apply, bit both,
                              int fast_lag);
    realtime fall_time;
    realtime end_time;
    longint fall_tick;
    longint end_tick;
    longint restart_tick;
    longint ring_start;
    longint config_tick;
    longint bos_tick;
    longint earliest;
    longint high;
    longint low;
    longint bucket_start;
    int first_event;
    int phase;
    int steps;
    int counts[3];
    bit seen_high;

    // traffic under the last configuration, with the spill open or closed
    resume_measure(round);
    u_timing.source(0.4, 1);
    wait_ns(2000.0 + $urandom_range(2000));
    if (!spill_open) begin
      u_timing.end_spill();
      wait_ns(500.0 + $urandom_range(1500));
    end
    if (hold < ResumeQuietEdges) begin
      u_timing.source(0.0, 0);
      while (u_timing.pending() > 0) wait_core(1);
      while (u_sink.events.size() - events_at_reset < triggers_since_reset() ||
             m_axis_tvalid_o !== 1'b0)
        wait_core(1);
    end
    resume_latency = $urandom_range(ResumeLatencyHigh, ResumeLatencyLow);
    if ((resume_latency % 2) != (round % 2)) resume_latency++;
    resume_window = $urandom_range(ResumeWindowHigh, ResumeWindowLow);

    // fall anywhere in a core cycle away from the clock edges
    @(posedge clk_core_i);
    do phase = $urandom_range(int'(CorePeriod) - 50, 50);
    while (phase > int'(FastPeriod) - 50 && phase < int'(FastPeriod) + 50);
    #(phase * 1.0);
    u_timing.source(0.0, 0);
    fall_time = $realtime;
    fall_tick = resume_period_of(fall_time);
    resume_archive(fall_tick - ResumeArchiveTicks);
    rst_core_ni = 1'b0;
    if (both) rst_fast_ni = 1'b0;
    $display("[%0.0f ns] round %0d: %s reset at C %0d, pin low across %0d core edges, spill %s, configuration by %s, latency %0d, window %0d",
             $realtime / 1000.0, round, both ? "core and fast" : "core",
             resume_coarse_of(fall_tick), hold, spill_open ? "open" : "closed",
             by_apply ? "CTRL.APPLY" : "begin-of-spill", resume_latency, resume_window);

    // release at a fast falling edge, and watch busy_o for the end of the reset
    resume_risen = 1'b0;
    resume_busy_fall = 0;
    seen_high = 1'b0;
    fork
      begin
        if (hold >= ResumeReadHold) begin
          repeat (ResumeQuietEdges) @(posedge clk_core_i);
          fork
            u_apb.read_at_release(ADDR_STATUS, first_read_value, first_read_error);
          join_none
          repeat (hold - ResumeQuietEdges) @(posedge clk_core_i);
        end else begin
          repeat (hold) @(posedge clk_core_i);
        end
        repeat ($urandom_range(2, 1)) @(negedge clk_fast_i);
        rst_core_ni = 1'b1;
        resume_rise_time = $realtime;
        last_core_release = resume_rise_time;
        events_at_reset = u_sink.events.size();
        resume_risen = 1'b1;
        if (both) begin
          repeat (fast_lag) @(negedge clk_fast_i);
          rst_fast_ni = 1'b1;
        end
      end
      begin
        steps = 0;
        while (steps < hold + 400) begin
          @(posedge clk_core_i);
          #1;
          steps++;
          if (busy_o === 1'b1) seen_high = 1'b1;
          else if (busy_o === 1'b0 && seen_high && resume_risen) begin
            resume_busy_fall = $realtime - 1;
            break;
          end
        end
      end
    join
    first_event = u_sink.events.size();
    check(resume_busy_fall > 0,
          $sformatf("round %0d: busy_o high in the reset and low after it", round));
    if (resume_busy_fall == 0) return;

    // the reset ends two core cycles before busy_o falls
    end_time = resume_busy_fall - 2 * CorePeriod;
    end_tick = resume_period_of(end_time);
    check(end_time > resume_rise_time,
          $sformatf("round %0d: core reset ends %0.1f core cycles after the pin rose", round,
                    (end_time - resume_rise_time) / CorePeriod));

    // an access presented in the reset is taken at the next edge and completes as busy_o falls
    if (hold >= ResumeReadHold) begin
      while (u_apb.busy) wait_core(1);
      check(!first_read_error && u_apb.last_done == resume_busy_fall,
            $sformatf("round %0d: STATUS read presented in the reset completed %0.1f core cycles after the reset ended",
                      round, (u_apb.last_done - end_time) / CorePeriod));
    end

    // after a fast reset as well the ring starts no earlier than the restarted count's 0
    ring_start = end_tick;
    restart_tick = -1;
    if (both) begin
      while (rst_fast_ni !== 1'b1 || u_checker.fast_reset_active()) wait_core(1);
      restart_tick = u_checker.model.handoff_origin;
      check(restart_tick > fall_tick,
            $sformatf("round %0d: coarse count restarted %0d ticks after the pin fell", round,
                      restart_tick - fall_tick));
      if (restart_tick > ring_start) ring_start = restart_tick;
    end
    $display("[%0.0f ns] round %0d: reset ended at C %0d, %0d ticks after the fall%s; ring start C %0d",
             $realtime / 1000.0, round, resume_coarse_of(end_tick), end_tick - fall_tick,
             both ? $sformatf(", count restarted %0d ticks after the fall", restart_tick - fall_tick) : "",
             resume_coarse_of(ring_start));

    // configuration again, then a begin-of-spill once the fast domain is no longer blocked
    resume_program(by_apply, config_tick);
    if (both) begin
      while (resume_period_of($realtime) < restart_tick + 2 * ResumeBlockCycles) wait_core(1);
    end
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(1);
    bos_tick = resume_period_of(u_timing.bos_sampled);
    $display("[%0.0f ns] round %0d: configuration from C %0d on, begin-of-spill at C %0d, %0d ticks after the reset ended",
             $realtime / 1000.0, round, resume_coarse_of(config_tick), resume_coarse_of(bos_tick),
             bos_tick - end_tick);

    // windows well before the fall, just before the ring start and from it on
    resume_plan.delete();
    earliest = bos_tick + 10;
    high = fall_tick - ResumeWellBefore;
    low = earliest - resume_latency;
    if (high - low >= 4) begin
      resume_add(high, RESUME_WELL_BEFORE, end_tick, -1);
      resume_add(high - 2 - $urandom_range(high - low - 3 < 600 ? int'(high - low - 3) : 600),
                 RESUME_WELL_BEFORE, end_tick, 1);
      resume_add(low + 1, RESUME_WELL_BEFORE, end_tick, 1);
    end
    resume_add(ring_start - 1, RESUME_JUST_BEFORE, end_tick, -1);
    resume_add(ring_start - 3, RESUME_JUST_BEFORE, end_tick, -1);
    resume_add(ring_start - $urandom_range(31, 5), RESUME_JUST_BEFORE, end_tick, -1);
    resume_add(ring_start - $urandom_range(96, 32), RESUME_JUST_BEFORE, end_tick, -1);
    bucket_start = ring_start - resume_coarse_of(ring_start) % longint'(BUCKET_TICKS);
    if (bucket_start < ring_start - 1) resume_add(bucket_start, RESUME_JUST_BEFORE, end_tick, -1);
    if (restart_tick >= 0 && restart_tick < ring_start) begin
      resume_add(restart_tick - 1, RESUME_JUST_BEFORE, end_tick, -1);
      resume_add(restart_tick - 3, RESUME_JUST_BEFORE, end_tick, -1);
    end
    resume_add(ring_start, RESUME_FROM_START, end_tick, 1);
    resume_add(ring_start + 2, RESUME_FROM_START, end_tick, 1);
    resume_add(ring_start + $urandom_range(64, 4), RESUME_FROM_START, end_tick, 1);
    resume_add(config_tick + $urandom_range(64), RESUME_FROM_START, end_tick, 1);
    resume_add(config_tick + $urandom_range(400, 100), RESUME_FROM_START, end_tick, 1);
    counts = '{0, 0, 0};
    foreach (resume_plan[i]) counts[resume_plan[i].place]++;
    check(counts[RESUME_WELL_BEFORE] >= 2 && resume_plan[0].time_tick >= earliest,
          $sformatf("round %0d: %0d, %0d and %0d triggers planned well before, just before and from the ring start, the first %0d ticks after the begin-of-spill",
                    round, counts[RESUME_WELL_BEFORE], counts[RESUME_JUST_BEFORE],
                    counts[RESUME_FROM_START], resume_plan[0].time_tick - bos_tick));

    resume_send();
    resume_wait_events(first_event, 60.0);
    resume_check(round, first_event, fall_tick, both ? restart_tick : end_tick, ring_start,
                 config_tick);
  endtask

  task automatic run_reset_core_start(resume_variant_e variant);
    int holds[ResumeRounds];
    int hold;
    int fast_lag;
    bit spill_open;
    bit by_apply;
    apb_data_t value;

    case (variant)
      RESUME_OPEN: holds = '{1, 2, 3, 5, 12, 40, 100, 200};
      RESUME_CLOSED: holds = '{1, 2, 4, 8, 25, 80, 160, 0};
      RESUME_BOTH: holds = '{1, 2, 3, 6, 20, 70, 0, 0};
      default: holds = '{1, 0, 0, 0, 0, 0, 0, 0};
    endcase

    resume_latency = $urandom_range(ResumeLatencyHigh, ResumeLatencyLow);
    resume_window = $urandom_range(ResumeWindowHigh, ResumeWindowLow);
    bring_up(resume_latency, resume_window);
    for (int c = 0; c < ResumeChannels; c++)
      set_channels(c, 1, 1, edge_mode_e'(c % 3), ResumeDeadTime, 0);
    start_run();
    u_macro.width_min_ns = ResumeWidthMinNs;
    u_macro.width_max_ns = ResumeWidthMaxNs;
    u_macro.bubble_ppm = 0;
    for (int c = 0; c < ResumeChannels; c++)
      u_macro.set_rate(c, 1, ResumeRateLow + (ResumeRateHigh - ResumeRateLow) * $urandom_range(100) / 100.0);
    u_sink.keep_hits = 1;
    u_sink.ready_percent = 90;
    u_checker.model.keep_taken = 1'b1;
    resume_measure(0);
    resume_checked = '{0, 0, 0};
    resume_flagged = '{0, 0, 0};
    resume_gone = 0;
    resume_held = 0;
    resume_either = 0;
    wait_ns(3000.0);

    for (int r = 0; r < ResumeRounds; r++) begin
      hold = holds[r];
      if (hold == 0) hold = $urandom_range(3) == 0 ? $urandom_range(6, 1) : $urandom_range(250, 7);
      spill_open = variant == RESUME_OPEN || (variant != RESUME_CLOSED && $urandom_range(1));
      by_apply = variant == RESUME_MIXED || variant == RESUME_BOTH ? $urandom_range(1) : r % 2;
      fast_lag = variant == RESUME_BOTH && r % 2 == 1 ? $urandom_range(60, 1) : 0;
      resume_round(r + 1, hold, spill_open, by_apply, variant == RESUME_BOTH, fast_lag);
    end

    u_timing.source(0.0, 0);
    u_macro.set_rate(0, ResumeChannels, 0.0);
    drain(40.0);
    $display("[%0.0f ns] windows checked: %0d well before the reset (%0d incomplete), %0d just before the ring start (%0d incomplete), %0d from it on (%0d incomplete), %0d of them between the two resets' keys; %0d hits dropped with the resets lay in flagged windows, %0d expected hits compared",
             $realtime / 1000.0, resume_checked[RESUME_WELL_BEFORE],
             resume_flagged[RESUME_WELL_BEFORE], resume_checked[RESUME_JUST_BEFORE],
             resume_flagged[RESUME_JUST_BEFORE], resume_checked[RESUME_FROM_START],
             resume_flagged[RESUME_FROM_START], resume_either, resume_gone, resume_held);
    check(resume_checked[RESUME_WELL_BEFORE] >= 2 * ResumeRounds &&
          resume_checked[RESUME_JUST_BEFORE] >= 4 * ResumeRounds &&
          resume_checked[RESUME_FROM_START] >= 4 * ResumeRounds,
          "every round checked windows of each kind");
    check(resume_gone > 0, $sformatf("%0d hits keyed before the falls lay in flagged windows",
                                     resume_gone));
    read_counter(CNT_EXPIRED, value);
    check(value == 0, $sformatf("EXPIRED %0d since the last reset", value));
  endtask

  task automatic dispatch_reset_core_start(input string name, output bit found);
    found = 1'b1;
    case (name)
      "reset_core_start_open": run_reset_core_start(RESUME_OPEN);
      "reset_core_start_closed": run_reset_core_start(RESUME_CLOSED);
      "reset_core_start_mixed": run_reset_core_start(RESUME_MIXED);
      "reset_core_start_both": run_reset_core_start(RESUME_BOTH);
      default: found = 1'b0;
    endcase
  endtask
