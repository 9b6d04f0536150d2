// Triggers against a full trigger FIFO and at the end of a fast-domain reset

  //--------------------------------------------------------------------------------------
  // Triggers against a full trigger FIFO
  //--------------------------------------------------------------------------------------

  localparam int StallLatency = 16;
  localparam int StallWindow = 1991;
  localparam int StallChannels = 16;
  localparam real StallRateMhz = 0.5;
  localparam int StallFill = 36;
  localparam int StallChanged = 24;
  localparam int StallTriggers = StallFill + StallChanged;
  localparam int StallFifoDepth = 32;
  localparam int StallRounds = 2;
  localparam int StallQueueRuns = 4;
  localparam int StallTypeA = 3;
  localparam int StallTypeB = 17;
  localparam int StallJump = 5;

  typedef enum int {
    STALL_TYPES,
    STALL_FLAGS,
    STALL_BOS,
    STALL_JUMPS,
    STALL_MIXED,
    STALL_OVER
  } stall_change_e;

  // what opens a new lost run at a trigger
  typedef enum int {
    STALL_CUT_NONE,
    STALL_CUT_BOS,
    STALL_CUT_JUMP,
    STALL_CUT_FLAG,
    STALL_CUT_SPILL
  } stall_cut_e;

  // counters read before and after a round
  typedef struct {
    apb_data_t lost;
    apb_data_t dropped;
    apb_data_t resync;
    apb_data_t jumps;
  } stall_counts_t;

  // the round's plan by trigger: the cut ahead of it, its resync_error flag and whether its
  // own reference fails the check
  stall_cut_e stall_cuts[StallTriggers];
  bit         stall_flag[StallTriggers];
  bit         stall_bad[StallTriggers];
  int         stall_cut_count;
  int         stall_drop_from;
  int         stall_bos_sent;
  int         stall_bad_sent;
  int         stall_jumps_sent;
  int         stall_spill_changes;
  int         stall_type_changes;
  int         stall_flag_changes;
  int         stall_dropped_total;

  task automatic stall_counts(output stall_counts_t counts);
    read_counter(CNT_LOST_TRIGGERS, counts.lost);
    read_counter(CNT_DROPPED_EVENTS, counts.dropped);
    read_counter(CNT_RESYNC_ERRORS, counts.resync);
    read_counter(CNT_NUMBER_JUMPS, counts.jumps);
  endtask

  // wait until every taken trigger has left or was dropped, and its FIFO entry is free
  task automatic stall_settle(real timeout_us);
    apb_data_t dropped;
    realtime deadline;
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    deadline = $realtime + timeout_us * 1.0e6;
    forever begin
      read_counter(CNT_DROPPED_EVENTS, dropped);
      if (u_sink.events.size() - events_at_reset + dropped >= triggers_since_reset()) break;
      if ($realtime > deadline) begin
        check(0, $sformatf("%0d of %0d triggers left after %0.1f us", u_sink.events.size(),
                           triggers_since_reset(), timeout_us));
        break;
      end
      wait_ns(500.0);
    end
    wait_core(32);
  endtask

  // space the next message 'gap' core cycles after the last one queued
  task automatic stall_gap(int gap);
    repeat (gap) @(negedge clk_core_i);
  endtask

  task automatic stall_bring_up();
    bring_up(StallLatency, StallWindow);
    set_channels(0, StallChannels, 1, MODE_LEADING, 2, 0);
    start_run();
    u_macro.set_rate(0, StallChannels, StallRateMhz);
    u_sink.ready_percent = 100;
    stall_bos_sent = 0;
    stall_bad_sent = 0;
    stall_jumps_sent = 0;
    stall_spill_changes = 0;
    stall_type_changes = 0;
    stall_flag_changes = 0;
    stall_dropped_total = 0;
    wait_ns(4000.0);
  endtask

  // Kind of the cut placed 'picked'-th in trigger order. The mixed and the over-bound rounds
  // take each kind once in the order given, and later cuts of the over-bound round are no
  // jumps, so that every jump is flagged on an event.
  function automatic stall_cut_e stall_cut_kind(stall_change_e change, int picked,
                                                stall_cut_e order[]);
    case (change)
      STALL_FLAGS: return STALL_CUT_FLAG;
      STALL_BOS: return STALL_CUT_BOS;
      STALL_JUMPS: return STALL_CUT_JUMP;
      default: begin
        if (picked <= order.size()) return order[picked-1];
        case ($urandom_range(2))
          0: return STALL_CUT_BOS;
          1: return STALL_CUT_FLAG;
          default: return STALL_CUT_SPILL;
        endcase
      end
    endcase
  endfunction

  // Place the run cuts of a round among the changed triggers, none on the first of them, so
  // that the fill keeps one flag. Up to StallQueueRuns cuts keep every event. At the next one
  // the trigger that must open a run is dropped, and so is every later one, because none can
  // join the open run before a run enters the FIFO.
  function automatic void stall_plan(stall_change_e change, int round);
    int slots[];
    int picked;
    stall_cut_e order[];
    foreach (stall_cuts[i]) stall_cuts[i] = STALL_CUT_NONE;
    order = new[4];
    order[0] = STALL_CUT_BOS;
    order[1] = STALL_CUT_JUMP;
    order[2] = STALL_CUT_FLAG;
    order[3] = STALL_CUT_SPILL;
    order.shuffle();
    case (change)
      STALL_FLAGS, STALL_BOS, STALL_JUMPS, STALL_MIXED:
        stall_cut_count = round == 1 ? $urandom_range(StallQueueRuns - 1, 1) : StallQueueRuns;
      STALL_OVER:
        stall_cut_count = round == 1 ? StallQueueRuns + 1 : $urandom_range(StallQueueRuns + 4, StallQueueRuns + 2);
      default: stall_cut_count = 0;
    endcase
    slots = new[StallChanged - 1];
    foreach (slots[i]) slots[i] = StallFill + 1 + i;
    slots.shuffle();
    for (int i = 0; i < stall_cut_count; i++) stall_cuts[slots[i]] = STALL_CUT_BOS;

    // kinds in trigger order, then the flag of each trigger and the references that give it
    picked = 0;
    stall_drop_from = StallTriggers;
    for (int i = StallFill; i < StallTriggers; i++) begin
      if (stall_cuts[i] == STALL_CUT_NONE) continue;
      picked++;
      stall_cuts[i] = stall_cut_kind(change, picked, order);
      if (picked == StallQueueRuns + 1) stall_drop_from = i;
    end
    foreach (stall_flag[i]) begin
      if (i <= StallFill || stall_cuts[i] == STALL_CUT_BOS) stall_flag[i] = 1'b0;
      else if (stall_cuts[i] == STALL_CUT_FLAG) stall_flag[i] = !stall_flag[i-1];
      else stall_flag[i] = stall_flag[i-1];
    end
    foreach (stall_bad[i]) stall_bad[i] = i + 1 < StallTriggers && stall_flag[i+1];
  endfunction

  // Queue the changed triggers of a round, with the event type alternating every one or two
  // triggers. A trigger that fails the resync check flags the trigger after it, and a
  // begin-of-spill, which passes, clears the flag.
  task automatic stall_changed();
    int type_left;
    type_left = $urandom_range(2, 1);
    for (int k = StallFill; k < StallTriggers; k++) begin
      type_left--;
      if (type_left == 0) begin
        u_timing.event_type = u_timing.event_type == event_type_t'(StallTypeA) ?
            event_type_t'(StallTypeB) : event_type_t'(StallTypeA);
        type_left = $urandom_range(2, 1);
        stall_type_changes++;
      end
      case (stall_cuts[k])
        STALL_CUT_BOS: begin
          u_timing.begin_spill();
          stall_bos_sent++;
          stall_gap($urandom_range(2, 1));
        end
        STALL_CUT_JUMP: begin
          u_timing.jump(StallJump);
          stall_jumps_sent++;
        end
        STALL_CUT_SPILL: begin
          u_timing.spill++;
          stall_spill_changes++;
        end
        default: ;
      endcase
      stall_flag_changes += stall_flag[k] != stall_flag[k-1];
      if (stall_bad[k]) begin
        u_timing.trigger_bad_ref();
        stall_bad_sent++;
      end else begin
        u_timing.trigger();
      end
      stall_gap($urandom_range(3, 1));
    end
  endtask

  // First trigger of the lost run that trigger 'index' of the round belongs to
  function automatic int stall_run_start(int index);
    for (int i = index; i > StallFifoDepth; i--) if (stall_cuts[i] != STALL_CUT_NONE) return i;
    return StallFifoDepth;
  endfunction

  // A lost event's own request flags: lost, resync_error, and number_jump at a jump
  function automatic logic [7:0] stall_lost_flags(int index);
    request_flags_t flags;
    flags = '0;
    flags.lost = 1'b1;
    flags.resync_error = stall_flag[index];
    flags.number_jump = stall_cuts[index] == STALL_CUT_JUMP;
    return flags;
  endfunction

  // The first StallFifoDepth triggers of the round enter the FIFO, and the rest are lost up to
  // the first drop: each leaves once, in trigger order with consecutive numbers, a lost one
  // with its own number, spill number and request flags and its run's event type. Every
  // trigger from the first drop on is dropped.
  task automatic stall_expect(string label, int first, int mark, stall_counts_t counts_before);
    stall_counts_t counts_after;
    int expected;
    int received;
    int gap_low;
    int gap_high;
    int gap;
    int wrong_order;
    int wrong_lost;
    int wrong_fields;
    int carried;
    int lost_seen;
    int absent;
    int e;
    int opener;
    string absent_list;
    realtime deadline;
    bit found;
    logic [7:0] flags;

    check(u_timing.sent.size() - first == StallTriggers,
          $sformatf("%s: %0d triggers sampled, %0d sent", label, u_timing.sent.size() - first,
                    StallTriggers));
    if (u_timing.sent.size() - first < StallTriggers) return;

    // stimulus: every trigger taken one to five core cycles apart, a begin-of-spill between
    gap_low = 1 << 30;
    gap_high = 0;
    for (int i = first; i < first + StallTriggers; i++) begin
      check(u_timing.sent[i].taken, $sformatf("%s: trigger %0d taken", label, u_timing.sent[i].number));
      if (i == first) continue;
      gap = $rtoi($floor((u_timing.sent[i].sampled - u_timing.sent[i-1].sampled) / CorePeriod + 0.5));
      if (gap < gap_low) gap_low = gap;
      if (gap > gap_high) gap_high = gap;
    end
    $display("[%0.0f ns] %s: triggers %0d to %0d taken %0d to %0d core cycles apart",
             $realtime / 1000.0, label, u_timing.sent[first].number,
             u_timing.sent[first+StallTriggers-1].number, gap_low, gap_high);
    check(gap_low >= 1 && gap_high <= 5 &&
          u_timing.sent[first+StallTriggers-1].sampled - u_timing.sent[first].sampled <
          real'(StallWindow - StallLatency) * FastPeriod,
          $sformatf("%s: every trigger taken before the first window closes", label));

    // wait for the events, then compare them in order with the triggers
    expected = stall_drop_from;
    deadline = $realtime + 30.0e6;
    while (u_sink.events.size() < mark + expected && $realtime < deadline) wait_ns(500.0);
    wait_ns(2000.0);
    received = u_sink.events.size() - mark;
    wrong_order = 0;
    wrong_lost = 0;
    wrong_fields = 0;
    carried = 0;
    lost_seen = 0;
    for (int i = 0; i < expected && i < received; i++) begin
      e = mark + i;
      lost_seen += u_sink.events[e].request_flags.lost;
      if (u_sink.events[e].number != u_timing.sent[first+i].number) begin
        if (wrong_order < 4)
          $display("%s: event %0d of the round is number %0d, trigger %0d was %0d", label, i,
                   u_sink.events[e].number, i, u_timing.sent[first+i].number);
        wrong_order++;
      end else if (u_sink.events[e].request_flags.lost != (i >= StallFifoDepth)) begin
        if (wrong_lost < 4)
          $display("%s: event %0d (trigger %0d of the round) lost flag %0d", label,
                   u_sink.events[e].number, i + 1, u_sink.events[e].request_flags.lost);
        wrong_lost++;
      end else if (i >= StallFifoDepth) begin
        opener = first + stall_run_start(i);
        flags = stall_lost_flags(i);
        carried += u_timing.sent[opener].event_type != u_timing.sent[first+i].event_type;
        if (u_sink.events[e].event_type != u_timing.sent[opener].event_type ||
            u_sink.events[e].spill != u_timing.sent[first+i].spill ||
            u_sink.events[e].request_flags != flags) begin
          if (wrong_fields < 4)
            $display("%s: lost event %0d (trigger %0d of the round): type %0d spill %0d flags 0x%02h, expected type %0d of the run from trigger %0d, spill %0d flags 0x%02h",
                     label, u_sink.events[e].number, i + 1, u_sink.events[e].event_type,
                     u_sink.events[e].spill, u_sink.events[e].request_flags,
                     u_timing.sent[opener].event_type, stall_run_start(i) + 1,
                     u_timing.sent[first+i].spill, flags);
          wrong_fields++;
        end
      end
    end

    // triggers that left no event
    absent = 0;
    absent_list = "";
    for (int i = first; i < first + StallTriggers; i++) begin
      found = 1'b0;
      for (int k = mark; k < u_sink.events.size(); k++)
        if (u_sink.events[k].number == u_timing.sent[i].number) found = 1'b1;
      if (!found) begin
        absent++;
        absent_list = {absent_list, $sformatf(" %0d", i - first + 1)};
      end
    end
    if (absent > 0) $display("%s: triggers of the round with no event:%s", label, absent_list);

    stall_counts(counts_after);
    $display("[%0.0f ns] %s: %0d events for %0d triggers, %0d expected, %0d lost (%0d with the type of an earlier trigger), %0d out of place, %0d with a wrong lost flag, %0d lost with wrong fields; LOST_TRIGGERS +%0d, DROPPED_EVENTS +%0d",
             $realtime / 1000.0, label, received, StallTriggers, expected, lost_seen, carried,
             wrong_order, wrong_lost, wrong_fields, counts_after.lost - counts_before.lost,
             counts_after.dropped - counts_before.dropped);
    check(absent == StallTriggers - expected,
          $sformatf("%s: %0d of %0d triggers left an event, expected %0d", label,
                    StallTriggers - absent, StallTriggers, expected));
    check(received == expected && wrong_order == 0,
          $sformatf("%s: %0d events in trigger order with consecutive numbers (%0d received, %0d out of place)",
                    label, expected, received, wrong_order));
    check(wrong_lost == 0 && lost_seen == expected - StallFifoDepth,
          $sformatf("%s: the first %0d entered the FIFO and %0d left lost (%0d lost, %0d flags wrong)",
                    label, StallFifoDepth, expected - StallFifoDepth, lost_seen, wrong_lost));
    check(wrong_fields == 0,
          $sformatf("%s: every lost event carries its own number, spill and request flags and the type of its run's first trigger (%0d do not)",
                    label, wrong_fields));
    check(counts_after.lost - counts_before.lost == apb_data_t'(expected - StallFifoDepth),
          $sformatf("%s: LOST_TRIGGERS +%0d, expected +%0d", label,
                    counts_after.lost - counts_before.lost, expected - StallFifoDepth));
    check(counts_after.dropped - counts_before.dropped == apb_data_t'(StallTriggers - expected),
          $sformatf("%s: DROPPED_EVENTS +%0d, expected +%0d", label,
                    counts_after.dropped - counts_before.dropped, StallTriggers - expected));
    stall_dropped_total += StallTriggers - expected;
  endtask

  task automatic stall_round(int round, stall_change_e change);
    stall_counts_t counts_before;
    string label;
    string cuts;
    int first;
    int mark;
    int bad_before;
    int jumps_before;
    apb_data_t value;
    label = $sformatf("round %0d", round);
    stall_settle(40.0);
    stall_counts(counts_before);
    mark = u_sink.events.size();
    first = u_timing.sent.size();
    bad_before = stall_bad_sent;
    jumps_before = stall_jumps_sent;
    u_timing.event_type = event_type_t'(StallTypeA);
    stall_plan(change, round);
    cuts = "";
    for (int i = StallFill; i < StallTriggers; i++) begin
      if (stall_cuts[i] != STALL_CUT_NONE) cuts = {cuts, $sformatf(" %0d", i + 1)};
      case (stall_cuts[i])
        STALL_CUT_BOS: cuts = {cuts, " (begin-of-spill)"};
        STALL_CUT_JUMP: cuts = {cuts, " (number jump)"};
        STALL_CUT_FLAG: cuts = {cuts, " (resync_error change)"};
        STALL_CUT_SPILL: cuts = {cuts, " (spill number change)"};
        default: ;
      endcase
    end
    if (cuts == "") cuts = " none";
    $display("[%0.0f ns] %s: %s, %0d runs opened behind the first, at triggers%s",
             $realtime / 1000.0, label, change.name(), stall_cut_count, cuts);

    // fill the FIFO and open a lost run
    $display("[%0.0f ns] %s: %0d triggers one or two core cycles apart", $realtime / 1000.0,
             label, StallFill);
    @(negedge clk_core_i);
    for (int k = 0; k < StallFill; k++) begin
      u_timing.trigger();
      stall_gap($urandom_range(2, 1));
    end

    // then triggers whose fields change while the FIFO stays full
    $display("[%0.0f ns] %s: %0d more one to three core cycles apart", $realtime / 1000.0,
             label, StallChanged);
    stall_changed();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    stall_expect(label, first, mark, counts_before);

    // resync failures and number jumps are counted exactly, dropped triggers included
    stall_settle(40.0);
    read_counter(CNT_RESYNC_ERRORS, value);
    check(value - counts_before.resync == apb_data_t'(stall_bad_sent - bad_before),
          $sformatf("%s: RESYNC_ERRORS +%0d for %0d failing triggers", label,
                    value - counts_before.resync, stall_bad_sent - bad_before));
    read_counter(CNT_NUMBER_JUMPS, value);
    check(value - counts_before.jumps == apb_data_t'(stall_jumps_sent - jumps_before),
          $sformatf("%s: NUMBER_JUMPS +%0d for %0d jumps", label, value - counts_before.jumps,
                    stall_jumps_sent - jumps_before));
  endtask

  task automatic run_trigger_stall(stall_change_e change);
    apb_data_t sticky;
    stall_bring_up();
    for (int r = 0; r < StallRounds; r++) stall_round(r + 1, change);
    u_macro.set_rate(0, StallChannels, 0.0);
    drain(40.0);
    $display("[%0.0f ns] %0d type changes, %0d flag changes, %0d begin-of-spill messages, %0d number jumps, %0d spill number changes, %0d resync failures, %0d triggers dropped over %0d rounds",
             $realtime / 1000.0, stall_type_changes, stall_flag_changes, stall_bos_sent,
             stall_jumps_sent, stall_spill_changes, stall_bad_sent, stall_dropped_total,
             StallRounds);
    check(stall_type_changes >= 8, $sformatf("%0d type changes in the stalls", stall_type_changes));
    u_apb.read_ok(ADDR_STICKY, sticky);
    check(sticky[3] && sticky[4] == (stall_dropped_total > 0),
          $sformatf("sticky trigger_lost set and event_dropped %0s (STICKY 0x%08h)",
                    stall_dropped_total > 0 ? "set" : "clear", sticky));
  endtask

  //--------------------------------------------------------------------------------------
  // Triggers on every core edge at the end of a fast-domain reset
  //--------------------------------------------------------------------------------------

  localparam int BlockLatency = 300;
  localparam int BlockWindow = 250;
  localparam int BlockChannels = 32;
  localparam int BlockTriggers = 20;
  localparam int BlockRounds = 12;
  localparam int BlockHoldShort = 10;
  localparam int BlockHoldLong = 90;
  // core edges after the pin falls from which a trigger is surely flagged time_invalid
  localparam int BlockFlaggedEdge = 4;

  int block_invalid_checked;

  // index of the last core edge at or before a moment
  function automatic longint block_core_edge(realtime moment);
    return longint'($floor((moment - FastHalf) / CorePeriod + 0.001));
  endfunction

  task automatic block_wait_events(real timeout_us);
    realtime deadline;
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    deadline = $realtime + timeout_us * 1.0e6;
    while (u_sink.events.size() - events_at_reset < triggers_since_reset() && $realtime < deadline)
      wait_core(16);
    wait_core(16);
  endtask

  // One fast reset held 'hold' ticks, and a trigger at every core edge from the coarse advance
  // on, or from the pin's rise when from_rise is set.
  task automatic block_round(int round, int hold, bit from_rise);
    apb_data_t expired_before;
    apb_data_t expired_after;
    apb_data_t status;
    realtime fall;
    realtime rise;
    realtime advance;
    longint fall_edge;
    longint edge_index;
    real after_advance;
    int first;
    int e;
    int events_found;
    int wrong;
    int early;
    int last_edge;
    string name;

    block_wait_events(40.0);
    read_counter(CNT_EXPIRED, expired_before);

    // fall at either fast phase of the core cycle, hold, release
    repeat ($urandom_range(1)) @(negedge clk_fast_i);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    fall = $realtime;
    repeat (hold) @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    rise = $realtime;
    first = u_timing.sent.size();
    if (from_rise) u_timing.burst(BlockTriggers + 4);
    wait (coarse_tag_o != 0);
    advance = $realtime;
    if (!from_rise) u_timing.burst(BlockTriggers);
    $display("[%0.0f ns] round %0d: fast reset held %0d ticks, coarse advance %0.1f fast cycles after the rise, triggers from the %s",
             $realtime / 1000.0, round, hold, (advance - rise) / FastPeriod,
             from_rise ? "rise" : "advance");
    block_wait_events(40.0);

    // every trigger: one event, time_invalid, no hits, not expired
    fall_edge = block_core_edge(fall);
    wrong = 0;
    early = 0;
    last_edge = 0;
    for (int i = first; i < u_timing.sent.size(); i++) begin
      edge_index = block_core_edge(u_timing.sent[i].sampled) - fall_edge;
      after_advance = (u_timing.sent[i].sampled - advance) / CorePeriod;
      name = $sformatf("round %0d: trigger %0d at core edge %0d after the fall (%0.1f after the advance)",
                       round, u_timing.sent[i].number, edge_index, after_advance);
      early += edge_index < BlockFlaggedEdge;
      last_edge = int'(after_advance);
      events_found = 0;
      e = -1;
      for (int k = events_at_reset; k < u_sink.events.size(); k++) begin
        if (u_sink.events[k].number == u_timing.sent[i].number) begin
          events_found++;
          e = k;
        end
      end
      if (events_found != 1) begin
        check(0, $sformatf("%s left %0d events", name, events_found));
        wrong++;
        continue;
      end
      block_invalid_checked++;
      if (!u_sink.events[e].request_flags.time_invalid || u_sink.events[e].hit_count != 0 ||
          u_sink.events[e].data_flags.expired || u_sink.events[e].request_flags.lost) begin
        $display("%s: request flags 0x%02h, data flags 0x%02h, %0d hits", name,
                 u_sink.events[e].request_flags, u_sink.events[e].data_flags,
                 u_sink.events[e].hit_count);
        wrong++;
      end
    end
    check(early == 0, $sformatf("round %0d: every trigger taken from core edge %0d after the fall on (%0d earlier)",
                                round, BlockFlaggedEdge, early));
    check(u_timing.sent.size() - first >= BlockTriggers && last_edge >= BlockTriggers - 1,
          $sformatf("round %0d: %0d triggers up to %0d core cycles after the advance", round,
                    u_timing.sent.size() - first, last_edge));
    check(wrong == 0,
          $sformatf("round %0d: every trigger taken while time is invalid left time_invalid with no hits, none expired or lost (%0d did not)",
                    round, wrong));
    read_counter(CNT_EXPIRED, expired_after);
    check(expired_after == expired_before,
          $sformatf("round %0d: EXPIRED +%0d across the reset", round, expired_after - expired_before));

    // valid time again, then triggers with hits
    wait_core(16);
    begin_spill();
    u_apb.read_ok(ADDR_STATUS, status);
    check(status[1], $sformatf("round %0d: time valid after the begin-of-spill", round));
    wait_ns(2000.0);
    for (int k = 0; k < 3; k++) begin
      u_timing.trigger();
      wait_ns(300.0 + $urandom_range(300));
    end
  endtask

  task automatic run_reset_fast_block_end();
    apb_data_t value;
    int hold;
    bring_up(BlockLatency, BlockWindow);
    set_channels(0, BlockChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, BlockChannels, 2.0);
    block_invalid_checked = 0;
    wait_ns(3000.0);
    for (int r = 0; r < BlockRounds; r++) begin
      if (r == 0) hold = BlockHoldShort;
      else if (r == 1) hold = BlockHoldLong;
      else hold = $urandom_range(BlockHoldLong, BlockHoldShort);
      block_round(r + 1, hold, r % 2 == 1);
    end
    u_macro.set_rate(0, BlockChannels, 0.0);
    drain(40.0);
    check(block_invalid_checked >= BlockRounds * BlockTriggers,
          $sformatf("%0d triggers taken while time was invalid checked", block_invalid_checked));
    read_counter(CNT_EXPIRED, value);
    check(value == 0, $sformatf("EXPIRED %0d, expected 0", value));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11] && !value[9],
          $sformatf("sticky time_invalid set and expired clear (STICKY 0x%08h)", value));
  endtask

  task automatic dispatch_trigger_stall(input string name, output bit found);
    found = 1'b1;
    case (name)
      "trigger_stall_types": run_trigger_stall(STALL_TYPES);
      "trigger_stall_flags": run_trigger_stall(STALL_FLAGS);
      "trigger_stall_bos": run_trigger_stall(STALL_BOS);
      "trigger_stall_jumps": run_trigger_stall(STALL_JUMPS);
      "trigger_stall_mixed": run_trigger_stall(STALL_MIXED);
      "trigger_stall_over": run_trigger_stall(STALL_OVER);
      "reset_fast_block_end": run_reset_fast_block_end();
      default: found = 1'b0;
    endcase
  endtask
