// Discriminator and tap-latch macro models

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_macro
  import rbt_pkg::*;
(
    input  logic                          clk_fast_i,
    input  tap_cycle_t                    coarse_tag_i,
    output logic       [NUM_CHANNELS-1:0] tap_valid_o,
    output snapshot_t  [NUM_CHANNELS-1:0] tap_snapshot_o,
    output tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle_o
);

  import rbt_ref_walk_pkg::*;

  localparam real FastPeriodNs = 1.6075;
  localparam real Forever = 1.0e15;

  // discriminator pulse, times in ticks from the first period
  typedef struct {
    real rise;
    real fall;
  } pulse_t;

  // snapshot waiting for delivery
  typedef struct {
    longint     period;
    snapshot_t  taps;
    tap_cycle_t tag;
  } snapshot_entry_t;

  // rising edge as delivered, for loss and duplication counts
  typedef struct {
    longint   period;
    channel_t channel;
  } rise_entry_t;

  // pulse with amplitude and walk, times in ticks from the first period
  typedef struct {
    channel_t channel;
    real      truth;
    real      rise;
    real      fall;
    real      amplitude;
  } walk_record_t;

  // discriminator settings
  real              rate_mhz         [NUM_CHANNELS];
  real              width_min_ns;
  real              width_max_ns;
  real              long_width_ns;
  int unsigned      long_width_ppm;
  real              gap_min_ns;

  // macro settings
  real              jitter_bins;
  int unsigned      bubble_ppm;
  int unsigned      delay_max;
  bit               avoid_last_bin;
  bit               log_rises;

  // pulse amplitudes with walk, off unless +walk_pulses
  bit               walk_pulses;
  bit               walk_log_on;
  ref_walk_pulse_t  walk_pulse;

  // macro state
  real              tap_offset       [NUM_CHANNELS] [TAPS];
  pulse_t           pulses           [NUM_CHANNELS] [$];
  real              next_poisson     [NUM_CHANNELS];
  snapshot_entry_t  pending          [NUM_CHANNELS] [$];
  longint           last_delivery    [NUM_CHANNELS];
  logic             last_level       [NUM_CHANNELS];
  logic             decode_level     [NUM_CHANNELS];
  longint           period;
  realtime          first_edge;
  coarse_t          coarse_now;

  // statistics
  longint unsigned  snapshots;
  longint unsigned  two_edge_snapshots;
  longint unsigned  bubbles;
  longint unsigned  pulses_made;
  rise_entry_t      rise_log         [$];
  longint unsigned  walk_pulses_made;
  walk_record_t     walk_log         [$];

  // uniform draw in [0, 1)
  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  // exponential draw with the given mean
  function automatic real exponential(real mean);
    return -mean * $ln(1.0 - uniform());
  endfunction

  // draw per-channel bin widths and place the taps at the bin ends
  task automatic draw_bins(real error);
    real width[TAPS];
    real total;
    real boundary;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      total = 0.0;
      for (int i = 0; i < TAPS; i++) begin
        width[i] = 1.0 + error * (2.0 * uniform() - 1.0);
        total += width[i];
      end
      boundary = 0.0;
      for (int i = 0; i < TAPS; i++) begin
        boundary += width[i] / total;
        tap_offset[c][i] = boundary;
      end
      tap_offset[c][TAPS-1] = 1.0;
    end
  endtask

  // move an edge out of the last bin, where only tap 31 would see it
  function automatic real clear_last_bin(int c, real moment);
    real whole;
    whole = real'(longint'(moment - 0.5));
    if (moment - whole > tap_offset[c][TAPS-2] - 0.2 / TAPS) begin
      return whole + tap_offset[c][TAPS-2] - 0.2 / TAPS;
    end
    return moment;
  endfunction

  // add one pulse; refused when it touches a pulse already queued
  function automatic bit add_pulse(int c, real rise, real fall);
    int position;
    if (avoid_last_bin) begin
      rise = clear_last_bin(c, rise);
      fall = clear_last_bin(c, fall);
      if (fall <= rise) return 0;
    end
    position = pulses[c].size();
    while (position > 0 && pulses[c][position-1].rise > rise) position--;
    if (position > 0 && pulses[c][position-1].fall >= rise) return 0;
    if (position < pulses[c].size() && pulses[c][position].rise <= fall) return 0;
    pulses[c].insert(position, '{rise: rise, fall: fall});
    pulses_made++;
    return 1;
  endfunction

  // directed pulse starting a given number of ticks from now, width in ns (0: never ends)
  function automatic bit inject(int c, real delay_ticks, real width_ns);
    real rise;
    rise = real'(period) + delay_ticks;
    return add_pulse(c, rise, (width_ns <= 0.0) ? Forever : rise + width_ns / FastPeriodNs);
  endfunction

  // pulse of a given amplitude at a true time, its edges placed by the walk curve; an
  // amplitude of 0 draws one from the spectrum
  function automatic bit add_walk_pulse(int c, real truth, real amplitude, bit keep_gap);
    real rise;
    real fall;
    if (amplitude <= 0.0) amplitude = rbt_ref_walk::draw_amplitude(walk_pulse);
    rise = truth + rbt_ref_walk::lead_ns(walk_pulse, amplitude) / FastPeriodNs;
    fall = truth + rbt_ref_walk::trail_ns(walk_pulse, amplitude) / FastPeriodNs;
    if (keep_gap && pulses[c].size() != 0 &&
        pulses[c][$].fall + gap_min_ns / FastPeriodNs > rise) begin
      return 0;
    end
    if (!add_pulse(c, rise, fall)) return 0;
    walk_pulses_made++;

    // log the edges where add_pulse placed them
    if (walk_log_on) begin
      if (avoid_last_bin) begin
        rise = clear_last_bin(c, rise);
        fall = clear_last_bin(c, fall);
      end
      walk_log.push_back('{channel: channel_t'(c), truth: truth, rise: rise, fall: fall,
                           amplitude: amplitude});
    end
    return 1;
  endfunction

  // directed pulse of a given amplitude, true time a number of ticks from now
  function automatic bit inject_walk(int c, real delay_ticks, real amplitude);
    return add_walk_pulse(c, real'(period) + delay_ticks, amplitude, 1'b0);
  endfunction

  // a burst on a set of channels within a few bins, as a Cherenkov ring gives
  task automatic ring_burst(int first, int count, real delay_ticks, real spread_ticks,
                            real width_ns);
    bit unused;
    for (int k = 0; k < count; k++) begin
      unused = inject((first + k) % NUM_CHANNELS, delay_ticks + spread_ticks * uniform(),
                      width_ns * (0.5 + uniform()));
    end
  endtask

  // set one Poisson rate on a range of channels
  task automatic set_rate(int first, int count, real mhz);
    for (int c = first; c < first + count; c++) begin
      rate_mhz[c] = mhz;
      next_poisson[c] = real'(period) + 2.0 + exponential(1.0e3 / mhz / FastPeriodNs);
    end
  endtask

  // draw the Poisson pulses of the next few periods
  function automatic void discriminate(int c);
    real width;
    bit  unused;
    if (rate_mhz[c] <= 0.0) return;
    while (next_poisson[c] < real'(period) + 4.0) begin
      if (walk_pulses) begin
        unused = add_walk_pulse(c, next_poisson[c], 0.0, 1'b1);
        next_poisson[c] += exponential(1.0e3 / rate_mhz[c] / FastPeriodNs);
        continue;
      end
      width = width_min_ns + (width_max_ns - width_min_ns) * uniform();
      if (long_width_ppm != 0 && $urandom_range(999_999) < long_width_ppm) width = long_width_ns;
      if (pulses[c].size() == 0 ||
          pulses[c][$].fall + gap_min_ns / FastPeriodNs <= next_poisson[c]) begin
        unused = add_pulse(c, next_poisson[c], next_poisson[c] + width / FastPeriodNs);
      end
      next_poisson[c] += exponential(1.0e3 / rate_mhz[c] / FastPeriodNs);
    end
  endfunction

  // follow the decode rule's tracked level; true when the snapshot holds a rising edge
  function automatic bit decode_rises(int c, snapshot_t taps);
    logic end_level;
    end_level = (taps[29] + taps[30] + taps[31]) >= 2;
    if (end_level != decode_level[c]) begin
      decode_level[c] = end_level;
      return end_level;
    end
    for (int i = 0; i < TAPS - 1; i++) begin
      if (taps[i] != decode_level[c] && taps[i+1] != decode_level[c]) return 1;
    end

    // a change seen by tap 31 alone is an edge in the last bin
    if (taps[TAPS-1] != decode_level[c]) begin
      decode_level[c] = taps[TAPS-1];
      return decode_level[c];
    end
    return 0;
  endfunction

  // sample one channel over period p and queue a snapshot when the input moved
  function automatic void sample(int c, longint p, tap_cycle_t tag);
    real       start;
    real       time_at;
    bit        moved;
    snapshot_t taps;
    int        flip;
    int        transitions;
    int        delay;
    start = real'(p);

    // drop pulses that ended before this period
    while (pulses[c].size() > 0 && pulses[c][0].fall < start) void'(pulses[c].pop_front());

    // look for an edge in the period
    moved = 0;
    for (int j = 0; j < pulses[c].size(); j++) begin
      if (pulses[c][j].rise > start + 1.0) break;
      if (pulses[c][j].rise >= start || pulses[c][j].fall <= start + 1.0) moved = 1;
    end
    if (!moved) return;

    // sample the taps, tap 31 exactly at the period end
    for (int i = 0; i < TAPS; i++) begin
      time_at = tap_offset[c][i];
      if (i < TAPS - 1) begin
        time_at += jitter_bins / TAPS * (2.0 * uniform() - 1.0);
        if (time_at < 0.0) time_at = 0.0;
        if (time_at > 1.0) time_at = 1.0;
      end
      time_at += start;
      taps[i] = 1'b0;
      for (int j = 0; j < pulses[c].size(); j++) begin
        if (pulses[c][j].rise > start + 1.0) break;
        if (pulses[c][j].rise <= time_at && time_at < pulses[c][j].fall) taps[i] = 1'b1;
      end
    end
    if (taps == {TAPS{last_level[c]}}) return;

    // count snapshots that hold a pulse or a gap
    transitions = 0;
    for (int i = 1; i < TAPS; i++) if (taps[i] != taps[i-1]) transitions++;
    if (taps[0] != last_level[c]) transitions++;
    if (transitions >= 2) two_edge_snapshots++;
    last_level[c] = taps[TAPS-1];

    // flip an isolated tap now and then
    if (bubble_ppm != 0 && $urandom_range(999_999) < bubble_ppm) begin
      flip = $urandom_range(TAPS - 1);
      if ((flip == 0 || taps[flip-1] == taps[flip]) &&
          (flip == TAPS - 1 || taps[flip+1] == taps[flip])) begin
        taps[flip] = !taps[flip];
        bubbles++;
      end
    end

    // log each rising edge as the decode rule places it
    if (log_rises && decode_rises(c, taps)) rise_log.push_back('{period: p, channel: channel_t'(c)});

    // deliver one to eight cycles later, in period order
    delay = $urandom_range(delay_max, 1);
    pending[c].push_back('{
        period: (p + longint'(delay) > last_delivery[c]) ? p + longint'(delay) :
            last_delivery[c] + 1,
        taps: taps,
        tag: tag
    });
    last_delivery[c] = pending[c][$].period;
    snapshots++;
  endfunction

  // defaults
  initial begin
    period = -1;
    coarse_now = '0;
    width_min_ns = 3.0;
    width_max_ns = 20.0;
    long_width_ns = 0.0;
    long_width_ppm = 0;
    gap_min_ns = 3.0;
    jitter_bins = 0.1;
    bubble_ppm = 0;
    delay_max = MAX_TAP_DELAY;
    avoid_last_bin = $test$plusargs("avoid_last_bin");
    log_rises = 0;
    walk_pulses = $test$plusargs("walk_pulses");
    walk_log_on = 0;
    walk_pulse = rbt_ref_walk::default_pulse();
    walk_pulses_made = 0;
    snapshots = 0;
    two_edge_snapshots = 0;
    bubbles = 0;
    pulses_made = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      rate_mhz[c] = 0.0;
      next_poisson[c] = 0.0;
      last_delivery[c] = -1;
      last_level[c] = 1'b0;
      decode_level[c] = 1'b0;
    end
    draw_bins(0.32);
    tap_valid_o = '0;
    tap_snapshot_o = '0;
    tap_cycle_o = '0;
  end

  // sample the period that ends at this edge, then drive the snapshots due in the next one
  always @(posedge clk_fast_i) begin
    logic [NUM_CHANNELS-1:0] valid;
    snapshot_t [NUM_CHANNELS-1:0] taps;
    tap_cycle_t [NUM_CHANNELS-1:0] cycle;

    // follow coarse_tag_o to rebuild the count of the ending period
    if (period >= 0) begin
      coarse_now = (coarse_tag_i == TAP_CYCLE_W'(coarse_now + 1)) ? coarse_now + 1 :
          coarse_t'(coarse_tag_i);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        discriminate(c);
        sample(c, period, coarse_tag_i);
      end
    end
    if (period < 0) first_edge = $realtime;
    period++;

    valid = '0;
    taps = tap_snapshot_o;
    cycle = tap_cycle_o;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (pending[c].size() > 0 && pending[c][0].period == period) begin
        valid[c] = 1'b1;
        taps[c]  = pending[c][0].taps;
        cycle[c] = pending[c][0].tag;
        void'(pending[c].pop_front());
      end
    end
    tap_valid_o <= valid;
    tap_snapshot_o <= taps;
    tap_cycle_o <= cycle;
  end

endmodule
