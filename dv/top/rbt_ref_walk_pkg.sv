// Reference time-walk correction

// The model counts in int and longint and narrows to word fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds a class of its own name
/* verilator lint_off DECLFILENAME */
// Reserved bits of a window word stay unread
/* verilator lint_off UNUSEDSIGNAL */

package rbt_ref_walk_pkg;

  // Correction arithmetic
  localparam int REF_WALK_SEGMENTS = 32;
  localparam int REF_WALK_SHIFT_MIN = 4;
  localparam int REF_WALK_SHIFT_MAX = 14;
  localparam int REF_WALK_OFFSET_MAX = 4095;
  localparam int REF_WALK_SLOPE_MIN = -512;
  localparam int REF_WALK_SLOPE_MAX = 511;
  localparam int REF_WALK_CORRECTION_MAX = 4095;
  localparam int REF_WALK_TOT_MAX = (1 << 19) - 1;
  localparam int REF_WALK_KIND_PAIRED = 2;
  localparam longint REF_WALK_REACH = 8;
  localparam int REF_WALK_ENTRY_BITS = 22;

  // Time base
  localparam longint REF_WALK_FINE_PER_TICK = 512;
  localparam longint REF_WALK_COUNTER_TICKS = 65536;
  localparam longint REF_WALK_COUNTER_FINE = REF_WALK_COUNTER_TICKS * REF_WALK_FINE_PER_TICK;
  localparam longint REF_WALK_BUCKET_TICKS = 64;
  localparam longint REF_WALK_BUCKETS = REF_WALK_COUNTER_TICKS / REF_WALK_BUCKET_TICKS;
  localparam real REF_WALK_TICK_NS = 1.6075;

  // Begin-of-spill tick when no clamp is armed
  localparam longint REF_WALK_NO_SPILL = -(64'sd1 <<< 62);

  // Quadrature points and histogram bins of the spread figures
  localparam int REF_WALK_SPREAD_POINTS = 20000;
  localparam int REF_WALK_SPREAD_BINS = 4096;

  typedef struct {
    int offset;
    int slope;
  } ref_walk_entry_t;

  typedef ref_walk_entry_t ref_walk_table_t[REF_WALK_SEGMENTS];

  typedef struct {
    int segment;
    int position;
  } ref_walk_place_t;

  // Outcome for one hit: corrected is coarse * 512 + fine - correction in the key's own count
  typedef struct {
    longint corrected;
    int     correction;
    bit     marked;
  } ref_walk_result_t;

  // Discriminator pulse: linear rise to the peak, exponential fall after it, amplitudes in
  // units of the threshold drawn from a Moyal (Landau-like) spectrum cut to [low, high]
  typedef struct {
    real rise_ns;
    real decay_ns;
    real threshold;
    real most_probable;
    real spectrum_width;
    real amplitude_low;
    real amplitude_high;
  } ref_walk_pulse_t;

  // Spread of leading edges against true pulse times, in ps
  typedef struct {
    real mean_before_ps;
    real rms_before_ps;
    real width_before_ps;
    real span_before_ps;
    real mean_after_ps;
    real rms_after_ps;
    real width_after_ps;
    real span_after_ps;
  } ref_walk_spread_t;

  class rbt_ref_walk;

    static function longint wrap(longint value, longint modulus);
      longint rest;
      rest = value % modulus;
      return (rest < 0) ? rest + modulus : rest;
    endfunction

    // Segment and position of a ToT
    static function ref_walk_place_t place(int tot, int shift);
      ref_walk_place_t result;
      if (tot < 0) tot = 0;
      result.segment  = tot >> shift;
      result.position = tot & ((1 << shift) - 1);
      if (result.segment >= REF_WALK_SEGMENTS) begin
        result.segment  = REF_WALK_SEGMENTS - 1;
        result.position = (1 << shift) - 1;
      end
      return result;
    endfunction

    static function int entry_correction(ref_walk_entry_t entry, int position, int shift);
      longint sum;
      sum = longint'(entry.offset) + ((longint'(entry.slope) * longint'(position)) >>> shift);
      if (sum < 0) return 0;
      if (sum > REF_WALK_CORRECTION_MAX) return REF_WALK_CORRECTION_MAX;
      return int'(sum);
    endfunction

    static function int correction(ref_walk_table_t entries, int tot, int shift);
      ref_walk_place_t where;
      where = place(tot, shift);
      return entry_correction(entries[where.segment], where.position, shift);
    endfunction

    // Entry from its 22-bit word: offset in 11:0, signed slope in 21:12
    static function ref_walk_entry_t entry_of_word(logic [31:0] word);
      ref_walk_entry_t entry;
      entry.offset = int'(word[11:0]);
      entry.slope  = int'($signed(word[21:12]));
      return entry;
    endfunction

    static function logic [31:0] word_of_entry(ref_walk_entry_t entry);
      logic [31:0] word;
      word = '0;
      word[11:0]  = entry.offset[11:0];
      word[21:12] = entry.slope[9:0];
      return word;
    endfunction

    // Walk of one hit. spill_tick is the T of the last begin-of-spill that took effect for
    // the hit's key, or REF_WALK_NO_SPILL, in the key's own count: both unwrapped, or both
    // modulo 2^16. A hit keyed in [T, T + REACH) keeps its corrected time at or after T.
    static function ref_walk_result_t apply(longint key, int fine, int kind, int tot, bit enabled,
                                            bit table_valid, ref_walk_table_t entries, int shift,
                                            longint spill_tick);
      ref_walk_result_t result;
      longint since;
      longint limit;
      result.marked = (kind == REF_WALK_KIND_PAIRED) && enabled && table_valid;
      result.correction = result.marked ? correction(entries, tot, shift) : 0;

      // clamp at the begin-of-spill
      if (result.marked && spill_tick != REF_WALK_NO_SPILL) begin
        since = key - spill_tick;
        if (since < 0) since += REF_WALK_COUNTER_TICKS;
        if (since >= 0 && since < REF_WALK_REACH) begin
          limit = since * REF_WALK_FINE_PER_TICK + longint'(fine);
          if (longint'(result.correction) > limit) result.correction = int'(limit);
        end
      end

      result.corrected = key * REF_WALK_FINE_PER_TICK + longint'(fine) -
          longint'(result.correction);
      return result;
    endfunction

    // Corrected time as the counter holds it, in fine units
    static function longint counter_time(longint corrected);
      return wrap(corrected, REF_WALK_COUNTER_FINE);
    endfunction

    static function longint coarse_of(longint corrected);
      return wrap(corrected, REF_WALK_COUNTER_FINE) / REF_WALK_FINE_PER_TICK;
    endfunction

    // Membership of a window or frame on corrected time
    static function bit in_window(longint corrected, longint start, longint window);
      return wrap(coarse_of(corrected) - start, REF_WALK_COUNTER_TICKS) < window;
    endfunction

    // Time field of the hit word (bits 38:19), relative to the window start
    static function longint relative(longint corrected, longint start);
      return wrap(corrected - start * REF_WALK_FINE_PER_TICK, REF_WALK_COUNTER_FINE);
    endfunction

    // Time a is before time b
    static function bit precedes(longint a, longint b);
      longint distance;
      distance = wrap(b - a, REF_WALK_COUNTER_TICKS);
      return distance >= 1 && distance <= 32767;
    endfunction

    // The engine stops at the first hit whose raw key is at or after end + REACH
    static function bit stops(longint raw_key, longint start, longint window);
      return !precedes(raw_key, start + window + REF_WALK_REACH);
    endfunction

    // Raw keys that the engine reads for a window
    static function bit scanned(longint raw_key, longint start, longint window);
      return wrap(raw_key - start, REF_WALK_COUNTER_TICKS) < window + REF_WALK_REACH;
    endfunction

    // Buckets of [start, end + REACH) that the loss mask covers
    static function void loss_buckets(longint start, longint window, output longint first,
                                      output longint last);
      first = wrap(start, REF_WALK_COUNTER_TICKS) / REF_WALK_BUCKET_TICKS;
      last = wrap(start + window + REF_WALK_REACH - 1, REF_WALK_COUNTER_TICKS) /
          REF_WALK_BUCKET_TICKS;
    endfunction

    static function bit loss_flags(longint loss_key, longint start, longint window);
      longint first;
      longint last;
      longint bucket;
      loss_buckets(start, window, first, last);
      bucket = wrap(loss_key, REF_WALK_COUNTER_TICKS) / REF_WALK_BUCKET_TICKS;
      return wrap(bucket - first, REF_WALK_BUCKETS) <= wrap(last - first, REF_WALK_BUCKETS);
    endfunction

    // Pulse shape used by the discriminator model
    static function ref_walk_pulse_t default_pulse();
      ref_walk_pulse_t pulse;
      pulse.rise_ns = 4.0;
      pulse.decay_ns = 6.0;
      pulse.threshold = 1.0;
      pulse.most_probable = 4.0;
      pulse.spectrum_width = 1.0;
      pulse.amplitude_low = 1.5;
      pulse.amplitude_high = 40.0;
      return pulse;
    endfunction

    // Leading edge after the true time, ns
    static function real lead_ns(ref_walk_pulse_t pulse, real amplitude);
      return pulse.rise_ns * pulse.threshold / amplitude;
    endfunction

    // Trailing edge after the true time, ns
    static function real trail_ns(ref_walk_pulse_t pulse, real amplitude);
      return pulse.rise_ns + pulse.decay_ns * $ln(amplitude / pulse.threshold);
    endfunction

    static function real tot_ns(ref_walk_pulse_t pulse, real amplitude);
      return trail_ns(pulse, amplitude) - lead_ns(pulse, amplitude);
    endfunction

    // Amplitude whose ToT is the given one, by bisection on the rising ToT curve
    static function real amplitude_of_tot(ref_walk_pulse_t pulse, real tot);
      real low;
      real high;
      real middle;
      low = pulse.threshold;
      if (tot <= 0.0) return low;
      high = 2.0 * pulse.threshold;
      while (tot_ns(pulse, high) < tot && high < 1.0e12) high *= 2.0;
      for (int round = 0; round < 200; round++) begin
        middle = 0.5 * (low + high);
        if (middle <= low || middle >= high) break;
        if (tot_ns(pulse, middle) < tot) low = middle;
        else high = middle;
      end
      return 0.5 * (low + high);
    endfunction

    // Walk in fine units at a ToT in fine units
    static function real walk_fine_at(ref_walk_pulse_t pulse, real tot_fine);
      real amplitude;
      amplitude = amplitude_of_tot(pulse, tot_fine * REF_WALK_TICK_NS / 512.0);
      return lead_ns(pulse, amplitude) / REF_WALK_TICK_NS * 512.0;
    endfunction

    // Spectrum density, not normalized
    static function real density(ref_walk_pulse_t pulse, real amplitude);
      real lambda;
      if (amplitude < pulse.amplitude_low || amplitude > pulse.amplitude_high) return 0.0;
      lambda = (amplitude - pulse.most_probable) / pulse.spectrum_width;
      return $exp(-0.5 * (lambda + $exp(-lambda)));
    endfunction

    // Amplitude draw: exp(-lambda) is chi-square with one degree of freedom
    static function real draw_amplitude(ref_walk_pulse_t pulse);
      real first;
      real second;
      real square;
      real amplitude;
      for (int attempt = 0; attempt < 1000; attempt++) begin
        first = 1.0 - real'($urandom) / 4294967296.0;
        second = real'($urandom) / 4294967296.0;
        square = -2.0 * $ln(first) * $cos(6.283185307179586 * second) *
            $cos(6.283185307179586 * second);
        if (square > 1.0e-300) begin
          amplitude = pulse.most_probable - pulse.spectrum_width * $ln(square);
          if (amplitude >= pulse.amplitude_low && amplitude <= pulse.amplitude_high) begin
            return amplitude;
          end
        end
      end
      return pulse.most_probable;
    endfunction

    // Table from the curve: each segment is the chord between its ends
    static function ref_walk_table_t build_table(ref_walk_pulse_t pulse, int shift);
      ref_walk_table_t entries;
      real start_walk;
      real end_walk;
      int offset;
      int slope;
      for (int s = 0; s < REF_WALK_SEGMENTS; s++) begin
        start_walk = walk_fine_at(pulse, real'(longint'(s) << shift));
        end_walk = walk_fine_at(pulse, real'(longint'(s + 1) << shift));
        offset = int'($floor(start_walk + 0.5));
        slope = int'($floor(end_walk - start_walk + 0.5));
        if (offset < 0) offset = 0;
        if (offset > REF_WALK_OFFSET_MAX) offset = REF_WALK_OFFSET_MAX;
        if (slope < REF_WALK_SLOPE_MIN) slope = REF_WALK_SLOPE_MIN;
        if (slope > REF_WALK_SLOPE_MAX) slope = REF_WALK_SLOPE_MAX;
        entries[s].offset = offset;
        entries[s].slope = slope;
      end
      return entries;
    endfunction

    // ToT in fine units as the TDC would give it without its own quantization
    static function int tot_fine_of(ref_walk_pulse_t pulse, real amplitude);
      real fine;
      fine = $floor(tot_ns(pulse, amplitude) / REF_WALK_TICK_NS * 512.0 + 0.5);
      if (fine < 0.0) return 0;
      if (fine > real'(REF_WALK_TOT_MAX)) return REF_WALK_TOT_MAX;
      return int'(fine);
    endfunction

    // Leading edge minus true time after the correction, ns
    static function real residual_ns(ref_walk_pulse_t pulse, real amplitude,
                                     ref_walk_table_t entries, int shift);
      return lead_ns(pulse, amplitude) -
          real'(correction(entries, tot_fine_of(pulse, amplitude), shift)) * REF_WALK_TICK_NS /
          512.0;
    endfunction

    // Width of the central 99% of a weighted sample, from a histogram over its span
    static function real central_width(real values[], real weights[], real low, real high);
      real counts[REF_WALK_SPREAD_BINS];
      real total;
      real spacing;
      real sum;
      int index;
      int first;
      int last;
      if (high <= low) return 0.0;
      spacing = (high - low) / real'(REF_WALK_SPREAD_BINS);
      foreach (counts[b]) counts[b] = 0.0;
      total = 0.0;
      foreach (values[i]) begin
        index = int'($floor((values[i] - low) / spacing));
        if (index < 0) index = 0;
        if (index >= REF_WALK_SPREAD_BINS) index = REF_WALK_SPREAD_BINS - 1;
        counts[index] += weights[i];
        total += weights[i];
      end
      sum = 0.0;
      first = 0;
      while (first < REF_WALK_SPREAD_BINS - 1 && sum + counts[first] < 0.005 * total) begin
        sum += counts[first];
        first++;
      end
      sum = 0.0;
      last = REF_WALK_SPREAD_BINS - 1;
      while (last > 0 && sum + counts[last] < 0.005 * total) begin
        sum += counts[last];
        last--;
      end
      return (last >= first) ? real'(last - first + 1) * spacing : 0.0;
    endfunction

    // Spread over the spectrum by quadrature at the midpoints of equal amplitude steps.
    // mean, RMS about the mean, width of the central 99% and span over the cut spectrum.
    static function ref_walk_spread_t spread(ref_walk_pulse_t pulse, ref_walk_table_t entries,
                                             int shift);
      ref_walk_spread_t result;
      real before_ns[];
      real after_ns[];
      real weights[];
      real spacing;
      real amplitude;
      real total;
      real sum_before;
      real sum_after;
      real square_before;
      real square_after;
      real low_before;
      real high_before;
      real low_after;
      real high_after;
      before_ns = new[REF_WALK_SPREAD_POINTS];
      after_ns = new[REF_WALK_SPREAD_POINTS];
      weights = new[REF_WALK_SPREAD_POINTS];

      // sample the spectrum
      spacing = (pulse.amplitude_high - pulse.amplitude_low) / real'(REF_WALK_SPREAD_POINTS);
      total = 0.0;
      sum_before = 0.0;
      sum_after = 0.0;
      low_before = 1.0e30;
      high_before = -1.0e30;
      low_after = 1.0e30;
      high_after = -1.0e30;
      for (int i = 0; i < REF_WALK_SPREAD_POINTS; i++) begin
        amplitude = pulse.amplitude_low + (real'(i) + 0.5) * spacing;
        weights[i] = density(pulse, amplitude);
        before_ns[i] = lead_ns(pulse, amplitude);
        after_ns[i] = residual_ns(pulse, amplitude, entries, shift);
        total += weights[i];
        sum_before += weights[i] * before_ns[i];
        sum_after += weights[i] * after_ns[i];
        if (before_ns[i] < low_before) low_before = before_ns[i];
        if (before_ns[i] > high_before) high_before = before_ns[i];
        if (after_ns[i] < low_after) low_after = after_ns[i];
        if (after_ns[i] > high_after) high_after = after_ns[i];
      end
      result.mean_before_ps = 1000.0 * sum_before / total;
      result.mean_after_ps = 1000.0 * sum_after / total;

      // moments about the mean
      square_before = 0.0;
      square_after = 0.0;
      for (int i = 0; i < REF_WALK_SPREAD_POINTS; i++) begin
        square_before += weights[i] * (1000.0 * before_ns[i] - result.mean_before_ps) ** 2;
        square_after += weights[i] * (1000.0 * after_ns[i] - result.mean_after_ps) ** 2;
      end
      result.rms_before_ps = $sqrt(square_before / total);
      result.rms_after_ps = $sqrt(square_after / total);

      // widths
      result.width_before_ps = 1000.0 * central_width(before_ns, weights, low_before, high_before);
      result.width_after_ps = 1000.0 * central_width(after_ns, weights, low_after, high_after);
      result.span_before_ps = 1000.0 * (high_before - low_before);
      result.span_after_ps = 1000.0 * (high_after - low_after);
      return result;
    endfunction

  endclass

endpackage
