// Counter scenarios

  localparam int CountersLatency = 2000;
  localparam int CountersWindow = 1990;
  localparam int CountersWalkChannels = 15;
  localparam int CountersProbe = 5;
  localparam int CountersLoaded = 6;
  localparam int CountersPlain = 15;
  localparam int CountersLookup = 3;
  localparam int CountersWindowRead = 4;
  localparam int CountersDouble = 6;
  localparam int CountersGate = 12_000;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // send pulses whose ToT falls in the middle of a segment, far enough apart that each
  // lookup comes after the write-back of the one before
  task automatic counters_pulses(int channel, int segment, int count, string label);
    for (int k = 0; k < count; k++) begin
      check(u_macro.inject(channel, walk_review_delay(channel, 100 + 3000 * k, 8),
                           (real'(segment) + 0.5) * TickNs),
            $sformatf("%s: pulse %0d placed", label, k));
    end
    $display("[%0.0f ns] %s: %0d pulses on channel %0d in segment %0d", $realtime / 1000.0, label,
             count, channel, segment);
    wait_ns((3000.0 * (count - 1) + 2800.0) * TickNs);
  endtask

  task automatic counters_expect(counter_e index, string name, longint expected);
    apb_data_t value;
    read_counter(index, value);
    $display("[%0.0f ns] %s %0d", $realtime / 1000.0, name, value);
    check(longint'(value) == expected, $sformatf("%s %0d, expected %0d", name, value, expected));
  endtask

  task automatic counters_window_read(int bank, int channel, int segment);
    apb_data_t value;
    u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(bank, channel, segment));
    u_apb.read_ok(ADDR_WALK_DATA, value);
    wait_core(32);
  endtask

  // every CHAN_LOSSES word, each checked by the model, and the sum
  task automatic counters_losses(output longint total);
    apb_data_t value;
    total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_LOSSES, c), value);
      total += value;
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Walk table errors against ECC_CORRECTED, ECC_UNCORRECTABLE, CHAN_LOSSES and CHAN_HITS
  //--------------------------------------------------------------------------------------

  task automatic run_counters_walk();
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    apb_data_t value;
    longint losses;
    int busy[$];

    // group 0 paired with walk but for one channel, which keeps a valid table
    walk_review_bring_up(CountersLatency, CountersWindow, 249, CountersWalkChannels,
                         2 * GROUP_CHANNELS);
    u_apb.write_ok(ADDR_RATE_GATE, apb_data_t'(CountersGate));
    walk_review_curve(entries);
    for (int c = 0; c < GROUP_CHANNELS; c++) walk_review_load(c, entries);
    walk_review_first_swap();
    walk_review_load(CountersLoaded, entries);
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 2.0);
    u_macro.set_rate(CountersProbe, 2, 0.0);
    u_macro.set_rate(CountersPlain, 1, 0.0);
    review_tile();
    wait_ns(4000.0);
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED before the errors", 0);
    counters_expect(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE before the errors", 0);

    // one lookup of a one-bit entry counts once, a later one nothing
    walk_upset_entry(CountersProbe, 1, CountersLookup, 1'b0);
    counters_pulses(CountersProbe, CountersLookup, 2, "lookups of a one-bit entry");
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after two lookups", 1);

    // a channel without the walk bit never looks its valid table up; a window read does
    walk_upset_entry(CountersPlain, 1, CountersLookup, 1'b0);
    counters_pulses(CountersPlain, CountersLookup, 1, "pulse of a channel without walk");
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after a hit without walk", 1);
    counters_window_read(1, CountersPlain, CountersLookup);
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after the window read", 2);

    // a one-bit entry of a table loaded in the inactive bank counts at its first window read
    walk_upset_entry(CountersLoaded, 0, CountersWindowRead, 1'b0);
    counters_window_read(0, CountersLoaded, CountersWindowRead);
    counters_window_read(0, CountersLoaded, CountersWindowRead);
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after two window reads of the loaded bank", 3);
    walk_upset_entry(CountersProbe, 0, CountersWindowRead, 1'b0);
    counters_window_read(0, CountersProbe, CountersWindowRead);
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after a read of an unloaded table", 3);

    // a double-bit entry counts at every lookup and every window read
    walk_upset_entry(CountersProbe, 1, CountersDouble, 1'b1);
    counters_pulses(CountersProbe, CountersDouble, 2, "lookups of a double-bit entry");
    counters_expect(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE after two lookups", 2);
    counters_window_read(1, CountersProbe, CountersDouble);
    counters_window_read(1, CountersProbe, CountersDouble);
    counters_expect(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE after two window reads", 4);
    u_apb.read_ok(chan_addr(ADDR_CHAN_LOSSES, CountersProbe), value);
    check(value == 2, $sformatf("CHAN_LOSSES[%0d] %0d after two drops", CountersProbe, value));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[5] && value[6] && value[7],
          $sformatf("sticky hit_lost, ecc_corrected and ecc_uncorrectable set (STICKY 0x%08h)", value));

    // a clear starts every count again
    u_apb.write_ok(ADDR_CTRL, apb_data_t'(1) << CTRL_CLEAR_COUNTERS);
    counters_expect(CNT_ECC_CORRECTED, "ECC_CORRECTED after the clear", 0);
    counters_expect(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE after the clear", 0);
    counters_pulses(CountersProbe, CountersDouble, 1, "lookup of the double-bit entry after the clear");
    counters_expect(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE after the lookup", 1);
    counters_losses(losses);
    $display("[%0.0f ns] CHAN_LOSSES total %0d", $realtime / 1000.0, losses);
    check(losses == 1, $sformatf("CHAN_LOSSES total %0d after one drop", losses));

    // errors in entries of busy channels, which the model bounds by the lookups it predicts
    for (int c = 0; c < 4; c++) begin
      walk_upset_entry(c, 1, 2 + c, 1'b0);
      walk_upset_entry(c, 1, 7 + c, 1'b0);
    end
    walk_upset_entry(8, 1, 4, 1'b1);
    wait_ns(8000.0);
    read_counter(CNT_ECC_CORRECTED, value);
    $display("[%0.0f ns] ECC_CORRECTED %0d with errors on busy channels", $realtime / 1000.0, value);
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    $display("[%0.0f ns] ECC_UNCORRECTABLE %0d with a double-bit entry on a busy channel",
             $realtime / 1000.0, value);
    for (int c = 0; c < 4; c++) counters_window_read(1, c, 7 + c);
    wait_ns(8000.0);
    counters_losses(losses);
    $display("[%0.0f ns] CHAN_LOSSES total %0d", $realtime / 1000.0, losses);

    // rate monitors over the last whole gate
    for (int c = 0; c < 2 * GROUP_CHANNELS; c++) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_HITS, c), value);
      if (c < 4 || c == 8) $display("CHAN_HITS[%0d] %0d", c, value);
    end

    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 0.0);
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    drain(40.0);
    u_checker.model.finish();
    read_counter(CNT_ECC_CORRECTED, value);
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    counters_losses(losses);
    $display("[%0.0f ns] at the end: CHAN_LOSSES total %0d", $realtime / 1000.0, losses);
    check(u_checker.model.bound_exact[0] > 0 && u_checker.model.bound_exact[1] > 0,
          "the model fixed ECC_CORRECTED and ECC_UNCORRECTABLE to one value at some reads");
  endtask

  // Scenario dispatch
  task automatic dispatch_counters(input string name, output bit found);
    found = 1'b1;
    case (name)
      "counters_walk": run_counters_walk();
      default: found = 1'b0;
    endcase
  endtask
