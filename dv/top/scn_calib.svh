// Calibration scenarios

  localparam real CalibTargetInl = 0.1;
  localparam int CalibCodes = TAPS;

  // hit as collected for the calibration figures
  typedef struct {
    event_num_t number;
    int         channel;
    int         kind;
    int         rel_coarse;
    int         fine;
    int         tot;
  } calib_hit_t;

  // pulse injected at a known time, in ticks of the macro's period count
  typedef struct {
    real rise;
    real width;
    int  f_index;
  } calib_pulse_t;

  bit          calib_collect;
  bit          calib_triggers_stop;
  event_num_t  calib_number;
  calib_hit_t  calib_hits       [$];
  calib_pulse_t calib_pulses    [longint];

  // collect hit words with their fine time and ToT
  always @(posedge clk_core_i) begin
    hit_word_t hit;
    if (calib_collect && rst_core_ni === 1'b1 && m_axis_tvalid_o === 1'b1 &&
        m_axis_tready_i === 1'b1) begin
      if (m_axis_tdata_o[63:60] == TAG_HEADER0) calib_number = m_axis_tdata_o[53:30];
      if (m_axis_tdata_o[63:60] == TAG_HIT) begin
        hit = m_axis_tdata_o;
        calib_hits.push_back('{calib_number, hit.channel, hit.kind, hit.rel_coarse, hit.fine,
                               hit.tot});
      end
    end
  end

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // write one per-channel mask register set, channel 32k + i in bit i of word k
  task automatic calib_mask_write(apb_addr_t base, bit selected[NUM_CHANNELS]);
    apb_data_t word;
    for (int k = 0; k < NUM_CHANNELS / 32; k++) begin
      word = '0;
      for (int i = 0; i < 32; i++) word[i] = selected[32 * k + i];
      if (word != 0) u_apb.write_ok(base + apb_addr_t'(4 * k), word);
    end
  endtask

  task automatic calib_mask_read(apb_addr_t base, output bit value[NUM_CHANNELS]);
    apb_data_t word;
    for (int k = 0; k < NUM_CHANNELS / 32; k++) begin
      u_apb.read_ok(base + apb_addr_t'(4 * k), word);
      for (int i = 0; i < 32; i++) value[32 * k + i] = word[i];
    end
  endtask

  // 32 words of one channel through the window, the address moving on by itself
  task automatic calib_read_window(int channel, int bank, bit histogram, output longint words[CalibCodes]);
    apb_data_t value;
    calib_addr_reg_t address;
    address = '0;
    address.histogram = histogram;
    address.bank = bank[0];
    address.channel = channel_t'(channel);
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    for (int i = 0; i < CalibCodes; i++) begin
      u_apb.read_ok(ADDR_CALIB_DATA, value);
      words[i] = longint'(value);
    end
  endtask

  // wait until every selected channel shows CALIB_DONE
  task automatic calib_wait_done(bit selected[NUM_CHANNELS], real limit_us, real poll_us = 25.0);
    bit done[NUM_CHANNELS];
    int missing;
    realtime deadline;
    deadline = $realtime + limit_us * 1.0e6;
    forever begin
      calib_mask_read(ADDR_CALIB_DONE, done);
      missing = 0;
      foreach (selected[c]) if (selected[c] && !done[c]) missing++;
      $display("[%0.0f ns] %0d channels still calibrating", $realtime / 1000.0, missing);
      if (missing == 0) return;
      if ($realtime > deadline) begin
        check(0, $sformatf("%0d channels not done after %0.0f us", missing, limit_us));
        return;
      end
      wait_ns(poll_us * 1000.0);
    end
  endtask

  // true center of a bin of the tap-latch model, in bins
  function automatic real calib_true_center(int channel, int bin);
    real low;
    low = (bin == 0) ? 0.0 : u_macro.tap_offset[channel][bin-1];
    return 16.0 * (low + u_macro.tap_offset[channel][bin]);
  endfunction

  function automatic real calib_true_width(int channel, int bin);
    real low;
    low = (bin == 0) ? 0.0 : u_macro.tap_offset[channel][bin-1];
    return 32.0 * (u_macro.tap_offset[channel][bin] - low);
  endfunction

  function automatic int calib_position(int channel, real phase);
    for (int i = 0; i < CalibCodes; i++) if (phase <= u_macro.tap_offset[channel][i]) return i;
    return CalibCodes - 1;
  endfunction

  function automatic real calib_median(real values[$]);
    real sorted[$];
    sorted = values;
    sorted.sort();
    if (sorted.size() == 0) return 0.0;
    if (sorted.size() % 2 == 1) return sorted[sorted.size()/2];
    return 0.5 * (sorted[sorted.size()/2-1] + sorted[sorted.size()/2]);
  endfunction

  // channels 16g + first and 16g + second of every group
  function automatic void calib_pick(int first, int second, output bit selected[NUM_CHANNELS]);
    foreach (selected[c]) selected[c] = (c % GROUP_CHANNELS == first) || (c % GROUP_CHANNELS == second);
  endfunction

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // residual INL after 2^16 random-phase edges per channel on the injected bin errors
  task automatic run_calib_target();
    bit selected[NUM_CHANNELS];
    bit skipped[NUM_CHANNELS];
    longint counts[CalibCodes];
    longint table_words[CalibCodes];
    apb_data_t value;
    apb_data_t bank_word;
    real rate;
    real inl[$];
    real arithmetic[$];
    real statistical[$];
    real worst;
    real worst_arithmetic;
    real worst_statistical;
    real exact;
    real error;
    int worst_channel;
    int log2_hits;
    int channels;
    int misses;

    if (!$value$plusargs("calib_rate=%f", rate)) rate = 16.0;
    if (!$value$plusargs("calib_log2=%d", log2_hits)) log2_hits = 16;
    calib_pick(0, 9, selected);
    channels = 0;
    foreach (selected[c]) channels += selected[c];

    bring_up(400, 62);
    $display("calibration target: N = %0d on %0d channels (slices 0 and 9 of every group), paired pulses at %0.1f MHz, bin errors up to 32%%, jitter %0.2f bin",
             log2_hits, channels, rate, u_macro.jitter_bins);
    foreach (selected[c]) if (selected[c]) set_channels(c, 1, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, apb_data_t'(log2_hits));
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, rate);
    wait_ns(500.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 2.0 * real'(longint'(1) << log2_hits) / (2.0 * rate) + 200.0);
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, 0.0);
    wait_ns(2000.0);

    // skips would bias nothing, but the model could then not follow the counts
    calib_mask_read(ADDR_CALIB_SKIPPED, skipped);
    read_counter(CNT_CALIB_SKIPS, value);
    check(value == 0, $sformatf("CALIB_SKIPS %0d at %0.1f MHz on two channels a group", value, rate));

    // swap in at begin-of-spill; every group has both of its enabled channels done
    begin_spill();
    wait_ns(2000.0);
    read_counter(CNT_CALIB_SWAPS, value);
    check(value == NUM_GROUPS, $sformatf("CALIB_SWAPS %0d after the begin-of-spill", value));
    u_apb.read_ok(ADDR_CALIB_BANK, bank_word);
    check(bank_word[23:16] == 8'hFF && bank_word[15:8] == 8'h00,
          $sformatf("CALIB_BANK 0x%08h: every group has valid active tables", bank_word));

    // a few triggered events check the calibrated fine values against the model
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, 2.0);
    u_timing.source(1.0, 1);
    wait_ns(20_000.0);
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, 0.0);
    drain(40.0);

    // residual INL per channel, and the part due to rounding to 1/16 bin
    worst = 0.0;
    worst_arithmetic = 0.0;
    worst_statistical = 0.0;
    worst_channel = -1;
    foreach (selected[c]) begin
      real channel_inl;
      real channel_arithmetic;
      real channel_statistical;
      longint below;
      if (!selected[c]) continue;
      calib_read_window(c, bank_word[c / GROUP_CHANNELS], 1'b0, table_words);
      calib_read_window(c, 0, 1'b1, counts);
      channel_inl = 0.0;
      channel_arithmetic = 0.0;
      channel_statistical = 0.0;
      below = 0;
      for (int i = 0; i < CalibCodes; i++) begin
        exact = (real'(below) + 0.5 * real'(counts[i])) * 32.0 / real'(longint'(1) << log2_hits);
        below += counts[i];
        error = real'(table_words[i]) / 16.0 - calib_true_center(c, i);
        if (error < 0.0) error = -error;
        if (error > channel_inl) channel_inl = error;
        error = real'(table_words[i]) / 16.0 - exact;
        if (error < 0.0) error = -error;
        if (error > channel_arithmetic) channel_arithmetic = error;
        error = exact - calib_true_center(c, i);
        if (error < 0.0) error = -error;
        if (error > channel_statistical) channel_statistical = error;
      end
      check(below == (longint'(1) << log2_hits), $sformatf("channel %0d histogram holds %0d edges", c, below));
      $display("  channel %3d: residual INL %0.4f bin (rounding %0.4f, counting %0.4f)%s", c,
               channel_inl, channel_arithmetic, channel_statistical, skipped[c] ? ", skipped" : "");
      inl.push_back(channel_inl);
      arithmetic.push_back(channel_arithmetic);
      statistical.push_back(channel_statistical);
      if (channel_inl > worst) begin
        worst = channel_inl;
        worst_channel = c;
      end
      if (channel_arithmetic > worst_arithmetic) worst_arithmetic = channel_arithmetic;
      if (channel_statistical > worst_statistical) worst_statistical = channel_statistical;
    end
    misses = 0;
    foreach (inl[i]) misses += inl[i] >= CalibTargetInl;
    $display("TARGET calib_inl channels=%0d hits_log2=%0d rate_mhz=%0.1f worst_bin=%0.4f worst_channel=%0d median_bin=%0.4f over_target=%0d",
             inl.size(), log2_hits, rate, worst, worst_channel, calib_median(inl), misses);
    $display("TARGET calib_inl_rounding worst_bin=%0.4f median_bin=%0.4f limit_bin=%0.4f",
             worst_arithmetic, calib_median(arithmetic), 1.0 / 32.0);
    $display("TARGET calib_inl_counting worst_bin=%0.4f median_bin=%0.4f", worst_statistical,
             calib_median(statistical));
    check(worst_arithmetic <= 1.0 / 32.0 + 1.0e-9, "rounding to 1/16 bin costs at most 1/32 bin");
    check(worst < CalibTargetInl, $sformatf("residual INL under %0.2f bin on every channel (worst %0.4f on channel %0d, %0d of %0d over)",
                                            CalibTargetInl, worst, worst_channel, misses, inl.size()));
  endtask

  // code-density DNL and INL from the histograms, and the quantization resolution
  task automatic run_calib_code_density();
    bit selected[NUM_CHANNELS];
    longint counts[CalibCodes];
    longint table_words[CalibCodes];
    int centers[NUM_CHANNELS][CalibCodes];
    apb_data_t bank_word;
    real mean_count;
    real dnl;
    real inl;
    real true_inl;
    real sigma;
    real worst_dnl;
    real worst_inl;
    real best_dnl;
    real best_inl;
    real channel_dnl;
    real channel_inl;
    int outliers;
    int log2_hits;
    real rate;

    if (!$value$plusargs("calib_log2=%d", log2_hits)) log2_hits = 14;
    if (!$value$plusargs("calib_rate=%f", rate)) rate = 16.0;
    calib_pick(3, 3, selected);
    $display("code density: N = %0d on slice 3 of every group, paired pulses at %0.1f MHz", log2_hits, rate);
    bring_up(2000, 1990);
    foreach (selected[c]) if (selected[c]) set_channels(c, 1, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, apb_data_t'(log2_hits));
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, rate);
    wait_ns(500.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 2.0 * real'(longint'(1) << log2_hits) / (2.0 * rate) + 200.0);
    foreach (selected[c]) if (selected[c]) u_macro.set_rate(c, 1, 0.0);
    wait_ns(2000.0);

    // DNL and INL as the reference document defines them, against the model's true bins
    mean_count = real'(longint'(1) << log2_hits) / real'(CalibCodes);
    worst_dnl = 0.0;
    worst_inl = 0.0;
    best_dnl = 1.0e9;
    best_inl = 1.0e9;
    outliers = 0;
    foreach (selected[c]) begin
      if (!selected[c]) continue;
      calib_read_window(c, 0, 1'b1, counts);
      inl = 0.0;
      channel_dnl = 0.0;
      channel_inl = 0.0;
      for (int i = 0; i < CalibCodes; i++) begin
        dnl = real'(counts[i]) / mean_count - 1.0;
        inl += dnl;
        true_inl = 32.0 * u_macro.tap_offset[c][i] - real'(i + 1);

        // binomial spread of one bin and of the cumulative count
        sigma = $sqrt(mean_count * calib_true_width(c, i) * (1.0 - calib_true_width(c, i) / 32.0)) / mean_count;
        if ((dnl - (calib_true_width(c, i) - 1.0)) > 5.0 * sigma + 0.01 ||
            (calib_true_width(c, i) - 1.0) - dnl > 5.0 * sigma + 0.01) outliers++;
        sigma = $sqrt(32.0 * mean_count * u_macro.tap_offset[c][i] * (1.0 - u_macro.tap_offset[c][i])) / mean_count;
        if (inl - true_inl > 5.0 * sigma + 0.01 || true_inl - inl > 5.0 * sigma + 0.01) outliers++;
        if ((dnl < 0 ? -dnl : dnl) > channel_dnl) channel_dnl = dnl < 0 ? -dnl : dnl;
        if ((inl < 0 ? -inl : inl) > channel_inl) channel_inl = inl < 0 ? -inl : inl;
      end
      $display("  channel %3d: max |DNL| %0.3f LSB, max |INL| %0.3f LSB", c, channel_dnl, channel_inl);
      if (channel_dnl > worst_dnl) worst_dnl = channel_dnl;
      if (channel_inl > worst_inl) worst_inl = channel_inl;
      if (channel_dnl < best_dnl) best_dnl = channel_dnl;
      if (channel_inl < best_inl) best_inl = channel_inl;
    end
    $display("TARGET calib_code_density hits_log2=%0d max_dnl_lsb=%0.3f..%0.3f max_inl_lsb=%0.3f..%0.3f",
             log2_hits, best_dnl, worst_dnl, best_inl, worst_inl);
    check(outliers == 0, $sformatf("measured DNL and INL within 5 sigma of the injected bins (%0d bins outside)", outliers));

    // swap in with CALIB_ENABLE, then read the tables in force
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    begin_spill();
    wait_ns(2000.0);
    u_apb.read_ok(ADDR_CALIB_BANK, bank_word);
    foreach (selected[c]) begin
      if (!selected[c]) continue;
      calib_read_window(c, bank_word[c / GROUP_CHANNELS], 1'b0, table_words);
      for (int i = 0; i < CalibCodes; i++) centers[c][i] = int'(table_words[i]);
    end

    // quantization resolution on the injected bins, calibrated, then uncalibrated
    calib_resolution("calibrated, 32% bin errors", selected, centers, 1'b1, 1'b0);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd0);
    begin_spill();
    calib_resolution("uncalibrated, 32% bin errors", selected, centers, 1'b0, 1'b0);

    // and on ideal bins without jitter, where the reference document's formulas hold
    u_macro.draw_bins(0.0);
    u_macro.jitter_bins = 0.0;
    calib_resolution("uncalibrated, ideal bins", selected, centers, 1'b0, 1'b1);
    drain(40.0);
  endtask

  // Fixed-width pulses at random phase, ten fractional parts f of the width in bins. Each
  // channel's RMS is compared with the exact figure that the model's bins and the tables in
  // force give, and on ideal bins also with the reference document's formulas.
  task automatic calib_resolution(string label, bit selected[NUM_CHANNELS],
                                  int centers[NUM_CHANNELS][CalibCodes], bit calibrated,
                                  bit ideal_bins);
    localparam int Fractions = 10;
    localparam int WholeBins = 100;
    localparam int Grid = 2048;
    int per_fraction;
    real sum[NUM_CHANNELS][Fractions];
    real sum_squares[NUM_CHANNELS][Fractions];
    real samples[NUM_CHANNELS][Fractions];
    real single_sum[NUM_CHANNELS];
    real single_squares[NUM_CHANNELS];
    real single_samples[NUM_CHANNELS];
    real rms_f[Fractions];
    real expect_f[Fractions];
    real single_rms;
    real single_expect;
    real width_ticks;
    real rms;
    real ideal;
    real mean_rms;
    real mean_expect;
    real rise;
    real value;
    real code_rise;
    real code_fall;
    int channels;
    int f_index;
    int trigger;
    int bad;
    int unmatched;
    longint start;
    longint key;
    longint slot;

    if (!$value$plusargs("calib_pulses=%d", per_fraction)) per_fraction = 200;
    channels = 0;
    foreach (selected[c]) begin
      channels += selected[c];
      single_sum[c] = 0.0;
      single_squares[c] = 0.0;
      single_samples[c] = 0.0;
      for (int f = 0; f < Fractions; f++) begin
        sum[c][f] = 0.0;
        sum_squares[c][f] = 0.0;
        samples[c][f] = 0.0;
      end
    end
    calib_pulses.delete();
    calib_hits.delete();
    calib_collect = 1'b1;
    $display("[%0.0f ns] resolution, %s: %0d pulses for each of %0d fractions on %0d channels",
             $realtime / 1000.0, label, per_fraction, Fractions, channels);

    // Tile time with windows of 1,990 ticks, one trigger every 995 core cycles. The stop flag
    // is a module variable because Verilator gives a forked process its own copy of the
    // task's automatic variables, so the loop would never see a local flag change.
    calib_triggers_stop = 1'b0;
    fork
      begin
        while (!calib_triggers_stop) begin
          u_timing.trigger();
          wait_core(995);
        end
      end
    join_none
    wait_ns(500.0);
    for (int k = 0; k < per_fraction; k++) begin
      for (int f = 0; f < Fractions; f++) begin
        width_ticks = (real'(WholeBins) + (real'(f) + 0.5) / real'(Fractions)) / 32.0;
        foreach (selected[c]) begin
          if (!selected[c]) continue;
          rise = real'(u_macro.period) + 2.0 + 6.0 * uniform_real();
          if (u_macro.inject(c, rise - real'(u_macro.period), width_ticks * FastPeriod / 1000.0))
            calib_pulses[longint'(c) * 64'h1_0000_0000 + longint'($floor(rise))] = '{rise, width_ticks, f};
        end
        wait_ns(TickNs * 12.0);
      end
    end
    wait_ns(8000.0);
    calib_triggers_stop = 1'b1;
    wait_ns(12_000.0);

    // match each collected hit to its pulse by channel and key tick
    unmatched = 0;
    foreach (calib_hits[h]) begin
      calib_pulse_t pulse;
      int c;
      trigger = find_trigger(calib_hits[h].number);
      if (trigger < 0 || calib_hits[h].kind != KIND_PAIRED) continue;
      c = calib_hits[h].channel;
      start = period_at(u_timing.sent[trigger].sampled) - longint'(cfg_latency);
      key = start + calib_hits[h].rel_coarse;
      slot = longint'(c) * 64'h1_0000_0000 + key;
      if (calib_pulses.exists(slot)) pulse = calib_pulses[slot];
      else if (calib_pulses.exists(slot - 1)) pulse = calib_pulses[slot - 1];
      else begin
        unmatched++;
        if (debug_hits && unmatched <= 20)
          $display("unmatched hit: event %0d channel %0d tick %0d fine %0d tot %0d",
                   calib_hits[h].number, c, key, calib_hits[h].fine, calib_hits[h].tot);
        continue;
      end
      f_index = pulse.f_index;
      value = real'(calib_hits[h].tot) / 16.0;
      sum[c][f_index] += value;
      sum_squares[c][f_index] += value * value;
      samples[c][f_index] += 1.0;
      value = (real'(key) + real'(calib_hits[h].fine) / 512.0 - pulse.rise) * 32.0;
      single_sum[c] += value;
      single_squares[c] += value * value;
      single_samples[c] += 1.0;
    end
    calib_collect = 1'b0;
    check(unmatched == 0, $sformatf("every hit matched to its injected pulse (%0d unmatched)", unmatched));

    // measured and exact spreads per channel, averaged over the channels
    for (int f = 0; f < Fractions; f++) begin
      rms_f[f] = 0.0;
      expect_f[f] = 0.0;
    end
    single_rms = 0.0;
    single_expect = 0.0;
    foreach (selected[c]) begin
      real e1;
      real e2;
      if (!selected[c]) continue;
      for (int f = 0; f < Fractions; f++) begin
        real m1;
        real m2;
        if (samples[c][f] > 1.0)
          rms_f[f] += $sqrt(sum_squares[c][f] / samples[c][f] - (sum[c][f] / samples[c][f]) ** 2) /
              real'(channels);
        width_ticks = (real'(WholeBins) + (real'(f) + 0.5) / real'(Fractions)) / 32.0;
        m1 = 0.0;
        m2 = 0.0;
        e1 = 0.0;
        e2 = 0.0;
        for (int g = 0; g < Grid; g++) begin
          real phase;
          real fall;
          int p_rise;
          int p_fall;
          phase = (real'(g) + 0.5) / real'(Grid);
          fall = phase + width_ticks;
          p_rise = calib_position(c, phase);
          p_fall = calib_position(c, fall - $floor(fall));
          code_rise = calibrated ? real'(centers[c][p_rise]) / 16.0 : real'(p_rise) + 0.5;
          code_fall = 32.0 * $floor(fall) +
              (calibrated ? real'(centers[c][p_fall]) / 16.0 : real'(p_fall) + 0.5);
          value = code_fall - code_rise;
          m1 += value / real'(Grid);
          m2 += value * value / real'(Grid);
          value = code_rise - 32.0 * phase;
          e1 += value / real'(Grid);
          e2 += value * value / real'(Grid);
        end
        expect_f[f] += $sqrt(m2 - m1 * m1) / real'(channels);
      end
      single_expect += $sqrt(e2 - e1 * e1) / real'(channels);
      if (single_samples[c] > 1.0)
        single_rms += $sqrt(single_squares[c] / single_samples[c] -
                            (single_sum[c] / single_samples[c]) ** 2) / real'(channels);
    end

    // figures: ToT spread per fraction, its mean over f, and one hit's error
    mean_rms = 0.0;
    mean_expect = 0.0;
    bad = 0;
    for (int f = 0; f < Fractions; f++) begin
      real fraction;
      real tolerance;
      fraction = (real'(f) + 0.5) / real'(Fractions);
      ideal = $sqrt(fraction * (1.0 - fraction));

      // four standard errors of a two-valued spread from this many hits, and at least 10%
      tolerance = 2.0 * $sqrt(((1.0 - 2.0 * fraction) ** 2 / (fraction * (1.0 - fraction)) + 2.0) /
                              real'(per_fraction * channels));
      if (tolerance < 0.10) tolerance = 0.10;
      mean_rms += rms_f[f] / real'(Fractions);
      mean_expect += expect_f[f] / real'(Fractions);
      $display("  f %0.2f: ToT RMS %0.3f LSB, exact for these bins %0.3f, LSB*sqrt(f(1-f)) %0.3f, tolerance %0.0f%%",
               fraction, rms_f[f], expect_f[f], ideal, 100.0 * tolerance);
      if (rms_f[f] > (1.0 + tolerance) * expect_f[f] + 0.01 ||
          rms_f[f] < (1.0 - tolerance) * expect_f[f] - 0.01) bad++;
      if (ideal_bins && (rms_f[f] > (1.0 + tolerance) * ideal + 0.01 ||
                         rms_f[f] < (1.0 - tolerance) * ideal - 0.01)) bad++;
    end
    $display("TARGET calib_resolution case=\"%s\" tot_rms_mean_lsb=%0.3f exact_lsb=%0.3f pi_over_8_lsb=%0.3f single_rms_lsb=%0.3f single_exact_lsb=%0.3f ideal_single_lsb=%0.3f",
             label, mean_rms, mean_expect, 3.14159265 / 8.0, single_rms, single_expect,
             1.0 / $sqrt(12.0));
    check(bad == 0, $sformatf("%s: ToT RMS within tolerance of the exact figure for every f%s", label,
                              ideal_bins ? " and of LSB*sqrt(f(1-f))" : ""));
    check(single_rms < 1.10 * single_expect + 0.01 && single_rms > 0.90 * single_expect - 0.01,
          $sformatf("%s: single-hit RMS %0.3f LSB within 10%% of the exact %0.3f", label,
                    single_rms, single_expect));
    if (ideal_bins) begin
      check(mean_rms < 1.05 * 3.14159265 / 8.0 && mean_rms > 0.95 * 3.14159265 / 8.0,
            $sformatf("mean ToT RMS over f %0.3f LSB within 5%% of pi/8", mean_rms));
      check(single_rms < 1.05 / $sqrt(12.0) && single_rms > 0.95 / $sqrt(12.0),
            $sformatf("single-hit RMS %0.3f LSB within 5%% of LSB/sqrt(12)", single_rms));
    end
  endtask

  // quantization resolution without calibration, on the injected and on ideal bins
  task automatic run_calib_resolution();
    bit selected[NUM_CHANNELS];
    int centers[NUM_CHANNELS][CalibCodes];
    calib_pick(3, 3, selected);
    foreach (centers[c, i]) centers[c][i] = i * 16 + 8;
    bring_up(2000, 1990);
    foreach (selected[c]) if (selected[c]) set_channels(c, 1, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    calib_resolution("uncalibrated, 32% bin errors", selected, centers, 1'b0, 1'b0);
    u_macro.draw_bins(0.0);
    u_macro.jitter_bins = 0.0;
    calib_resolution("uncalibrated, ideal bins", selected, centers, 1'b0, 1'b1);
    drain(40.0);
  endtask

  function automatic real uniform_real();
    return real'($urandom) / 4294967296.0;
  endfunction

  // calibration running during triggered data taking at rated load, swapped in mid-run
  task automatic run_calib_rated();
    bit selected[NUM_CHANNELS];
    bit skipped[NUM_CHANNELS];
    longint lost;
    longint duplicated;
    int counted;
    int trigger;
    int old_total;
    int old_uncalibrated;
    int new_total;
    int new_calibrated;
    int straddling;
    longint start;
    longint key;
    longint bos_period;
    apb_data_t value;
    foreach (selected[c]) selected[c] = 1'b1;
    bring_up(7963, 62);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd12);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    u_sink.keep_hits = 1;
    calib_collect = 1'b1;
    wait_ns(13_000.0);
    u_timing.source(1.0, 1);
    $display("[%0.0f ns] histograms of N = 12 on all 128 channels at rated load", $realtime / 1000.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 1500.0);
    calib_mask_read(ADDR_CALIB_SKIPPED, skipped);
    read_counter(CNT_CALIB_SKIPS, value);
    check(value == 0, $sformatf("no edge skipped at 2 MHz per channel (CALIB_SKIPS %0d)", value));

    // swap in at a begin-of-spill in mid-run
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    bos_period = period_at(u_timing.bos_sampled);
    $display("[%0.0f ns] begin-of-spill, swap at period %0d", $realtime / 1000.0, bos_period);

    // a few windows that straddle T
    for (int k = 0; k < 4; k++) begin
      while (period_at($realtime) < bos_period + 7963 - 31 + 8 * k) wait_core(1);
      u_timing.trigger();
    end
    wait_ns(60_000.0);
    u_timing.source(0.0, 0);
    wait_ns(2000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    drain(40.0);
    read_counter(CNT_CALIB_SWAPS, value);
    check(value == NUM_GROUPS, $sformatf("CALIB_SWAPS %0d", value));

    count_hits(0, u_sink.events.size(), 7963, lost, duplicated, counted);
    $display("TARGET calib_rated events=%0d lost_hits=%0d duplicated_hits=%0d", counted, lost, duplicated);
    check(counted > 500 && lost == 0 && duplicated == 0, "no hit lost or duplicated while calibrating at rated load");

    // hits keyed before T keep the uncalibrated values, those at or after T are calibrated
    old_total = 0;
    old_uncalibrated = 0;
    new_total = 0;
    new_calibrated = 0;
    straddling = 0;
    foreach (calib_hits[h]) begin
      trigger = find_trigger(calib_hits[h].number);
      if (trigger < 0) continue;
      start = period_at(u_timing.sent[trigger].sampled) - 7963;
      key = start + calib_hits[h].rel_coarse;
      if (start < bos_period && start + 62 > bos_period) straddling++;
      if (key < bos_period) begin
        old_total++;
        old_uncalibrated += calib_hits[h].fine % 16 == 8;
      end else begin
        new_total++;
        new_calibrated += calib_hits[h].fine % 16 != 8;
      end
    end
    calib_collect = 1'b0;
    $display("  %0d hits keyed before T (%0d uncalibrated), %0d at or after T (%0d off the uncalibrated grid), %0d in windows across T",
             old_total, old_uncalibrated, new_total, new_calibrated, straddling);
    check(straddling > 20, $sformatf("%0d hits in windows that straddle T", straddling));
    check(old_total > 1000 && old_uncalibrated == old_total, "hits keyed before T keep the uncalibrated values");
    check(new_total > 1000 && new_calibrated > new_total / 2, "hits keyed at or after T use the new tables");
  endtask

  // window, registers and refusals at the top level
  task automatic run_calib_window();
    bit error;
    apb_data_t value;
    calib_addr_reg_t address;
    reset_all();
    u_apb.write(ADDR_CALIB_HITS, 32'd11, 4'b1111, error);
    check(error, "CALIB_HITS of 11 refused");
    u_apb.write(ADDR_CALIB_HITS, 32'd21, 4'b1111, error);
    check(error, "CALIB_HITS of 21 refused");
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd20);
    u_apb.read_ok(ADDR_CALIB_HITS, value);
    check(value == 20, $sformatf("CALIB_HITS reads %0d", value));
    u_apb.write(ADDR_CALIB_RUNNING, 32'd1, 4'b1111, error);
    check(error, "write of CALIB_RUNNING refused");
    u_apb.read_ok(ADDR_CALIB_START, value);
    check(value == 0, "CALIB_START reads 0");

    // load channel 17 of bank 1 and read it back across the channel boundary
    address = '0;
    address.bank = 1'b1;
    address.channel = 7'd17;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    for (int i = 0; i < CalibCodes; i++) u_apb.write_ok(ADDR_CALIB_DATA, apb_data_t'(i * 16 + 3));
    u_apb.read_ok(ADDR_CALIB_ADDR, value);
    check(value == apb_data_t'({1'b0, 1'b1, 7'd18, 5'd0}), $sformatf("CALIB_ADDR moved on to channel 18 (0x%08h)", value));
    address.channel = 7'd17;
    address.bin = 5'd30;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    repeat (3) u_apb.read_ok(ADDR_CALIB_DATA, value);
    u_apb.read_ok(ADDR_CALIB_DONE, value);
    check(value[17], "loading entry 31 sets CALIB_DONE");

    // refusals leave the address
    address.bank = 1'b0;
    address.bin = 5'd4;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    u_apb.write(ADDR_CALIB_DATA, 32'd9, 4'b1111, error);
    check(error, "load of the active bank refused");
    address.histogram = 1'b1;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    u_apb.write(ADDR_CALIB_DATA, 32'd9, 4'b1111, error);
    check(error, "write of a histogram bin refused");
    u_apb.read_ok(ADDR_CALIB_ADDR, value);
    check(value == apb_data_t'(address), "refused writes leave CALIB_ADDR");

    // the loaded table swaps in at begin-of-spill with channel 17 enabled
    set_channels(17, 1, 1, MODE_LEADING, 2, 0);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    wait_ns(4000.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[1] && value[17] && !value[0], $sformatf("CALIB_BANK 0x%08h: group 1 swapped", value));
    u_macro.set_rate(17, 1, 5.0);
    u_timing.source(1.0, 1);
    wait_ns(20_000.0);
    u_macro.set_rate(17, 1, 0.0);
    drain(40.0);
  endtask

  // a fast reset stops histograms and keeps the tables; a core reset clears the state
  task automatic run_calib_resets();
    bit selected[NUM_CHANNELS];
    bit value_bits[NUM_CHANNELS];
    apb_data_t value;
    foreach (selected[c]) selected[c] = c < 4;
    bring_up(400, 300);
    set_channels(0, 4, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd12);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    clean_traffic();
    u_macro.log_rises = 0;
    u_macro.set_rate(0, 4, 16.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 400.0);
    begin_spill();
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[0] && value[16], $sformatf("group 0 swapped in (CALIB_BANK 0x%08h)", value));

    // channel 2 done again, channels 0 and 1 running when the fast domain resets
    foreach (selected[c]) selected[c] = c == 2;
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 400.0);
    foreach (selected[c]) selected[c] = c < 2;
    calib_mask_write(ADDR_CALIB_START, selected);
    u_timing.source(0.5, 1);
    wait_ns(20_000.0);
    $display("[%0.0f ns] fast reset with channels 0 and 1 running", $realtime / 1000.0);
    @(negedge clk_core_i);
    rst_fast_ni = 1'b0;
    wait_core(20);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    wait_ns(5000.0);
    calib_mask_read(ADDR_CALIB_RUNNING, value_bits);
    check(!value_bits[0] && !value_bits[1], "histograms stopped by the fast reset");
    calib_mask_read(ADDR_CALIB_DONE, value_bits);
    check(value_bits[2], "CALIB_DONE kept through the fast reset");
    begin_spill();
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[16], "tables still valid after the fast reset");
    wait_ns(20_000.0);

    $display("[%0.0f ns] core reset", $realtime / 1000.0);
    @(negedge clk_core_i);
    rst_core_ni = 1'b0;
    wait_core(20);
    @(negedge clk_fast_i);
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = u_sink.events.size();
    wait_core(8);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value == 0, $sformatf("CALIB_BANK 0x%08h after a core reset", value));
    calib_mask_read(ADDR_CALIB_DONE, value_bits);
    check(!value_bits[2], "CALIB_DONE cleared by the core reset");
    set_channels(0, 4, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    begin_spill();
    wait_ns(20_000.0);
    u_macro.set_rate(0, 4, 0.0);
    drain(40.0);
  endtask

  // DR-1 with calibrated tables in use, so paired hits hold the merge while their two edges
  // are looked up
  task automatic run_calib_dr1();
    bit selected[NUM_CHANNELS];
    longint lost;
    longint duplicated;
    int counted;
    apb_data_t value;
    foreach (selected[c]) selected[c] = c < GROUP_CHANNELS;
    bring_up(16, 40);
    set_channels(0, GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd12);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    clean_traffic();

    // Build tables for group 0 below the histogram's edge rate, then swap them in
    u_macro.set_rate(0, GROUP_CHANNELS, 3.0);
    $display("[%0.0f ns] histograms of N = 12 on the 16 channels of group 0", $realtime / 1000.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_wait_done(selected, 1500.0);
    u_macro.set_rate(0, GROUP_CHANNELS, 0.0);
    read_counter(CNT_CALIB_SKIPS, value);
    check(value == 0, $sformatf("no edge skipped (CALIB_SKIPS %0d)", value));
    wait_ns(3000.0);
    u_timing.begin_spill();
    wait_ns(3000.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[16], $sformatf("group 0 uses its new tables (CALIB_BANK 0x%08h)", value));

    // Queue in-window hits behind 16-channel bursts at the shortest latency
    u_sink.keep_hits = 1;
    wait_ns(1000.0);
    for (int k = 0; k < 40; k++) begin
      u_macro.ring_burst(0, GROUP_CHANNELS, 2.0, 1.5, 10.0);
      for (int h = 0; h < 6; h++) begin
        void'(u_macro.inject($urandom_range(GROUP_CHANNELS - 1),
                             6.0 + 3.0 * h + 2.0 * (real'($urandom_range(99)) / 100.0), 4.0));
      end
      wait_ns(12.0 * TickNs);
      u_timing.trigger();
      wait_ns(1500.0 + $urandom_range(500));
    end
    drain(20.0);
    count_hits(0, u_sink.events.size(), 16, lost, duplicated, counted);
    check(counted == 40, $sformatf("%0d events counted", counted));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit once in its event with tables in use (%0d missing, %0d repeated)",
                    lost, duplicated));
  endtask

  // one channel's table into a bank over the window, entry i holding i * 16 + offset
  task automatic calib_load_table(int channel, int bank, int offset);
    calib_addr_reg_t address;
    address = '0;
    address.bank = bank[0];
    address.channel = channel_t'(channel);
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    for (int i = 0; i < CalibCodes; i++) u_apb.write_ok(ADDR_CALIB_DATA, apb_data_t'(i * 16 + offset));
  endtask

  // key tick of a collected hit, -1 when its trigger is unknown
  function automatic longint calib_hit_key(int index, int latency);
    int trigger;
    trigger = find_trigger(calib_hits[index].number);
    if (trigger < 0) return -1;
    return period_at(u_timing.sent[trigger].sampled) - longint'(latency) +
        longint'(calib_hits[index].rel_coarse);
  endfunction

  // Paired pulses taking the group's channels in turn, one every spacing ticks. Steady
  // pulses fill the histogram near its rate of one edge every other core cycle without the
  // bursts of Poisson traffic. The stop flag is a module variable for the reason given in
  // calib_resolution.
  bit calib_feed_stop;

  task automatic calib_feed(int group, real spacing);
    calib_feed_stop = 1'b0;
    fork
      begin
        int turn;
        turn = 0;
        while (!calib_feed_stop) begin
          void'(u_macro.inject(group * GROUP_CHANNELS + turn % GROUP_CHANNELS, 4.0 + 0.9 * uniform_real(),
                               3.0 + 2.0 * uniform_real()));
          turn++;
          wait_ns(spacing * TickNs);
        end
      end
    join_none
  endtask

  task automatic calib_wait_period(longint period);
    while (u_macro.period < period) @(negedge clk_core_i);
  endtask

  // Two begin-of-spill messages a few core cycles apart once every channel of group 0 is
  // done. Old tables are loaded over the window, so hits keyed before the first message show
  // entries of the form i * 16 + 3, and the histograms' tables follow from it on.
  task automatic run_calib_swap_twice();
    bit selected[NUM_CHANNELS];
    bit done_bits[NUM_CHANNELS];
    apb_data_t value;
    apb_data_t swaps_before;
    longint first_bos;
    longint second_bos;
    longint start_period;
    longint key;
    longint uncertain_before;
    longint calibrated_before;
    int gap;
    int still_done;
    int before_total;
    int before_old;
    int between_total;
    int between_new;
    int after_total;
    int after_new;

    if (!$value$plusargs("bos_gap=%d", gap)) gap = 1;
    foreach (selected[c]) selected[c] = c < GROUP_CHANNELS;
    bring_up(2000, 1990);
    set_channels(0, GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    u_apb.write_ok(ADDR_CALIB_HITS, 32'd12);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    start_run();
    clean_traffic();

    // old tables over the window, swapped in
    $display("[%0.0f ns] old tables loaded into bank 1 of group 0", $realtime / 1000.0);
    for (int c = 0; c < GROUP_CHANNELS; c++) calib_load_table(c, 1, 3);
    wait_ns(500.0);
    begin_spill();
    wait_ns(3000.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[0] && value[16], $sformatf("group 0 uses the loaded tables (CALIB_BANK 0x%08h)", value));

    // new tables from histograms of every channel of group 0
    $display("[%0.0f ns] histograms of N = 12 on the 16 channels of group 0", $realtime / 1000.0);
    calib_mask_write(ADDR_CALIB_START, selected);
    calib_feed(0, 8.5);
    calib_wait_done(selected, 1000.0, 5.0);
    calib_feed_stop = 1'b1;
    read_counter(CNT_CALIB_SKIPS, value);
    check(value == 0, $sformatf("no edge skipped (CALIB_SKIPS %0d)", value));
    wait_ns(3000.0);
    read_counter(CNT_CALIB_SWAPS, swaps_before);
    uncertain_before = u_checker.model.calib.hits_uncertain;
    calibrated_before = u_checker.model.calib.hits_calibrated;

    // pulses on every channel, two rising in each tick around the messages
    calib_hits.delete();
    calib_collect = 1'b1;
    u_macro.set_rate(0, GROUP_CHANNELS, 1.0);
    wait_ns(2000.0);
    @(negedge clk_core_i);
    start_period = u_macro.period;
    for (int j = 0; j < 6; j++) begin
      for (int s = 0; s < GROUP_CHANNELS; s++)
        void'(u_macro.inject(s, 6.0 + 8.0 * j + 0.5 * s + 0.45 * uniform_real(), 3.0 + 2.0 * uniform_real()));
    end

    // the messages, gap core cycles apart, near the middle of the pulses
    calib_wait_period(start_period + 26);
    u_timing.begin_spill();
    repeat (gap) @(negedge clk_core_i);
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    first_bos = period_at(u_timing.spill_log[$-1].sampled);
    second_bos = period_at(u_timing.spill_log[$].sampled);
    $display("[%0.0f ns] begin-of-spill messages at periods %0d and %0d", $realtime / 1000.0,
             first_bos, second_bos);
    check(second_bos - first_bos == 2 * gap,
          $sformatf("messages %0d core cycles apart", (second_bos - first_bos) / 2));
    calib_mask_read(ADDR_CALIB_DONE, done_bits);
    still_done = 0;
    foreach (selected[c]) still_done += selected[c] && done_bits[c];
    check(still_done == 0, $sformatf("CALIB_DONE clear on group 0 after the messages (%0d set)", still_done));

    // windows from 995 ticks before the first message to 2,985 ticks after it
    calib_wait_period(first_bos - 995 + 2000 - 3);
    u_timing.trigger();
    calib_wait_period(first_bos + 995 + 2000 - 3);
    u_timing.trigger();
    wait_ns(2000.0);
    u_macro.set_rate(0, GROUP_CHANNELS, 0.0);
    drain(40.0);
    calib_collect = 1'b0;

    read_counter(CNT_CALIB_SWAPS, value);
    check(value == swaps_before + 1, $sformatf("CALIB_SWAPS up by %0d", value - swaps_before));
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(!value[0] && value[16], $sformatf("group 0 on bank 0 with valid tables (CALIB_BANK 0x%08h)", value));

    // hits keyed before the first message use the old tables, the rest the new ones
    before_total = 0;
    before_old = 0;
    between_total = 0;
    between_new = 0;
    after_total = 0;
    after_new = 0;
    foreach (calib_hits[h]) begin
      key = calib_hit_key(h, 2000);
      if (key < 0 || calib_hits[h].channel >= GROUP_CHANNELS) continue;
      if (key < first_bos) begin
        before_total++;
        before_old += calib_hits[h].fine % 16 == 3;
      end else if (key < second_bos) begin
        between_total++;
        between_new += calib_hits[h].fine % 16 != 3;
      end else begin
        after_total++;
        after_new += calib_hits[h].fine % 16 != 3;
      end
    end
    $display("  hits keyed before the first message %0d (%0d on old tables), between %0d (%0d off them), after the second %0d (%0d off them)",
             before_total, before_old, between_total, between_new, after_total, after_new);
    check(before_total > 20 && before_old == before_total, "hits keyed before the first message use the old tables");
    check(between_total > 0, "hits keyed between the two messages");
    check(after_total > 20 && after_new > after_total / 2, "hits keyed after the second message use the new tables");
    check(u_checker.model.calib.hits_uncertain == uncertain_before,
          $sformatf("the model decides every hit (%0d uncertain)", u_checker.model.calib.hits_uncertain - uncertain_before));
    check(u_checker.model.calib.hits_calibrated > calibrated_before + 40,
          $sformatf("%0d calibrated hits compared with the model", u_checker.model.calib.hits_calibrated - calibrated_before));
  endtask

  // Five configuration copies 276 ticks apart while a leading edge on channel 0 stays open
  // for the 1,023-tick orphan timeout with 75 hits of group 0 queued behind it. CALIB_ENABLE
  // alternates 1, 0, 1, 0, 1, so the fourth copy folds into the fifth in group 0 alone.
  task automatic run_calib_fold_long();
    localparam int Copies = 5;
    localparam longint Spacing = 276;
    apb_data_t value;
    apb_data_t folds_before;
    longint rise;
    longint copies[Copies];
    longint key;
    longint sure_before;
    longint maybe_before;
    longint uncertain_before;
    int interval;
    int group;
    int total[2][Copies+1];
    int calibrated[2][Copies+1];
    bit expect_calibrated[2][Copies+1];

    bring_up(2000, 1990, 2047, 1023);
    set_channels(0, GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    set_channels(GROUP_CHANNELS, 2, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();

    // tables over the window in groups 0 and 1, swapped in, CALIB_ENABLE still 0
    for (int c = 0; c < GROUP_CHANNELS + 2; c++) calib_load_table(c, 1, 3);
    wait_ns(500.0);
    begin_spill();
    wait_ns(5000.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[0] && value[1] && value[16] && value[17],
          $sformatf("groups 0 and 1 use the loaded tables (CALIB_BANK 0x%08h)", value));
    read_counter(CNT_CALIB_FOLDS, folds_before);
    u_apb.read_ok(ADDR_STICKY, value);
    check(!value[15], "calib_fold clear before the copies");
    sure_before = u_checker.model.calib.folds_sure;
    maybe_before = u_checker.model.calib.folds_maybe;
    uncertain_before = u_checker.model.calib.hits_uncertain;
    calib_hits.delete();
    calib_collect = 1'b1;

    // the long pulse, the hits queued behind it, and hits between and after the copies
    @(negedge clk_core_i);
    rise = u_macro.period + 10;
    void'(u_macro.inject(0, 10.3, 1500.0 * TickNs));
    for (int j = 0; j < 5; j++) begin
      for (int s = 1; s < GROUP_CHANNELS; s++)
        void'(u_macro.inject(s, 13.0 + 6.0 * j + 0.35 * s + 0.3 * uniform_real(), 2.5 + 2.0 * uniform_real()));
    end
    for (int s = 1; s < 6; s++) begin
      void'(u_macro.inject(s, 130.0 + 10.0 * s + uniform_real(), 3.0));
      void'(u_macro.inject(s + 5, 410.0 + 10.0 * s + uniform_real(), 3.0));
      void'(u_macro.inject(s + 10, 690.0 + 10.0 * s + uniform_real(), 3.0));
    end
    for (int s = 1; s < GROUP_CHANNELS; s++) begin
      void'(u_macro.inject(s, 910.0 + 9.0 * s + uniform_real(), 3.0));
      void'(u_macro.inject(s, 1510.0 + 8.0 * s + uniform_real(), 3.0));
    end
    for (int k = 0; k <= Copies; k++) begin
      for (int s = 0; s < 2; s++)
        void'(u_macro.inject(GROUP_CHANNELS + s, 40.0 + Spacing * k - 110.0 + 20.0 * s + uniform_real(), 3.0));
    end

    // the copies, each at a begin-of-spill
    for (int k = 0; k < Copies; k++) begin
      u_apb.write_ok(ADDR_CALIB_ENABLE, (k % 2 == 0) ? 32'd1 : 32'd0);
      calib_wait_period(rise + 42 + Spacing * k);
      u_timing.begin_spill();
      while (u_timing.pending() > 0) wait_core(1);
      wait_core(1);
      copies[k] = period_at(u_timing.spill_log[$].sampled);
      $display("[%0.0f ns] copy %0d at period %0d, %0d ticks after the leading edge, CALIB_ENABLE %0d",
               $realtime / 1000.0, k + 1, copies[k], copies[k] - rise, k % 2 == 0);
    end

    // one window over all of it
    calib_wait_period(rise - 100 + 2000 - 3);
    u_timing.trigger();
    drain(40.0);
    calib_collect = 1'b0;

    read_counter(CNT_CALIB_FOLDS, value);
    check(value == folds_before + 1, $sformatf("CALIB_FOLDS up by %0d, one fold in group 0", value - folds_before));
    check(u_checker.model.calib.folds_sure - sure_before == 1 && u_checker.model.calib.folds_maybe == maybe_before,
          $sformatf("the model is sure of %0d fold, unsure of %0d", u_checker.model.calib.folds_sure - sure_before,
                    u_checker.model.calib.folds_maybe - maybe_before));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[15], $sformatf("calib_fold set (STICKY 0x%08h)", value));
    read_counter(CNT_QUEUE_LOSSES, value);
    check(value == 0, $sformatf("no hit lost behind the open edge (QUEUE_LOSSES %0d)", value));

    // Group 0 keys between the fourth and fifth copy keep the third copy's CALIB_ENABLE of
    // 1, group 1 takes the fourth copy's 0 there.
    foreach (total[g, i]) begin
      total[g][i] = 0;
      calibrated[g][i] = 0;
      expect_calibrated[g][i] = i % 2 == 1;
    end
    expect_calibrated[0][4] = 1'b1;
    foreach (calib_hits[h]) begin
      key = calib_hit_key(h, 2000);
      group = calib_hits[h].channel / GROUP_CHANNELS;
      if (key < 0 || group > 1 || (group == 0 && calib_hits[h].channel == 0)) continue;
      interval = 0;
      for (int k = 0; k < Copies; k++) if (key >= copies[k]) interval = k + 1;
      total[group][interval]++;
      calibrated[group][interval] += calib_hits[h].fine % 16 == 3;
    end
    for (int g = 0; g < 2; g++) begin
      for (int i = 0; i <= Copies; i++) begin
        $display("  group %0d, keys %s: %0d hits, %0d calibrated", g,
                 i == 0 ? "before the copies" : $sformatf("from copy %0d", i), total[g][i], calibrated[g][i]);
      end
    end
    check(total[0][4] >= 10 && calibrated[0][4] == total[0][4],
          "group 0 keys between the fourth and fifth copy keep CALIB_ENABLE of the third");
    check(total[1][4] >= 2 && calibrated[1][4] == 0, "group 1 keys there take the fourth copy's CALIB_ENABLE");
    for (int g = 0; g < 2; g++) begin
      for (int i = 0; i <= Copies; i++) begin
        if (i == 4 || total[g][i] == 0) continue;
        check(calibrated[g][i] == (expect_calibrated[g][i] ? total[g][i] : 0),
              $sformatf("group %0d keys %s follow their copy", g, i == 0 ? "before the copies" : $sformatf("from copy %0d", i)));
      end
    end
    check(u_checker.model.calib.hits_uncertain == uncertain_before,
          $sformatf("the model decides every hit (%0d uncertain)", u_checker.model.calib.hits_uncertain - uncertain_before));
  endtask

  task automatic dispatch_calib(input string name, output bit found);
    found = 1'b1;
    case (name)
      "calib_target": run_calib_target();
      "calib_code_density": run_calib_code_density();
      "calib_rated": run_calib_rated();
      "calib_window": run_calib_window();
      "calib_resolution": run_calib_resolution();
      "calib_resets": run_calib_resets();
      "calib_dr1": run_calib_dr1();
      "calib_swap_twice": run_calib_swap_twice();
      "calib_fold_long": run_calib_fold_long();
      default: found = 1'b0;
    endcase
  endtask
