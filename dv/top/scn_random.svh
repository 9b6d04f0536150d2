// Constrained-random configuration scenario

  // how a spill's configuration becomes active
  localparam int RandomByApply = 0;
  localparam int RandomAfterEnd = 1;
  localparam int RandomInSpill = 2;

  // limits of the specification
  localparam int RandomFifoDepth = 32;
  localparam int RandomOrphanMax = 1023;
  localparam int RandomDeadMax = 63;
  localparam int RandomCounters = rbt_ref_regs_pkg::SPEC_COUNTERS;

  // Simulated time of all spills together, and of a spill whose channels together exceed
  // half the rated load, which keep a run well under 300 s in the simulator
  localparam real RandomBudgetUs = 120.0;
  localparam int RandomRateGateMax = 1_000_000;
  localparam real RandomShortestUs = 8.0;
  localparam real RandomHeavyUs = 20.0;
  localparam real RandomHeavyMhz = 128.0;

  // Configuration of one spill as drawn
  typedef struct {
    bit        streaming;
    int        latency;
    int        window;
    int        frame_length;
    int        hit_limit;
    int        orphan;
    int        resync_offset;
    int        busy_high[3];
    int        busy_low[3];
    apb_data_t irq_mask;
    int        rate_gate;
    bit        calib_enable;
    int        entry;
    bit        clear;
    real       length_us;
    real       gap_us;

    // channels
    string     mode_policy;
    string     dead_policy;
    string     rate_policy;
    int        groups;
    apb_data_t channel[NUM_CHANNELS];
    real       rate[NUM_CHANNELS];

    // pulse shapes
    real       width_min_ns;
    real       width_max_ns;
    real       gap_min_ns;
    real       long_width_ns;
    int        long_width_ppm;
    int        bubble_ppm;

    // triggers and timing errors
    real       trigger_mhz;
    int        burst_max;
    int        cluster_max;
    int        ring_bursts;
    bit        obey_busy;
    int        bad_ref_ppm;
    int        jump_ppm;
    int        malformed_ppm;

    // backpressure
    string     sink_policy;
    int        ready_percent;
    int        stall_ppm;
    int        stall_max;
  } random_cfg_t;

  random_cfg_t random_now;
  int          random_delay_max;
  realtime     random_stop;

  // stimulus and received totals at the last clear of the counters
  longint      random_base_triggers;
  longint      random_base_events;
  longint      random_base_lost;
  longint      random_base_expired;
  longint      random_base_truncated;
  longint      random_base_frames;
  longint      random_base_short;
  longint      random_base_ignored;
  longint      random_base_malformed;
  longint      random_base_bad_ref;
  longint      random_base_matched_drops;

  //--------------------------------------------------------------------------------------
  // Draws
  //--------------------------------------------------------------------------------------

  function automatic real random_unit();
    return real'($urandom) / 4294967296.0;
  endfunction

  // A value from low to high: each extreme one draw in eight, otherwise spread evenly on a
  // log scale, so that short and long values are drawn alike
  function automatic int random_span(int low, int high);
    int pick;
    real value;
    pick = $urandom_range(7);
    if (pick == 0) return low;
    if (pick == 1) return high;
    value = $exp($ln(real'(low + 1)) + random_unit() * ($ln(real'(high + 1)) - $ln(real'(low + 1))));
    value -= 1.0;
    if (value < low) return low;
    if (value > high) return high;
    return int'(value);
  endfunction

  function automatic real random_real_span(real low, real high);
    return $exp($ln(low) + random_unit() * ($ln(high) - $ln(low)));
  endfunction

  // one of a list of names, by weight
  function automatic string random_choice(string names[$], int weights[$]);
    int total;
    int pick;
    total = 0;
    foreach (weights[i]) total += weights[i];
    pick = $urandom_range(total - 1);
    foreach (names[i]) begin
      if (pick < weights[i]) return names[i];
      pick -= weights[i];
    end
    return names[0];
  endfunction

  // Draw the configuration of spill 'index' within the specification's ranges
  function automatic void random_draw(int index, real budget_us, int left, output random_cfg_t cfg);
    int first_group;
    real load;
    int enable_percent;
    int glitch_percent;
    edge_mode_e mode;
    bit enable;
    int dead;
    int glitch;
    bit used_group;

    // run mode and window
    cfg.streaming = $urandom_range(2) == 0;
    cfg.latency = random_span(rbt_ref_regs_pkg::SPEC_LATENCY_MIN, rbt_ref_regs_pkg::SPEC_LATENCY_MAX);
    cfg.window = random_span(rbt_ref_regs_pkg::SPEC_WINDOW_MIN, rbt_ref_regs_pkg::SPEC_WINDOW_MAX);
    cfg.frame_length = random_span(rbt_ref_regs_pkg::SPEC_FRAME_MIN, rbt_ref_regs_pkg::SPEC_FRAME_MAX);
    case ($urandom_range(4))
      0: cfg.hit_limit = $urandom_range(16);
      1: cfg.hit_limit = random_span(0, rbt_ref_regs_pkg::SPEC_HIT_LIMIT);
      default: cfg.hit_limit = rbt_ref_regs_pkg::SPEC_HIT_LIMIT;
    endcase
    cfg.orphan = random_span(rbt_ref_regs_pkg::SPEC_ORPHAN_MIN, RandomOrphanMax);

    // The resync offset changes only by APPLY with no spill open, because the begin-of-spill
    // message is checked against an offset that its own copy replaces
    cfg.entry = index == 0 ? RandomByApply : $urandom_range(RandomInSpill);
    if (index == 0 || cfg.entry != RandomByApply) cfg.resync_offset = random_now.resync_offset;
    else cfg.resync_offset = random_span(0, 65535);
    if (index == 0) cfg.resync_offset = $urandom_range(3) == 0 ? 0 : $urandom_range(65535);
    cfg.clear = index > 0 && cfg.entry == RandomByApply && $urandom_range(1);
    for (int k = 0; k < 3; k++) begin
      cfg.busy_high[k] = $urandom_range(3) == 0 ? rbt_ref_regs_pkg::SPEC_BUSY_LIMIT[k] : $urandom_range(rbt_ref_regs_pkg::SPEC_BUSY_LIMIT[k]);
      cfg.busy_low[k] = $urandom_range(cfg.busy_high[k]);
      if ($urandom_range(3) == 0) begin
        cfg.busy_high[k] = rbt_ref_regs_pkg::SPEC_BUSY_HIGH[k];
        cfg.busy_low[k] = rbt_ref_regs_pkg::SPEC_BUSY_LOW[k];
      end
    end
    cfg.irq_mask = apb_data_t'($urandom) & rbt_ref_regs_pkg::SPEC_STICKY_BITS;
    cfg.rate_gate = random_span(1, RandomRateGateMax);
    cfg.calib_enable = $urandom_range(1);
    cfg.length_us = random_real_span(10.0, 40.0);
    cfg.gap_us = random_real_span(0.5, 8.0);

    // channels: a run of groups, an edge policy, dead time and glitch width
    cfg.groups = $urandom_range(3) == 0 ? NUM_GROUPS : $urandom_range(NUM_GROUPS, 1);
    first_group = $urandom_range(NUM_GROUPS - 1);
    enable_percent = $urandom_range(1) == 0 ? 100 : $urandom_range(100, 40);
    glitch_percent = $urandom_range(3) == 0 ? $urandom_range(60, 10) : 0;
    cfg.mode_policy = random_choice('{"leading", "trailing", "paired", "mixed"}, '{1, 1, 1, 2});
    cfg.dead_policy = random_choice('{"shortest", "longest", "spread"}, '{1, 1, 2});
    cfg.rate_policy = random_choice('{"sparse", "spread", "rated"}, '{1, 2, 1});
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      used_group = ((c / GROUP_CHANNELS - first_group + NUM_GROUPS) % NUM_GROUPS) < cfg.groups;
      enable = used_group && $urandom_range(99) < enable_percent;
      case (cfg.mode_policy)
        "leading": mode = MODE_LEADING;
        "trailing": mode = MODE_TRAILING;
        "paired": mode = MODE_PAIRED;
        default: mode = $urandom_range(7) == 0 ? MODE_OFF : edge_mode_e'($urandom_range(2));
      endcase
      case (cfg.dead_policy)
        "shortest": dead = rbt_ref_regs_pkg::SPEC_DEAD_TIME_MIN;
        "longest": dead = RandomDeadMax;
        default: dead = random_span(rbt_ref_regs_pkg::SPEC_DEAD_TIME_MIN, RandomDeadMax);
      endcase
      glitch = $urandom_range(99) < glitch_percent ? random_span(1, rbt_ref_regs_pkg::SPEC_GLITCH_MAX) : 0;
      cfg.channel[c] = chan_word(enable, mode, dead, glitch);

      // disabled channels of a used group still see pulses, which they must drop
      if (!used_group) cfg.rate[c] = 0.0;
      else begin
        case (cfg.rate_policy)
          "sparse": cfg.rate[c] = random_real_span(0.02, 0.2);
          "rated": cfg.rate[c] = 2.0;
          default: cfg.rate[c] = random_real_span(0.02, 2.0);
        endcase
      end
    end

    // spill length within what is left of the budget
    load = 0.0;
    foreach (cfg.rate[c]) load += cfg.rate[c];
    if (load > RandomHeavyMhz && cfg.length_us > RandomHeavyUs) cfg.length_us = RandomHeavyUs;
    if (cfg.length_us > budget_us - RandomShortestUs * (left - 1))
      cfg.length_us = budget_us - RandomShortestUs * (left - 1);
    if (cfg.length_us < RandomShortestUs) cfg.length_us = RandomShortestUs;

    // pulses and gaps from under one bin to the orphan range, bubbles now and then
    cfg.width_min_ns = random_real_span(0.02, 3.0);
    cfg.width_max_ns = cfg.width_min_ns + random_real_span(1.0, 60.0);
    cfg.gap_min_ns = random_real_span(0.02, 3.0);
    cfg.long_width_ns = random_real_span(50.0, 2000.0);
    cfg.long_width_ppm = $urandom_range(2) == 0 ? $urandom_range(20_000, 500) : 0;
    cfg.bubble_ppm = $urandom_range(2) == 0 ? $urandom_range(20_000) : 0;

    // triggers: Poisson up to the rated 1 MHz, bursts up to twice the FIFO depth, overlaps
    cfg.trigger_mhz = random_real_span(0.05, 1.0);
    cfg.burst_max = random_span(1, 2 * RandomFifoDepth);
    cfg.cluster_max = random_span(2, 12);
    cfg.ring_bursts = $urandom_range(1) == 0 ? 0 : $urandom_range(6);
    cfg.obey_busy = $urandom_range(1);
    cfg.bad_ref_ppm = 0;
    cfg.jump_ppm = 0;
    cfg.malformed_ppm = 0;
    if ($urandom_range(3) == 0) begin
      cfg.bad_ref_ppm = $urandom_range(1) == 0 ? 0 : $urandom_range(30_000, 1000);
      cfg.jump_ppm = $urandom_range(1) == 0 ? 0 : $urandom_range(30_000, 1000);
      cfg.malformed_ppm = $urandom_range(1) == 0 ? 0 : $urandom_range(30_000, 1000);
    end

    // backpressure from none to heavy
    cfg.sink_policy = random_choice('{"none", "light", "medium", "heavy"}, '{2, 2, 2, 1});
    case (cfg.sink_policy)
      "none": begin
        cfg.ready_percent = 100;
        cfg.stall_ppm = 0;
        cfg.stall_max = 1;
      end
      "light": begin
        cfg.ready_percent = $urandom_range(99, 90);
        cfg.stall_ppm = $urandom_range(50);
        cfg.stall_max = $urandom_range(200, 1);
      end
      "medium": begin
        cfg.ready_percent = $urandom_range(90, 60);
        cfg.stall_ppm = $urandom_range(300, 20);
        cfg.stall_max = $urandom_range(2000, 100);
      end
      default: begin
        cfg.ready_percent = $urandom_range(60, 25);
        cfg.stall_ppm = $urandom_range(500, 100);
        cfg.stall_max = $urandom_range(16000, 1000);
      end
    endcase
  endfunction

  //--------------------------------------------------------------------------------------
  // Log
  //--------------------------------------------------------------------------------------

  function automatic string random_entry_name(int entry);
    case (entry)
      RandomByApply: return "APPLY after end-of-spill";
      RandomAfterEnd: return "begin-of-spill after end-of-spill";
      default: return "begin-of-spill in the open spill";
    endcase
  endfunction

  function automatic string random_mode_letter(apb_data_t word);
    chan_cfg_reg_t cfg;
    cfg = chan_cfg_reg_t'(word);
    if (!cfg.enable) return "-";
    case (edge_mode_e'(cfg.mode))
      MODE_LEADING: return "L";
      MODE_TRAILING: return "T";
      MODE_PAIRED: return "P";
      default: return "O";
    endcase
  endfunction

  // Print a spill's configuration, one line for the run and one per group
  function automatic void random_print(int index, random_cfg_t cfg);
    string line;
    bit used;
    chan_cfg_reg_t chan;
    $display("random spill %0d: %s, %s%s", index, cfg.streaming ? "streaming" : "triggered",
             random_entry_name(cfg.entry), cfg.clear ? ", counters and STICKY cleared after it" : "");
    $display("random spill %0d: latency %0d, window %0d, frame length %0d, hit limit %0d, orphan timeout %0d, resync offset %0d",
             index, cfg.latency, cfg.window, cfg.frame_length, cfg.hit_limit, cfg.orphan,
             cfg.resync_offset);
    $display("random spill %0d: busy trigger %0d/%0d fragment %0d/%0d readout %0d/%0d, irq mask 0x%04h, rate gate %0d, calibration %s, %0.1f us, gap %0.1f us",
             index, cfg.busy_high[0], cfg.busy_low[0], cfg.busy_high[1], cfg.busy_low[1],
             cfg.busy_high[2], cfg.busy_low[2], cfg.irq_mask, cfg.rate_gate,
             cfg.calib_enable ? "enabled" : "off", cfg.length_us, cfg.gap_us);
    $display("random spill %0d: %0d groups, modes %s, dead time %s, rates %s, pulses %0.2f to %0.2f ns, gaps from %0.2f ns, long %0.0f ns at %0d ppm, bubbles %0d ppm, macro delay 1 to %0d",
             index, cfg.groups, cfg.mode_policy, cfg.dead_policy, cfg.rate_policy,
             cfg.width_min_ns, cfg.width_max_ns, cfg.gap_min_ns, cfg.long_width_ns,
             cfg.long_width_ppm, cfg.bubble_ppm, random_delay_max);
    $display("random spill %0d: triggers %0.3f MHz%s, bursts to %0d, clusters to %0d, %0d ring bursts, bad ref %0d ppm, jumps %0d ppm, malformed %0d ppm",
             index, cfg.trigger_mhz, cfg.obey_busy ? " held by busy" : "", cfg.burst_max,
             cfg.cluster_max, cfg.ring_bursts, cfg.bad_ref_ppm, cfg.jump_ppm,
             cfg.malformed_ppm);
    $display("random spill %0d: sink %s, ready %0d%%, stalls %0d ppm up to %0d cycles", index,
             cfg.sink_policy, cfg.ready_percent, cfg.stall_ppm, cfg.stall_max);

    // channel c: mode letter (- disabled), dead time, glitch width, rate in MHz
    for (int g = 0; g < NUM_GROUPS; g++) begin
      line = "";
      used = 0;
      for (int s = 0; s < GROUP_CHANNELS; s++) used |= cfg.rate[g * GROUP_CHANNELS + s] > 0.0;
      if (!used) begin
        $display("random spill %0d group %0d: no pulses, every channel disabled", index, g);
        continue;
      end
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        int c = g * GROUP_CHANNELS + s;
        chan = chan_cfg_reg_t'(cfg.channel[c]);
        line = {line, $sformatf(" %s%0d/%0d@%0.2f", random_mode_letter(cfg.channel[c]),
                                chan.dead_time, chan.glitch, cfg.rate[c])};
      end
      $display("random spill %0d group %0d:%s", index, g, line);
    end
  endfunction

  //--------------------------------------------------------------------------------------
  // Programming and traffic
  //--------------------------------------------------------------------------------------

  // Write every shadow word of a configuration
  task automatic random_program(random_cfg_t cfg);
    u_apb.write_ok(ADDR_LATENCY, apb_data_t'(cfg.latency));
    u_apb.write_ok(ADDR_WINDOW, apb_data_t'(cfg.window));
    u_apb.write_ok(ADDR_HIT_LIMIT, apb_data_t'(cfg.hit_limit));
    u_apb.write_ok(ADDR_ORPHAN_TIMEOUT, apb_data_t'(cfg.orphan));
    u_apb.write_ok(ADDR_RESYNC_OFFSET, apb_data_t'(cfg.resync_offset));
    u_apb.write_ok(ADDR_BUSY_TRIGGER, apb_data_t'((cfg.busy_high[0] << 16) | cfg.busy_low[0]));
    u_apb.write_ok(ADDR_BUSY_FRAGMENT, apb_data_t'((cfg.busy_high[1] << 16) | cfg.busy_low[1]));
    u_apb.write_ok(ADDR_BUSY_READOUT, apb_data_t'((cfg.busy_high[2] << 16) | cfg.busy_low[2]));
    u_apb.write_ok(ADDR_MODE, apb_data_t'(cfg.streaming));
    u_apb.write_ok(ADDR_FRAME_LENGTH, apb_data_t'(cfg.frame_length));
    u_apb.write_ok(ADDR_IRQ_MASK, cfg.irq_mask);
    u_apb.write_ok(ADDR_RATE_GATE, apb_data_t'(cfg.rate_gate));
    u_apb.write_ok(ADDR_CALIB_ENABLE, apb_data_t'(cfg.calib_enable));
    for (int c = 0; c < NUM_CHANNELS; c++) u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c), cfg.channel[c]);
  endtask

  // Pulses, sink and trigger source of a configuration
  task automatic random_traffic(random_cfg_t cfg);
    u_macro.width_min_ns = cfg.width_min_ns;
    u_macro.width_max_ns = cfg.width_max_ns;
    u_macro.gap_min_ns = cfg.gap_min_ns;
    u_macro.long_width_ns = cfg.long_width_ns;
    u_macro.long_width_ppm = cfg.long_width_ppm;
    u_macro.bubble_ppm = cfg.bubble_ppm;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cfg.rate[c] != u_macro.rate_mhz[c]) u_macro.set_rate(c, 1, cfg.rate[c]);
    end
    u_sink.ready_percent = cfg.ready_percent;
    u_sink.stall_ppm = cfg.stall_ppm;
    u_sink.stall_max_cycles = cfg.stall_max;
    u_timing.obey_busy = cfg.obey_busy;
    u_timing.bad_ref_ppm = cfg.bad_ref_ppm;
    u_timing.jump_ppm = cfg.jump_ppm;
    u_timing.malformed_ppm = cfg.malformed_ppm;
    u_timing.source(cfg.trigger_mhz, 1);
  endtask

  // Stop the trigger source until every queued message has been taken
  task automatic random_quiet();
    u_timing.source(0.0, 0);
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
  endtask

  // Triggers in a spill: random gaps, bursts, overlapping clusters, ring bursts, stalls
  task automatic random_spill_body(int index, random_cfg_t cfg);
    realtime stop;
    int count;
    int spacing;
    int rings;
    string action;
    stop = $realtime + cfg.length_us * 1.0e6;
    if (stop > random_stop) stop = random_stop;
    rings = 0;
    while ($realtime < stop) begin
      wait_ns(200.0 + real'($urandom_range(2800)));
      if ($realtime >= stop) break;
      action = random_choice('{"gap", "burst", "cluster", "ring", "stall"},
                             '{3, 2, 2, cfg.ring_bursts > rings ? 1 : 0,
                               cfg.sink_policy == "heavy" ? 1 : 0});
      case (action)
        "burst": begin
          count = $urandom_range(cfg.burst_max, 1);
          u_timing.burst(count);
        end

        // triggers closer together than the window, so their windows share hits
        "cluster": begin
          count = $urandom_range(cfg.cluster_max, 2);
          spacing = $urandom_range(cfg.window > 4 ? cfg.window / 2 : 2, 2);
          for (int k = 0; k < count && $realtime < stop; k++) begin
            u_timing.trigger();
            wait_ns(spacing * TickNs);
          end
        end
        "ring": begin
          rings++;
          u_macro.ring_burst($urandom_range(NUM_CHANNELS - 1), $urandom_range(24, 4), 1.0,
                             $urandom_range(8, 1), 10.0);
        end
        "stall": u_sink.stall($urandom_range(cfg.stall_max, 1));
        default: ;
      endcase
    end
  endtask

  // Read every counter, STICKY and STATUS, so that the checker compares them, and the
  // active words, which it knows
  task automatic random_read_state(int index);
    apb_data_t value;
    apb_data_t counts[RandomCounters];
    for (int n = 0; n < RandomCounters; n++) u_apb.read_ok(ADDR_COUNTERS + apb_addr_t'(4 * n), counts[n]);
    u_apb.read_ok(ADDR_STICKY, value);
    u_apb.read_ok(ADDR_STATUS, value);
    for (apb_addr_t addr = ADDR_LATENCY; addr <= ADDR_CALIB_ENABLE; addr += 4)
      u_apb.read_ok(addr + ACTIVE_OFFSET, value);
    for (int k = 0; k < 4; k++)
      u_apb.read_ok(ADDR_CHAN_CFG_ACTIVE + apb_addr_t'(4 * $urandom_range(NUM_CHANNELS - 1)), value);
    $display("[%0.0f ns] random spill %0d done: triggers %0d, events %0d, lost %0d, dropped %0d, expired %0d, truncated %0d, frames %0d (%0d short), ignored %0d, queue losses %0d, ring losses %0d, resync errors %0d, jumps %0d, malformed %0d",
             $realtime / 1000.0, index, counts[CNT_TRIGGERS], counts[CNT_EVENTS],
             counts[CNT_LOST_TRIGGERS], counts[CNT_DROPPED_EVENTS], counts[CNT_EXPIRED],
             counts[CNT_TRUNCATED], counts[CNT_FRAMES], counts[CNT_SHORT_FRAMES],
             counts[CNT_IGNORED_TRIGGERS], counts[CNT_QUEUE_LOSSES], counts[CNT_RING_LOSSES],
             counts[CNT_RESYNC_ERRORS], counts[CNT_NUMBER_JUMPS], counts[CNT_MALFORMED]);
  endtask

  // one counter against the total since the last clear
  function automatic void random_expect(string name, apb_data_t value, longint expected);
    check(longint'(value) == expected, $sformatf("%s %0d, %0d expected", name, value, expected));
  endfunction

  // Stop the triggers, and the pulses unless asked to keep them, and wait until every
  // request the model expects has left, or was dropped at a full run queue, which no later
  // event shows
  task automatic random_drain(real timeout_us, bit keep_pulses = 0);
    apb_data_t dropped;
    realtime deadline;
    u_timing.source(0.0, 0);
    u_sink.stall_ppm = 0;
    u_sink.stall_left = 0;
    u_sink.hold_low = 0;
    u_sink.ready_percent = 100;
    if (!keep_pulses) u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    deadline = $realtime + timeout_us * 1.0e6;
    forever begin
      read_counter(CNT_DROPPED_EVENTS, dropped);
      if (longint'(u_checker.outstanding()) <=
          longint'(dropped) - (u_checker.model.dropped_events - random_base_matched_drops))
        break;
      if ($realtime > deadline) begin
        check(0, $sformatf("drain: %0d expected events and frames still missing after %0.1f us",
                           u_checker.outstanding(), timeout_us));
        return;
      end
      wait_ns(1000.0);
    end
    wait_core(64);
    check(1, $sformatf("every expected event and frame left (%0d events)", u_sink.events.size()));
  endtask

  // Clear the counters and STICKY with no request under way, so that the totals since the
  // clear can be compared, and the filter counters are exact again after a channel change
  task automatic random_clear();
    random_drain(200.0, 1);
    wait_ns(1000.0);
    u_apb.write_ok(ADDR_CTRL, apb_data_t'(1 << CTRL_CLEAR_COUNTERS));
    u_apb.write_ok(ADDR_STICKY, rbt_ref_regs_pkg::SPEC_STICKY_BITS);
    random_base_triggers = u_timing.triggers_taken;
    random_base_events = u_sink.events.size();
    random_base_lost = u_sink.lost_events;
    random_base_expired = u_sink.expired_events;
    random_base_truncated = u_sink.truncated_events;
    random_base_frames = u_checker.frames_expected();
    random_base_short = u_checker.short_frames_expected();
    random_base_ignored = u_checker.model.framer.ignored_total;
    random_base_malformed = u_timing.malformed_sent;
    random_base_bad_ref = u_timing.bad_ref_sent;
    random_base_matched_drops = u_checker.model.dropped_events;
    $display("[%0.0f ns] counters and STICKY cleared", $realtime / 1000.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Scenario
  //--------------------------------------------------------------------------------------

  task automatic run_random_config();
    int spills;
    real budget_us;
    random_cfg_t next;
    apb_data_t counts[RandomCounters];
    apb_data_t sticky;
    apb_data_t value;
    longint loss_total;
    longint allowed_sticky;
    bit sticky_ok;
    real run_us;

    // Hold a run under half a turn of the coarse count (52.7 us) when asked, so that no
    // channel stays quiet longer than that
    if (!$value$plusargs("budget_us=%f", budget_us)) budget_us = RandomBudgetUs;
    if (!$value$plusargs("run_us=%f", run_us)) run_us = 0.0;
    random_stop = run_us > 0.0 ? run_us * 1.0e6 : 1.0e18;
    if (!$value$plusargs("spills=%d", spills)) spills = $urandom_range(6, 4);
    if (spills > int'($floor(budget_us / RandomShortestUs)))
      spills = int'($floor(budget_us / RandomShortestUs));
    random_delay_max = $urandom_range(1) == 0 ? MAX_TAP_DELAY : $urandom_range(MAX_TAP_DELAY, 1);
    random_now.resync_offset = 0;
    random_base_triggers = 0;
    random_base_events = 0;
    random_base_lost = 0;
    random_base_expired = 0;
    random_base_truncated = 0;
    random_base_frames = 0;
    random_base_short = 0;
    random_base_ignored = 0;
    random_base_malformed = 0;
    random_base_bad_ref = 0;
    random_base_matched_drops = 0;
    $display("random: %0d spills", spills);
    reset_all();
    u_macro.delay_max = random_delay_max;
    u_sink.keep_hits = 0;

    for (int k = 0; k < spills; k++) begin
      if (k > 0 && $realtime + RandomShortestUs * 1.0e6 > random_stop) begin
        $display("[%0.0f ns] random: run ends after %0d of %0d spills", $realtime / 1000.0, k,
                 spills);
        spills = k;
        break;
      end
      random_draw(k, budget_us, spills - k, next);
      budget_us -= next.length_us;
      random_print(k, next);

      // close the spill unless the next begin-of-spill comes inside it
      if (k > 0 && next.entry != RandomInSpill) begin
        if (next.entry == RandomByApply) random_quiet();
        u_timing.end_spill();
        $display("[%0.0f ns] random spill %0d: end-of-spill", $realtime / 1000.0, k - 1);
        while (u_timing.pending() > 0) wait_core(1);
        wait_core(8);
      end
      random_program(next);
      if (next.entry == RandomByApply) begin
        if (k == 0) random_quiet();
        apply();
        u_timing.resync_offset = ref_tick_t'(next.resync_offset);
        $display("[%0.0f ns] random spill %0d: APPLY", $realtime / 1000.0, k);
        if (next.clear) random_clear();
      end
      if (k > 0 && next.entry != RandomInSpill) wait_ns(next.gap_us * 1000.0);

      // keep the channels quiet when a clear has taken the run to its end
      if ($realtime + RandomShortestUs * 1.0e6 > random_stop) begin
        $display("[%0.0f ns] random spill %0d: no pulses, the run ends", $realtime / 1000.0, k);
        foreach (next.rate[c]) next.rate[c] = 0.0;
        next.ring_bursts = 0;
      end
      random_traffic(next);
      random_now = next;
      u_timing.begin_spill();
      while (u_timing.pending() > 0) wait_core(1);
      $display("[%0.0f ns] random spill %0d: begin-of-spill", $realtime / 1000.0, k);
      wait_core(8);
      random_read_state(k);
      random_spill_body(k, next);
      random_read_state(k);
    end

    // close the last spill, so that streaming frames end, and drain
    u_timing.end_spill();
    $display("[%0.0f ns] random spill %0d: end-of-spill", $realtime / 1000.0, spills - 1);
    random_drain(300.0);

    // counters against the stimulus and the received events since the last clear
    for (int n = 0; n < RandomCounters; n++) u_apb.read_ok(ADDR_COUNTERS + apb_addr_t'(4 * n), counts[n]);
    random_expect("TRIGGERS", counts[CNT_TRIGGERS], u_timing.triggers_taken - random_base_triggers);
    random_expect("MALFORMED", counts[CNT_MALFORMED], u_timing.malformed_sent - random_base_malformed);
    random_expect("RESYNC_ERRORS", counts[CNT_RESYNC_ERRORS], u_timing.bad_ref_sent - random_base_bad_ref);
    random_expect("EVENTS", counts[CNT_EVENTS], u_sink.events.size() - random_base_events);
    random_expect("LOST_TRIGGERS", counts[CNT_LOST_TRIGGERS], u_sink.lost_events - random_base_lost);
    random_expect("EXPIRED", counts[CNT_EXPIRED], u_sink.expired_events - random_base_expired);
    random_expect("TRUNCATED", counts[CNT_TRUNCATED], u_sink.truncated_events - random_base_truncated);
    random_expect("FRAMES", counts[CNT_FRAMES], u_checker.frames_expected() - random_base_frames);
    random_expect("SHORT_FRAMES", counts[CNT_SHORT_FRAMES],
                  u_checker.short_frames_expected() - random_base_short);
    random_expect("IGNORED_TRIGGERS", counts[CNT_IGNORED_TRIGGERS],
                  u_checker.model.framer.ignored_total - random_base_ignored);
    check(longint'(counts[CNT_EVENTS]) + longint'(counts[CNT_DROPPED_EVENTS]) ==
          longint'(counts[CNT_TRIGGERS]) - longint'(counts[CNT_IGNORED_TRIGGERS]) +
          longint'(counts[CNT_FRAMES]),
          $sformatf("EVENTS %0d and DROPPED_EVENTS %0d for %0d triggers, %0d ignored, and %0d frames",
                    counts[CNT_EVENTS], counts[CNT_DROPPED_EVENTS], counts[CNT_TRIGGERS],
                    counts[CNT_IGNORED_TRIGGERS], counts[CNT_FRAMES]));
    check(counts[CNT_ECC_CORRECTED] == 0 && counts[CNT_ECC_UNCORRECTABLE] == 0 &&
          counts[CNT_TMR_DISAGREE] == 0 && counts[CNT_STATUS_ERRORS] == 0,
          $sformatf("no ECC, TMR or status count without an upset (%0d, %0d, %0d, %0d)",
                    counts[CNT_ECC_CORRECTED], counts[CNT_ECC_UNCORRECTABLE],
                    counts[CNT_TMR_DISAGREE], counts[CNT_STATUS_ERRORS]));

    // per-channel losses add up to the queue and ring losses
    loss_total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      u_apb.read_ok(ADDR_CHAN_LOSSES + apb_addr_t'(4 * c), value);
      loss_total += value;
    end
    check(loss_total == longint'(counts[CNT_QUEUE_LOSSES]) + longint'(counts[CNT_RING_LOSSES]),
          $sformatf("CHAN_LOSSES total %0d, QUEUE_LOSSES + RING_LOSSES %0d", loss_total,
                    longint'(counts[CNT_QUEUE_LOSSES]) + longint'(counts[CNT_RING_LOSSES])));

    // A sticky bit whose cause is a message or an event is set exactly when its counter is
    // not zero. Hits still arrive at a clear, so a hit loss or a repair there may leave its
    // bit set with no count. The initial reset leaves time_invalid open.
    u_apb.read_ok(ADDR_STICKY, sticky);
    sticky_ok = sticky[0] == (counts[CNT_MALFORMED] != 0) &&
        sticky[1] == (counts[CNT_NUMBER_JUMPS] != 0) &&
        sticky[2] == (counts[CNT_RESYNC_ERRORS] != 0) &&
        sticky[3] == (counts[CNT_LOST_TRIGGERS] != 0) &&
        sticky[4] == (counts[CNT_DROPPED_EVENTS] != 0) &&
        sticky[9] == (counts[CNT_EXPIRED] != 0) && sticky[10] == (counts[CNT_TRUNCATED] != 0) &&
        (sticky[5] || counts[CNT_QUEUE_LOSSES] + counts[CNT_RING_LOSSES] == 0) &&
        (sticky[14] || counts[CNT_DECODE_REPAIRS] == 0);
    allowed_sticky = 32'h0000_4e3f;
    check(sticky_ok && (sticky & ~allowed_sticky) == 0,
          $sformatf("STICKY 0x%08h follows its counters", sticky));
    $display("random result: %0d spills, %0d triggers, %0d events (%0d frames), %0d lost, %0d dropped, %0d expired, %0d truncated, %0d hit losses, %0.1f us simulated",
             spills, counts[CNT_TRIGGERS], counts[CNT_EVENTS], u_sink.frame_events,
             counts[CNT_LOST_TRIGGERS], counts[CNT_DROPPED_EVENTS], counts[CNT_EXPIRED],
             counts[CNT_TRUNCATED], loss_total, $realtime / 1.0e6);
  endtask

  // Two pulses on one channel further apart than half a turn of the coarse count, which a
  // sparse or long disabled channel gives, each under a trigger
  task automatic run_quiet_channel();
    real gap_us;
    int hits_seen[$];
    if (!$value$plusargs("gap_us=%f", gap_us)) gap_us = 55.0;
    bring_up(200, 100);
    set_channels(0, 1, 1, MODE_LEADING, 2, 0);
    start_run();
    u_sink.keep_hits = 1;
    void'(u_macro.inject(0, 20.0, 5.0));
    trigger_over(20);
    $display("[%0.0f ns] first pulse, channel 0 quiet for %0.1f us (%0.0f ticks)",
             $realtime / 1000.0, gap_us, gap_us / TickNs * 1000.0);
    wait_ns(gap_us * 1000.0);
    void'(u_macro.inject(0, 20.0, 5.0));
    trigger_over(20);
    $display("[%0.0f ns] second pulse", $realtime / 1000.0);
    wait_ns(2000.0);
    drain(20.0);
    foreach (u_sink.events[e]) hits_seen.push_back(u_sink.events[e].hit_count);
    check(hits_seen.size() == 2 && hits_seen[0] == 1 && hits_seen[1] == 1,
          $sformatf("each of %0d events holds its one pulse", hits_seen.size()));
  endtask

  task automatic dispatch_random(input string name, output bit found);
    found = 1'b1;
    case (name)
      "random_config": run_random_config();
      "quiet_channel": run_quiet_channel();
      default: found = 1'b0;
    endcase
  endtask
