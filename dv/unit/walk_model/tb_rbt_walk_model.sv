// Walk reference model check

// The checks count in int and longint and narrow to indices and fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_rbt_walk_model;

  import rbt_ref_walk_pkg::*;

  localparam int RANDOM_HITS = 20000;
  localparam int RANDOM_WINDOWS = 3000;
  localparam int DRAWS = 20000;
  localparam longint COUNTER = 65536;

  int unsigned errors;
  int unsigned checked;

  function automatic void check(bit condition, string text);
    checked++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $error("%s", text);
    end
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Plain forms, written apart from the package

  function automatic int plain_correction(ref_walk_table_t entries, int tot, int shift);
    int width;
    int segment;
    int position;
    real value;
    width = 2 ** shift;
    segment = 0;
    while (segment < 31 && tot >= (segment + 1) * width) segment++;
    position = tot - segment * width;
    if (position > width - 1) position = width - 1;
    value = real'(entries[segment].offset) +
        $floor(real'(entries[segment].slope) * real'(position) / real'(width));
    if (value < 0.0) value = 0.0;
    if (value > 4095.0) value = 4095.0;
    return int'(value);
  endfunction

  // Corrected time in fine units from real ticks, keys unwrapped
  function automatic longint plain_time(longint key, int fine, int kind, int tot, bit enabled,
                                        bit valid, ref_walk_table_t entries, int shift,
                                        longint spill, output bit marked);
    real corrected;
    marked = kind == 2 && enabled && valid;
    corrected = real'(key) + real'(fine) / 512.0;
    if (marked) begin
      corrected -= real'(plain_correction(entries, tot, shift)) / 512.0;
      if (spill != REF_WALK_NO_SPILL && key >= spill && corrected < real'(spill)) begin
        corrected = real'(spill);
      end
    end
    return longint'(corrected * 512.0);
  endfunction

  function automatic longint reduce(longint value);
    while (value >= COUNTER) value -= COUNTER;
    while (value < 0) value += COUNTER;
    return value;
  endfunction

  function automatic bit plain_in_window(longint moment, longint start, longint window);
    longint coarse;
    coarse = moment / 512;
    for (longint turn = -1; turn <= 80; turn++) begin
      if (start + turn * COUNTER <= coarse && coarse < start + turn * COUNTER + window) return 1;
    end
    return 0;
  endfunction

  function automatic bit plain_stops(longint key, longint start, longint window);
    longint distance;
    distance = key - (start + window + 8);
    while (distance > 32768) distance -= COUNTER;
    while (distance < -32767) distance += COUNTER;
    return distance >= 0;
  endfunction

  function automatic void plain_scan(longint key, longint start, longint window, output bit scanned,
                                     output bit flagged);
    bit buckets[1024];
    foreach (buckets[b]) buckets[b] = 0;
    scanned = 0;
    for (longint t = start; t < start + window + 8; t++) begin
      if (reduce(t) == reduce(key)) scanned = 1;
      buckets[reduce(t)/64] = 1;
    end
    flagged = buckets[reduce(key)/64];
  endfunction

  function automatic ref_walk_table_t random_table(bit extremes);
    ref_walk_table_t entries;
    foreach (entries[s]) begin
      if (extremes) begin
        entries[s].offset = ($urandom_range(1)) ? 4095 : $urandom_range(3);
        entries[s].slope = ($urandom_range(1)) ? -512 : 511;
      end else begin
        entries[s].offset = $urandom_range(4095);
        entries[s].slope = int'($urandom_range(1023)) - 512;
      end
    end
    return entries;
  endfunction

  function automatic int random_tot(int shift);
    int width;
    width = 1 << shift;
    case ($urandom_range(9))
      0: return 0;
      1: return width - 1 + int'($urandom_range(2));
      2: return 31 * width - 1 + int'($urandom_range(2));
      3: return (32 * width > REF_WALK_TOT_MAX) ? REF_WALK_TOT_MAX :
          32 * width - 1 + int'($urandom_range(2));
      4: return REF_WALK_TOT_MAX;
      5: return int'($urandom_range(32, 1)) * width - int'($urandom_range(1));
      default: return $urandom_range(REF_WALK_TOT_MAX);
    endcase
  endfunction

  // Correction, mark, clamp and counter form of random and corner hits
  task automatic check_hits();
    ref_walk_table_t entries;
    ref_walk_result_t result;
    ref_walk_result_t wrapped;
    longint key;
    longint spill;
    longint expected;
    int fine;
    int kind;
    int tot;
    int shift;
    bit enabled;
    bit valid;
    bit marked;
    int clamps;
    clamps = 0;
    for (int i = 0; i < RANDOM_HITS; i++) begin
      if (i % 5000 == 0) $display("hits %0d of %0d", i, RANDOM_HITS);
      if (i % 200 == 0) entries = random_table(i % 400 == 0);
      shift = (i < 2 * 11) ? REF_WALK_SHIFT_MIN + i / 2 :
          $urandom_range(REF_WALK_SHIFT_MAX, REF_WALK_SHIFT_MIN);
      tot = random_tot(shift);
      key = longint'($urandom_range(4_000_000));
      fine = ($urandom_range(3) == 0) ? 0 : $urandom_range(511);
      kind = ($urandom_range(3) == 0) ? $urandom_range(3) : 2;
      enabled = $urandom_range(7) != 0;
      valid = $urandom_range(7) != 0;
      case ($urandom_range(3))
        0: spill = REF_WALK_NO_SPILL;
        1: spill = key - longint'($urandom_range(REF_WALK_REACH + 1));
        2: spill = key + longint'($urandom_range(3, 1));
        default: spill = key - longint'($urandom_range(200));
      endcase

      // entries arithmetic
      check(rbt_ref_walk::correction(entries, tot, shift) == plain_correction(entries, tot, shift),
            $sformatf("correction of ToT %0d at shift %0d: %0d, plain %0d", tot, shift,
                      rbt_ref_walk::correction(entries, tot, shift),
                      plain_correction(entries, tot, shift)));

      // whole hit, unwrapped
      result = rbt_ref_walk::apply(key, fine, kind, tot, enabled, valid, entries, shift, spill);
      expected = plain_time(key, fine, kind, tot, enabled, valid, entries, shift, spill, marked);
      check(result.corrected == expected && result.marked == marked,
            $sformatf("hit key %0d fine %0d kind %0d ToT %0d spill %0d: time %0d mark %0b, plain %0d mark %0b",
                      key, fine, kind, tot, spill, result.corrected, result.marked, expected, marked));
      check(result.corrected == key * 512 + fine - result.correction,
            $sformatf("correction %0d does not give time %0d", result.correction, result.corrected));
      if (marked && result.correction < rbt_ref_walk::correction(entries, tot, shift)) clamps++;

      // same hit in the 16-bit count
      wrapped = rbt_ref_walk::apply(key % COUNTER, fine, kind, tot, enabled, valid, entries, shift,
                                    (spill == REF_WALK_NO_SPILL) ? spill : reduce(spill));
      check(rbt_ref_walk::counter_time(wrapped.corrected) == rbt_ref_walk::counter_time(expected),
            $sformatf("hit key %0d in the 16-bit count: %0d, plain %0d", key % COUNTER,
                      rbt_ref_walk::counter_time(wrapped.corrected),
                      rbt_ref_walk::counter_time(expected)));
    end
    $display("hits checked, %0d clamped at a begin-of-spill", clamps);

    // clamp corners: largest correction just after T
    entries = random_table(1'b0);
    foreach (entries[s]) begin
      entries[s].offset = 4095;
      entries[s].slope = 0;
    end
    for (int since = 0; since < 10; since++) begin
      result = rbt_ref_walk::apply(1000 + since, 0, 2, 100, 1, 1, entries, 9, 1000);
      check(result.corrected == ((since < 8) ? 1000 * 512 : (1000 + since) * 512 - 4095),
            $sformatf("key T + %0d with correction 4095 gives %0d", since, result.corrected));
    end
    result = rbt_ref_walk::apply(3, 5, 2, 100, 1, 1, entries, 9, 65534);
    check(rbt_ref_walk::counter_time(result.corrected) == 65534 * 512,
          $sformatf("clamp across the rollover gives %0d",
                    rbt_ref_walk::counter_time(result.corrected)));

    // ToT 3,000 at shift 9 from entry 5 of 2,900 and -40 gives 2,865
    entries[5].offset = 2900;
    entries[5].slope = -40;
    result = rbt_ref_walk::apply(1000, 100, 2, 3000, 1, 1, entries, 9, REF_WALK_NO_SPILL);
    check(result.correction == 2865 && result.corrected == 994 * 512 + 307,
          $sformatf("worked example gives correction %0d and time %0d", result.correction,
                    result.corrected));
  endtask

  // Window, stop rule, scanned range and loss mask
  task automatic check_windows();
    longint start;
    longint window;
    longint key;
    longint moment;
    bit scanned;
    bit flagged;
    for (int i = 0; i < RANDOM_WINDOWS; i++) begin
      if (i % 1000 == 0) $display("windows %0d of %0d", i, RANDOM_WINDOWS);
      start = ($urandom_range(3) == 0) ? COUNTER - longint'($urandom_range(2000)) :
          longint'($urandom_range(COUNTER - 1));
      window = ($urandom_range(3) == 0) ? (($urandom_range(1)) ? 1 : 1991) :
          longint'($urandom_range(1991, 1));
      key = start + longint'($urandom_range(window + 20)) - 8 + COUNTER * longint'($urandom_range(40, 1));
      moment = key * 512 + longint'($urandom_range(511)) - longint'($urandom_range(4095));
      if ($urandom_range(7) == 0) key = start + window + 8 + longint'($urandom_range(1)) - 1;
      if ($urandom_range(15) == 0) key = start + window + 8 + 32768 - longint'($urandom_range(1));

      check(rbt_ref_walk::in_window(moment, start, window) == plain_in_window(moment, start, window),
            $sformatf("time %0d in window %0d + %0d: %0b", moment, start, window,
                      rbt_ref_walk::in_window(moment, start, window)));
      check(rbt_ref_walk::relative(moment, start) ==
                reduce(moment / 512 - start) * 512 + moment % 512,
            $sformatf("relative time of %0d from %0d: %0d", moment, start,
                      rbt_ref_walk::relative(moment, start)));
      check(rbt_ref_walk::stops(key, start, window) == plain_stops(key, start, window),
            $sformatf("stop at key %0d for window %0d + %0d: %0b", key, start, window,
                      rbt_ref_walk::stops(key, start, window)));
      plain_scan(key, start, window, scanned, flagged);
      check(rbt_ref_walk::scanned(key, start, window) == scanned,
            $sformatf("key %0d scanned for window %0d + %0d: %0b", key, start, window,
                      rbt_ref_walk::scanned(key, start, window)));
      check(rbt_ref_walk::loss_flags(key, start, window) == flagged,
            $sformatf("loss at key %0d for window %0d + %0d: %0b", key, start, window,
                      rbt_ref_walk::loss_flags(key, start, window)));
    end
  endtask

  // Entry words, curve, tables and spread
  task automatic check_curve();
    ref_walk_pulse_t pulse;
    ref_walk_table_t entries;
    ref_walk_entry_t entry;
    ref_walk_entry_t decoded;
    ref_walk_spread_t figures;
    real amplitude;
    real previous_lead;
    real previous_tot;
    real walk;
    real draw;
    real lead;
    real trail;
    int tot;
    real sum_before;
    real sum_after;
    real square_before;
    real square_after;
    real mean_before;
    real mean_after;
    real rms_before;
    real rms_after;
    real density_below;
    real density_total;
    int below;

    // entry words both ways
    for (int i = 0; i < 1000; i++) begin
      entry.offset = $urandom_range(4095);
      entry.slope = int'($urandom_range(1023)) - 512;
      decoded = rbt_ref_walk::entry_of_word(rbt_ref_walk::word_of_entry(entry));
      check(decoded.offset == entry.offset && decoded.slope == entry.slope &&
                rbt_ref_walk::word_of_entry(entry) < 32'h0040_0000,
            $sformatf("entry %0d / %0d gives word 0x%08h", entry.offset, entry.slope,
                      rbt_ref_walk::word_of_entry(entry)));
    end
    entry = rbt_ref_walk::entry_of_word(32'h0020_0FFF);
    check(entry.slope == -512 && entry.offset == 4095, "word 0x00200FFF is offset 4095, slope -512");

    // walk falls and ToT grows with amplitude
    pulse = rbt_ref_walk::default_pulse();
    previous_lead = 1.0e30;
    previous_tot = -1.0;
    for (int i = 0; i <= 1000; i++) begin
      amplitude = pulse.threshold * (1.001 + 0.05 * real'(i));
      check(rbt_ref_walk::lead_ns(pulse, amplitude) < previous_lead &&
                rbt_ref_walk::tot_ns(pulse, amplitude) > previous_tot,
            $sformatf("curve not monotonic at amplitude %f", amplitude));
      check(magnitude(rbt_ref_walk::amplitude_of_tot(pulse, rbt_ref_walk::tot_ns(pulse, amplitude)) -
                 amplitude) < 1.0e-9 * amplitude,
            $sformatf("ToT of amplitude %f does not invert", amplitude));
      previous_lead = rbt_ref_walk::lead_ns(pulse, amplitude);
      previous_tot = rbt_ref_walk::tot_ns(pulse, amplitude);
    end

    // tables in range and on the curve at segment starts
    for (int shift = REF_WALK_SHIFT_MIN; shift <= REF_WALK_SHIFT_MAX; shift++) begin
      entries = rbt_ref_walk::build_table(pulse, shift);
      foreach (entries[s]) begin
        check(entries[s].offset >= 0 && entries[s].offset <= 4095 && entries[s].slope >= -512 &&
                  entries[s].slope <= 511,
              $sformatf("shift %0d segment %0d entry %0d / %0d", shift, s, entries[s].offset,
                        entries[s].slope));
        walk = rbt_ref_walk::walk_fine_at(pulse, real'(longint'(s) << shift));
        check(magnitude(real'(rbt_ref_walk::correction(entries, s << shift, shift)) - walk) <= 0.5,
              $sformatf("shift %0d segment %0d starts at %0d, curve %f", shift, s,
                        rbt_ref_walk::correction(entries, s << shift, shift), walk));
      end
    end

    // spread figures over the spectrum; a shift whose segments end below the largest ToT
    // leaves the long pulses on the end of segment 31, so only the others must correct well
    for (int shift = 7; shift <= 11; shift++) begin
      entries = rbt_ref_walk::build_table(pulse, shift);
      figures = rbt_ref_walk::spread(pulse, entries, shift);
      $display("shift %0d: before rms %0.1f ps width %0.1f ps span %0.1f ps, after rms %0.1f ps width %0.1f ps span %0.1f ps",
               shift, figures.rms_before_ps, figures.width_before_ps, figures.span_before_ps,
               figures.rms_after_ps, figures.width_after_ps, figures.span_after_ps);
      check(figures.rms_after_ps < 0.25 * figures.rms_before_ps ||
                (32 << shift) <= rbt_ref_walk::tot_fine_of(pulse, pulse.amplitude_high),
            $sformatf("shift %0d corrects RMS %0.1f ps to only %0.1f ps", shift,
                      figures.rms_before_ps, figures.rms_after_ps));
    end

    // drawn amplitudes against the quadrature, at shift 9
    entries = rbt_ref_walk::build_table(pulse, 9);
    figures = rbt_ref_walk::spread(pulse, entries, 9);
    sum_before = 0.0;
    sum_after = 0.0;
    square_before = 0.0;
    square_after = 0.0;
    below = 0;
    for (int i = 0; i < DRAWS; i++) begin
      draw = rbt_ref_walk::draw_amplitude(pulse);
      check(draw >= pulse.amplitude_low && draw <= pulse.amplitude_high,
            $sformatf("amplitude %f drawn outside the spectrum", draw));
      if (draw < pulse.most_probable) below++;
      lead = pulse.rise_ns * pulse.threshold / draw;
      trail = pulse.rise_ns + pulse.decay_ns * $ln(draw / pulse.threshold);
      tot = int'($floor((trail - lead) / 1.6075 * 512.0 + 0.5));
      sum_before += 1000.0 * lead;
      square_before += 1.0e6 * lead * lead;
      walk = 1000.0 * (lead - real'(plain_correction(entries, tot, 9)) * 1.6075 / 512.0);
      sum_after += walk;
      square_after += walk * walk;
    end
    mean_before = sum_before / DRAWS;
    mean_after = sum_after / DRAWS;
    rms_before = $sqrt(square_before / DRAWS - mean_before * mean_before);
    rms_after = $sqrt(square_after / DRAWS - mean_after * mean_after);
    $display("draws at shift 9: before mean %0.1f ps rms %0.1f ps, after mean %0.1f ps rms %0.1f ps",
             mean_before, rms_before, mean_after, rms_after);
    $display("quadrature at shift 9: before mean %0.1f ps rms %0.1f ps, after mean %0.1f ps rms %0.1f ps",
             figures.mean_before_ps, figures.rms_before_ps, figures.mean_after_ps,
             figures.rms_after_ps);
    check(magnitude(mean_before - figures.mean_before_ps) < 5.0 * figures.rms_before_ps / $sqrt(DRAWS),
          "mean walk of the draws differs from the quadrature");
    check(magnitude(mean_after - figures.mean_after_ps) < 5.0 * figures.rms_after_ps / $sqrt(DRAWS),
          "mean residual of the draws differs from the quadrature");
    check(magnitude(rms_before / figures.rms_before_ps - 1.0) < 0.1,
          "walk RMS of the draws differs from the quadrature");
    check(magnitude(rms_after / figures.rms_after_ps - 1.0) < 0.1,
          "residual RMS of the draws differs from the quadrature");

    // share below the most probable amplitude against the density
    density_below = 0.0;
    density_total = 0.0;
    for (int i = 0; i < 100000; i++) begin
      amplitude = pulse.amplitude_low +
          (real'(i) + 0.5) * (pulse.amplitude_high - pulse.amplitude_low) / 100000.0;
      if (amplitude < pulse.most_probable) density_below += rbt_ref_walk::density(pulse, amplitude);
      density_total += rbt_ref_walk::density(pulse, amplitude);
    end
    $display("share below the most probable amplitude: drawn %0.4f, density %0.4f",
             real'(below) / DRAWS, density_below / density_total);
    check(magnitude(real'(below) / DRAWS - density_below / density_total) < 0.015,
          "drawn spectrum differs from the density");
  endtask

  initial begin
    errors = 0;
    checked = 0;
    check_hits();
    check_windows();
    check_curve();
    $display("%0d checks", checked);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: tb_rbt_walk_model");
    $finish;
  end

endmodule
