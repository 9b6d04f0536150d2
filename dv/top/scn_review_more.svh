// Folded begin-of-spill clamp and lost runs across APPLY

  //--------------------------------------------------------------------------------------
  // DR-14 with a folded copy
  //--------------------------------------------------------------------------------------

  localparam int FoldLatency = 400;
  localparam int FoldWindow = 62;
  localparam int FoldLead = 160;
  localparam int FoldFirst = -4;
  localparam int FoldLast = 40;
  localparam int FoldCopies = 5;
  localparam int FoldFolded = 3;
  localparam int FoldPhases = 3;

  typedef struct {
    int                               phase;
    int                               channel;
    int                               offset;
    longint                           period;
    bit                               found;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
  } review_more_pulse_t;

  // trigger time and spill number of each copy, by phase
  longint review_more_spill_tick  [FoldPhases][FoldCopies];
  int     review_more_spill_number[FoldPhases][FoldCopies];

  // Phase 0 runs triggered spills, phase 1 streaming ones, and phase 2 switches to streaming
  // at the copy that folds
  function automatic string review_more_phase(int phase);
    case (phase)
      0: return "triggered";
      1: return "streaming";
      default: return "switched at the fold";
    endcase
  endfunction

  // Tick at which the burst's first frame starts, in the phases with frames
  function automatic longint review_more_first_frame(int phase);
    return review_more_spill_tick[phase][phase == 1 ? 0 : FoldFolded];
  endfunction

  // Ticks of the five begin-of-spill messages from the first. The fourth folds into the fifth,
  // and it lies 12 ticks after the third, so no other clamp reaches its first 8 ticks.
  function automatic int review_more_bos_offset(int copy);
    case (copy)
      0: return 0;
      1: return 2;
      2: return 4;
      3: return 16;
      default: return 28;
    endcase
  endfunction

  // Correction that the specification gives for a 4,095 entry, from the begin-of-spill
  // messages whose copies did not fold
  function automatic int review_more_fold_correction(int phase, longint key, int fine);
    longint base;
    base = -1;
    for (int i = 0; i < FoldCopies; i++)
      if (i != FoldFolded && review_more_spill_tick[phase][i] <= key)
        base = review_more_spill_tick[phase][i];
    if (base < 0 || key - base >= rbt_ref_walk_pkg::REF_WALK_REACH) return 4095;
    if ((key - base) * 512 + fine < 4095) return int'((key - base) * 512 + fine);
    return 4095;
  endfunction

  task automatic review_more_fold_counters(output longint folds, output longint sure,
                                           output longint maybe, output bit sticky);
    apb_data_t value;
    read_counter(CNT_CALIB_FOLDS, value);
    folds = longint'(value);
    u_apb.read_ok(ADDR_STICKY, value);
    sticky = value[15];
    sure = u_checker.model.calib.folds_sure;
    maybe = u_checker.model.calib.folds_maybe;
  endtask

  // Five begin-of-spill messages within 28 ticks with pulses keyed around them on group 0,
  // then the fold checked in CALIB_FOLDS, calib_fold and the model. Triggered windows cover
  // the pulses in phase 0.
  task automatic review_more_fold_burst(int phase, ref review_more_pulse_t pulses[$]);
    longint planned;
    longint folds_before;
    longint folds_after;
    longint sure_before;
    longint sure_after;
    longint maybe_before;
    longint maybe_after;
    bit sticky;
    int first_log;
    event_num_t number;
    string label;
    label = review_more_phase(phase);

    // wait until every earlier copy is long gone
    wait_ns(4000.0);
    review_more_fold_counters(folds_before, sure_before, maybe_before, sticky);
    check(phase > 0 || !sticky, "calib_fold clear before the copies");
    u_apb.write_ok(ADDR_STICKY, apb_data_t'(1 << 15));

    // quiet group 0 and the trigger source around the copies
    u_timing.source(0.0, 0);
    u_macro.set_rate(0, GROUP_CHANNELS, 0.0);
    stream_mode(phase == 1, WalkReviewFramePeriod);
    wait_ns(600.0);
    while (u_timing.pending() > 0) wait_core(1);

    // Place one pulse per tick from 4 ticks before the first copy to 11 after the fifth, each
    // channel of group 0 every 16 ticks
    after_core_edge();
    planned = u_checker.tick_now() + FoldLead;
    for (int k = FoldFirst; k < FoldLast; k++) begin
      int channel;
      longint period;
      channel = (k - FoldFirst) % GROUP_CHANNELS;
      period = planned + k - walk_review_tick_shift;
      check(u_macro.inject(channel, walk_review_delay(channel, int'(period - u_macro.period),
                                                      $urandom_range(2, 29)),
                           (2.5 + 2.5 * uniform_real()) * TickNs),
            $sformatf("%s: pulse on channel %0d keyed %0d ticks from the first copy placed", label,
                      channel, k));
      pulses.push_back('{phase: phase, channel: channel, offset: k, period: period, found: 0,
                         hit: '{default: 0}});
    end

    // send the five begin-of-spill messages on their planned ticks
    for (int i = 0; i < FoldCopies; i++) begin
      while (u_checker.tick_now() + 4 < planned + review_more_bos_offset(i)) after_core_edge();
      u_timing.begin_spill();

      // Write MODE two core edges after the third copy is taken, so that it misses that copy
      // and is in the fourth
      if (phase == 2 && i == FoldFolded - 1) begin
        after_core_edge();
        u_apb.write_ok(ADDR_MODE, 32'd1);
      end
    end
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    first_log = u_timing.spill_log.size() - FoldCopies;
    for (int i = 0; i < FoldCopies; i++) begin
      review_more_spill_tick[phase][i] =
          walk_review_tick(period_at(u_timing.spill_log[first_log+i].sampled));
      review_more_spill_number[phase][i] = int'(u_timing.spill_log[first_log+i].spill);
      walk_review_spill_start[review_more_spill_number[phase][i]] = review_more_spill_tick[phase][i];
      check(u_timing.spill_log[first_log+i].taken &&
            review_more_spill_tick[phase][i] == planned + review_more_bos_offset(i),
            $sformatf("%s: begin-of-spill %0d of 5 at tick %0d, planned %0d", label, i + 1,
                      review_more_spill_tick[phase][i], planned + review_more_bos_offset(i)));
    end
    $display("[%0.0f ns] %s: five begin-of-spill messages at ticks %0d, %0d, %0d, %0d and %0d",
             $realtime / 1000.0, label, review_more_spill_tick[phase][0],
             review_more_spill_tick[phase][1], review_more_spill_tick[phase][2],
             review_more_spill_tick[phase][3], review_more_spill_tick[phase][4]);

    // trigger two overlapping windows over the pulses
    wait_ns(400.0);
    u_macro.set_rate(0, GROUP_CHANNELS, 2.0);
    if (phase == 0) begin
      walk_review_trigger_at(planned - 20 + FoldLatency - walk_review_tick_shift, number);
      walk_review_trigger_at(planned - 8 + FoldLatency - walk_review_tick_shift, number);
    end
    wait_ns(3000.0);
    foreach (pulses[i]) begin
      if (pulses[i].phase != phase) continue;
      walk_review_model_hit(pulses[i].channel, pulses[i].period,
                            $sformatf("%s: pulse keyed %0d ticks from the first copy", label,
                                      pulses[i].offset), pulses[i].hit, pulses[i].found);
    end

    // check the fold in every group
    review_more_fold_counters(folds_after, sure_after, maybe_after, sticky);
    $display("[%0.0f ns] %s: CALIB_FOLDS %0d, before %0d; the model is sure of %0d, unsure of %0d",
             $realtime / 1000.0, label, folds_after, folds_before, sure_after - sure_before,
             maybe_after - maybe_before);
    check(sure_after - sure_before == NUM_GROUPS && maybe_after == maybe_before,
          $sformatf("%s: the model folds the fourth copy in each of the %0d groups (%0d sure, %0d unsure)",
                    label, NUM_GROUPS, sure_after - sure_before, maybe_after - maybe_before));
    check(folds_after - folds_before == sure_after - sure_before,
          $sformatf("%s: CALIB_FOLDS up by %0d, the model's %0d folds", label,
                    folds_after - folds_before, sure_after - sure_before));
    check(sticky, $sformatf("%s: sticky calib_fold set", label));
    u_timing.source(0.5, 1);
  endtask

  // Check one pulse's correction against the specification and find it in the events. Keyed
  // in the first 8 ticks of the folded copy, it keeps the full 4,095 and lands before that
  // copy's T, in the third spill's frame when the spills are streaming, and in no event when
  // the mode changes to streaming at the folded copy.
  task automatic review_more_fold_pulse(review_more_pulse_t pulse, output bit folded,
                                        output bit clamped);
    rbt_ref_model_pkg::ref_walk_hit_t hit;
    longint folded_tick;
    string label;
    int expected;
    int seen;
    int covering;
    int in_third;
    label = $sformatf("%s: pulse keyed %0d ticks from the first copy (channel %0d)",
                      review_more_phase(pulse.phase), pulse.offset, pulse.channel);
    hit = pulse.hit;
    folded_tick = review_more_spill_tick[pulse.phase][FoldFolded];
    expected = review_more_fold_correction(pulse.phase, hit.key, hit.fine);
    check(hit.marked && hit.certain && hit.correction == expected,
          $sformatf("%s: model correction %0d, by the specification %0d (marked %0d, certain %0d)",
                    label, hit.correction, expected, hit.marked, hit.certain));
    clamped = hit.correction < 4095;
    folded = hit.key >= folded_tick && hit.key < folded_tick + rbt_ref_walk_pkg::REF_WALK_REACH;
    if (folded)
      check(hit.correction == 4095 && hit.corrected < folded_tick * 512,
            $sformatf("%s: keyed %0d ticks after the folded copy, corrected by %0d to %0d fine before it",
                      label, hit.key - folded_tick, hit.correction, folded_tick * 512 - hit.corrected));
    walk_review_count(pulse.channel, hit.corrected, FoldLatency, pulse.phase == 1, label, seen,
                      covering);
    // Phase 2 follows a streaming spill, whose last frame ends at the first copy
    if (pulse.phase > 0 && hit.corrected < review_more_first_frame(pulse.phase) * 512 &&
        (pulse.phase == 1 || hit.corrected >= review_more_spill_tick[pulse.phase][0] * 512)) begin
      check(seen == 0 && covering == 0,
            $sformatf("%s corrected to a triggered spill without windows, sent %0d times, %0d events cover it",
                      label, seen, covering));
      return;
    end
    check(covering > 0 && seen == covering && (pulse.phase == 0 || covering == 1),
          $sformatf("%s sent %0d times at its corrected time, %0d %s cover it", label, seen,
                    covering, pulse.phase == 0 ? "windows" : "frames"));
    if (pulse.phase != 1 || !folded) return;
    in_third = 0;
    foreach (walk_review_events[e]) begin
      if (!walk_review_events[e].frame ||
          walk_review_events[e].spill != review_more_spill_number[pulse.phase][FoldFolded-1])
        continue;
      for (int h = 0; h < walk_review_events[e].hit_count; h++) begin
        walk_review_hit_t sent;
        sent = walk_review_hits[walk_review_events[e].first_hit+h];
        if (sent.channel == pulse.channel &&
            walk_review_start(e, FoldLatency) * 512 + sent.relative == hit.corrected)
          in_third++;
      end
    end
    check(in_third == 1, $sformatf("%s in the frame of the third spill", label));
  endtask

  task automatic run_review_more_fold_clamp();
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    review_more_pulse_t pulses[$];
    longint uncertain_before;
    int placed;
    int folded_hits;
    int clamped_hits;
    bit folded;
    bit clamped;

    // load the largest correction into every table of group 0
    walk_review_bring_up(FoldLatency, FoldWindow, 249, GROUP_CHANNELS, 2 * GROUP_CHANNELS);
    foreach (entries[s]) entries[s] = '{offset: 4095, slope: 0};
    for (int c = 0; c < GROUP_CHANNELS; c++) walk_review_load(c, entries);
    walk_review_first_swap();
    uncertain_before = u_checker.model.walk.uncertain_hits;

    // run the bursts under walk traffic
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 2.0);
    u_timing.source(0.5, 1);
    for (int phase = 0; phase < FoldPhases; phase++) review_more_fold_burst(phase, pulses);
    wait_ns(4000.0);
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 0.0);
    stream_drain(60.0);
    u_checker.model.finish();

    // compare each pulse with the specification and find it in the events
    placed = 0;
    folded_hits = 0;
    clamped_hits = 0;
    foreach (pulses[i]) begin
      if (!pulses[i].found) continue;
      placed++;
      review_more_fold_pulse(pulses[i], folded, clamped);
      folded_hits += folded;
      clamped_hits += clamped;
    end
    $display("  %0d pulses compared, %0d keyed in the first 8 ticks of a folded copy, %0d clamped",
             placed, folded_hits, clamped_hits);
    check(placed == pulses.size(), $sformatf("%0d of %0d pulses found in the model", placed,
                                             pulses.size()));
    check(folded_hits == FoldPhases * rbt_ref_walk_pkg::REF_WALK_REACH,
          $sformatf("%0d pulses keyed in the first 8 ticks of a folded copy", folded_hits));
    check(clamped_hits >= 2 * FoldPhases * rbt_ref_walk_pkg::REF_WALK_REACH,
          $sformatf("%0d pulses clamped by the copies that did not fold", clamped_hits));
    // check that phase 2 sends frames from the folded copy on
    for (int i = 0; i < FoldCopies; i++) begin
      int frames;
      frames = 0;
      foreach (walk_review_events[e])
        frames += walk_review_events[e].frame &&
            walk_review_events[e].spill == review_more_spill_number[2][i];
      check((i < FoldFolded) ? frames == 0 : frames > 0,
            $sformatf("%s: %0d frames in spill %0d of 5", review_more_phase(2), frames, i + 1));
    end
    check(u_checker.model.walk.uncertain_hits == uncertain_before,
          $sformatf("no hit left uncertain by the model (%0d)",
                    u_checker.model.walk.uncertain_hits - uncertain_before));
  endtask

  //--------------------------------------------------------------------------------------
  // Lost run across CTRL.APPLY outside a spill
  //--------------------------------------------------------------------------------------

  localparam int LostApplyLatency = 16;
  localparam int LostApplyBefore = 12;
  localparam int LostApplyAfter = 12;
  localparam int LostApplyLater = 4;

  typedef struct {
    int unsigned number;
    int          window;
    logic [7:0]  request_flags;
    logic [5:0]  pack_bits;
    int          words;
  } review_more_event_t;

  bit                 review_more_watch = 1'b0;
  review_more_event_t review_more_events[$];

  // Watch the port from a forked thread, because an always block would change the random
  // streams of the other scenarios
  task automatic review_more_monitor();
    review_more_event_t current;
    current = '{default: 0};
    while (review_more_watch) begin
      @(posedge clk_core_i);
      if (rst_core_ni !== 1'b1 || m_axis_tvalid_o !== 1'b1 || m_axis_tready_i !== 1'b1) continue;
      case (m_axis_tdata_o[63:60])
        TAG_HEADER0: begin
          current = '{default: 0};
          current.number = int'(m_axis_tdata_o[53:30]);
          current.window = int'(m_axis_tdata_o[10:0]);
          current.words = 1;
        end
        TAG_HEADER1: begin
          current.request_flags = m_axis_tdata_o[59:52];
          current.pack_bits = m_axis_tdata_o[51:46];
          current.words++;
        end
        TAG_TRAILER: begin
          current.words++;
          review_more_events.push_back(current);
        end
        default: current.words++;
      endcase
    end
  endtask

  function automatic logic [5:0] review_more_bits(pack_cfg_t pack);
    return pack.enable ? {1'b1, pack.tot_bits} : 6'h00;
  endfunction

  function automatic string review_more_name(logic [5:0] bits);
    return bits[5] ? $sformatf("packed, ToT bits %0d", bits[4:0]) : "unpacked";
  endfunction

  task automatic review_more_wait_events(real timeout_us);
    realtime deadline;
    deadline = $realtime + timeout_us * 1.0e6;
    while (u_checker.outstanding() > 0 && $realtime < deadline) wait_ns(500.0);
    check(u_checker.outstanding() == 0,
          $sformatf("every expected event out (%0d missing)", u_checker.outstanding()));
  endtask

  // One burst that fills the trigger FIFO, with APPLY of new settings while its lost run is
  // open, then a few triggers after the run has closed
  task automatic review_more_lost_round(int round, int window, bit pack, int tot_bits,
                                        output int lost_seen);
    event_num_t first;
    int total;
    int later_first;
    int first_lost;
    int lost_after;
    int changed_after;
    int wrong;
    int kept_events;
    realtime apply_start;
    realtime apply_end;
    logic [5:0] run_bits;
    logic [5:0] own_bits;
    rbt_ref_model_pkg::rbt_ref_trigger taken;
    apb_data_t value;

    review_more_wait_events(40.0);
    u_apb.write_ok(ADDR_WINDOW, apb_data_t'(window));
    u_apb.write_ok(ADDR_PACK, apb_data_t'(pack));
    u_apb.write_ok(ADDR_PACK_TOT_BITS, apb_data_t'(tot_bits));
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[0] && value[3], $sformatf("round %0d: STATUS 0x%08h, no spill open, shadow pending",
                                           round, value));

    // fill the FIFO, then apply the new settings while the run grows
    total = TRIG_FIFO_DEPTH + LostApplyBefore + LostApplyAfter;
    first = u_timing.next_number;
    kept_events = review_more_events.size();
    u_timing.burst(total);
    while (u_timing.pending() > LostApplyAfter) wait_core(1);
    apply_start = $realtime;
    apply();
    apply_end = $realtime;
    $display("[%0.0f ns] round %0d: APPLY of window %0d, %s after %0d of %0d triggers",
             $realtime / 1000.0, round, window, pack ? $sformatf("packed, ToT bits %0d", tot_bits) :
             "unpacked", total - u_timing.pending(), total);
    while (u_timing.pending() > 0) wait_core(1);

    // Wait out the longest window, because the burst's requests keep the settings from
    // before APPLY, then send triggers that enter the FIFO behind the run
    later_first = int'(u_timing.next_number);
    wait_ns(real'(WINDOW_MAX) * TickNs + 2000.0);
    for (int k = 0; k < LostApplyLater; k++) begin
      u_timing.trigger();
      wait_ns(300.0);
    end
    review_more_wait_events(40.0);

    // find the lost events of the burst and the first of them
    first_lost = -1;
    lost_seen = 0;
    for (int e = kept_events; e < review_more_events.size(); e++) begin
      int unsigned offset;
      offset = (review_more_events[e].number - int'(first)) & 24'hFF_FFFF;
      if (offset >= total || !review_more_events[e].request_flags[0]) continue;
      if (first_lost < 0) first_lost = int'(review_more_events[e].number);
      lost_seen++;
    end
    check(lost_seen >= LostApplyBefore + LostApplyAfter - 4 && first_lost >= 0,
          $sformatf("round %0d: %0d lost events from trigger %0d on", round, lost_seen, first_lost));
    if (first_lost < 0) return;
    taken = u_checker.model.taken.exists(first_lost) ? u_checker.model.taken[first_lost] : null;
    check(taken != null, $sformatf("round %0d: the model took trigger %0d", round, first_lost));
    if (taken == null) return;
    run_bits = review_more_bits(taken.pack);
    $display("  round %0d: the run opens at trigger %0d, %s", round, first_lost,
             review_more_name(run_bits));

    // check that every lost event keeps the bits of the run's first trigger
    lost_after = 0;
    changed_after = 0;
    wrong = 0;
    for (int e = kept_events; e < review_more_events.size(); e++) begin
      review_more_event_t seen;
      int trigger;
      seen = review_more_events[e];
      if (!u_checker.model.taken.exists(seen.number)) begin
        wrong++;
        $display("  round %0d: event %0d unknown to the model", round, seen.number);
        continue;
      end
      taken = u_checker.model.taken[seen.number];
      own_bits = review_more_bits(taken.pack);
      trigger = find_trigger(event_num_t'(seen.number));
      if (seen.request_flags[0]) begin
        if (trigger >= 0 && u_timing.sent[trigger].sampled > apply_end) begin
          lost_after++;
          changed_after += own_bits != run_bits;
        end
        if (seen.pack_bits != run_bits || seen.window != 0 || seen.words != 3) begin
          wrong++;
          $display("  round %0d: lost event %0d %s, window %0d, %0d words; expected %s of the run, its own %s",
                   round, seen.number, review_more_name(seen.pack_bits), seen.window, seen.words,
                   review_more_name(run_bits), review_more_name(own_bits));
        end
      end else if (seen.pack_bits != own_bits || seen.window != taken.window) begin
        wrong++;
        $display("  round %0d: event %0d %s, window %0d; expected %s, window %0d", round,
                 seen.number, review_more_name(seen.pack_bits), seen.window,
                 review_more_name(own_bits), taken.window);
      end
    end
    check(wrong == 0, $sformatf("round %0d: every lost event %s like trigger %0d, every other one as its own trigger (%0d wrong)",
                                round, review_more_name(run_bits), first_lost, wrong));
    check(lost_after >= LostApplyAfter / 2 && changed_after == lost_after,
          $sformatf("round %0d: %0d lost triggers taken after APPLY, %0d with new settings in the model",
                    round, lost_after, changed_after));

    // check that the triggers after the run carry the new settings
    changed_after = 0;
    for (int e = kept_events; e < review_more_events.size(); e++) begin
      int unsigned offset;
      offset = (review_more_events[e].number - later_first) & 24'hFF_FFFF;
      if (offset >= LostApplyLater || review_more_events[e].request_flags[0]) continue;
      changed_after += review_more_events[e].pack_bits != run_bits &&
          review_more_events[e].window == window;
    end
    check(changed_after == LostApplyLater,
          $sformatf("round %0d: %0d of %0d later events with window %0d and new settings", round,
                    changed_after, LostApplyLater, window));
    if (apply_end - apply_start > 4 * CorePeriod)
      $display("  round %0d: APPLY took %0.0f ns", round, (apply_end - apply_start) / 1000.0);
  endtask

  task automatic run_review_more_lost_apply();
    apb_data_t value;
    int lost_seen;
    int lost_total;
    bring_up(LostApplyLatency, WINDOW_MAX);
    u_checker.model.keep_taken = 1'b1;
    set_channels(0, 8, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_PACK, 32'd1);
    u_apb.write_ok(ADDR_PACK_TOT_BITS, 32'd10);
    apply();
    review_more_watch = 1'b1;
    review_more_events.delete();
    fork
      review_more_monitor();
    join_none

    // open and close a spill, so time is valid and APPLY is taken
    begin_spill();
    u_macro.set_rate(0, 8, 1.0);
    wait_ns(4000.0);
    u_timing.end_spill();
    wait_core(8);

    // change packed to unpacked, unpacked to packed, then the ToT width alone
    lost_total = 0;
    review_more_lost_round(1, 900, 0, 12, lost_seen);
    lost_total += lost_seen;
    review_more_lost_round(2, WINDOW_MAX, 1, 16, lost_seen);
    lost_total += lost_seen;
    review_more_lost_round(3, 500, 1, 9, lost_seen);
    lost_total += lost_seen;

    u_macro.set_rate(0, 8, 0.0);
    drain(40.0);
    review_more_watch = 1'b0;
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == longint'(lost_total),
          $sformatf("LOST_TRIGGERS %0d matches %0d lost events", value, lost_total));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[3], $sformatf("sticky trigger_lost set (STICKY 0x%08h)", value));
  endtask

  // Scenario dispatch
  task automatic dispatch_review_more(input string name, output bit found);
    found = 1'b1;
    case (name)
      "review_more_fold_clamp": run_review_more_fold_clamp();
      "review_more_lost_apply": run_review_more_lost_apply();
      default: found = 1'b0;
    endcase
  endtask
