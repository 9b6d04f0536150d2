// Time-walk correction scenarios

  import rbt_ref_walk_pkg::*;

  localparam int WalkShift = 9;
  localparam int WalkRatedLatency = 7963;
  localparam int WalkRatedWindow = 62;
  localparam int WalkSpreadLatency = 2000;
  localparam int WalkSpreadWindow = 1991;
  localparam int WalkSpreadChannels = 64;
  localparam real WalkSpreadCycles = 1000.0;
  localparam real WalkSpreadMatch = 3.0;
  localparam longint WalkSpreadGuard = 16;
  localparam int WalkEdgeChannels = 2 * GROUP_CHANNELS;
  localparam int WalkEdgeZero = 2;
  localparam int WalkEdgeFull = 3;
  localparam int WalkBosLatency = 200;
  localparam int WalkBosWindow = 600;
  localparam int WalkBosChannels = 32;
  localparam int WalkResetLatency = 400;
  localparam int WalkResetWindow = 300;
  localparam int WalkResetChannels = 32;
  localparam longint WalkFar = 64'sd1 <<< 40;

  // hit word as collected, its time from the window start in fine units
  typedef struct {
    int unsigned number;
    int          channel;
    int          kind;
    bit          walk;
    longint      relative;
    int          tot;
  } walk_seen_t;

  // pulse placed so that its corrected time lands on a window edge
  typedef struct {
    int     channel;
    longint key;
    int     ticks;
    int     fine;
    longint target;
    string  label;
  } walk_probe_t;

  bit          walk_collecting;
  int unsigned walk_number;
  walk_seen_t  walk_seen       [$];
  longint      walk_trigger_at [int unsigned];
  longint      walk_coarse_shift;
  walk_probe_t walk_probes     [$];
  bit          walk_probe_busy [WalkEdgeChannels];
  int          walk_probe_count[2];

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // Collect every hit word with its event number. This runs as a forked thread, not an
  // always block, because a new static process would reseed the other scenarios' random
  // streams.
  task automatic walk_collect();
    walk_hit_word_t hit;
    while (walk_collecting) begin
      @(posedge clk_core_i);
      if (rst_core_ni !== 1'b1 || m_axis_tvalid_o !== 1'b1 || m_axis_tready_i !== 1'b1) continue;
      if (m_axis_tdata_o[63:60] == TAG_HEADER0) walk_number = int'(m_axis_tdata_o[53:30]);
      if (m_axis_tdata_o[63:60] == TAG_HIT) begin
        hit = m_axis_tdata_o;
        walk_seen.push_back('{walk_number, int'(hit.channel), int'(hit.kind), hit.walk,
                              longint'(hit.rel_coarse) * 512 + longint'(hit.fine),
                              int'(hit.tot)});
      end
    end
  endtask

  task automatic walk_start_collect();
    walk_collecting = 1'b1;
    walk_seen.delete();
    fork
      walk_collect();
    join_none
  endtask

  // sampling period of every taken trigger, by event number
  function automatic void walk_index_triggers();
    walk_trigger_at.delete();
    foreach (u_timing.sent[i]) begin
      if (u_timing.sent[i].taken)
        walk_trigger_at[int'(u_timing.sent[i].number)] = period_at(u_timing.sent[i].sampled);
    end
  endfunction

  // time of a collected hit in fine units of macro periods; 0 when its trigger is unknown
  function automatic bit walk_hit_time(walk_seen_t hit, int latency, output longint value);
    value = 0;
    if (!walk_trigger_at.exists(hit.number)) return 0;
    value = (walk_trigger_at[hit.number] - longint'(latency)) * 512 + hit.relative;
    return 1;
  endfunction

  // Marked and unmarked PAIRED hits of a channel range in events whose trigger was sampled
  // in periods [from, to)
  function automatic void walk_tally_triggers(int first, int count, longint from, longint to,
                                              output int marked, output int unmarked);
    marked = 0;
    unmarked = 0;
    foreach (walk_seen[h]) begin
      if (walk_seen[h].channel < first || walk_seen[h].channel >= first + count) continue;
      if (walk_seen[h].kind != KIND_PAIRED || !walk_trigger_at.exists(walk_seen[h].number)) continue;
      if (walk_trigger_at[walk_seen[h].number] < from || walk_trigger_at[walk_seen[h].number] >= to)
        continue;
      if (walk_seen[h].walk) marked++;
      else unmarked++;
    end
  endfunction

  // Marked and unmarked PAIRED hits of a channel range whose time lies in periods
  // [from, to), for a constant latency
  function automatic void walk_tally_times(int first, int count, longint from, longint to,
                                           int latency, output int marked, output int unmarked);
    longint value;
    marked = 0;
    unmarked = 0;
    foreach (walk_seen[h]) begin
      if (walk_seen[h].channel < first || walk_seen[h].channel >= first + count) continue;
      if (walk_seen[h].kind != KIND_PAIRED || !walk_hit_time(walk_seen[h], latency, value)) continue;
      if (value < from * 512 || value >= to * 512) continue;
      if (walk_seen[h].walk) marked++;
      else unmarked++;
    end
  endfunction

  // hits that carry the walk bit without being PAIRED
  function automatic int walk_marked_unpaired();
    int count;
    count = 0;
    foreach (walk_seen[h]) count += walk_seen[h].walk && walk_seen[h].kind != KIND_PAIRED;
    return count;
  endfunction

  // Queue a trigger or begin-of-spill for the core edge that begins period 'target'. A
  // message queued after core edge n is sampled at edge n + 2, two periods a core cycle.
  task automatic walk_message_at(longint target, bit spill, output event_num_t number,
                                 output bit on_time);
    forever begin
      @(posedge clk_core_i);
      if (period_at($realtime) >= target - 4) break;
    end
    on_time = period_at($realtime) == target - 4 && u_timing.pending() == 0;
    @(negedge clk_core_i);
    number = u_timing.next_number;
    if (spill) u_timing.begin_spill();
    else u_timing.trigger();
    wait_core(3);
    if (spill) on_time &= period_at(u_timing.bos_sampled) == target;
    else on_time &= period_at(u_timing.sent[u_timing.sent.size()-1].sampled) == target;
  endtask

  // first period from 'earliest' whose trigger, 'latency' ticks on, falls on a core edge
  function automatic longint walk_start_from(longint earliest, int latency);
    return ((earliest + longint'(latency)) % 2 == 0) ? earliest : earliest + 1;
  endfunction

  // offset of the coarse count against macro periods, once the macro model took a fast edge
  task automatic walk_measure_coarse();
    @(posedge clk_fast_i);
    #1;
    walk_coarse_shift = longint'(u_macro.coarse_now) - (u_macro.period - 1);
  endtask

  function automatic longint walk_coarse(longint period);
    return rbt_ref_walk::wrap(period + walk_coarse_shift, REF_WALK_COUNTER_TICKS);
  endfunction

  // paired channels with or without the walk bit
  task automatic walk_channels(int first, int count, bit walk);
    for (int c = first; c < first + count; c++) begin
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c),
                     chan_word(1, MODE_PAIRED, 2, 0) | (apb_data_t'(walk) << CHAN_CFG_WALK_BIT));
    end
  endtask

  task automatic walk_expect_status(string when, logic [7:0] requested, logic [7:0] pending,
                                    logic [7:0] bank, logic [7:0] valid);
    walk_status_reg_t status;
    u_apb.read_ok(ADDR_WALK_STATUS, status);
    check(status == {valid, bank, pending, requested},
          $sformatf("%s: WALK_STATUS 0x%08h, expected 0x%08h", when, status,
                    {valid, bank, pending, requested}));
  endtask

  // Poll WALK_STATUS until no group of the mask has a swap requested or pending
  task automatic walk_wait_swaps(logic [7:0] groups, real limit_us);
    walk_status_reg_t status;
    realtime deadline;
    deadline = $realtime + limit_us * 1.0e6;
    forever begin
      u_apb.read_ok(ADDR_WALK_STATUS, status);
      if (((status.swap_requested | status.swap_pending) & groups) == 0) break;
      if ($realtime > deadline) begin
        check(0, $sformatf("swap of groups 0x%02h still open after %0.1f us (WALK_STATUS 0x%08h)",
                           groups, limit_us, status));
        break;
      end
      wait_core(16);
    end
  endtask

  // WALK_LOADED bits of a channel range all equal to 'value'
  task automatic walk_expect_loaded(string when, int first, int count, bit value);
    apb_data_t word;
    int wrong;
    wrong = 0;
    for (int k = 0; k < NUM_CHANNELS / 32; k++) begin
      u_apb.read_ok(ADDR_WALK_LOADED + apb_addr_t'(4 * k), word);
      for (int i = 0; i < 32; i++) begin
        if (32 * k + i >= first && 32 * k + i < first + count && word[i] != value) wrong++;
      end
    end
    check(wrong == 0, $sformatf("%s: WALK_LOADED %0d for channels %0d to %0d (%0d differ)", when,
                                value, first, first + count - 1, wrong));
  endtask

  // Read a channel's table back through the window and compare it with what was loaded
  task automatic walk_read_back(int channel, int bank, ref_walk_table_t entries);
    walk_addr_reg_t address;
    apb_data_t value;
    int wrong;
    address = '0;
    address.bank = bank[0];
    address.channel = channel_t'(channel);
    u_apb.write_ok(ADDR_WALK_ADDR, apb_data_t'(address));
    wrong = 0;
    for (int s = 0; s < REF_WALK_SEGMENTS; s++) begin
      u_apb.read_ok(ADDR_WALK_DATA, value);
      if (value != rbt_ref_walk::word_of_entry(entries[s])) wrong++;
    end
    u_apb.read_ok(ADDR_WALK_ADDR, value);
    address.channel = channel_t'(channel + 1);
    check(wrong == 0 && value == apb_data_t'(address),
          $sformatf("channel %0d read back from bank %0d (%0d entries differ, WALK_ADDR 0x%08h)",
                    channel, bank, wrong, value));
  endtask

  // Hold one domain in reset with one APB access, and a trigger when asked, lined up for the
  // first cycle after it, as reset_alone does. A WALK_DATA access can wait for the groups
  // after a core reset, so a trigger held for pready_o goes with register accesses only.
  task automatic walk_reset_alone(bit fast, real before_edge_ps, bit write, apb_addr_t address,
                                  apb_data_t data, bit with_trigger, output apb_data_t value,
                                  output bit error, output event_num_t number);
    @(negedge clk_core_i);
    #(CorePeriod / 2 - before_edge_ps);
    if (fast) rst_fast_ni = 1'b0;
    else rst_core_ni = 1'b0;
    $display("[%0.0f ns] %s reset asserted %0.0f ps before a core edge, %s of 0x%03h next",
             $realtime / 1000.0, fast ? "fast" : "core", before_edge_ps, write ? "write" : "read",
             address);
    wait_core(20);

    // hold both until the first edge at which the core domain takes transfers
    @(negedge clk_core_i);
    number = u_timing.next_number;
    if (with_trigger) begin
      if (!fast) u_timing.hold_until_ready = 1;
      u_timing.trigger();
    end
    fork
      u_apb.transfer(write, address, data, 4'b1111, first_read_value, first_read_error, !fast);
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
    wait_core(4);
    while (u_apb.busy || u_timing.hold_until_ready) wait_core(1);
    value = first_read_value;
    error = first_read_error;
  endtask

  // event of a trigger number, -1 when none left
  function automatic int walk_event_of(event_num_t number);
    for (int e = u_sink.events.size() - 1; e >= 0; e--) begin
      if (u_sink.events[e].number == number) return e;
    end
    return -1;
  endfunction

  // stop the sources and wait for every event
  task automatic walk_stop(int first, int count);
    u_timing.source(0.0, 0);
    wait_ns(2000.0);
    u_macro.set_rate(first, count, 0.0);
    drain(60.0);
    walk_collecting = 1'b0;
    walk_index_triggers();
  endtask

  //--------------------------------------------------------------------------------------
  // Rated load with walk correction in every channel
  //--------------------------------------------------------------------------------------

  task automatic run_walk_rated();
    ref_walk_table_t entries;
    int events;
    int shift;
    int shown;
    int measured;
    int marked;
    int unmarked;
    longint lost;
    longint duplicated;
    longint model_marked;
    real worst_ns;
    real mean_ns;
    apb_data_t value;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    if (!$value$plusargs("events=%d", events)) events = 2000;
    if (!$value$plusargs("walk_shift=%d", shift)) shift = WalkShift;

    // load tables from the discriminator curve into every channel, swapped in at the spill
    bring_up(WalkRatedLatency, WalkRatedWindow);
    walk_channels(0, NUM_CHANNELS, 1);
    walk_set_shift(shift);
    entries = rbt_ref_walk::build_table(u_macro.walk_pulse, shift);
    $display("[%0.0f ns] loading the tables of %0d channels at WALK_SHIFT %0d", $realtime / 1000.0,
             NUM_CHANNELS, shift);
    walk_load_range(0, NUM_CHANNELS, entries);
    walk_expect_loaded("after loading", 0, NUM_CHANNELS, 1);
    walk_request_swap('1);
    start_run();
    walk_wait_swaps('1, 20.0);
    walk_expect_status("after the swap", '0, '0, '1, '1);
    walk_expect_loaded("after the swap", 0, NUM_CHANNELS, 0);
    read_counter(CNT_WALK_SWAPS, value);
    check(value == NUM_GROUPS, $sformatf("WALK_SWAPS %0d", value));
    walk_read_back(77, 1, entries);

    // run pulses with amplitude walk at the rated load
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    walk_start_collect();
    wait_ns(13_000.0);
    $display("[%0.0f ns] triggers at 1 MHz for %0d events", $realtime / 1000.0, events);
    u_timing.source(1.0, 1);
    shown = 0;
    while (u_timing.triggers_taken < longint'(events)) begin
      wait_ns(1000.0);
      if (u_timing.triggers_taken >= shown + 250) begin
        shown += 250;
        $display("[%0.0f ns] %0d triggers, %0d events, %0d hits, checker errors %0d",
                 $realtime / 1000.0, u_timing.triggers_taken, u_sink.events.size(),
                 walk_seen.size(), checker_errors());
      end
    end
    walk_stop(0, NUM_CHANNELS);

    // compare losses and timing with the model
    measure_latency(0, u_sink.events.size(), WalkRatedLatency, WalkRatedWindow, worst_ns, mean_ns,
                    measured);
    lost = u_checker.hits_lost();
    duplicated = u_checker.hits_duplicated();
    model_marked = u_checker.walk_marked_hits();
    walk_tally_triggers(0, NUM_CHANNELS, -WalkFar, WalkFar, marked, unmarked);
    $display("TARGET walk_loss events=%0d lost_hits=%0d duplicated_hits=%0d marked_hits=%0d model_marked_hits=%0d",
             u_sink.events.size(), lost, duplicated, marked, model_marked);
    $display("TARGET walk_latency worst_ns=%0.1f mean_ns=%0.1f events=%0d", worst_ns, mean_ns,
             measured);
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    check(queue_losses == 0 && ring_losses == 0,
          $sformatf("QUEUE_LOSSES %0d, RING_LOSSES %0d", queue_losses, ring_losses));
    check(u_sink.events.size() >= events && u_sink.lost_events == 0,
          $sformatf("%0d events, %0d lost", u_sink.events.size(), u_sink.lost_events));
    check(lost == 0 && duplicated == 0,
          $sformatf("no hit lost or duplicated against the model (%0d lost, %0d duplicated)", lost,
                    duplicated));
    check(marked > 10 * events && unmarked == 0 && walk_marked_unpaired() == 0,
          $sformatf("every paired hit corrected (%0d marked, %0d not, %0d marked other hits)",
                    marked, unmarked, walk_marked_unpaired()));
    check(model_marked > 0, $sformatf("model compared %0d marked hits", model_marked));
    check(measured >= events && worst_ns <= TargetLatencyNs,
          $sformatf("first word within 1 us of window close (worst %0.1f ns over %0d events)",
                    worst_ns, measured));
  endtask

  //--------------------------------------------------------------------------------------
  // Spread of leading edges against the true pulse times, walk off then on
  //--------------------------------------------------------------------------------------

  // mean, RMS and width of the central 99% of a sample
  function automatic void walk_figures(real values[$], output real mean, output real rms,
                                       output real width);
    real sorted[$];
    real sum;
    int count;
    mean = 0.0;
    rms = 0.0;
    width = 0.0;
    count = values.size();
    if (count == 0) return;
    sum = 0.0;
    foreach (values[i]) sum += values[i];
    mean = sum / count;
    sum = 0.0;
    foreach (values[i]) sum += (values[i] - mean) ** 2;
    rms = $sqrt(sum / count);
    sorted = values;
    sorted.sort();
    width = sorted[$rtoi($ceil(0.995 * (count - 1)))] - sorted[$rtoi($floor(0.005 * (count - 1)))];
  endfunction

  // logged pulse of a channel whose true time is nearest, -1 when none within the match range
  function automatic int walk_nearest(int indices[$], real moment);
    int low;
    int high;
    int middle;
    int best;
    real distance;
    real nearest;
    low = 0;
    high = indices.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (u_macro.walk_log[indices[middle]].truth < moment) low = middle + 1;
      else high = middle;
    end
    best = -1;
    nearest = WalkSpreadMatch;
    for (int i = low - 1; i <= low; i++) begin
      if (i < 0 || i >= indices.size()) continue;
      distance = u_macro.walk_log[indices[i]].truth - moment;
      if (distance < 0.0) distance = -distance;
      if (distance > nearest) continue;
      best = indices[i];
      nearest = distance;
    end
    return best;
  endfunction

  task automatic run_walk_spread();
    ref_walk_table_t entries;
    ref_walk_spread_t model;
    int indices[NUM_CHANNELS][$];
    bit used[int];
    real uncorrected[$];
    real corrected[$];
    real moment;
    real spill_us;
    real mean_before;
    real rms_before;
    real width_before;
    real mean_after;
    real rms_after;
    real width_after;
    longint first_spill;
    longint swap_period;
    longint value;
    int pulses;
    int shift;
    int index;
    int unmatched;
    int repeated;
    int wrong_side;
    realtime spill_start;

    if (!$value$plusargs("walk_hits=%d", pulses)) pulses = 10_000;
    if (!$value$plusargs("walk_shift=%d", shift)) shift = WalkShift;
    spill_us = 1.1 * pulses / (WalkSpreadChannels * 2.0);
    entries = rbt_ref_walk::build_table(u_macro.walk_pulse, shift);
    model = rbt_ref_walk::spread(u_macro.walk_pulse, entries, shift);

    // run the first spill without correction, windows tiling time
    bring_up(WalkSpreadLatency, WalkSpreadWindow);
    walk_channels(0, WalkSpreadChannels, 0);
    walk_set_shift(shift);
    start_run();
    first_spill = period_at(u_timing.bos_sampled);
    u_macro.walk_pulses = 1'b1;
    u_macro.walk_log_on = 1'b1;
    u_macro.set_rate(0, WalkSpreadChannels, 2.0);
    walk_start_collect();
    wait_ns(500.0);
    u_timing.source(311.04 / WalkSpreadCycles, 0);
    spill_start = $realtime;
    $display("[%0.0f ns] spill without correction, %0.1f us, tables of %0d channels loading",
             $realtime / 1000.0, spill_us, WalkSpreadChannels);

    // load tables from the curve, swapped in with the walk bits at the next begin-of-spill
    walk_load_range(0, WalkSpreadChannels, entries);
    walk_request_swap(8'h0F);
    walk_channels(0, WalkSpreadChannels, 1);
    if (spill_us * 1000.0 > ($realtime - spill_start) / 1000.0)
      wait_ns(spill_us * 1000.0 - ($realtime - spill_start) / 1000.0);
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    swap_period = period_at(u_timing.bos_sampled);
    $display("[%0.0f ns] spill with correction from period %0d, %0.1f us", $realtime / 1000.0,
             swap_period, spill_us);
    walk_wait_swaps(8'h0F, 20.0);
    walk_expect_status("after the swap", '0, '0, 8'h0F, 8'h0F);
    wait_ns(spill_us * 1000.0);
    walk_stop(0, WalkSpreadChannels);

    // match each hit to the nearest true time of its channel's logged pulses
    foreach (u_macro.walk_log[i]) indices[u_macro.walk_log[i].channel].push_back(i);
    unmatched = 0;
    repeated = 0;
    wrong_side = 0;
    foreach (walk_seen[h]) begin
      if (walk_seen[h].kind != KIND_PAIRED || !walk_hit_time(walk_seen[h], WalkSpreadLatency, value))
        continue;
      moment = real'(value) / 512.0;
      index = walk_nearest(indices[walk_seen[h].channel], moment);
      if (index < 0) begin
        unmatched++;
        continue;
      end
      if (used.exists(index)) begin
        repeated++;
        continue;
      end
      used[index] = 1'b1;
      if (u_macro.walk_log[index].truth < real'(first_spill + WalkSpreadGuard)) continue;
      if (u_macro.walk_log[index].truth < real'(swap_period - WalkSpreadGuard)) begin
        if (walk_seen[h].walk) wrong_side++;
        else uncorrected.push_back((moment - u_macro.walk_log[index].truth) * TickNs * 1000.0);
      end else if (u_macro.walk_log[index].truth > real'(swap_period + WalkSpreadGuard)) begin
        if (!walk_seen[h].walk) wrong_side++;
        else corrected.push_back((moment - u_macro.walk_log[index].truth) * TickNs * 1000.0);
      end
    end

    // report the figures through the design beside the model's quadrature
    walk_figures(uncorrected, mean_before, rms_before, width_before);
    walk_figures(corrected, mean_after, rms_after, width_after);
    $display("  %0d pulses logged, %0d hits unmatched, %0d repeated, %0d on the wrong side of the swap",
             u_macro.walk_log.size(), unmatched, repeated, wrong_side);
    $display("  mean leading edge after the true time: %0.1f ps without, %0.1f ps with correction",
             mean_before, mean_after);
    $display("TARGET walk_spread shift=%0d hits_before=%0d rms_before_ps=%0.1f width99_before_ps=%0.1f hits_after=%0d rms_after_ps=%0.1f width99_after_ps=%0.1f model_rms_before_ps=%0.1f model_width99_before_ps=%0.1f model_rms_after_ps=%0.1f model_width99_after_ps=%0.1f",
             shift, uncorrected.size(), rms_before, width_before, corrected.size(), rms_after, width_after,
             model.rms_before_ps, model.width_before_ps, model.rms_after_ps, model.width_after_ps);
    check(uncorrected.size() >= pulses * 9 / 10 && corrected.size() >= pulses * 9 / 10,
          $sformatf("%0d and %0d hits measured, %0d wanted each", uncorrected.size(), corrected.size(),
                    pulses));
    check(unmatched == 0 && repeated == 0 && wrong_side == 0,
          "every hit matched once to its pulse, marked exactly after the swap");
    check(rms_after < rms_before && width_after < width_before,
          "correction narrows the spread (sanity bound only)");
  endtask

  //--------------------------------------------------------------------------------------
  // Corrections of 0 and 4,095 at window edges
  //--------------------------------------------------------------------------------------

  // Calibrated fine of each edge scenario channel. A constant table makes every edge's fine
  // exact, so corrected times can be placed to the fine unit.
  function automatic int walk_edge_fine(int channel);
    case (channel % 3)
      0: return 0;
      1: return 511;
      default: return 510;
    endcase
  endfunction

  // One segment per pulse width at WALK_SHIFT 9: 3 ticks correct by 4,095, the rest by 0
  function automatic ref_walk_table_t walk_edge_table();
    ref_walk_table_t entries;
    foreach (entries[s]) begin
      entries[s].offset = (s == WalkEdgeFull) ? REF_WALK_CORRECTION_MAX : 0;
      entries[s].slope = 0;
    end
    return entries;
  endfunction

  // Add a probe whose corrected time is 'target' fine units of macro periods; each probe of
  // a round has a channel of its own
  function automatic void walk_add_probe(longint target, int fine, int correction, string label);
    longint raw;
    foreach (walk_probes[p]) if (walk_probes[p].target == target && walk_probes[p].fine == fine) return;
    raw = target + longint'(correction) - longint'(fine);
    if (raw % 512 != 0) begin
      $error("probe %s: %0d + %0d - %0d is no whole tick", label, target, correction, fine);
      return;
    end
    for (int c = 0; c < WalkEdgeChannels; c++) begin
      if (walk_probe_busy[c] || walk_edge_fine(c) != fine) continue;
      walk_probe_busy[c] = 1'b1;
      walk_probes.push_back('{c, raw / 512, correction == 0 ? WalkEdgeZero : WalkEdgeFull, fine,
                              target, label});
      return;
    end
    $error("probe %s: no free channel with fine %0d", label, fine);
  endfunction

  // the ten edge cases of one window [start, end)
  function automatic void walk_edge_probes(longint start, int window);
    longint finish;
    finish = start + window;
    walk_add_probe(start * 512, 0, 0, "start, correction 0");
    walk_add_probe(start * 512, 511, REF_WALK_CORRECTION_MAX, "start, correction 4095");
    walk_add_probe(start * 512 - 1, 511, 0, "start - 1 fine, correction 0");
    walk_add_probe(start * 512 - 1, 510, REF_WALK_CORRECTION_MAX, "start - 1 fine, correction 4095");
    walk_add_probe((finish - 1) * 512, 0, 0, "end - 1 tick, correction 0");
    walk_add_probe((finish - 1) * 512, 511, REF_WALK_CORRECTION_MAX, "end - 1 tick, correction 4095");
    walk_add_probe(finish * 512 - 1, 511, 0, "end - 1 fine, correction 0");
    walk_add_probe(finish * 512 - 1, 510, REF_WALK_CORRECTION_MAX, "end - 1 fine, correction 4095");
    walk_add_probe(finish * 512, 0, 0, "end, correction 0");
    walk_add_probe(finish * 512, 511, REF_WALK_CORRECTION_MAX, "end, correction 4095");
  endfunction

  // Every probe against one event: inside the window exactly once with its corrected time
  // and the walk bit, outside never
  task automatic walk_edge_compare(string name, event_num_t number, longint start, int window);
    ref_walk_result_t result;
    walk_seen_t found[$];
    longint start_coarse;
    longint relative;
    int index;
    int wrong;
    int covered_count;
    bit covered;
    bit planned;
    bit ok;
    index = walk_event_of(number);
    if (index < 0 || u_sink.events[index].request_flags != 0 || u_sink.events[index].data_flags != 0)
    begin
      check(0, $sformatf("%s: trigger %0d left a clean event (index %0d)", name, number, index));
      return;
    end
    start_coarse = walk_coarse(start);
    wrong = 0;
    covered_count = 0;
    foreach (walk_probes[p]) begin
      result = rbt_ref_walk::apply(walk_coarse(walk_probes[p].key), walk_probes[p].fine,
                                   REF_WALK_KIND_PAIRED, walk_probes[p].ticks * 512, 1'b1, 1'b1,
                                   walk_edge_table(), WalkShift, REF_WALK_NO_SPILL);
      covered = rbt_ref_walk::in_window(result.corrected, start_coarse, window);
      relative = rbt_ref_walk::relative(result.corrected, start_coarse);
      planned = walk_probes[p].target >= start * 512 && walk_probes[p].target < (start + window) * 512;
      found = walk_seen.find(hit) with (hit.number == number && hit.channel == walk_probes[p].channel);
      ok = covered ? found.size() == 1 && found[0].walk && found[0].kind == KIND_PAIRED &&
                    found[0].relative == relative && found[0].tot == walk_probes[p].ticks * 512
                  : found.size() == 0;
      ok &= covered == planned;
      covered_count += covered;
      walk_probe_count[covered]++;
      $display("  %s, trigger %0d: %s on channel %0d keyed at C = %0d, correction %0d to %0d.%03d: %s, %0d seen%s",
               name, number, walk_probes[p].label, walk_probes[p].channel,
               walk_coarse(walk_probes[p].key), result.correction, rbt_ref_walk::coarse_of(result.corrected),
               rbt_ref_walk::counter_time(result.corrected) % 512, covered ? "inside" : "outside",
               found.size(), ok ? "" : " WRONG");
      if (!ok) begin
        wrong++;
        foreach (found[i])
          $display("    seen: walk %0d kind %0d time %0d fine units, tot %0d; expected time %0d",
                   found[i].walk, found[i].kind, found[i].relative, found[i].tot, relative);
      end
    end
    check(wrong == 0,
          $sformatf("%s: trigger %0d, window of %0d from C = %0d: %0d of %0d probes inside, each as the model places it (%0d wrong)",
                    name, number, window, start_coarse, covered_count, walk_probes.size(), wrong));
  endtask

  // One round: probes at the edges of windows from the given starts, one trigger per window
  task automatic walk_edge_round(string name, longint starts[$], int latency, int window);
    event_num_t numbers[$];
    longint actual[$];
    longint last_end;
    event_num_t number;
    bit on_time;
    walk_probes.delete();
    foreach (walk_probe_busy[c]) walk_probe_busy[c] = 1'b0;
    foreach (starts[w]) walk_edge_probes(starts[w], window);
    $display("[%0.0f ns] round %s: %0d windows of %0d from C = %0d, %0d probes", $realtime / 1000.0,
             name, starts.size(), window, walk_coarse(starts[0]), walk_probes.size());
    foreach (walk_probes[p]) begin
      check(walk_probes[p].key > u_macro.period + 2 &&
            u_macro.add_pulse(walk_probes[p].channel, real'(walk_probes[p].key) + 0.5,
                              real'(walk_probes[p].key + walk_probes[p].ticks) + 0.5),
            $sformatf("%s: pulse for '%s' placed on channel %0d", name, walk_probes[p].label,
                      walk_probes[p].channel));
    end

    // send the triggers on the planned core edges
    last_end = 0;
    foreach (starts[w]) begin
      walk_message_at(starts[w] + latency, 0, number, on_time);
      check(on_time, $sformatf("%s: trigger %0d sampled at period %0d", name, number,
                               starts[w] + latency));
      numbers.push_back(number);
      actual.push_back(period_at(u_timing.sent[u_timing.sent.size()-1].sampled) - latency);
      if (actual[w] + window > last_end) last_end = actual[w] + window;
    end
    while (period_at($realtime) < last_end + REF_WALK_REACH + 4) wait_core(16);
    wait_ns(3000.0);
    foreach (numbers[w]) walk_edge_compare(name, numbers[w], actual[w], window);

    // count the probes that every window of the round holds, those moved by 4,095 apart
    if (actual.size() > 1) begin
      ref_walk_result_t result;
      int shared;
      int shared_full;
      bit everywhere;
      shared = 0;
      shared_full = 0;
      foreach (walk_probes[p]) begin
        result = rbt_ref_walk::apply(walk_coarse(walk_probes[p].key), walk_probes[p].fine,
                                     REF_WALK_KIND_PAIRED, walk_probes[p].ticks * 512, 1'b1, 1'b1,
                                     walk_edge_table(), WalkShift, REF_WALK_NO_SPILL);
        everywhere = 1'b1;
        foreach (actual[w])
          everywhere &= rbt_ref_walk::in_window(result.corrected, walk_coarse(actual[w]), window);
        shared += everywhere;
        shared_full += everywhere && walk_probes[p].ticks == WalkEdgeFull;
      end
      check(shared_full > 0, $sformatf("%s: %0d probes in both windows, %0d of them corrected by 4095",
                                       name, shared, shared_full));
    end
  endtask

  task automatic run_walk_edges();
    ref_walk_table_t entries;
    calib_addr_reg_t address;
    apb_data_t value;
    longint starts[$];
    longint zero;
    longint start;
    int latency;
    int window;
    int step;
    int refusals;
    bit refused;
    if (!$value$plusargs("latency=%d", latency)) latency = 16;
    if (!$value$plusargs("window=%d", window)) window = 1;
    $display("walk edges: latency %0d, window %0d", latency, window);

    // load constant calibration tables and 0/4,095 walk tables on groups 0 and 1
    bring_up(latency, window);
    walk_channels(0, WalkEdgeChannels, 1);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    address = '0;
    address.bank = 1'b1;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    for (int c = 0; c < WalkEdgeChannels; c++) begin
      for (int i = 0; i < TAPS; i++) u_apb.write_ok(ADDR_CALIB_DATA, apb_data_t'(walk_edge_fine(c)));
    end
    entries = walk_edge_table();
    refusals = 0;
    for (int c = 0; c < WalkEdgeChannels; c++) begin
      walk_load(c, entries, refused);
      refusals += refused;
    end
    check(refusals == 0, $sformatf("walk tables of %0d channels loaded (%0d refused)",
                                   WalkEdgeChannels, refusals));
    walk_request_swap(8'h03);
    start_run();
    walk_wait_swaps(8'h03, 20.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[1:0] == 2'b11 && value[17:16] == 2'b11,
          $sformatf("CALIB_BANK 0x%08h: groups 0 and 1 calibrated", value));
    walk_expect_status("after the swap", '0, '0, 8'h03, 8'h03);
    walk_start_collect();
    walk_measure_coarse();
    step = 2 * ((window / 4 > 1) ? window / 4 : 1);

    // place every edge case on one window
    start = walk_start_from(u_macro.period + 40, latency);
    starts = '{start};
    walk_edge_round("edges", starts, latency, window);

    // share the corrected hits between two overlapping windows
    if (window > step) begin
      start = walk_start_from(u_macro.period + 40, latency);
      starts = '{start, start + step};
      walk_edge_round("overlap", starts, latency, window);
    end else begin
      $display("overlap round left out: windows of %0d tick cannot overlap at triggers %0d ticks apart",
               window, step);
    end

    // cross the rollover of the coarse count, raw keys past it corrected back
    zero = u_macro.period + (REF_WALK_COUNTER_TICKS - walk_coarse(u_macro.period));
    if (window > step) start = walk_start_from(zero - (3 * window) / 4 - 1, latency);
    else start = walk_start_from(zero - 2, latency);
    if (start < u_macro.period + 40) begin
      zero += REF_WALK_COUNTER_TICKS;
      start += REF_WALK_COUNTER_TICKS;
    end
    $display("[%0.0f ns] waiting for the rollover at period %0d", $realtime / 1000.0, zero);
    if (u_macro.period < start - 100) wait_ns(real'(start - 100 - u_macro.period) * TickNs);
    while (u_macro.period < start - 60) wait_core(1);
    starts = (window > step) ? '{start, start + step} : '{start};
    walk_edge_round("rollover", starts, latency, window);

    drain(20.0);
    walk_collecting = 1'b0;
    $display("  %0d probe checks inside windows, %0d outside", walk_probe_count[1],
             walk_probe_count[0]);
    check(walk_probe_count[1] > 0 && walk_probe_count[0] > 0, "probes compared on both sides of the edges");
    check(walk_marked_unpaired() == 0, "no hit but a paired one carries the walk bit");
  endtask

  //--------------------------------------------------------------------------------------
  // Walk enable and WALK_SHIFT changed at a begin-of-spill with events pending
  //--------------------------------------------------------------------------------------

  task automatic run_walk_enable_bos();
    ref_walk_table_t first_tables;
    ref_walk_table_t second_tables;
    real phases[8] = '{-0.5, 0.2, 0.6, 1.2, 1.7, 2.4, 4.5, 7.5};
    bit before_on[4] = '{1, 1, 0, 0};
    bit after_on[4] = '{0, 1, 1, 0};
    longint first_spill;
    longint bos_period;
    longint value_time;
    real lead;
    event_num_t number;
    event_num_t burst_first;
    apb_data_t value;
    int marked;
    int unmarked;
    int pending_hits[2];
    int at_start;
    int near_seen;
    int near_wrong;
    bit on_time;

    // correct channels 0-15 in the first spill with tables of WALK_SHIFT 9
    bring_up(WalkBosLatency, WalkBosWindow);
    walk_channels(0, GROUP_CHANNELS, 1);
    walk_channels(GROUP_CHANNELS, GROUP_CHANNELS, 0);
    first_tables = rbt_ref_walk::build_table(u_macro.walk_pulse, WalkShift);
    walk_load_range(0, WalkBosChannels, first_tables);
    walk_request_swap(8'h03);
    start_run();
    first_spill = period_at(u_timing.bos_sampled);
    walk_wait_swaps(8'h03, 20.0);
    walk_expect_status("first spill", '0, '0, 8'h03, 8'h03);
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, WalkBosChannels, 2.0);
    walk_start_collect();
    u_timing.source(0.5, 1);
    wait_ns(6000.0);

    // prepare WALK_SHIFT 10 tables in bank 0 and move walk from channels 0-15 to 8-23
    second_tables = rbt_ref_walk::build_table(u_macro.walk_pulse, WalkShift + 1);
    walk_load_range(0, WalkBosChannels, second_tables);
    walk_request_swap(8'h03);
    walk_expect_status("swap requested", 8'h03, '0, 8'h03, 8'h03);
    walk_set_shift(WalkShift + 1);
    walk_channels(0, 8, 0);
    walk_channels(16, 8, 1);
    wait_ns(3000.0);

    // hold requests pending across T behind the output, quiet channels 16-23 for the probes
    u_timing.source(0.0, 0);
    while (u_timing.pending() > 0) wait_core(1);
    bos_period = walk_start_from(u_macro.period + 160, 0);
    u_macro.set_rate(16, 8, 0.0);
    u_sink.hold_low = 1;
    while (u_macro.period < bos_period - 100) wait_core(1);
    burst_first = u_timing.next_number;
    u_timing.burst(6);
    while (u_timing.pending() > 0) wait_core(1);

    // place pulses of the largest walk around T on channels whose walk turns on at T
    lead = rbt_ref_walk::lead_ns(u_macro.walk_pulse, u_macro.walk_pulse.amplitude_low) / TickNs;
    foreach (phases[i]) begin
      check(u_macro.add_walk_pulse(16 + i, real'(bos_period) + phases[i] - lead,
                                   u_macro.walk_pulse.amplitude_low, 1'b0),
            $sformatf("pulse on channel %0d rising %0.1f ticks from T", 16 + i, phases[i]));
    end
    walk_message_at(bos_period, 1, number, on_time);
    check(on_time, $sformatf("begin-of-spill sampled at period %0d", bos_period));
    $display("[%0.0f ns] begin-of-spill at period %0d with 6 triggers pending", $realtime / 1000.0,
             bos_period);
    walk_message_at(bos_period + 40, 0, number, on_time);
    walk_message_at(bos_period + 200, 0, number, on_time);
    wait_ns(300.0 * TickNs);
    u_sink.hold_low = 0;
    u_macro.set_rate(16, 8, 2.0);
    u_timing.source(0.5, 1);

    // check the active values after the copy
    walk_wait_swaps(8'h03, 20.0);
    walk_expect_status("second spill", '0, '0, '0, 8'h03);
    u_apb.read_ok(ADDR_WALK_SHIFT + ACTIVE_OFFSET, value);
    check(value == WalkShift + 1, $sformatf("active WALK_SHIFT %0d", value));
    for (int k = 0; k < 4; k++) begin
      u_apb.read_ok(ADDR_CHAN_CFG_ACTIVE + apb_addr_t'(4 * 8 * k), value);
      check(value[CHAN_CFG_WALK_BIT] == after_on[k],
            $sformatf("active CHAN_CFG[%0d] 0x%08h", 8 * k, value));
    end
    wait_ns(8000.0);
    walk_stop(0, WalkBosChannels);

    // check that each class of channels follows the old bits before T, the new ones from T
    for (int k = 0; k < 4; k++) begin
      walk_tally_times(8 * k, 8, first_spill + 16, bos_period, WalkBosLatency, marked, unmarked);
      check(before_on[k] ? marked > 0 && unmarked == 0 : marked == 0 && unmarked > 0,
            $sformatf("channels %0d-%0d before T: %0d marked, %0d not (walk %0d)", 8 * k,
                      8 * k + 7, marked, unmarked, before_on[k]));
      walk_tally_times(8 * k, 8, bos_period, WalkFar, WalkBosLatency, marked, unmarked);
      check(after_on[k] ? marked > 0 && unmarked == 0 : marked == 0 && unmarked > 0,
            $sformatf("channels %0d-%0d from T: %0d marked, %0d not (walk %0d)", 8 * k, 8 * k + 7,
                      marked, unmarked, after_on[k]));
    end

    // check that the clamp holds the pulses keyed at T at T or later
    near_seen = 0;
    near_wrong = 0;
    at_start = 0;
    foreach (walk_seen[h]) begin
      if (walk_seen[h].channel < 16 || walk_seen[h].channel >= 24) continue;
      if (!walk_hit_time(walk_seen[h], WalkBosLatency, value_time)) continue;
      if (value_time < (bos_period - 3) * 512 || value_time >= (bos_period + 10) * 512) continue;
      near_seen++;
      if (walk_seen[h].walk != (value_time >= bos_period * 512)) near_wrong++;
      if (phases[walk_seen[h].channel - 16] >= 0.0 && phases[walk_seen[h].channel - 16] < 1.0 &&
          value_time == bos_period * 512)
        at_start++;
    end
    $display("  %0d hits of the pulses near T seen, %0d of the two keyed at T exactly at T, %0d wrong",
             near_seen, at_start, near_wrong);
    check(near_wrong == 0 && at_start >= 2 && near_seen >= 2 * $size(phases),
          "hits keyed at T clamped to T, the one before T left uncorrected");

    // check that requests taken before T read hits from both sides of it
    pending_hits = '{0, 0};
    foreach (walk_seen[h]) begin
      if (int'(walk_seen[h].number) - int'(burst_first) < 0 ||
          int'(walk_seen[h].number) - int'(burst_first) >= 6)
        continue;
      if (!walk_hit_time(walk_seen[h], WalkBosLatency, value_time)) continue;
      pending_hits[value_time >= bos_period * 512]++;
    end
    check(pending_hits[0] > 0 && pending_hits[1] > 0,
          $sformatf("requests pending at T hold %0d hits before it and %0d from it",
                    pending_hits[0], pending_hits[1]));
    check(walk_marked_unpaired() == 0, "no hit but a paired one carries the walk bit");
  endtask

  //--------------------------------------------------------------------------------------
  // Resets of one domain in mid-traffic with walk correction on
  //--------------------------------------------------------------------------------------

  // channels 0-31 corrected from the first spill, with rated walk traffic and triggers
  task automatic walk_reset_bring_up(ref_walk_table_t entries);
    bring_up(WalkResetLatency, WalkResetWindow);
    walk_channels(0, WalkResetChannels, 1);
    walk_load_range(0, WalkResetChannels, entries);
    walk_request_swap(8'h03);
    start_run();
    walk_wait_swaps(8'h03, 20.0);
    walk_expect_status("first spill", '0, '0, 8'h03, 8'h03);
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, WalkResetChannels, 2.0);
    u_sink.ready_percent = 70;
    walk_start_collect();
    u_timing.source(0.5, 1);
    wait_ns(15_000.0);
  endtask

  // begin-of-spill, returning its period
  task automatic walk_spill(output longint period);
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    period = period_at(u_timing.bos_sampled);
  endtask

  task automatic run_walk_reset_core();
    ref_walk_table_t entries;
    apb_data_t value;
    bit error;
    event_num_t number;
    longint released[2];
    longint swapped[2];
    longint period;
    int marked;
    int unmarked;
    int trigger_event;
    entries = rbt_ref_walk::build_table(u_macro.walk_pulse, WalkShift);
    walk_reset_bring_up(entries);

    for (int k = 0; k < 2; k++) begin
      // read WALK_STATUS first, then write an entry of bank 0, which the reset made active
      if (k == 0) begin
        walk_reset_alone(0, 5.0, 0, ADDR_WALK_STATUS, '0, 1'b1, value, error, number);
        check(!error && value == 0,
              $sformatf("WALK_STATUS 0x%08h in the first cycle after core reset 1", value));
      end else begin
        walk_reset_alone(0, 1300.0, 1, ADDR_WALK_DATA, rbt_ref_walk::word_of_entry(entries[0]),
                         1'b0, value, error, number);
        check(error, "WALK_DATA write to the active bank refused in the first cycle after core reset 2");
      end
      released[k] = period_at(last_core_release);

      // check the walk state back at its reset values
      u_apb.read_ok(ADDR_WALK_ADDR, value);
      check(value == 0, $sformatf("WALK_ADDR 0x%08h after core reset %0d", value, k + 1));
      u_apb.read_ok(ADDR_WALK_SHIFT + ACTIVE_OFFSET, value);
      check(value == WALK_SHIFT_RESET, $sformatf("active WALK_SHIFT %0d after core reset %0d", value,
                                                 k + 1));
      u_apb.read_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * 5), value);
      check(value == CHAN_CFG_RESET, $sformatf("CHAN_CFG[5] 0x%08h after core reset %0d", value, k + 1));
      walk_expect_status($sformatf("after core reset %0d", k + 1), '0, '0, '0, '0);
      walk_expect_loaded($sformatf("after core reset %0d", k + 1), 0, NUM_CHANNELS, 0);
      read_counter(CNT_WALK_SWAPS, value);
      check(value == 0, $sformatf("WALK_SWAPS %0d after core reset %0d", value, k + 1));
      u_timing.source(0.0, 0);
      wait_ns(14_000.0);
      if (k == 0) begin
        trigger_event = walk_event_of(number);
        check(trigger_event >= 0, $sformatf("trigger %0d in the first cycle after core reset 1 left",
                                            number));
      end

      // turn walk on without a table, then load tables without a swap: nothing is corrected
      configure(WalkResetLatency, WalkResetWindow);
      walk_channels(0, WalkResetChannels, 1);
      walk_spill(period);
      u_timing.source(0.5, 1);
      wait_ns(8000.0);
      walk_load_range(0, WalkResetChannels, entries);
      walk_spill(period);
      walk_expect_status("tables loaded, no swap requested", '0, '0, '0, '0);
      wait_ns(8000.0);

      // swap the tables in to bring correction back
      walk_request_swap(8'h03);
      walk_spill(swapped[k]);
      $display("[%0.0f ns] swap at period %0d after core reset %0d", $realtime / 1000.0,
               swapped[k], k + 1);
      walk_wait_swaps(8'h03, 20.0);
      walk_expect_status($sformatf("swap after core reset %0d", k + 1), '0, '0, 8'h03, 8'h03);
      wait_ns(12_000.0);
    end
    walk_stop(0, WalkResetChannels);

    // check hits unmarked from each reset to its swap, marked once the windows lie past it
    for (int k = 0; k < 2; k++) begin
      walk_tally_triggers(0, WalkResetChannels, released[k], swapped[k], marked, unmarked);
      check(marked == 0 && unmarked > 0,
            $sformatf("core reset %0d to its swap: %0d hits marked, %0d not", k + 1, marked,
                      unmarked));
      walk_tally_triggers(0, WalkResetChannels,
                          swapped[k] + WalkResetLatency + WalkResetWindow + REF_WALK_REACH,
                          k == 0 ? released[1] : WalkFar, marked, unmarked);
      check(marked > 0 && unmarked == 0,
            $sformatf("after the swap of core reset %0d: %0d hits marked, %0d not", k + 1, marked,
                      unmarked));
    end
    check(walk_marked_unpaired() == 0, "no hit but a paired one carries the walk bit");
  endtask

  task automatic run_walk_reset_fast();
    ref_walk_table_t entries;
    ref_walk_table_t other;
    ref_walk_pulse_t pulse;
    apb_data_t value;
    bit error;
    event_num_t number;
    longint spills[2];
    int marked;
    int unmarked;
    int trigger_event;
    bit on_time;
    entries = rbt_ref_walk::build_table(u_macro.walk_pulse, WalkShift);
    pulse = u_macro.walk_pulse;
    pulse.rise_ns = 5.0;
    other = rbt_ref_walk::build_table(pulse, WalkShift);
    walk_reset_bring_up(entries);

    // reset the fast domain with a swap requested: request, banks and loaded bits stay
    walk_load_range(0, WalkResetChannels, other);
    walk_request_swap(8'h03);
    walk_expect_status("swap requested", 8'h03, '0, 8'h03, 8'h03);
    walk_reset_alone(1, 5.0, 0, ADDR_WALK_STATUS, '0, 1'b1, value, error, number);
    check(!error && value == 32'h0303_0003 && u_apb.last_waits == 0,
          $sformatf("WALK_STATUS 0x%08h in the first cycle after fast reset 1 (%0d wait states)",
                    value, u_apb.last_waits));
    walk_expect_loaded("after fast reset 1", 0, WalkResetChannels, 1);
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11], "sticky time_invalid set");
    wait_ns(5000.0);
    trigger_event = walk_event_of(number);
    check(trigger_event >= 0 && u_sink.events[trigger_event].request_flags.time_invalid &&
          u_sink.events[trigger_event].hit_count == 0,
          $sformatf("trigger %0d in the first cycle after fast reset 1 left flagged time_invalid",
                    number));
    walk_spill(spills[0]);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[1], "time valid after begin-of-spill");
    walk_wait_swaps(8'h03, 20.0);
    walk_expect_status("swap after fast reset 1", '0, '0, '0, 8'h03);
    read_counter(CNT_WALK_SWAPS, value);
    check(value == 4, $sformatf("WALK_SWAPS %0d after two swaps of two groups", value));
    wait_ns(15_000.0);

    // reset the fast domain while the next swap is pending, which ends it on the new bank
    walk_load_range(0, WalkResetChannels, entries);
    walk_request_swap(8'h03);
    u_timing.source(0.0, 0);
    while (u_timing.pending() > 0) wait_core(1);
    walk_message_at(walk_start_from(u_macro.period + 12, 0), 1, number, on_time);
    check(on_time, "begin-of-spill sampled on its planned edge");
    u_apb.read_ok(ADDR_WALK_STATUS, value);
    check(value == 32'h0303_0300, $sformatf("WALK_STATUS 0x%08h just after the swapping begin-of-spill",
                                            value));
    walk_reset_alone(1, 1300.0, 0, ADDR_WALK_STATUS, '0, 1'b1, value, error, number);
    check(!error && value == 32'h0303_0000,
          $sformatf("WALK_STATUS 0x%08h in the first cycle after fast reset 2: the pending swap ended",
                    value));
    walk_expect_loaded("after fast reset 2", 0, WalkResetChannels, 0);
    read_counter(CNT_WALK_SWAPS, value);
    check(value == 6, $sformatf("WALK_SWAPS %0d after three swaps of two groups", value));
    wait_ns(5000.0);
    trigger_event = walk_event_of(number);
    check(trigger_event >= 0 && u_sink.events[trigger_event].request_flags.time_invalid,
          $sformatf("trigger %0d in the first cycle after fast reset 2 left flagged time_invalid",
                    number));
    walk_spill(spills[1]);
    u_timing.source(0.5, 1);
    wait_ns(15_000.0);
    walk_stop(0, WalkResetChannels);

    // check that windows past each begin-of-spill after a reset hold corrected hits only
    for (int k = 0; k < 2; k++) begin
      walk_tally_triggers(0, WalkResetChannels,
                          spills[k] + WalkResetLatency + WalkResetWindow + REF_WALK_REACH,
                          k == 0 ? spills[1] : WalkFar, marked, unmarked);
      check(marked > 0 && unmarked == 0,
            $sformatf("after fast reset %0d: %0d hits marked, %0d not", k + 1, marked, unmarked));
    end
    check(walk_marked_unpaired() == 0, "no hit but a paired one carries the walk bit");
  endtask

  // Scenario dispatch
  task automatic dispatch_walk(input string name, output bit found);
    found = 1'b1;
    case (name)
      "walk_rated": run_walk_rated();
      "walk_spread": run_walk_spread();
      "walk_edges": run_walk_edges();
      "walk_enable_bos": run_walk_enable_bos();
      "walk_reset_core": run_walk_reset_core();
      "walk_reset_fast": run_walk_reset_fast();
      default: found = 1'b0;
    endcase
  endtask
