// Age-out, lost-run, streaming-flag and calibration-queue scenarios

  localparam int ReviewChannels = 32;
  localparam int ReviewWindow = 1991;

  // latest bound on the events of an unreadable run at the end of a spill
  real review_run_bound_us = 10.0;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // active LATENCY through APB, with the spill closed
  task automatic review_apply_latency(int latency);
    u_apb.write_ok(ADDR_LATENCY, apb_data_t'(latency));
    apply();
    cfg_latency = latency_t'(latency);
    $display("[%0.0f ns] latency %0d by APPLY", $realtime / 1000.0, latency);
  endtask

  // shadow LATENCY, then a begin-of-spill that makes it active
  task automatic review_spill_latency(int latency);
    u_apb.write_ok(ADDR_LATENCY, apb_data_t'(latency));
    begin_spill();
    cfg_latency = latency_t'(latency);
    $display("[%0.0f ns] latency %0d at begin-of-spill", $realtime / 1000.0, latency);
  endtask

  // triggers a few hundred nanoseconds apart
  task automatic review_triggers(int count, string label);
    for (int k = 0; k < count; k++) begin
      $display("[%0.0f ns] trigger %s%0d, event %0d", $realtime / 1000.0, label, k,
               u_timing.next_number);
      u_timing.trigger();
      wait_ns(300.0);
    end
  endtask

  function automatic int review_incomplete_events();
    int count;
    count = 0;
    foreach (u_sink.events[e]) count += u_sink.events[e].data_flags.incomplete;
    return count;
  endfunction

  // first event with a number, -1 when none has left
  function automatic int review_event(event_num_t number);
    foreach (u_sink.events[e]) if (u_sink.events[e].number == number) return e;
    return -1;
  endfunction

  // load every entry of a channel's table in a bank through the window
  task automatic review_load_table(int channel, int bank, int entries[CalibCodes]);
    calib_addr_reg_t address;
    address = '0;
    address.bank = bank[0];
    address.channel = channel_t'(channel);
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    for (int i = 0; i < CalibCodes; i++) u_apb.write_ok(ADDR_CALIB_DATA, apb_data_t'(entries[i]));
  endtask

  // a rising table with centers 5/16 bin below the uncalibrated ones, so that both are told apart
  function automatic void review_rising(output int entries[CalibCodes]);
    for (int i = 0; i < CalibCodes; i++) entries[i] = i * 16 + 3;
  endfunction

  // Tile time with windows of 1,990 ticks at latency 2,000 until the stop flag is set, and
  // skip triggers while paused. The flags are module variables, because a forked process
  // sees only a copy of the task's automatic variables in Verilator.
  bit review_tiling_stop;
  bit review_tiling_pause;
  task automatic review_tile();
    review_tiling_stop = 1'b0;
    review_tiling_pause = 1'b0;
    fork
      begin
        while (!review_tiling_stop) begin
          if (!review_tiling_pause) u_timing.trigger();
          wait_core(995);
        end
      end
    join_none
  endtask

  // RAM agents whose instance path holds every given word
  function automatic void review_rams(string first, string second, ref int found[$]);
    found.delete();
    foreach (ram_paths[i])
      if (path_has(ram_paths[i], first) && path_has(ram_paths[i], second)) found.push_back(i);
  endfunction

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // Latency raised from 16 to 15,926 and lowered again, by APPLY and at begin-of-spill, while
  // the output is held so that requests wait behind slow ones, then raised a little behind
  // an open window. The model requires every request whose window start was still held when
  // it arrived to be complete. A slow request holds only the groups that have not read it,
  // so the windows opened right after a raise to 15,926 may be flagged incomplete; the
  // windows opened behind the open one may not.
  task automatic run_review_ageout();
    int held_before;
    bring_up(16, ReviewWindow);
    set_channels(0, ReviewChannels, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    u_macro.set_rate(0, ReviewChannels, 2.0);
    wait_ns(5000.0);

    // raise by APPLY behind three slow requests at latency 16
    $display("[%0.0f ns] output held", $realtime / 1000.0);
    u_sink.hold_low = 1;
    review_triggers(3, "S");
    u_timing.end_spill();
    wait_core(8);
    review_apply_latency(15926);
    review_triggers(2, "T");
    wait_ns(2000.0);
    u_sink.hold_low = 0;
    $display("[%0.0f ns] output released", $realtime / 1000.0);

    // let the rings fill to the new latency
    wait_ns(30_000.0);
    held_before = u_checker.model.held_checked;

    // lower by APPLY and raise at begin-of-spill behind three slow requests
    $display("[%0.0f ns] output held", $realtime / 1000.0);
    u_sink.hold_low = 1;
    review_triggers(3, "A");
    wait_ns(500.0);
    review_apply_latency(16);
    review_triggers(1, "B");
    wait_ns(300.0);
    review_spill_latency(15926);
    review_triggers(2, "C");
    wait_ns(1000.0);
    u_sink.hold_low = 0;
    $display("[%0.0f ns] output released", $realtime / 1000.0);
    wait_ns(30_000.0);

    // lower at begin-of-spill and raise by APPLY, the same way
    $display("[%0.0f ns] output held", $realtime / 1000.0);
    u_sink.hold_low = 1;
    review_triggers(3, "D");
    wait_ns(500.0);
    review_spill_latency(16);
    review_triggers(1, "E");
    u_timing.end_spill();
    wait_core(8);
    review_apply_latency(15926);
    review_triggers(2, "F");
    wait_ns(1000.0);
    u_sink.hold_low = 0;
    $display("[%0.0f ns] output released", $realtime / 1000.0);
    wait_ns(6000.0);

    // raise from 16 to 300 while a window at 16 is open, which holds every group's ring
    // at its start for the next few windows
    review_apply_latency(16);
    wait_ns(1000.0);
    review_triggers(1, "G");
    wait_ns(300.0);
    review_apply_latency(300);
    review_triggers(4, "H");
    wait_ns(6000.0);
    u_macro.set_rate(0, ReviewChannels, 0.0);
    drain(40.0);
    u_checker.model.finish();

    $display("  %0d events flagged incomplete, %0d events whose windows were held at arrival",
             review_incomplete_events(), u_checker.model.held_checked);
    check(u_checker.model.held_checked - held_before >= 12,
          $sformatf("%0d requests behind the slow ones had their windows held at arrival",
                    u_checker.model.held_checked - held_before));
  endtask

  // A lost run read with a double-bit error as the last entry of a spill, with no trigger
  // after it, must still send all of its events within the bound.
  task automatic run_review_lost_run_tail();
    int target;
    int entry;
    int first_flagged;
    int missing;
    event_num_t first_number;
    realtime flagged_at;
    realtime deadline;
    real taken_us;
    real worst_gap;
    int gap_cycles;
    void'($value$plusargs("lost_run_bound_us=%f", review_run_bound_us));
    if (!$value$plusargs("lost_run_gap_cycles=%d", gap_cycles)) gap_cycles = 8;
    bring_up(7963, 62);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    wait_ns(2000.0);
    target = -1;
    foreach (ram_paths[i]) if (path_has(ram_paths[i], "u_trigger_unit.u_fifo")) target = i;
    check(target >= 0, "trigger FIFO RAM found");
    if (target < 0) return;

    // a full FIFO and a lost run behind it, then the end of the spill
    first_number = u_timing.next_number;
    $display("[%0.0f ns] burst of 45 from event %0d, then end-of-spill", $realtime / 1000.0,
             first_number);
    u_timing.burst(45);
    u_timing.end_spill();

    // corrupt the run's entry while it waits
    entry = -1;
    for (int step = 0; step < 400 && entry < 0; step++) begin
      @(negedge clk_core_i);
      entry = held_entry(1'b1);
      if (entry < 0) begin
        wait_ns(20.0);
      end else begin
        wait_core(4);
        @(negedge clk_core_i);
        if (held_entry(1'b1) != entry) entry = -1;
      end
    end
    check(entry >= 0, "held lost-run entry found");
    if (entry < 0) return;
    upset_words(target, entry, $urandom, 1, 0);

    // time from the first flagged event to the last event of the burst
    first_flagged = -1;
    deadline = $realtime + 40_000_000.0;
    while (first_flagged < 0 && $realtime < deadline) begin
      wait_ns(100.0);
      foreach (u_sink.events[e]) begin
        if (first_flagged < 0 && u_sink.events[e].data_flags.ecc_error) first_flagged = e;
      end
    end
    check(first_flagged >= 0, "the unreadable run's first event left");
    if (first_flagged < 0) return;
    flagged_at = $realtime;
    $display("[%0.0f ns] event %0d left flagged ecc_error", $realtime / 1000.0,
             u_sink.events[first_flagged].number);
    deadline = flagged_at + review_run_bound_us * 1.0e6 + 2_000_000.0;
    forever begin
      missing = 0;
      for (int k = 0; k < 45; k++) missing += review_event(event_num_t'(first_number + k)) < 0;
      if (missing == 0 || $realtime > deadline) break;
      wait_ns(100.0);
    end
    taken_us = ($realtime - flagged_at) / 1.0e6;
    $display("  %0d of 45 events missing %0.1f us after the first flagged one", missing, taken_us);
    check(missing == 0 && taken_us <= review_run_bound_us,
          $sformatf("every event of the unreadable run left within %0.1f us with no later trigger (%0d missing after %0.1f us)",
                    review_run_bound_us, missing, taken_us));

    // and each within a few core cycles of the one before, the sink being always ready
    worst_gap = 0;
    for (int e = first_flagged + 1; e < u_sink.events.size(); e++) begin
      real gap;
      gap = (u_sink.events[e].first_word - u_sink.events[e-1].first_word) / CorePeriod;
      if (gap > worst_gap) worst_gap = gap;
    end
    $display("  largest gap between the run's events %0.1f core cycles", worst_gap);
    if (missing > 0)
      check(0, $sformatf("gaps between the run's events not measured, %0d events missing", missing));
    else
      check(worst_gap <= real'(gap_cycles),
            $sformatf("the run's events left at most %0d core cycles apart (largest gap %0.1f)",
                      gap_cycles, worst_gap));

    // a new spill and trigger release whatever still waits
    u_timing.begin_spill();
    wait_ns(1000.0);
    u_timing.trigger();
    u_macro.set_rate(0, 16, 0.0);
    drain(60.0);
  endtask

  // Lost short frames at an end-of-spill and a begin-of-spill keep their flag, and frames
  // carry resync_error after a failing message until one passes
  task automatic run_review_stream_flags();
    int lost_short;
    int resync_frames;
    int boundaries;
    bring_up(7963, 62);
    set_channels(0, ReviewChannels, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, 128);
    start_run();
    u_macro.set_rate(0, ReviewChannels, 2.0);
    wait_ns(3000.0);

    // a failing reference tick, frames, then a passing one; twice
    for (int k = 0; k < 2; k++) begin
      $display("[%0.0f ns] trigger with a bad reference tick", $realtime / 1000.0);
      u_timing.trigger_bad_ref();
      wait_ns(2000.0 + 500.0 * k);
      u_timing.trigger();
      wait_ns(1500.0);
    end

    // stalls that fill the trigger FIFO, each ended by a spill message inside the lost run
    boundaries = 0;
    for (int k = 0; k < 2; k++) begin
      $display("[%0.0f ns] output held", $realtime / 1000.0);
      u_sink.hold_low = 1;
      wait_ns(12_000.0);
      if (k == 0) begin
        u_timing.end_spill();
        $display("[%0.0f ns] end-of-spill in a lost run", $realtime / 1000.0);
      end else begin
        u_timing.trigger_bad_ref();
        wait_ns(1000.0);
        u_timing.begin_spill();
        $display("[%0.0f ns] begin-of-spill in a lost run, after a bad reference tick",
                 $realtime / 1000.0);
      end
      boundaries++;
      wait_ns(1500.0);
      u_sink.hold_low = 0;
      $display("[%0.0f ns] output released", $realtime / 1000.0);
      wait_ns(8000.0);
      if (k == 0) begin
        u_timing.begin_spill();
        wait_ns(3000.0);
      end
    end
    u_timing.trigger();
    wait_ns(3000.0);
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, ReviewChannels, 0.0);
    stream_drain(60.0);

    lost_short = 0;
    resync_frames = 0;
    foreach (u_sink.events[e]) begin
      if (!u_sink.events[e].frame) continue;
      if (u_sink.events[e].request_flags.lost && u_sink.events[e].request_flags.short_frame)
        lost_short++;
      if (u_sink.events[e].request_flags.resync_error) resync_frames++;
    end
    $display("  %0d lost frames, %0d lost short frames, %0d frames flagged resync_error",
             u_sink.lost_events, lost_short, resync_frames);
    check(u_sink.lost_events > 0, $sformatf("%0d lost frames", u_sink.lost_events));
    check(lost_short == boundaries,
          $sformatf("%0d of %0d short frames ended in a lost run kept short_frame", lost_short,
                    boundaries));
    check(resync_frames > 10, $sformatf("%0d frames flagged resync_error", resync_frames));
  endtask

  // Five configuration copies by APPLY within 32 ticks, the fourth turning CALIB_ENABLE off,
  // with a burst of calibrated hits around them. The fifth copy folds into the fourth, which
  // the hits show and CALIB_FOLDS and the sticky bit calib_fold must report.
  task automatic run_review_calib_folds();
    int entries[CalibCodes];
    apb_data_t value;
    apb_data_t sticky;
    bit error;
    int trials;
    longint expected;
    if (!$value$plusargs("trials=%d", trials)) trials = 8;
    bring_up(400, 300);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    review_rising(entries);
    for (int c = 0; c < 16; c++) review_load_table(c, 1, entries);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    wait_ns(1000.0);
    start_run();
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[0] && value[16], $sformatf("CALIB_BANK 0x%08h: group 0 swapped in its loaded tables", value));
    u_timing.end_spill();
    wait_core(8);
    clean_traffic();
    u_macro.log_rises = 0;
    u_macro.set_rate(0, 16, 2.0);
    wait_ns(2000.0);

    for (int k = 0; k < trials; k++) begin
      wait_ns(2000.0 + $urandom_range(200));
      u_macro.ring_burst(0, 16, 24.0, 12.0, 4.0);

      // Send the six transfers back to back. With an idle cycle after each, the fifth APPLY
      // comes 40 ticks after the first, which may by then have left its group.
      u_apb.back_to_back = 1'b1;
      apply();
      apply();
      apply();
      u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd0);
      apply();
      apply();
      u_apb.back_to_back = 1'b0;
      $display("[%0.0f ns] five copies, the fourth turning calibration off", $realtime / 1000.0);
      wait_ns(250.0 * TickNs);
      u_timing.trigger();
      wait_ns(2000.0);
      u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
      apply();
    end
    u_macro.set_rate(0, 16, 0.0);
    drain(40.0);
    u_checker.model.finish();

    // every fold counted once per group and flagged
    expected = u_checker.model.calib.folds_sure;
    u_apb.read(ADDR_COUNTERS + apb_addr_t'(4 * 25), value, error);
    u_apb.read_ok(ADDR_STICKY, sticky);
    $display("  folds the model is sure of %0d, may be %0d more; CALIB_FOLDS %0d%s, sticky 0x%08h",
             expected, u_checker.model.calib.folds_maybe, value, error ? " (refused)" : "", sticky);
    check(expected >= longint'(trials * NUM_GROUPS),
          $sformatf("%0d folds certain by the copies' timing", expected));
    check(u_checker.model.calib.folds_maybe == 0, "no copy whose fold the model cannot decide");
    check(!error && longint'(value) >= expected &&
          longint'(value) <= expected + u_checker.model.calib.folds_maybe,
          $sformatf("CALIB_FOLDS reads %0d%s, %0d to %0d folds made", value,
                    error ? " with pslverr" : "", expected,
                    expected + u_checker.model.calib.folds_maybe));
    check(sticky[15], "sticky calib_fold set");
    check(u_checker.model.calib.hits_calibrated > 100,
          $sformatf("%0d calibrated hits compared", u_checker.model.calib.hits_calibrated));
  endtask

  // A decreasing table loaded over APB, and pulses shorter than a period: a trailing edge can
  // read a smaller fine value than its leading edge in the same tick, and ToT goes out as 0.
  task automatic run_review_calib_negative_tot();
    int entries[CalibCodes];
    int clamped;
    bring_up(2000, 1990);
    set_channels(0, 2, 1, MODE_PAIRED, 2, 0);
    for (int i = 0; i < CalibCodes; i++) entries[i] = 511 - 16 * i;
    review_load_table(0, 1, entries);
    review_load_table(1, 1, entries);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    wait_ns(1000.0);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    calib_hits.delete();
    calib_collect = 1'b1;
    review_tile();
    wait_ns(500.0);
    for (int k = 0; k < 400; k++) begin
      void'(u_macro.inject(k % 2, 2.0 + 4.0 * uniform_real(), 0.2 + 1.0 * uniform_real()));
      wait_ns(TickNs * 12.0);
    end
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    wait_ns(4000.0);
    calib_collect = 1'b0;
    clamped = 0;
    foreach (calib_hits[h]) clamped += calib_hits[h].kind == KIND_PAIRED && calib_hits[h].tot == 0;
    $display("  %0d paired hits, %0d with ToT 0", calib_hits.size(), clamped);
    check(clamped > 20, $sformatf("%0d paired hits sent with a clamped ToT of 0", clamped));
    drain(40.0);
  endtask

  // Histograms of group 0 aborted and restarted while a 16-channel burst waits in the
  // histogram queue, so the queue holds edges of channels that no longer count
  task automatic run_review_calib_stale();
    bit selected[NUM_CHANNELS];
    foreach (selected[c]) selected[c] = c < 16;
    bring_up(400, 300);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd12);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    u_timing.source(0.5, 1);
    for (int k = 0; k < 24; k++) begin
      calib_mask_write(ADDR_CALIB_START, selected);
      wait_ns(300.0);
      u_macro.ring_burst(0, 16, 2.0, 1.0, 4.0);
      wait_ns(40.0 + 8.0 * (k % 8));
      if (k % 2 == 0) calib_mask_write(ADDR_CALIB_ABORT, selected);
      else calib_mask_write(ADDR_CALIB_START, selected);
      $display("[%0.0f ns] histograms %s after burst %0d", $realtime / 1000.0,
               k % 2 == 0 ? "aborted" : "restarted", k);
      wait_ns(600.0);
    end
    calib_mask_write(ADDR_CALIB_ABORT, selected);
    drain(40.0);
  endtask

  // Back-to-back calibrated paired hits on group 0 with a one-bit error in every table word
  // and window reads of the same entries; no hit may be lost, and the errors must stop
  // counting once the entries are written back.
  task automatic run_review_calib_ecc();
    int entries[CalibCodes];
    int tables[$];
    apb_data_t first;
    apb_data_t settled;
    apb_data_t later;
    apb_data_t value;
    real settle_us;
    if (!$value$plusargs("settle_us=%f", settle_us)) settle_us = 40.0;
    bring_up(2000, 1990);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    review_rising(entries);
    for (int c = 0; c < 16; c++) review_load_table(c, 1, entries);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    wait_ns(1000.0);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    u_macro.width_min_ns = 2.0;
    u_macro.width_max_ns = 6.0;
    u_macro.gap_min_ns = 2.0;
    u_macro.set_rate(0, 16, 8.0);
    review_tile();
    wait_ns(4000.0);

    review_rams("gen_group[0]", "calib", tables);
    foreach (tables[i]) $display("  calibration RAM of group 0: %s", ram_paths[tables[i]]);
    check(tables.size() > 0, $sformatf("%0d calibration RAMs of group 0 found", tables.size()));
    read_counter(CNT_ECC_CORRECTED, first);
    foreach (tables[i]) upset_words(tables[i], 0, 3 + i, 0, 1);

    // Read the active entries through the window, so that its corrections meet the lookups'.
    // Triggers pause meanwhile, because a trigger taken during the window's wait states is
    // lost (top_review_trigger_apb_wait).
    review_tiling_pause = 1'b1;
    wait_core(4);
    for (int k = 0; k < 40; k++) begin
      calib_addr_reg_t address;
      u_apb.read_ok(ADDR_CALIB_BANK, value);
      address = '0;
      address.bank = value[0];
      address.channel = channel_t'(k % 16);
      u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
      repeat (8) u_apb.read_ok(ADDR_CALIB_DATA, value);
    end
    review_tiling_pause = 1'b0;
    wait_ns(settle_us * 1000.0);
    read_counter(CNT_ECC_CORRECTED, settled);
    wait_ns(20_000.0);
    read_counter(CNT_ECC_CORRECTED, later);
    $display("  ECC_CORRECTED %0d before the errors, %0d after %0.1f us, %0d 20 us later", first,
             settled, settle_us, later);
    // Each of the 512 active entries counts at most three times in lookups before its
    // write-back, and each of the 320 window reads at most once. By the settling time every
    // entry has been looked up many times over.
    check(settled > first, "corrected table errors counted");
    check(later == settled,
          $sformatf("every corrected entry written back under back-to-back lookups (%0d more corrections between %0.1f us and %0.1f us)",
                    later - settled, settle_us, settle_us + 20.0));
    check(later - first <= 3 * 16 * CalibCodes + 40 * 8,
          $sformatf("%0d corrections for %0d entries in error and %0d window reads, at most three a lookup entry",
                    later - first, 16 * CalibCodes, 40 * 8));
    u_macro.set_rate(0, 16, 0.0);
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    drain(40.0);
    read_counter(CNT_QUEUE_LOSSES, value);
    check(value == 0, $sformatf("QUEUE_LOSSES %0d", value));
  endtask

  // The same table errors and window reads at the rated 2 MHz per channel. The settling time
  // is long enough that every one of the 512 active entries has been looked up many times,
  // because a lookup rate of 0.125 per entry and microsecond leaves a few entries unread
  // after 40 us.
  task automatic run_review_calib_ecc_rated();
    int entries[CalibCodes];
    int tables[$];
    apb_data_t first;
    apb_data_t settled;
    apb_data_t later;
    apb_data_t value;
    real settle_us;
    longint corrections;
    longint lookups_bound;
    if (!$value$plusargs("settle_us=%f", settle_us)) settle_us = 200.0;

    // load and swap in rising tables on group 0
    bring_up(2000, 1990);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    review_rising(entries);
    for (int c = 0; c < 16; c++) review_load_table(c, 1, entries);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    wait_ns(1000.0);
    start_run();
    clean_traffic();

    // rated load, every hit inside a tiled window
    u_macro.log_rises = 0;
    u_macro.width_min_ns = 2.0;
    u_macro.width_max_ns = 6.0;
    u_macro.gap_min_ns = 2.0;
    u_macro.set_rate(0, 16, 2.0);
    review_tile();
    wait_ns(4000.0);

    // one-bit error in every word of the tables
    review_rams("gen_group[0]", "calib", tables);
    foreach (tables[i]) $display("  calibration RAM of group 0: %s", ram_paths[tables[i]]);
    check(tables.size() > 0, $sformatf("%0d calibration RAMs of group 0 found", tables.size()));
    read_counter(CNT_ECC_CORRECTED, first);
    foreach (tables[i]) upset_words(tables[i], 0, 3 + i, 0, 1);

    // Pause triggers during the window reads, because a trigger taken in their wait states
    // is lost (top_review_trigger_apb_wait).
    review_tiling_pause = 1'b1;
    wait_core(4);
    for (int k = 0; k < 40; k++) begin
      calib_addr_reg_t address;
      u_apb.read_ok(ADDR_CALIB_BANK, value);
      address = '0;
      address.bank = value[0];
      address.channel = channel_t'(k % 16);
      u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
      repeat (8) u_apb.read_ok(ADDR_CALIB_DATA, value);
    end
    review_tiling_pause = 1'b0;
    $display("[%0.0f ns] window reads done, settling for %0.1f us", $realtime / 1000.0, settle_us);

    // count corrections once every entry has been looked up
    wait_ns(settle_us * 1000.0);
    read_counter(CNT_ECC_CORRECTED, settled);
    wait_ns(20_000.0);
    read_counter(CNT_ECC_CORRECTED, later);
    corrections = longint'(later) - longint'(first);
    lookups_bound = 3 * 16 * CalibCodes + 40 * 8;
    $display("  ECC_CORRECTED %0d before the errors, %0d after %0.1f us, %0d 20 us later", first,
             settled, settle_us, later);
    check(corrections >= 16 * CalibCodes,
          $sformatf("%0d corrections, at least one for each of the %0d entries in error", corrections,
                    16 * CalibCodes));
    check(corrections <= lookups_bound,
          $sformatf("%0d corrections, at most three a lookup entry and one a window read (%0d)",
                    corrections, lookups_bound));
    check(later == settled,
          $sformatf("every corrected entry written back (%0d more corrections between %0.1f us and %0.1f us)",
                    later - settled, settle_us, settle_us + 20.0));

    // stop and compare every hit
    u_macro.set_rate(0, 16, 0.0);
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    drain(40.0);
    read_counter(CNT_QUEUE_LOSSES, value);
    $display("  QUEUE_LOSSES %0d, hits missing %0d, hits calibrated %0d", value, u_checker.hits_lost(),
             u_checker.model.calib.hits_calibrated);
    check(value == 0, $sformatf("QUEUE_LOSSES %0d", value));
    check(u_checker.hits_lost() == 0, $sformatf("%0d hits missing", u_checker.hits_lost()));
  endtask

  // Triggers on consecutive core cycles while CALIB_DATA reads wait for their group; every
  // trigger must leave as an event, since only a core reset makes the core ignore messages
  task automatic run_review_trigger_apb_wait();
    apb_data_t value;
    int waits;
    int missing;
    bring_up(400, 300);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    wait_ns(2000.0);
    waits = 0;
    for (int k = 0; k < 20; k++) begin
      u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(k));
      u_timing.burst(6);
      u_apb.read_ok(ADDR_CALIB_DATA, value);
      waits += u_apb.last_waits;
      wait_ns(1000.0);
    end
    u_macro.set_rate(0, 16, 0.0);
    drain(40.0);
    missing = 0;
    foreach (u_timing.sent[i]) missing += review_event(u_timing.sent[i].number) < 0;
    $display("  %0d wait states over 20 window reads, %0d of %0d triggers without an event",
             waits, missing, u_timing.sent.size());
    check(waits > 0, "window reads inserted wait states");
    check(missing == 0, $sformatf("every trigger left as an event (%0d missing)", missing));
  endtask

  task automatic dispatch_review(input string name, output bit found);
    found = 1'b1;
    case (name)
      "review_ageout": run_review_ageout();
      "review_lost_run_tail": run_review_lost_run_tail();
      "review_stream_flags": run_review_stream_flags();
      "review_calib_folds": run_review_calib_folds();
      "review_calib_negative_tot": run_review_calib_negative_tot();
      "review_calib_stale": run_review_calib_stale();
      "review_calib_ecc": run_review_calib_ecc();
      "review_calib_ecc_rated": run_review_calib_ecc_rated();
      "review_trigger_apb_wait": run_review_trigger_apb_wait();
      default: found = 1'b0;
    endcase
  endtask
