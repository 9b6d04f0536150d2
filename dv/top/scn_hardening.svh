// Protection and decode scenarios

  // Repairs the reference model made
  function automatic longint model_repairs();
    longint total;
    total = 0;
    foreach (u_checker.model.channels[c]) total += u_checker.model.channels[c].repairs;
    return total;
  endfunction

  // middle of bin i of channel c, as a fraction of the period
  function automatic real bin_middle(int c, int i);
    real low;
    low = (i == 0) ? 0.0 : u_macro.tap_offset[c][i-1];
    return (low + u_macro.tap_offset[c][i]) / 2.0;
  endfunction

  // A pulse or a gap with both edges in one period, the second in the last bin, then the
  // next change a few periods on. The last bin hides the second edge, so the slice repairs
  // the level when the next snapshot starts.
  task automatic late_end(int c, bit gap);
    longint start;
    real    first;
    real    last;
    real    next;
    bit     added;
    start = u_macro.period + 3;
    first = real'(start) + bin_middle(c, $urandom_range(1, 27));
    last  = real'(start) + bin_middle(c, 31);
    next  = real'(start) + real'($urandom_range(2, 6)) + bin_middle(c, $urandom_range(2, 28));
    if (!gap) begin
      added = u_macro.add_pulse(c, first, last);
      if (added) begin
        // then a pulse wider than a period, or one inside a later period
        if ($urandom_range(1)) begin
          added = u_macro.add_pulse(c, next, next + 1.0 + 4.0 * u_macro.uniform());
        end else begin
          added = u_macro.add_pulse(c, next, real'(longint'(next)) + bin_middle(c, 30));
        end
      end
    end else begin
      // the level is high before the gap and after it, until a fall later on
      added = u_macro.add_pulse(c, first - 2.0, first);
      if (added) added = u_macro.add_pulse(c, last, next);
    end
  endtask

  // pulses and gaps that end in the last bin of their own period, in every edge mode
  task automatic run_capture_last_bin();
    longint    repairs;
    longint    low;
    longint    high;
    apb_data_t value;
    bring_up(500, 300);
    set_channels(0, 8, 1, MODE_LEADING, 2, 0);
    set_channels(8, 8, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 8, 1, MODE_TRAILING, 2, 0);
    set_channels(24, 8, 1, MODE_PAIRED, 2, 3);
    start_run();
    u_macro.bubble_ppm = 50_000;
    u_macro.set_rate(0, 32, 1.0);
    u_timing.source(1.0, 1);
    for (int k = 0; k < 1500; k++) begin
      late_end($urandom_range(31), $urandom_range(3) == 0);
      wait_ns(20.0 + $urandom_range(20));
    end
    wait_ns(2_000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(20.0);

    // read the repair count and compare it with the model's, which no reset or clear has
    // left in doubt here
    repairs = model_repairs();
    check(repairs > 200, $sformatf("%0d level repairs exercised", repairs));
    read_counter(CNT_DECODE_REPAIRS, value);
    u_checker.model.repairs_tally.bounds(u_checker.model.cycle, 16, low, high);
    $display("  DECODE_REPAIRS %0d, model %0d to %0d", value, low, high);
    check(low == high && longint'(value) == low,
          $sformatf("DECODE_REPAIRS %0d, model %0d to %0d", value, low, high));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[14], "sticky decode_repair set");
  endtask

  // flip one or two bits in one word or every word of a fragment FIFO
  task automatic upset_frag_words(int unsigned target, int unsigned address,
                                  int unsigned bit_index, bit double, bit all_words);
    u_checker.model.other_ram_upset(frag_paths[target]);
    upset_ram = 0;
    upset_status = 0;
    upset_target = (1 << 20) + target;
    upset_address = address;
    upset_bit = bit_index;
    upset_double = double;
    upset_all_words = all_words;
    upset_serial++;
    $display("[%0.0f ns] %s-bit error in %s of %s", $realtime / 1000.0, double ? "two" : "one",
             all_words ? "every word" : $sformatf("word %0d", address % frag_depths[target]),
             frag_paths[target]);
    wait_core(4);
  endtask

  // flip one bit, or two, of one copy of a matching engine's decoded status head
`define RBT_STATUS_HEAD(g) u_dut.gen_group[g].u_group.u_match_engine.u_status_data
  task automatic upset_status_head(int g, int copy, int first, int second);
    @(negedge clk_core_i);
    case (g)
      0: begin
        `RBT_STATUS_HEAD(0).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(0).upset(copy, second);
      end
      1: begin
        `RBT_STATUS_HEAD(1).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(1).upset(copy, second);
      end
      2: begin
        `RBT_STATUS_HEAD(2).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(2).upset(copy, second);
      end
      3: begin
        `RBT_STATUS_HEAD(3).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(3).upset(copy, second);
      end
      4: begin
        `RBT_STATUS_HEAD(4).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(4).upset(copy, second);
      end
      5: begin
        `RBT_STATUS_HEAD(5).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(5).upset(copy, second);
      end
      6: begin
        `RBT_STATUS_HEAD(6).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(6).upset(copy, second);
      end
      default: begin
        `RBT_STATUS_HEAD(7).upset(copy, first);
        if (second >= 0) `RBT_STATUS_HEAD(7).upset(copy, second);
      end
    endcase
    $display("[%0.0f ns] %s upset in copy %0d of group %0d's status head", $realtime / 1000.0,
             second >= 0 ? "two-bit" : "one-bit", copy, g);
  endtask
`undef RBT_STATUS_HEAD

  // errors in held fragment words and upsets of the status heads under traffic
  task automatic run_frag_error();
    apb_data_t value;
    int unsigned singles;
    int unsigned doubles;
    int unsigned status_bits;
    upset_traffic();
    check(frag_paths.size() == NUM_GROUPS,
          $sformatf("%0d fragment FIFOs found", frag_paths.size()));
    status_bits = $bits(status_t);

    // one bit in every held word of each fragment FIFO, with the output held so words wait
    frag_words_hit = 0;
    foreach (frag_paths[i]) begin
      u_sink.hold_low = 1;
      u_timing.burst(20);
      wait_ns(4000.0);
      upset_frag_words(i, 0, $urandom, 0, 1);
      upset_status_head(i, $urandom_range(2), $urandom_range(status_bits - 1), -1);
      wait_core(8);
      u_sink.hold_low = 0;
      wait_ns(8000.0);
    end
    singles = frag_words_hit;

    // then two bits in one held word, or in every word, and two bits of one head copy
    frag_words_hit = 0;
    foreach (frag_paths[i]) begin
      u_sink.hold_low = 1;
      u_timing.burst(20);
      wait_ns(4000.0);
      upset_frag_words(i, $urandom, $urandom, 1, i % 2 == 1);
      upset_status_head(i, $urandom_range(2), 0, 1 + $urandom_range(status_bits - 2));
      wait_core(8);
      u_sink.hold_low = 0;
      wait_ns(8000.0);
    end
    doubles = frag_words_hit;
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);

    // single errors were corrected, and each dropped word flagged its own event
    $display("  %0d held fragment words with one-bit errors, %0d with two-bit errors", singles,
             doubles);
    check(singles > 0 && doubles > 0, "held fragment words corrupted");
    read_counter(CNT_ECC_CORRECTED, value);
    check(value == apb_data_t'(singles),
          $sformatf("ECC_CORRECTED %0d, expected %0d", value, singles));
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    check(value == apb_data_t'(doubles),
          $sformatf("ECC_UNCORRECTABLE %0d, expected %0d", value, doubles));
    read_counter(CNT_STATUS_ERRORS, value);
    check(value > 0 && value <= apb_data_t'(doubles),
          $sformatf("STATUS_ERRORS %0d for %0d dropped words", value, doubles));
    read_counter(CNT_TMR_DISAGREE, value);
    check(value >= apb_data_t'(2 * NUM_GROUPS),
          $sformatf("TMR_DISAGREE %0d after %0d head upsets", value, 2 * NUM_GROUPS));
  endtask

  // A held trigger FIFO entry ahead of every consumer's read position, a run entry if asked;
  // -1 when there is none
`define RBT_TRIGGER_FIFO u_dut.u_trigger_unit.u_fifo
  function automatic int held_entry(bit run);
    int unsigned depth;
    int unsigned write;
    int unsigned tail;
    int unsigned span;
    int unsigned ahead;
    bit clear;
    depth = TRIG_FIFO_DEPTH;
    span  = 2 * depth;
    write = int'(`RBT_TRIGGER_FIFO.pointers_q.write);
    tail  = int'(`RBT_TRIGGER_FIFO.pointers_q.tail);
    for (int unsigned offset = 0; offset < (write + span - tail) % span; offset++) begin
      int unsigned slot;
      slot = (tail + offset) % span;
      if (`RBT_TRIGGER_FIFO.is_run_q[slot % depth] != run) continue;
      clear = 1'b1;
      foreach (`RBT_TRIGGER_FIFO.pointers_q.read[c]) begin
        ahead = (slot + span - int'(`RBT_TRIGGER_FIFO.pointers_q.read[c])) % span;
        if (ahead < 2 || ahead >= depth) clear = 1'b0;
      end
      if (clear) return int'(slot % depth);
    end
    return -1;
  endfunction
`undef RBT_TRIGGER_FIFO

  // double-bit errors in a held request and in a held lost-run entry of the trigger FIFO
  task automatic run_lost_run_error();
    apb_data_t value;
    int target;
    int entry;
    int unsigned hit_entries;
    int unsigned flagged;
    bring_up(7963, 62);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    wait_ns(2000.0);
    target = -1;
    foreach (ram_paths[i]) if (path_has(ram_paths[i], "u_trigger_unit.u_fifo")) target = i;
    check(target >= 0, "trigger FIFO RAM found");
    if (target < 0) return;

    // corrupt one plain request, then one lost run, each held behind earlier requests
    hit_entries = 0;
    for (int k = 0; k < 2; k++) begin
      $display("[%0.0f ns] burst of 45", $realtime / 1000.0);
      u_timing.burst(45);
      entry = -1;
      for (int wait_step = 0; wait_step < 400 && entry < 0; wait_step++) begin
        @(negedge clk_core_i);
        entry = held_entry(k == 1);
        if (entry < 0) begin
          wait_ns(20.0);
        end else begin
          // let the entry's write reach the RAM, and take it only if it is still held
          wait_core(4);
          @(negedge clk_core_i);
          if (held_entry(k == 1) != entry) entry = -1;
        end
      end
      check(entry >= 0, $sformatf("held %s entry found", k == 1 ? "lost-run" : "request"));
      if (entry >= 0) begin
        upset_words(target, entry, $urandom, 1, 0);
        hit_entries++;
      end
      wait_ns(40_000.0);
    end

    // the events of an unreadable run wait for the next request that can be read
    for (int k = 0; k < 3; k++) begin
      u_timing.trigger();
      wait_ns(1000.0);
    end
    u_macro.set_rate(0, 16, 0.0);
    drain(60.0);

    // every reader of each entry saw the error, and the events it stands for all left
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    check(value == apb_data_t'(hit_entries * (NUM_GROUPS + 1)),
          $sformatf("ECC_UNCORRECTABLE %0d, expected %0d", value, hit_entries * (NUM_GROUPS + 1)));
    flagged = 0;
    foreach (u_sink.events[e]) begin
      if (u_sink.events[e].data_flags.ecc_error) begin
        flagged++;
        check(u_sink.events[e].request_flags.lost && u_sink.events[e].hit_count == 0,
              $sformatf("event %0d of an unreadable request is lost and empty",
                        u_sink.events[e].number));
      end
    end
    $display("  %0d events flagged ecc_error", flagged);
    check(flagged >= hit_entries + 1, "the unreadable run left more than one event");
  endtask

  // event-number jumps of 128, 200 and 2^23 between triggers whose windows hold hits
  task automatic run_number_jumps();
    int unsigned sizes[3];
    int unsigned jumps;
    apb_data_t value;
    sizes = '{128, 200, 1 << 23};
    bring_up(400, 300);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_timing.source(0.5, 1);
    wait_ns(5000.0);

    // a jump between two triggers a few cycles apart, so their fragment words meet
    jumps = 0;
    for (int k = 0; k < 24; k++) begin
      u_timing.trigger();
      u_timing.jump(sizes[k%3]);
      u_timing.trigger();
      u_timing.trigger();
      jumps++;
      $display("[%0.0f ns] number jump of %0d", $realtime / 1000.0, sizes[k%3]);
      wait_ns(1500.0 + $urandom_range(1500));
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);

    // every jump flagged, and no event lost its hits to the tags
    check(u_sink.jump_events >= jumps,
          $sformatf("%0d events flagged number_jump for %0d jumps", u_sink.jump_events, jumps));
    read_counter(CNT_NUMBER_JUMPS, value);
    check(value >= apb_data_t'(jumps), $sformatf("NUMBER_JUMPS %0d for %0d jumps", value, jumps));
    read_counter(CNT_STATUS_ERRORS, value);
    check(value == 0, $sformatf("STATUS_ERRORS %0d", value));
  endtask

  task automatic dispatch_hardening(input string name, output bit found);
    found = 1'b1;
    case (name)
      "capture_last_bin": run_capture_last_bin();
      "frag_error": run_frag_error();
      "lost_run_error": run_lost_run_error();
      "number_jumps": run_number_jumps();
      default: found = 1'b0;
    endcase
  endtask
