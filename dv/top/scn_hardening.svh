// Protection and decode scenarios

  // Level repairs made by the capture slices, counted from their repair pulses
  longint slice_repairs = 0;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_repair_count
    always @(posedge clk_fast_i) begin
      if (rst_fast_ni === 1'b1) begin
        slice_repairs += $countones(u_dut.gen_group[g].u_group.u_capture.slice_repair);
      end
    end
  end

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
        if ($urandom_range(1)) added = u_macro.add_pulse(c, next, next + 1.0 + 4.0 * u_macro.uniform());
        else added = u_macro.add_pulse(c, next, real'(longint'(next)) + bin_middle(c, 30));
      end
    end else begin
      // the level is high before the gap and after it, until a fall later on
      added = u_macro.add_pulse(c, first - 2.0, first);
      if (added) added = u_macro.add_pulse(c, last, next);
    end
  endtask

  // pulses and gaps that end in the last bin of their own period, in every edge mode
  task automatic run_capture_last_bin();
    longint repairs;
    bring_up(500, 300);
    set_channels(0, 8, 1, MODE_LEADING, 2, 0);
    set_channels(8, 8, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 8, 1, MODE_TRAILING, 2, 0);
    set_channels(24, 8, 1, MODE_PAIRED, 2, 3);
    start_run();
    u_macro.bubble_ppm = 50_000;
    u_macro.set_rate(0, 32, 1.0);
    u_timing.source(1.0, 1);
    slice_repairs = 0;
    for (int k = 0; k < 1500; k++) begin
      late_end($urandom_range(31), $urandom_range(3) == 0);
      wait_ns(20.0 + $urandom_range(20));
    end
    wait_ns(2_000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(20.0);

    // every repair was made by the design and the model alike
    repairs = model_repairs();
    $display("  %0d level repairs in the model, %0d in the design", repairs, slice_repairs);
    check(repairs > 200, $sformatf("%0d level repairs exercised", repairs));
    check(slice_repairs == repairs, $sformatf("design repairs %0d, model %0d", slice_repairs,
                                              repairs));
  endtask

  task automatic dispatch_hardening(input string name, output bit found);
    found = 1'b1;
    case (name)
      "capture_last_bin": run_capture_last_bin();
      default: found = 1'b0;
    endcase
  endtask
