// Calibration unit testbench

`timescale 1ps / 1fs

// The model keeps its state in blocking assignments inside the clocked monitor, and counts in
// int and longint before narrowing to port fields.
// verilator lint_off BLKSEQ
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

// Error agent bound into the unit's RAM wrappers
module tb_rbt_calib_ram_agent #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i
);

  int unsigned id;
  int unsigned serial;

  initial begin
    id = tb_rbt_calib.ram_paths.size();
    tb_rbt_calib.ram_paths.push_back($sformatf("%m"));
    tb_rbt_calib.ram_depths.push_back(DEPTH);
    tb_rbt_calib.ram_widths.push_back(WIDTH);
    serial = 0;
  end

  // flip one or two bits in every word or in one word, away from the clock edge
  always @(negedge clk_i) begin
    int unsigned first;
    if (tb_rbt_calib.upset_serial != serial) begin
      serial = tb_rbt_calib.upset_serial;
      if (tb_rbt_calib.upset_ram && tb_rbt_calib.upset_target == id) begin
        for (int unsigned address = 0; address < DEPTH; address++) begin
          if (tb_rbt_calib.upset_one_word && address != tb_rbt_calib.upset_address) continue;
          first = tb_rbt_calib.upset_bit % WIDTH;
          rbt_ram_1p.flip_bit(address, first);
          if (tb_rbt_calib.upset_double) rbt_ram_1p.flip_bit(address, (first + 1) % WIDTH);
        end
      end
    end
  end

endmodule

// Upset agent bound into the unit's triplicated registers
module tb_rbt_calib_tmr_agent #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i
);

  int unsigned id;
  int unsigned serial;

  initial begin
    id = tb_rbt_calib.tmr_paths.size();
    tb_rbt_calib.tmr_paths.push_back($sformatf("%m"));
    tb_rbt_calib.tmr_widths.push_back(WIDTH);
    serial = 0;
  end

  always @(negedge clk_i) begin
    if (tb_rbt_calib.upset_serial != serial) begin
      serial = tb_rbt_calib.upset_serial;
      if (!tb_rbt_calib.upset_ram && tb_rbt_calib.upset_target == id)
        rbt_tmr_reg.upset(tb_rbt_calib.upset_copy % 3, tb_rbt_calib.upset_bit % WIDTH);
    end
  end

endmodule

module tb_rbt_calib;
  import rbt_pkg::*;

  localparam int CHANNELS = GROUP_CHANNELS;
  localparam int CODES = TAPS;
  localparam int CENTER_MAX = (1 << FINE_W) - 1;
  localparam int ANSWER_LIMIT = 16;
  localparam longint WRAP = longint'(1) << COARSE_W;
  localparam int LAG_MIN = 40;
  localparam int LAG_MAX = 120;
  // Core cycles from the last edge of a histogram until its centers must be written
  localparam int DONE_LIMIT = 4000;
  // Core cycles after a key or watermark past T until a swap must have taken effect
  localparam int SWAP_LIMIT = 600;
  // Core cycles around an injected table error in which a lookup may give either value
  localparam int FLIP_MARGIN = 24;
  // Configuration copies a group keeps waiting, and the lookup reads of one table error
  // before its write-back, as the specification gives them
  localparam int COPIES_WAITING = 4;
  localparam int WRITEBACK_READS = 3;

  // one input beat, keyed in absolute ticks
  typedef struct {
    bit       loss;
    raw_hit_t hit;
    longint   key_tick;
    int       span;
  } beat_t;

  // one expected output beat
  typedef struct {
    bit       loss;
    raw_hit_t raw;
    longint   key_tick;
    int       span;
    int       fine;
    int       tot;
    int       fine_other;
    int       tot_other;
    bit       either;
    longint   taken_cycle;
  } expect_t;

  // tables in force for hits from one key on
  typedef struct {
    longint              from;
    logic [CHANNELS-1:0] valid;
    int                  fine[CHANNELS][CODES];
  } epoch_t;

  // DUT ports
  logic          clk;
  logic          rst_n;
  logic          flush;
  logic          fast_in_reset;
  logic [15:0]   chan_enable;
  logic          hit_valid;
  logic          loss_valid;
  raw_hit_t      hit_in;
  coarse_t       watermark_in;
  logic          ready;
  group_stream_t stream;
  logic          calib_enable;
  logic          cfg_copy;
  coarse_t       cfg_time;
  logic          bos;
  coarse_t       bos_time;
  calib_log2_t   calib_log2;
  logic [15:0]   calib_start;
  logic [15:0]   calib_abort;
  coarse_t       calib_start_time;
  calib_access_t access;
  calib_answer_t answer;
  calib_state_t  state;
  logic          done_pulse;
  logic [1:0]    skip_count;
  logic          swap_pulse;
  logic          fold_pulse;
  logic          ecc_corrected;
  logic          ecc_uncorrectable;
  logic          tmr_error;
  logic          hold;

  // agent registry and the current request
  string         ram_paths        [$];
  int unsigned   ram_depths       [$];
  int unsigned   ram_widths       [$];
  string         tmr_paths        [$];
  int unsigned   tmr_widths       [$];
  int unsigned   upset_serial;
  bit            upset_ram;
  int unsigned   upset_target;
  int unsigned   upset_copy;
  int unsigned   upset_bit;
  bit            upset_double;
  bit            upset_one_word;
  int unsigned   upset_address;

  // stimulus
  beat_t         stim             [$];
  longint        last_key;
  longint        now_tick;
  longint        cycle;
  longint        wm_in_abs;
  longint        wm_taken_abs;
  bit            presenting;

  // model: histograms
  bit            h_run            [CHANNELS];
  bit            h_done           [CHANNELS];
  bit            h_exact          [CHANNELS];
  int            h_log2           [CHANNELS];
  longint        h_start          [CHANNELS];
  longint        h_total          [CHANNELS];
  longint        h_counts         [CHANNELS][CODES];
  longint        h_offered        [CHANNELS][CODES];
  longint        h_last_cycle     [CHANNELS];
  int            h_bank           [CHANNELS];

  // model: banks and lookup
  int            tables           [CALIB_BANKS][CHANNELS][CODES];
  int            active_bank;
  epoch_t        epochs           [$];
  longint        enable_from      [$];
  bit            enable_value     [$];
  bit            enable_fix;
  longint        waiting          [$];
  longint        swap_key;
  longint        swap_cycle;
  bit            swap_open;
  longint        swap_passed_cycle;
  bit            table_broken;
  longint        flip_cycle;
  logic [CHANNELS-1:0] engine_busy;

  // model: output
  expect_t       expected         [$];
  longint        wm_out_abs;
  bit            wm_out_seen;
  longint        flush_cycle;
  longint        reset_cycle;

  // tallies
  int            errors;
  longint        hits_out;
  longint        marks_out;
  longint        calibrated_out;
  longint        done_pulses;
  longint        finishes;
  longint        skips_seen;
  longint        swaps_seen;
  longint        swaps_model;
  longint        folds_seen;
  longint        folds_model;
  longint        first_take_cycle;
  longint        last_take_cycle;
  longint        corrected_seen;
  longint        uncorrectable_seen;
  longint        tmr_seen;
  longint        stall_cycles;
  longint        backpressure_cycles;
  longint        held_for;
  longint        held_cycles;
  longint        held_runs;
  longint        held_long_runs;
  longint        beats_while_held;

  // window answers
  bit            answer_seen;
  calib_answer_t answer_value;
  int            answer_count;

  string         scenario;
  int            watchdog_cycles;
  real           bin_weight       [CHANNELS][CODES];

  rbt_calib u_dut (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .flush_i                 (flush),
      .fast_in_reset_i         (fast_in_reset),
      .chan_enable_i           (chan_enable),
      .hit_valid_i             (hit_valid),
      .loss_valid_i            (loss_valid),
      .hit_i                   (hit_in),
      .watermark_i             (watermark_in),
      .hold_i                  (hold),
      .ready_o                 (ready),
      .stream_o                (stream),
      .calib_enable_i          (calib_enable),
      .cfg_copy_i              (cfg_copy),
      .cfg_time_i              (cfg_time),
      .bos_i                   (bos),
      .bos_time_i              (bos_time),
      .calib_log2_i            (calib_log2),
      .calib_start_i           (calib_start),
      .calib_abort_i           (calib_abort),
      .calib_start_time_i      (calib_start_time),
      .calib_access_i          (access),
      .calib_answer_o          (answer),
      .calib_state_o           (state),
      .calib_done_o            (done_pulse),
      .calib_skip_o            (skip_count),
      .calib_swap_o            (swap_pulse),
      .calib_fold_o            (fold_pulse),
      .calib_ecc_corrected_o   (ecc_corrected),
      .calib_ecc_uncorrectable_o(ecc_uncorrectable),
      .walk_cfg_i               ('0),
      .walk_swap_ready_i        (1'b0),
      .walk_loaded_i            ('0),
      .walk_bank_o              (),
      .walk_valid_o             (),
      .walk_swap_o              (),
      .tmr_error_o             (tmr_error)
  );

  bind rbt_ram_1p tb_rbt_calib_ram_agent #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_calib_upset (
      .clk_i(clk_i)
  );
  bind rbt_tmr_reg tb_rbt_calib_tmr_agent #(.WIDTH(WIDTH)) u_calib_upset (.clk_i(clk_i));

  initial clk = 1'b0;
  always #1607.5 clk = ~clk;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  function automatic void fail(string text);
    errors++;
    $error("[cycle %0d] %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) $display("[cycle %0d] check passed: %s", cycle, what);
    else fail($sformatf("check failed: %s", what));
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  // Bin center in 1/16 bin, integer form with a shift
  function automatic int center_integer(longint below, longint count, int log2_hits);
    longint value;
    value = ((2 * below + count) * 256 + (longint'(1) << (log2_hits - 1))) >>> log2_hits;
    return value > CENTER_MAX ? CENTER_MAX : int'(value);
  endfunction

  // Same center in real arithmetic, rounded half up
  function automatic int center_real(longint below, longint count, int log2_hits);
    real in_bins;
    real fine;
    in_bins = (real'(below) + 0.5 * real'(count)) * real'(CODES) /
        real'(longint'(1) << log2_hits);
    fine = $floor(in_bins * 16.0 + 0.5);
    return fine > real'(CENTER_MAX) ? CENTER_MAX : int'(fine);
  endfunction

  // Centers of a histogram; both forms must agree
  function automatic void centers_of(longint counts[CODES], int log2_hits, output int fine[CODES]);
    longint below;
    int by_integer;
    below = 0;
    for (int i = 0; i < CODES; i++) begin
      by_integer = center_integer(below, counts[i], log2_hits);
      fine[i] = center_real(below, counts[i], log2_hits);
      if (by_integer != fine[i])
        fail($sformatf("bin %0d: integer center %0d differs from real center %0d", i,
                       by_integer, fine[i]));
      below += counts[i];
    end
  endfunction

  // draw per-slice bin weights like a tap-latch macro with width errors
  task automatic draw_weights(real error);
    for (int s = 0; s < CHANNELS; s++) begin
      for (int i = 0; i < CODES; i++) bin_weight[s][i] = 1.0 + error * (2.0 * uniform() - 1.0);
    end
  endtask

  function automatic int draw_pos(int s);
    real total;
    real pick;
    total = 0.0;
    for (int i = 0; i < CODES; i++) total += bin_weight[s][i];
    pick = uniform() * total;
    for (int i = 0; i < CODES; i++) begin
      pick -= bin_weight[s][i];
      if (pick < 0.0) return i;
    end
    return CODES - 1;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  //--------------------------------------------------------------------------------------
  // Model
  //--------------------------------------------------------------------------------------

  function automatic bit enable_at(longint key);
    for (int i = enable_value.size() - 1; i >= 0; i--) if (key >= enable_from[i]) return enable_value[i];
    return 1'b0;
  endfunction

  function automatic int epoch_index(longint key);
    for (int i = epochs.size() - 1; i >= 0; i--) if (key >= epochs[i].from) return i;
    return 0;
  endfunction

  function automatic void new_epoch(longint from, logic [CHANNELS-1:0] valid);
    epoch_t epoch;
    epoch.from = from;
    epoch.valid = valid;
    for (int s = 0; s < CHANNELS; s++)
      for (int i = 0; i < CODES; i++) epoch.fine[s][i] = tables[active_bank][s][i];
    epochs.push_back(epoch);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < CHANNELS; s++) begin
      h_run[s] = 1'b0;
      h_done[s] = 1'b0;
      h_exact[s] = 1'b0;
      h_total[s] = 0;
    end
    active_bank = 0;
    epochs.delete();
    new_epoch(-WRAP * 1024, '0);
    enable_from.delete();
    enable_value.delete();
    enable_from.push_back(-WRAP * 1024);
    enable_value.push_back(calib_enable);
    enable_fix = 1'b0;
    waiting.delete();
    swap_open = 1'b0;
    table_broken = 1'b0;
    engine_busy = '0;
  endfunction

  function automatic void model_finish(int s);
    int fine[CODES];
    longint counts[CODES];
    for (int i = 0; i < CODES; i++) counts[i] = h_counts[s][i];
    centers_of(counts, h_log2[s], fine);
    h_bank[s] = 1 - active_bank;
    for (int i = 0; i < CODES; i++) tables[h_bank[s]][s][i] = fine[i];
    h_run[s] = 1'b0;
    h_done[s] = 1'b1;
    h_last_cycle[s] = cycle;
    finishes++;
  endfunction

  function automatic void count_edge(int s, int pos);
    h_offered[s][pos]++;
    if (h_total[s] >= (longint'(1) << h_log2[s])) return;
    h_counts[s][pos]++;
    h_total[s]++;
    h_last_cycle[s] = cycle;
    if (h_total[s] == (longint'(1) << h_log2[s])) model_finish(s);
  endfunction

  function automatic int lookup(int s, longint key, int pos, bit broken);
    int e;
    if (!enable_at(key)) return pos * 16 + 8;
    e = epoch_index(key);
    if (!epochs[e].valid[s] || broken) return pos * 16 + 8;
    return epochs[e].fine[s][pos];
  endfunction

  // unwrap a coarse value that lies at or before now
  function automatic longint unwrap_past(coarse_t value);
    return now_tick - longint'(coarse_t'(coarse_t'(now_tick) - value));
  endfunction

  // a beat the unit took: count its edges and predict its output
  function automatic void take(beat_t beat);
    expect_t e;
    int s;
    longint span;
    bit near_flip;
    e.loss = beat.loss;
    e.raw = beat.hit;
    e.key_tick = beat.key_tick;
    e.span = beat.span;
    e.taken_cycle = cycle;
    e.either = 1'b0;
    if (first_take_cycle < 0) first_take_cycle = cycle;
    last_take_cycle = cycle;
    s = beat.hit.slice;
    if (!beat.loss) begin
      if (h_run[s] && beat.key_tick >= h_start[s]) begin
        count_edge(s, beat.hit.key.pos);
        if (beat.hit.kind == KIND_PAIRED) count_edge(s, beat.hit.tot_pos);
      end
      near_flip = cycle - flip_cycle < FLIP_MARGIN;
      e.fine = lookup(s, beat.key_tick, beat.hit.key.pos, table_broken);
      e.fine_other = lookup(s, beat.key_tick, beat.hit.key.pos, !table_broken);
      e.either = near_flip;
      e.tot = 0;
      e.tot_other = 0;
      if (beat.hit.kind == KIND_PAIRED) begin
        span = beat.hit.tot_coarse;
        e.tot = int'(span * 512) + lookup(s, beat.key_tick, beat.hit.tot_pos, table_broken) - e.fine;
        e.tot_other = int'(span * 512) +
            lookup(s, beat.key_tick, beat.hit.tot_pos, !table_broken) - e.fine_other;

        // a ToT that would be negative is sent as 0
        if (e.tot < 0) e.tot = 0;
        if (e.tot_other < 0) e.tot_other = 0;
      end
    end
    expected.push_back(e);
    if (swap_open && beat.key_tick >= swap_key && swap_passed_cycle < 0) swap_passed_cycle = cycle;
  endfunction

  // A copy waits until the watermark passes its time. One that finds four waiting folds into
  // the newest of them, which then takes effect at the new copy's time instead of its own.
  function automatic void model_copy(longint key);
    longint replaced;
    if (waiting.size() < COPIES_WAITING) begin
      waiting.push_back(key);
      return;
    end
    replaced = waiting[$];
    waiting[$] = key;
    folds_model++;
    foreach (enable_from[i]) if (enable_from[i] == replaced) enable_from[i] = key;
    foreach (epochs[i]) if (epochs[i].from == replaced) epochs[i].from = key;
    if (swap_open && swap_key == replaced) swap_key = key;
  endfunction

  // begin-of-spill: swap when a channel is done and every enabled channel is
  function automatic void model_bos(longint key, logic [CHANNELS-1:0] enabled);
    bit any_done;
    bit all_done;
    logic [CHANNELS-1:0] valid;
    any_done = 1'b0;
    all_done = 1'b1;
    for (int s = 0; s < CHANNELS; s++) begin
      any_done |= h_done[s] && !engine_busy[s];
      if (enabled[s] && !(h_done[s] && !engine_busy[s])) all_done = 1'b0;
    end
    if (!(any_done && all_done)) return;
    for (int s = 0; s < CHANNELS; s++) valid[s] = h_done[s] && !engine_busy[s];
    active_bank = 1 - active_bank;
    new_epoch(key, valid);

    // centers still being written start again in the new inactive bank and stay done
    for (int s = 0; s < CHANNELS; s++) begin
      if (engine_busy[s]) begin
        for (int i = 0; i < CODES; i++) tables[1 - active_bank][s][i] = tables[h_bank[s]][s][i];
        h_bank[s] = 1 - active_bank;
      end else begin
        h_done[s] = 1'b0;
      end
    end
    engine_busy = '0;
    swap_key = key;
    swap_cycle = cycle;
    swap_open = 1'b1;
    swap_passed_cycle = (wm_taken_abs >= key) ? cycle : -1;
    swaps_model++;
  endfunction

  function automatic void model_start(int s, longint start_key);
    h_run[s] = 1'b1;
    h_done[s] = 1'b0;
    h_exact[s] = 1'b1;
    h_total[s] = 0;
    h_log2[s] = calib_log2;
    h_start[s] = start_key;
    h_last_cycle[s] = cycle;
    for (int i = 0; i < CODES; i++) begin
      h_counts[s][i] = 0;
      h_offered[s][i] = 0;
    end
  endfunction

  function automatic void model_stop(int s);
    h_run[s] = 1'b0;
    h_exact[s] = 1'b0;
  endfunction

  //--------------------------------------------------------------------------------------
  // Clocked driver and monitor
  //--------------------------------------------------------------------------------------

  always @(posedge clk) begin
    expect_t e;
    longint wm;
    cycle++;
    now_tick += 2;
    if (cycle == watchdog_cycles) $fatal(1, "watchdog: %s still running after %0d cycles", scenario, cycle);

    if (rst_n !== 1'b1) begin
      presenting = 1'b0;
      hit_valid <= 1'b0;
      loss_valid <= 1'b0;
      wm_out_seen = 1'b0;
    end else begin
      // control pulses as the unit samples them: start ahead of begin-of-spill
      for (int s = 0; s < CHANNELS; s++) begin
        if (calib_start[s]) model_start(s, unwrap_past(calib_start_time));
        if (calib_abort[s]) model_stop(s);
      end
      if (fast_in_reset) for (int s = 0; s < CHANNELS; s++) if (h_run[s]) model_stop(s);

      // the active enable shows the copy's value from the cycle after the copy
      if (enable_fix) enable_value[enable_value.size() - 1] = calib_enable;
      enable_fix = 1'b0;

      // copies the watermark has passed no longer wait, and a flush passes them all
      while (waiting.size() > 0 && (flush || wm_in_abs >= waiting[0])) void'(waiting.pop_front());
      if (bos || cfg_copy) model_copy(unwrap_past(bos ? bos_time : cfg_time));
      if (bos) model_bos(unwrap_past(bos_time), chan_enable);
      if (cfg_copy) begin
        enable_from.push_back(unwrap_past(cfg_time));
        enable_value.push_back(calib_enable);
        enable_fix = 1'b1;
      end

      // input beat and watermark taken at this edge
      if (ready === 1'b1) begin
        if (presenting) begin
          take(stim.pop_front());
          presenting = 1'b0;
        end
        if (wm_in_abs > wm_taken_abs) wm_taken_abs = wm_in_abs;
        if (swap_open && wm_taken_abs >= swap_key && swap_passed_cycle < 0) swap_passed_cycle = cycle;
      end else if (presenting) begin
        backpressure_cycles++;
      end

      // output beat
      if (stream.hit_valid || stream.loss_valid) check_out();
      wm = unwrap_past(stream.watermark);
      if (wm_out_seen && cycle - reset_cycle > 8) begin
        if (wm < wm_out_abs) fail($sformatf("watermark back from %0d to %0d", wm_out_abs, wm));
        if (wm > wm_taken_abs)
          fail($sformatf("watermark %0d ahead of the input's %0d", wm, wm_taken_abs));
        foreach (expected[i]) begin
          if (!expected[i].loss && wm > expected[i].key_tick) begin
            fail($sformatf("watermark %0d passes held hit slice %0d key %0d", wm,
                           expected[i].raw.slice, expected[i].key_tick));
            break;
          end
          if (i > 4) break;
        end
      end
      wm_out_abs = wm;
      wm_out_seen = 1'b1;

      // event outputs
      if (done_pulse === 1'b1) done_pulses++;
      if (swap_pulse === 1'b1) swaps_seen++;
      if (fold_pulse === 1'b1) folds_seen++;
      // one bit for each edge of the beat, so a paired hit can lose two
      skips_seen += $countones(skip_count);
      if (ecc_corrected === 1'b1) corrected_seen++;
      if (ecc_uncorrectable === 1'b1) uncorrectable_seen++;
      if (tmr_error === 1'b1) tmr_seen++;
      if (answer.done === 1'b1) begin
        answer_seen = 1'b1;
        answer_value = answer;
        answer_count++;
      end

      // present the next beat, with the watermark never past it
      if (!presenting && stim.size() > 0) begin
        presenting = 1'b1;
        hit_valid <= !stim[0].loss;
        loss_valid <= stim[0].loss;
        hit_in <= stim[0].hit;
      end else if (!presenting) begin
        hit_valid <= 1'b0;
        loss_valid <= 1'b0;
      end
      wm = now_tick - LAG_MAX - 8;
      if (stim.size() > 0 && stim[0].key_tick < wm) wm = stim[0].key_tick;
      if (wm < wm_in_abs) wm = wm_in_abs;
      wm_in_abs = wm;
      watermark_in <= coarse_t'(wm);
    end
  end

  // While the next unit holds the stream, no beat is taken, and the beats already taken leave
  // within the lookup pipeline's latency
  always @(posedge clk) begin
    if (rst_n !== 1'b1 || hold !== 1'b1) begin
      held_for = 0;
    end else begin
      held_for++;
      held_cycles++;
      if (ready !== 1'b0) fail("ready high while the next unit holds the stream");
      if (held_for <= CALIB_LOOKUP_LATENCY + 1) begin
        if (stream.hit_valid || stream.loss_valid) beats_while_held++;
      end else if (stream.hit_valid || stream.loss_valid) begin
        fail($sformatf("beat left %0d cycles into a hold", held_for));
      end
      if (held_for == CALIB_LOOKUP_LATENCY + 3) begin
        held_long_runs++;
        if (expected.size() != 0)
          fail($sformatf("%0d taken beats still inside %0d cycles into a hold", expected.size(),
                         held_for));
      end
    end
  end

  // compare one output beat with the front of the expected queue
  function automatic void check_out();
    expect_t e;
    bit fine_ok;
    while (expected.size() > 0) begin
      e = expected[0];
      if (flush_cycle >= 0 && e.taken_cycle <= flush_cycle + 2 &&
          (e.loss != stream.loss_valid || coarse_t'(e.key_tick) != stream.hit.key.coarse ||
           e.raw.key.pos != stream.hit.key.pos || e.raw.slice != stream.hit.slice)) begin
        void'(expected.pop_front());
        continue;
      end
      break;
    end
    if (expected.size() == 0) begin
      fail($sformatf("unexpected %s slice %0d key %0d", stream.hit_valid ? "hit" : "loss mark",
                     stream.hit.slice, stream.hit.key.coarse));
      return;
    end
    e = expected.pop_front();
    if (stream.hit_valid && stream.loss_valid) fail("hit and loss mark in one beat");
    if (e.loss != stream.loss_valid || stream.hit.key != e.raw.key || stream.hit.slice != e.raw.slice) begin
      fail($sformatf("out of order: seen %s slice %0d key %0d.%0d, expected %s slice %0d key %0d.%0d",
                     stream.loss_valid ? "mark" : "hit", stream.hit.slice, stream.hit.key.coarse,
                     stream.hit.key.pos, e.loss ? "mark" : "hit", e.raw.slice, e.raw.key.coarse,
                     e.raw.key.pos));
      return;
    end
    if (e.loss) begin
      marks_out++;
      if (stream.loss_span != coarse_t'(e.span))
        fail($sformatf("loss mark slice %0d key %0d: span %0d, expected %0d", e.raw.slice,
                       e.raw.key.coarse, stream.loss_span, e.span));
      return;
    end
    hits_out++;
    if (stream.hit.fine != (e.raw.key.pos * 16 + 8)) calibrated_out++;
    fine_ok = stream.hit.fine == fine_t'(e.fine) && stream.hit.tot == tot_t'(e.tot);
    if (!fine_ok && e.either)
      fine_ok = stream.hit.fine == fine_t'(e.fine_other) && stream.hit.tot == tot_t'(e.tot_other);
    if (stream.hit.kind != e.raw.kind || !fine_ok || stream.loss_span != '0)
      fail($sformatf("slice %0d key %0d.%0d kind %0d: fine %0d tot %0d, expected fine %0d tot %0d",
                     e.raw.slice, e.raw.key.coarse, e.raw.key.pos, stream.hit.kind,
                     stream.hit.fine, stream.hit.tot, e.fine, e.tot));
  endfunction

  //--------------------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------------------

  // queue one hit keyed lag ticks back, never before the last key
  function automatic void push_hit(int s, hit_kind_e kind, int pos, int span = 0,
                                   int trail_pos = 0, longint key = -1);
    beat_t beat;
    if (key < 0) key = now_tick - LAG_MIN - $urandom_range(LAG_MAX - LAG_MIN);
    if (key < last_key) key = last_key;
    last_key = key;
    beat.loss = 1'b0;
    beat.span = 0;
    beat.key_tick = key;
    beat.hit = '0;
    beat.hit.key.coarse = coarse_t'(key);
    beat.hit.key.pos = pos_t'(pos);
    beat.hit.slice = slice_t'(s);
    beat.hit.kind = kind;
    if (kind == KIND_PAIRED) begin
      beat.hit.tot_coarse = span;
      beat.hit.tot_pos = pos_t'(trail_pos);
    end
    stim.push_back(beat);
  endfunction

  function automatic void push_loss(int s, int span);
    beat_t beat;
    longint key;
    key = now_tick - LAG_MIN;
    if (key < last_key) key = last_key;
    last_key = key;
    beat.loss = 1'b1;
    beat.key_tick = key;
    beat.hit = '0;
    beat.hit.key.coarse = coarse_t'(key);
    beat.hit.key.pos = pos_t'($urandom_range(CODES - 1));
    beat.hit.slice = slice_t'(s);

    // The derandomizer puts the end of the span, key plus span in 15 bits, in the tot fields.
    // The span reaches the stream as the difference, the same as through the fine-time stage.
    {beat.hit.tot_coarse, beat.hit.tot_pos} = 15'(key + span);
    beat.span = span;
    stim.push_back(beat);
  endfunction

  // a random hit of a slice, of the kind that slice's mode gives
  function automatic int push_random(int s, hit_kind_e kind);
    int span;
    int lead;
    int trail;
    lead = draw_pos(s);
    if (kind != KIND_PAIRED) begin
      push_hit(s, kind, lead);
      return 1;
    end
    span = $urandom_range(20);
    trail = draw_pos(s);
    if (span == 0 && trail < lead) trail = lead;
    push_hit(s, kind, lead, span, trail);
    return 2;
  endfunction

  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((stim.size() > 0 || expected.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check(stim.size() == 0 && expected.size() == 0,
          $sformatf("every beat left (%0d waiting, %0d expected)", stim.size(), expected.size()));
  endtask

  // random traffic on a set of slices at about one edge per 'spacing' cycles
  task automatic traffic(logic [CHANNELS-1:0] slices, int hits, int spacing, hit_kind_e kind);
    int s;
    int edges;
    for (int h = 0; h < hits; h++) begin
      do s = $urandom_range(CHANNELS - 1); while (!slices[s]);

      // paced traffic waits for the queue, or a backlog would leave as a burst
      if (spacing > 0) while (stim.size() > 0) @(posedge clk);
      edges = push_random(s, kind);
      if (spacing > 0) wait_cycles(spacing * edges);
      else if (stim.size() > 64) wait_cycles(1);
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Control
  //--------------------------------------------------------------------------------------

  task automatic start(logic [CHANNELS-1:0] slices, int log2_hits);
    @(negedge clk);
    calib_log2 = calib_log2_t'(log2_hits);
    calib_start = slices;
    calib_start_time = coarse_t'(now_tick + 2);
    @(negedge clk);
    calib_start = '0;
  endtask

  task automatic abort(logic [CHANNELS-1:0] slices);
    @(negedge clk);
    calib_abort = slices;
    @(negedge clk);
    calib_abort = '0;
  endtask

  task automatic begin_spill();
    @(negedge clk);
    bos = 1'b1;
    bos_time = coarse_t'(now_tick + 2);
    @(negedge clk);
    bos = 1'b0;
  endtask

  // active configuration copy with a new CALIB_ENABLE
  task automatic copy_enable(bit value);
    @(negedge clk);
    calib_enable = value;
    cfg_copy = 1'b1;
    cfg_time = coarse_t'(now_tick + 2);
    @(negedge clk);
    cfg_copy = 1'b0;
  endtask

  // one window access; the answer must come within 16 cycles
  task automatic window(bit write, bit histogram, int bank, int s, int bin, int wdata,
                        output bit error, output int rdata);
    int waited;
    @(negedge clk);
    answer_seen = 1'b0;
    access = '0;
    access.valid = 1'b1;
    access.write = write;
    access.histogram = histogram;
    access.bank = bank[0];
    access.slice = slice_t'(s);
    access.bin = pos_t'(bin);
    access.wdata = calib_count_t'(wdata);
    @(negedge clk);
    access.valid = 1'b0;
    waited = 1;
    while (!answer_seen && waited <= ANSWER_LIMIT + 1) begin
      @(negedge clk);
      waited++;
    end
    if (!answer_seen) begin
      fail($sformatf("no answer %0d cycles after a %s of slice %0d bin %0d", ANSWER_LIMIT,
                     write ? "write" : "read", s, bin));
      error = 1'b1;
      rdata = 0;
      return;
    end
    error = answer_value.error;
    rdata = int'(answer_value.rdata);

    // model effect of an accepted table write
    if (write && !error && !histogram) begin
      tables[bank][s][bin] = wdata & CENTER_MAX;
      if (bin == CODES - 1) h_done[s] = 1'b1;
    end
  endtask

  task automatic read_histogram(int s, output longint counts[CODES]);
    bit error;
    int value;
    for (int i = 0; i < CODES; i++) begin
      window(0, 1, 0, s, i, 0, error, value);
      if (error) fail($sformatf("histogram read slice %0d bin %0d refused", s, i));
      counts[i] = value;
    end
  endtask

  task automatic read_table(int bank, int s, output int fine[CODES]);
    bit error;
    int value;
    for (int i = 0; i < CODES; i++) begin
      window(0, 0, bank, s, i, 0, error, value);
      if (error) fail($sformatf("table read bank %0d slice %0d bin %0d refused", bank, s, i));
      fine[i] = value;
    end
  endtask

  // wait until the unit shows a slice done
  task automatic wait_done(int s);
    int waited;
    waited = 0;
    while (!(state.done[s] === 1'b1 && state.running[s] === 1'b0) && waited < DONE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(state.done[s] === 1'b1 && state.running[s] === 1'b0,
          $sformatf("slice %0d done within %0d cycles of its last edge", s, DONE_LIMIT));
  endtask

  // histogram and centers of a finished slice against the model
  task automatic check_slice(int s, bit exact_counts);
    longint counts[CODES];
    longint total;
    int fine[CODES];
    int seen[CODES];
    int bad;
    read_histogram(s, counts);
    total = 0;
    bad = 0;
    for (int i = 0; i < CODES; i++) begin
      total += counts[i];
      if (exact_counts && counts[i] != h_counts[s][i]) bad++;
      if (counts[i] > h_offered[s][i]) bad++;
    end
    check(total == (longint'(1) << h_log2[s]) && bad == 0,
          $sformatf("slice %0d histogram holds exactly 2^%0d edges (%0d) and matches the model (%0d bins off)",
                    s, h_log2[s], total, bad));
    centers_of(counts, h_log2[s], fine);
    read_table(h_bank[s], s, seen);
    bad = 0;
    for (int i = 0; i < CODES; i++) begin
      if (seen[i] != fine[i]) begin
        if (bad < 4)
          $display("  slice %0d bin %0d: center %0d, expected %0d (count %0d)", s, i, seen[i],
                   fine[i], counts[i]);
        bad++;
      end
      tables[h_bank[s]][s][i] = fine[i];
    end
    check(bad == 0, $sformatf("slice %0d: 32 centers in bank %0d match the independent computation",
                              s, h_bank[s]));
  endtask

  // compare the state outputs with the model where it is settled
  function automatic void check_state(string where);
    logic [CHANNELS-1:0] running;
    logic [CHANNELS-1:0] done;
    bit any_valid;
    for (int s = 0; s < CHANNELS; s++) begin
      running[s] = h_run[s];
      done[s] = h_done[s];
    end
    any_valid = |epochs[$].valid;
    check(state.running == running && state.done == done && state.active_bank == active_bank[0] &&
          state.active_valid == any_valid,
          $sformatf("%s: running %04h done %04h bank %0d valid %0d (expected %04h %04h %0d %0d)",
                    where, state.running, state.done, state.active_bank, state.active_valid,
                    running, done, active_bank, any_valid));
  endfunction

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    model_reset();
    wait_cycles(4);
  endtask

  task automatic upset_ram_words(int target, int bit_index, bit double);
    upset_ram = 1'b1;
    upset_one_word = 1'b0;
    upset_target = target;
    upset_bit = bit_index;
    upset_double = double;
    upset_serial++;
    $display("[cycle %0d] %s-bit error in every word of %s", cycle, double ? "two" : "one",
             ram_paths[target]);
    wait_cycles(2);
  endtask

  task automatic upset_tmr(int target, int copy, int bit_index);
    upset_ram = 1'b0;
    upset_target = target;
    upset_copy = copy;
    upset_bit = bit_index;
    upset_serial++;
    wait_cycles(2);
  endtask

  // table and histogram RAMs told apart by instance name, else by width: a count needs 21
  // data bits and a table entry 9. With one RAM per bank, the bank's index is in the name.
  function automatic int find_ram(bit histogram, int bank = -1);
    string word;
    word = histogram ? "hist" : "tab";
    foreach (ram_paths[i]) begin
      if (!path_has(ram_paths[i], word)) continue;
      if (bank < 0 || histogram || path_has(ram_paths[i], $sformatf("[%0d]", bank))) return i;
    end
    foreach (ram_paths[i]) begin
      if (histogram && ram_widths[i] >= CALIB_COUNT_W + 6) return i;
      if (!histogram && ram_widths[i] < CALIB_COUNT_W + 6 && ram_widths[i] > FINE_W) return i;
    end
    return -1;
  endfunction

  function automatic bit path_has(string path, string word);
    string lower;
    lower = path.tolower();
    for (int i = 0; i + word.len() <= lower.len(); i++)
      if (lower.substr(i, i + word.len() - 1) == word) return 1'b1;
    return 1'b0;
  endfunction

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // calibrate, swap, load a bank and switch CALIB_ENABLE, all split by key
  task automatic run_basic();
    logic [CHANNELS-1:0] slices;
    longint counts[CODES];
    int fine[CODES];
    longint key;
    bit error;
    int value;
    slices = 16'h00FF;
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    $display("[cycle %0d] histograms of N = 12 on slices 0 to 7", cycle);
    start(slices, 12);
    wait_cycles(4);
    check_state("after start");
    for (int k = 0; k < 200; k++) push_loss(8 + k % 8, $urandom_range(2000));
    traffic(16'h0003, 6000, 3, KIND_LEADING);
    traffic(16'h000C, 6000, 3, KIND_TRAILING);
    traffic(16'h0030, 6000, 3, KIND_ORPHAN);
    traffic(16'h00C0, 3000, 3, KIND_PAIRED);
    for (int s = 0; s < 8; s++) while (h_run[s]) traffic(16'h0001 << s, 200, 3, s < 6 ? KIND_LEADING : KIND_PAIRED);
    drain();
    for (int s = 0; s < 8; s++) wait_done(s);
    check_state("after the histograms");
    for (int s = 0; s < 8; s++) check_slice(s, 1'b1);
    check(done_pulses == finishes, $sformatf("%0d done pulses for %0d finished histograms",
                                             done_pulses, finishes));
    check(skips_seen == 0, $sformatf("%0d skips at one edge per three cycles", skips_seen));

    // hits keyed before T still use the old tables after the swap
    $display("[cycle %0d] begin-of-spill with slices 0 to 7 done", cycle);
    traffic(16'h00FF, 20, 2, KIND_LEADING);
    begin_spill();
    key = now_tick - 2;
    for (int k = 0; k < 30; k++) push_hit(k % 8, KIND_PAIRED, $urandom_range(31), 3, $urandom_range(31), key - 30 + k);
    traffic(16'h00FF, 400, 2, KIND_PAIRED);
    drain();
    wait_cycles(8);
    check_state("after the swap");
    check(swaps_seen == 1 && swaps_model == 1, $sformatf("%0d swap pulses", swaps_seen));
    check(calibrated_out > 300, $sformatf("%0d calibrated hits after the swap", calibrated_out));

    // enable off and on again by key
    $display("[cycle %0d] CALIB_ENABLE off and on by key", cycle);
    copy_enable(1'b0);
    traffic(16'h00FF, 200, 2, KIND_LEADING);
    copy_enable(1'b1);
    traffic(16'h00FF, 200, 2, KIND_LEADING);
    drain();

    // abort one slice halfway, restart another with N = 13
    $display("[cycle %0d] abort and restart", cycle);
    start(16'h0003, 13);
    traffic(16'h0003, 1000, 3, KIND_LEADING);
    abort(16'h0001);
    wait_cycles(8);
    check(state.running[0] === 1'b0 && state.done[0] === 1'b0, "aborted slice 0 neither running nor done");
    while (h_run[1]) traffic(16'h0002, 200, 3, KIND_LEADING);
    drain();
    wait_done(1);
    check_slice(1, 1'b1);
    start(16'h0002, 12);
    wait_cycles(4);
    check(state.running[1] === 1'b1 && state.done[1] === 1'b0, "a start clears DONE and sets RUNNING");
    abort(16'h0002);
    wait_cycles(8);
    check_state("after the aborts");
  endtask

  // every N from 12 to 20 at its limit, at one edge every other cycle
  task automatic run_limits(int first, int last);
    int clamped[CODES];
    longint remaining;
    longint best;
    int pick;
    int edges;
    int slices;
    slices = last - first + 1;
    chan_enable = '1;
    draw_weights(0.32);
    for (int n = first; n <= last; n++) start(16'h0001 << (n - first), n);
    $display("[cycle %0d] histograms of N = %0d to %0d on slices 0 to %0d", cycle, first, last, slices - 1);

    // the slice of N = first sees one edge in bin 31 and then only bin 0, so its centers clamp
    push_hit(0, KIND_LEADING, 31, 0, 0, now_tick);
    forever begin
      best = 0;
      pick = -1;
      for (int s = 0; s < slices; s++) begin
        remaining = (longint'(1) << (first + s)) - h_total[s];
        if (remaining > best) begin
          best = remaining;
          pick = s;
        end
      end
      if (pick < 0) break;
      if ($urandom_range(99) < 3) pick = $urandom_range(slices - 1);
      if (pick == 0) begin
        push_hit(0, KIND_LEADING, 0);
        edges = 1;
      end else begin
        edges = push_random(pick, KIND_PAIRED);
      end
      wait_cycles(2 * edges);
      if ((cycle & 32'h3ffff) == 0)
        $display("[cycle %0d] %0d edges left on slice %0d of N = %0d", cycle, best, pick, first + pick);
    end

    // a few edges past every limit, then the results
    for (int s = 0; s < slices; s++) begin
      void'(push_random(s, KIND_PAIRED));
      wait_cycles(4);
    end
    drain();
    for (int s = 0; s < slices; s++) wait_done(s);
    check(skips_seen == 0, $sformatf("%0d skips at one edge every other cycle", skips_seen));
    check(state.skipped == '0, "no slice shows a skip");
    for (int s = 0; s < slices; s++) check_slice(s, 1'b1);
    read_table(h_bank[0], 0, clamped);
    check(clamped[31] == CENTER_MAX && clamped[5] == CENTER_MAX,
          $sformatf("centers clamp at 511 (bin 31 %0d, bin 5 %0d)", clamped[31], clamped[5]));
  endtask

  // swap rules: pending, an incomplete enabled channel, partial channels, start in the BOS cycle
  task automatic run_swap();
    bit error;
    int value;
    longint key;
    chan_enable = 16'h000F;
    copy_enable(1'b1);

    $display("[cycle %0d] begin-of-spill with nothing done: no swap", cycle);
    begin_spill();
    wait_cycles(8);
    check(swaps_seen == 0 && state.active_bank == 1'b0 && !state.active_valid, "no swap without a done channel");

    $display("[cycle %0d] slices 0 to 2 done, enabled slice 3 not", cycle);
    start(16'h000F, 12);
    while (h_run[0] || h_run[1] || h_run[2]) traffic(16'h0007, 200, 2, KIND_PAIRED);
    traffic(16'h0008, 50, 2, KIND_PAIRED);
    drain();
    for (int s = 0; s < 3; s++) wait_done(s);
    begin_spill();
    wait_cycles(8);
    check(swaps_seen == 0 && swaps_model == 0, "no swap while an enabled channel is not done");
    check_state("after the refused swap");

    $display("[cycle %0d] slice 3 disabled: the group swaps, slice 3 stays uncalibrated", cycle);
    abort(16'h0008);
    chan_enable = 16'h0007;
    traffic(16'h000F, 40, 2, KIND_LEADING);
    begin_spill();
    key = now_tick;
    chan_enable = 16'h000F;
    for (int k = 0; k < 20; k++) push_hit(k % 4, KIND_LEADING, $urandom_range(31), 0, 0, key - 20 + k);

    // the inactive bank refuses loads until the hit stream passes T
    window(1, 0, 1 - active_bank, 0, 0, 100, error, value);
    check(error, "load refused while the swap is in flight");
    check(state.swap_pending === 1'b1, "swap shown in flight");
    traffic(16'h000F, 300, 2, KIND_LEADING);
    drain();
    wait_cycles(SWAP_LIMIT);
    check(swaps_seen == 1, $sformatf("%0d swap pulses", swaps_seen));
    check(state.swap_pending === 1'b0, "swap no longer in flight");
    check_state("after the partial swap");

    // start in the cycle of a begin-of-spill: the start goes first, so no swap
    $display("[cycle %0d] start in the cycle of a begin-of-spill", cycle);
    start(16'h0001, 12);
    while (h_run[0]) traffic(16'h0001, 200, 2, KIND_PAIRED);
    drain();
    wait_done(0);
    chan_enable = 16'h0001;
    @(negedge clk);
    calib_log2 = 5'd12;
    calib_start = 16'h0001;
    calib_start_time = coarse_t'(now_tick + 2);
    bos = 1'b1;
    bos_time = coarse_t'(now_tick + 2);
    @(negedge clk);
    calib_start = '0;
    bos = 1'b0;
    wait_cycles(8);
    check(swaps_seen == 1 && swaps_model == 1, "a start in the begin-of-spill cycle keeps the banks");
    check_state("after the start in the begin-of-spill cycle");
    abort(16'h0001);
    traffic(16'h000F, 200, 2, KIND_PAIRED);
    drain();
  endtask

  // a begin-of-spill while a channel's centers are being computed swaps without it
  task automatic run_swap_engine();
    longint last;
    int bos_delay;
    bit busy;
    if (!$value$plusargs("BOS_DELAY=%d", bos_delay)) bos_delay = 0;
    chan_enable = 16'h0001;
    copy_enable(1'b1);
    start(16'h0003, 12);
    while (h_run[0]) traffic(16'h0001, 200, 2, KIND_LEADING);
    drain();
    wait_done(0);

    // the last edge of slice 1 and then the begin-of-spill a few cycles behind it
    $display("[cycle %0d] begin-of-spill right behind the last edge of slice 1", cycle);
    while (h_total[1] < (longint'(1) << 12) - 1) traffic(16'h0002, 1, 2, KIND_LEADING);
    last = cycle;
    traffic(16'h0002, 1, 0, KIND_LEADING);
    while (h_run[1]) @(posedge clk);
    wait_cycles(bos_delay);

    // centers written before the begin-of-spill make slice 1 part of the swap although it is
    // disabled, later ones leave it out; both outcomes are checked
    busy = state.done[1] !== 1'b1;
    engine_busy = busy ? 16'h0002 : 16'h0000;
    begin_spill();
    $display("  begin-of-spill %0d cycles after the last edge was taken, centers %s", cycle - last,
             busy ? "not yet written" : "already written");
    traffic(16'h0003, 200, 2, KIND_LEADING);
    drain();
    check(swaps_seen == 1, "the group swapped");
    if (!busy) begin
      check_state("after the swap with slice 1");
      check_slice(1, 1'b1);
      return;
    end
    wait_done(1);
    check_state("after the swap without slice 1");
    check_slice(1, 1'b1);

    // slice 1 joins at the next begin-of-spill
    chan_enable = 16'h0002;
    begin_spill();
    traffic(16'h0003, 300, 2, KIND_LEADING);
    drain();
    check(swaps_seen == 2, "slice 1 swapped in at the next begin-of-spill");
    check_state("after the second swap");
  endtask

  // loads and read-back over the window, with every refusal
  task automatic run_apb();
    bit error;
    int value;
    int fine[CODES];
    int seen[CODES];
    chan_enable = 16'h0003;
    copy_enable(1'b1);

    // load slices 0 and 1 of the inactive bank in order, nondecreasing values
    $display("[cycle %0d] load two tables into bank %0d", cycle, 1 - active_bank);
    for (int s = 0; s < 2; s++) begin
      fine[0] = $urandom_range(20);
      for (int i = 1; i < CODES; i++) begin
        fine[i] = fine[i-1] + $urandom_range(1, 30);
        if (fine[i] > CENTER_MAX) fine[i] = CENTER_MAX;
      end
      for (int i = 0; i < CODES; i++) begin
        window(1, 0, 1 - active_bank, s, i, fine[i], error, value);
        if (error) fail($sformatf("load of slice %0d entry %0d refused", s, i));
        if (i == CODES - 2) check(state.done[s] === 1'b0, "DONE clear before entry 31");
      end
      wait_cycles(2);
      check(state.done[s] === 1'b1, $sformatf("entry 31 sets DONE of slice %0d", s));
      read_table(1 - active_bank, s, seen);
      error = 1'b0;
      for (int i = 0; i < CODES; i++) if (seen[i] != fine[i]) error = 1'b1;
      check(!error, $sformatf("slice %0d reads back as loaded", s));
    end

    // refusals change nothing
    window(1, 0, active_bank, 0, 3, 77, error, value);
    check(error, "load of the active bank refused");
    window(1, 1, 0, 0, 3, 77, error, value);
    check(error, "write of a histogram bin refused");
    window(0, 0, 1 - active_bank, 0, 3, 0, error, value);
    check(!error && value == tables[1 - active_bank][0][3], "refused writes left the entry");

    // swap and use the loaded tables
    begin_spill();
    traffic(16'h0003, 400, 2, KIND_PAIRED);
    drain();
    check(calibrated_out > 300, $sformatf("%0d hits use the loaded tables", calibrated_out));
    window(1, 0, active_bank, 1, 0, 5, error, value);
    check(error, "load of the new active bank refused");
    window(0, 0, active_bank, 1, 7, 0, error, value);
    check(!error && value == tables[active_bank][1][7], "active bank reads back");
  endtask

  // bursts at one hit per cycle: order, backpressure, watermark and skips
  task automatic run_burst();
    longint counts[CODES];
    longint offered;
    longint counted;
    longint skipped_bins[CODES];
    real fraction;
    real expected_skips;
    real sigma;
    int outliers;
    logic [CHANNELS-1:0] slices;
    bit skipped_right;
    chan_enable = '1;
    copy_enable(1'b1);
    draw_weights(0.0);
    slices = 16'h00FF;
    start(slices, 16);
    $display("[cycle %0d] bursts of 200 paired hits at one per cycle on slices 0 to 7", cycle);
    for (int b = 0; b < 40; b++) begin
      for (int h = 0; h < 200; h++) void'(push_random($urandom_range(7), KIND_PAIRED));
      if (b % 4 == 0) for (int k = 0; k < 10; k++) push_loss(8 + k, $urandom_range(500));
      while (stim.size() > 0) @(posedge clk);
      wait_cycles($urandom_range(50, 400));
    end
    drain();
    wait_cycles(200);
    $display("  %0d hits, %0d loss marks out, %0d cycles of backpressure, %0d skips", hits_out,
             marks_out, backpressure_cycles, skips_seen);
    check(backpressure_cycles > 0 || skips_seen > 0, "the bursts met backpressure or skipped edges");

    // skips: counted plus skipped is offered, per slice and in total
    offered = 0;
    counted = 0;
    outliers = 0;
    skipped_right = 1'b1;
    for (int i = 0; i < CODES; i++) skipped_bins[i] = 0;
    for (int s = 0; s < 8; s++) begin
      longint slice_offered;
      longint slice_counted;
      read_histogram(s, counts);
      slice_offered = 0;
      slice_counted = 0;
      for (int i = 0; i < CODES; i++) begin
        slice_offered += h_offered[s][i];
        slice_counted += counts[i];
        if (counts[i] > h_offered[s][i]) outliers++;
        skipped_bins[i] += h_offered[s][i] - counts[i];
      end
      offered += slice_offered;
      counted += slice_counted;
      if (state.skipped[s] !== (slice_counted < slice_offered)) skipped_right = 1'b0;
    end
    check(outliers == 0, "no bin counts more edges than it was offered");
    check(counted + skips_seen == offered,
          $sformatf("%0d counted + %0d skipped = %0d offered", counted, skips_seen, offered));
    check(skipped_right, "CALIB_SKIPPED set exactly on the slices that lost an edge");

    // the skipped edges spread over the bins as the offered ones do
    fraction = real'(offered - counted) / real'(offered);
    outliers = 0;
    for (int i = 0; i < CODES; i++) begin
      longint bin_offered;
      bin_offered = 0;
      for (int s = 0; s < 8; s++) bin_offered += h_offered[s][i];
      expected_skips = fraction * real'(bin_offered);
      sigma = $sqrt(real'(bin_offered) * fraction * (1.0 - fraction)) + 1.0;
      if (real'(skipped_bins[i]) > expected_skips + 5.0 * sigma ||
          real'(skipped_bins[i]) < expected_skips - 5.0 * sigma) outliers++;
    end
    check(outliers == 0, $sformatf("skips independent of position (%0.3f of the edges skipped, %0d bins outside 5 sigma)",
                                   fraction, outliers));
    abort(slices);
  endtask

  // single and double errors in the table and histogram RAMs
  task automatic run_ecc(bit double_table);
    int table_ram;
    int flip;
    int histogram_ram;
    longint corrected_before;
    longint uncorrectable_before;
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    foreach (ram_paths[i]) $display("  RAM %0d: %s, %0d x %0d", i, ram_paths[i], ram_depths[i], ram_widths[i]);
    histogram_ram = find_ram(1);

    // calibrate and swap in, then corrupt the tables
    start(16'h00FF, 12);
    while (h_run[0] || h_run[1] || h_run[2] || h_run[3] || h_run[4] || h_run[5] || h_run[6] || h_run[7])
      traffic(16'h00FF, 400, 3, KIND_PAIRED);
    drain();
    for (int s = 0; s < 8; s++) wait_done(s);
    begin_spill();
    traffic(16'h00FF, 100, 2, KIND_PAIRED);
    drain();

    // corrupt the bank now in use
    table_ram = find_ram(0, active_bank);
    check(table_ram >= 0 && histogram_ram >= 0 && table_ram != histogram_ram,
          "active table and histogram RAMs found");
    if (table_ram < 0 || histogram_ram < 0) return;
    $display("  active table RAM: %s", ram_paths[table_ram]);
    $display("  histogram RAM: %s", ram_paths[histogram_ram]);

    // a word keeps a single error until a lookup writes it back, so each run corrupts one way
    if (double_table) begin
      $display("[cycle %0d] double-bit errors in the table RAM", cycle);
      flip_cycle = cycle;
      table_broken = 1'b1;
      upset_ram_words(table_ram, $urandom, 1'b1);
      traffic(16'h00FF, 400, 2, KIND_PAIRED);
      drain();
      check(uncorrectable_seen > 0, $sformatf("%0d double-bit table errors counted, edges uncalibrated",
                                              uncorrectable_seen));
      return;
    end
    $display("[cycle %0d] single-bit errors in the table RAM", cycle);
    flip_cycle = cycle;
    upset_ram_words(table_ram, $urandom, 1'b0);
    traffic(16'h00FF, 400, 2, KIND_PAIRED);
    drain();
    check(corrected_seen > 0 && uncorrectable_seen == 0,
          $sformatf("%0d corrections, %0d uncorrectable", corrected_seen, uncorrectable_seen));

    // entries corrected once were written back, so the same traffic again corrects far fewer
    corrected_before = corrected_seen;
    traffic(16'h00FF, 400, 2, KIND_PAIRED);
    drain();
    check(corrected_seen - corrected_before < corrected_before / 4,
          $sformatf("corrected entries written back: %0d corrections in a second pass after %0d",
                    corrected_seen - corrected_before, corrected_before));

    $display("[cycle %0d] single-bit, then double-bit errors in the histogram RAM", cycle);
    start(16'h0003, 14);
    traffic(16'h0003, 200, 3, KIND_PAIRED);
    drain();
    corrected_before = corrected_seen;
    flip = $urandom;
    upset_ram_words(histogram_ram, flip, 1'b0);
    traffic(16'h0003, 100, 3, KIND_LEADING);
    drain();
    check(corrected_seen > corrected_before, "single-bit histogram errors corrected");
    check(state.running[1:0] === 2'b11 && state.skipped[1:0] === 2'b00, "histograms still running");
    // the same bit again plus its neighbour: words written back since get two errors, the
    // others one, so no word collects three
    uncorrectable_before = uncorrectable_seen;
    upset_ram_words(histogram_ram, flip, 1'b1);
    traffic(16'h0003, 100, 3, KIND_LEADING);
    drain();
    wait_cycles(16);
    check(uncorrectable_seen > uncorrectable_before, "double-bit histogram errors counted");
    check(state.running[1:0] === 2'b00 && state.done[1:0] === 2'b00 && state.skipped[1:0] === 2'b11,
          $sformatf("histograms stopped without DONE and with SKIPPED (running %b done %b skipped %b)",
                    state.running[1:0], state.done[1:0], state.skipped[1:0]));
    for (int s = 0; s < 2; s++) model_stop(s);
  endtask

  // upsets of single copies of triplicated state while histograms run and after a swap
  task automatic run_tmr();
    int upsets;
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    foreach (tmr_paths[i]) $display("  triplicated: %s (%0d bits)", tmr_paths[i], tmr_widths[i]);
    check(tmr_paths.size() > 0, $sformatf("%0d triplicated registers found", tmr_paths.size()));
    start(16'h00FF, 12);
    upsets = 0;
    while (h_run[0] || h_run[1] || h_run[2] || h_run[3] || h_run[4] || h_run[5] || h_run[6] || h_run[7]) begin
      traffic(16'h00FF, 100, 3, KIND_PAIRED);
      if (tmr_paths.size() > 0) begin
        upset_tmr($urandom_range(tmr_paths.size() - 1), $urandom_range(2), $urandom);
        upsets++;
      end
    end
    drain();
    for (int s = 0; s < 8; s++) wait_done(s);
    for (int s = 0; s < 8; s++) check_slice(s, 1'b1);
    begin_spill();
    for (int k = 0; k < 20 && tmr_paths.size() > 0; k++) begin
      traffic(16'h00FF, 50, 2, KIND_PAIRED);
      upset_tmr($urandom_range(tmr_paths.size() - 1), $urandom_range(2), $urandom);
      upsets++;
    end
    drain();
    check_state("after the upsets");
    check(tmr_seen > 0, $sformatf("tmr_error_o seen in %0d cycles after %0d upsets", tmr_seen, upsets));
  endtask

  // load nondecreasing tables into the inactive bank over the window and swap them in
  task automatic load_tables(logic [CHANNELS-1:0] slices);
    bit error;
    int value;
    int fine;
    for (int s = 0; s < CHANNELS; s++) begin
      if (!slices[s]) continue;
      fine = $urandom_range(20);
      for (int i = 0; i < CODES; i++) begin
        window(1, 0, 1 - active_bank, s, i, fine, error, value);
        if (error) fail($sformatf("load of slice %0d entry %0d refused", s, i));
        fine += $urandom_range(4, 24);
        if (fine > CENTER_MAX) fine = CENTER_MAX;
      end
    end
    begin_spill();
    traffic(slices, 60, 2, KIND_PAIRED);
    drain();
    check(calibrated_out > 0, "the loaded tables are in use");
  endtask

  // flip one bit of one word of a RAM
  task automatic upset_ram_word(int target, int address, int bit_index);
    upset_ram = 1'b1;
    upset_one_word = 1'b1;
    upset_target = target;
    upset_address = address;
    upset_bit = bit_index;
    upset_double = 1'b0;
    upset_serial++;
    $display("[cycle %0d] one-bit error in word %0d of %s", cycle, address, ram_paths[target]);
    wait_cycles(2);
    upset_one_word = 1'b0;
  endtask

  // configuration copies on consecutive cycles, each with the active enable following one
  // cycle later, as the register block drives them
  task automatic copy_burst(bit values[]);
    foreach (values[k]) begin
      @(negedge clk);
      if (k > 0) calib_enable = values[k-1];
      cfg_copy = 1'b1;
      cfg_time = coarse_t'(now_tick + 2);
    end
    @(negedge clk);
    calib_enable = values[values.size()-1];
    cfg_copy = 1'b0;
  endtask

  // begin-of-spill that also copies the configuration, as at the top level
  task automatic begin_spill_copy();
    @(negedge clk);
    bos = 1'b1;
    bos_time = coarse_t'(now_tick + 2);
    cfg_copy = 1'b1;
    cfg_time = bos_time;
    @(negedge clk);
    bos = 1'b0;
    cfg_copy = 1'b0;
  endtask

  // one hit of a slice at every tick from first to last, so every copy splits some
  task automatic hits_over(longint first, longint last);
    int pos;
    for (longint key = first; key <= last; key++) begin
      pos = $urandom_range(CODES - 1);
      push_hit(int'(key) & 1, KIND_PAIRED, pos, 1 + $urandom_range(6), $urandom_range(CODES - 1),
               key);
    end
  endtask

  // table errors met by back-to-back paired lookups of one slice are written back at once
  task automatic run_writeback();
    int table_ram;
    int s;
    int bin;
    int lead;
    int trail;
    int hits;
    longint key;
    longint count_before;
    longint reads;
    longint took;
    bit error;
    int value;
    chan_enable = 16'h0003;
    copy_enable(1'b1);
    load_tables(16'h0003);
    table_ram = find_ram(0, active_bank);
    check(table_ram >= 0, "active table RAM found");
    if (table_ram < 0) return;
    $display("  active table RAM: %s", ram_paths[table_ram]);
    hits = 80;
    for (int r = 0; r < 36; r++) begin
      s = r % 2;
      bin = $urandom_range(CODES - 1);
      count_before = corrected_seen;
      first_take_cycle = -1;

      // the leading edge, the trailing edge or both read the entry; half the errors come
      // count_before the burst and half in its middle
      if (r < 18) upset_ram_word(table_ram, s * CODES + bin, $urandom);
      key = now_tick - LAG_MIN;
      for (int h = 0; h < hits; h++) begin
        lead = (r % 3 != 1) ? bin : (bin + 1 + $urandom_range(CODES - 2)) % CODES;
        trail = (r % 3 != 0) ? bin : (bin + 1 + $urandom_range(CODES - 2)) % CODES;
        push_hit(s, KIND_PAIRED, lead, 1 + $urandom_range(8), trail, key + h / 4);
      end
      if (r >= 18) begin
        wait_cycles($urandom_range(8, 60));
        upset_ram_word(table_ram, s * CODES + bin, $urandom);
      end
      drain();
      reads = corrected_seen - count_before;
      took = last_take_cycle - first_take_cycle;
      check(reads >= 1 && reads <= WRITEBACK_READS,
            $sformatf("round %0d: slice %0d entry %0d corrected %0d times before its write-back",
                      r, s, bin, reads));
      check(took <= 2 * hits, $sformatf("round %0d: %0d paired hits taken in %0d cycles", r, hits,
                                        took + 1));

      // the entry now reads back without an error
      count_before = corrected_seen;
      window(0, 0, active_bank, s, bin, 0, error, value);
      wait_cycles(4);
      check(!error && value == tables[active_bank][s][bin] && corrected_seen == count_before,
            $sformatf("round %0d: entry reads %0d (expected %0d) with %0d corrections", r, value,
                      tables[active_bank][s][bin], corrected_seen - count_before));
    end
  endtask

  // load one slice's table into the inactive bank, increasing from a random start
  task automatic load_slice(int s);
    bit error;
    int value;
    int fine;
    fine = $urandom_range(20);
    for (int i = 0; i < CODES; i++) begin
      window(1, 0, 1 - active_bank, s, i, fine, error, value);
      if (error) fail($sformatf("load of slice %0d entry %0d refused", s, i));
      fine += $urandom_range(4, 14);
      if (fine > CENTER_MAX) fine = CENTER_MAX;
    end
  endtask

  // read a table entry back: it must hold the model's value and count no error
  task automatic check_entry(string where, int bank, int s, int bin);
    longint count_before;
    bit error;
    int value;
    count_before = corrected_seen;
    window(0, 0, bank, s, bin, 0, error, value);
    wait_cycles(4);
    check(!error && value == tables[bank][s][bin] && corrected_seen == count_before,
          $sformatf("%s: bank %0d slice %0d entry %0d reads %0d (expected %0d) with %0d corrections",
                    where, bank, s, bin, value, tables[bank][s][bin],
                    corrected_seen - count_before));
  endtask

  // Two table errors found by lookups of back-to-back hits, the second before the first is
  // written back: both are written back and each is counted once
  task automatic run_writeback_pair();
    int table_ram;
    int first;
    int second;
    int other;
    longint key;
    longint count_before;
    chan_enable = 16'h0008;
    copy_enable(1'b1);
    load_tables(16'h0008);
    table_ram = find_ram(0, active_bank);
    check(table_ram >= 0, "active table RAM found");
    if (table_ram < 0) return;
    for (int r = 0; r < 24; r++) begin
      first = $urandom_range(CODES - 1);
      do second = $urandom_range(CODES - 1); while (second == first);
      do other = $urandom_range(CODES - 1); while (other == first || other == second);
      upset_ram_word(table_ram, 3 * CODES + first, $urandom);
      upset_ram_word(table_ram, 3 * CODES + second, $urandom);
      count_before = corrected_seen;
      key = now_tick - LAG_MIN;

      // one paired hit over both entries, or the first entry as the trail of one hit and the
      // second as the lead of the next
      if (r % 2 == 0) begin
        $display("[cycle %0d] round %0d: one paired hit reads entry %0d, then entry %0d", cycle,
                 r, first, second);
        push_hit(3, KIND_PAIRED, first, 1 + $urandom_range(4), second, key);
      end else begin
        $display("[cycle %0d] round %0d: entry %0d as a trail, entry %0d as the next lead", cycle,
                 r, first, second);
        push_hit(3, KIND_PAIRED, other, 1 + $urandom_range(4), first, key);
        push_hit(3, KIND_PAIRED, second, 1 + $urandom_range(4), other, key);
      end
      drain();
      check(corrected_seen - count_before == 2,
            $sformatf("round %0d: %0d corrections for two entries read once each", r,
                      corrected_seen - count_before));
      check_entry($sformatf("round %0d, first entry", r), active_bank, 3, first);
      check_entry($sformatf("round %0d, second entry", r), active_bank, 3, second);
    end
  endtask

  // A table error found by the last hit before a swap, then a write of the same entry as soon
  // as the old active bank takes it: the write's value stays
  task automatic run_writeback_swap();
    int table_ram;
    int old_bank;
    int tries;
    int wdata;
    longint swap_time;
    longint took;
    bit error;
    int value;
    chan_enable = 16'h0008;
    copy_enable(1'b1);
    load_tables(16'h0008);
    for (int r = 0; r < 18; r++) begin
      load_slice(3);
      old_bank = active_bank;
      table_ram = find_ram(0, old_bank);
      check(table_ram >= 0, "active table RAM found");
      if (table_ram < 0) return;
      upset_ram_word(table_ram, 3 * CODES + 5, $urandom);
      begin_spill();
      swap_time = unwrap_past(bos_time);
      check(active_bank != old_bank, $sformatf("round %0d: the group swaps", r));

      // The hit keyed T-1 is the last one before the watermark passes T, and is taken two
      // cycles after it is queued. The first try of the write starts zero to five cycles after
      // that, so that over the rounds a write meets every cycle of the write-back.
      while (now_tick - LAG_MAX - 8 < swap_time - 3) @(posedge clk);
      wdata = $urandom_range(CENTER_MAX);
      took = cycle + 2;
      $display("[cycle %0d] round %0d: hit keyed T-1 reads entry 5 of bank %0d", cycle, r,
               old_bank);
      push_hit(3, KIND_LEADING, 5, 0, 0, swap_time - 1);
      wait_cycles(r % 6);
      tries = 0;
      do begin
        window(1, 0, old_bank, 3, 5, wdata, error, value);
        tries++;
      end while (error && tries < 100);
      check(!error, $sformatf("round %0d: write of entry 5 taken after %0d tries, answered %0d cycles after the lookup",
                              r, tries, cycle - took));
      drain();
      check(last_take_cycle == took, $sformatf("round %0d: hit taken in cycle %0d, expected %0d", r,
                                               last_take_cycle, took));
      check_entry($sformatf("round %0d", r), old_bank, 3, 5);
    end
  endtask

  // Two begin-of-spill messages two core cycles apart with every channel done: the first
  // swaps and clears CALIB_DONE at once, so the second keeps the banks
  task automatic run_swap_twice();
    longint first_time;
    chan_enable = '1;
    copy_enable(1'b1);
    for (int round = 0; round < 2; round++) begin
      $display("[cycle %0d] round %0d: load all 16 slices into bank %0d", cycle, round,
               1 - active_bank);
      for (int s = 0; s < CHANNELS; s++) load_slice(s);
      check_state("after the loads");
      traffic('1, 40, 2, KIND_PAIRED);
      drain();

      @(negedge clk);
      bos = 1'b1;
      bos_time = coarse_t'(now_tick + 2);
      first_time = now_tick + 2;
      @(negedge clk);
      bos = 1'b0;
      check(state.done == '0, $sformatf("CALIB_DONE %04h in the cycle after the first begin-of-spill",
                                        state.done));
      @(negedge clk);
      bos = 1'b1;
      bos_time = coarse_t'(now_tick + 2);
      $display("[cycle %0d] second begin-of-spill %0d ticks after the first", cycle,
               now_tick + 2 - first_time);
      @(negedge clk);
      bos = 1'b0;
      check(state.done == '0 && state.swap_pending === 1'b1,
            $sformatf("CALIB_DONE %04h, swap in progress %0d after the second begin-of-spill",
                      state.done, state.swap_pending));

      // hits keyed on both sides of both times, checked against one swap
      traffic('1, 300, 1, KIND_PAIRED);
      drain();
      wait_cycles(SWAP_LIMIT);
      check(swaps_seen == round + 1 && swaps_model == round + 1,
            $sformatf("round %0d: %0d swap pulses, %0d expected", round, swaps_seen, swaps_model));
      check_state($sformatf("after round %0d", round));
    end
  endtask

  // copies closer than the watermark's lag: the fifth and later fold and are flagged
  task automatic run_fold();
    longint first;
    longint folds_before;
    bit error;
    int value;
    chan_enable = 16'h0003;
    copy_enable(1'b1);
    load_tables(16'h0003);
    wait_cycles(100);

    $display("[cycle %0d] six copies two cycles apart", cycle);
    folds_before = folds_model;
    first = now_tick + 2;
    for (int k = 0; k < 6; k++) copy_enable(k % 2 == 0);
    hits_over(first - 8, now_tick + 8);
    drain();
    check(folds_model - folds_before == 2, $sformatf("%0d folds expected", folds_model - folds_before));
    wait_cycles(100);

    $display("[cycle %0d] seven copies on consecutive cycles", cycle);
    folds_before = folds_model;
    first = now_tick + 2;
    copy_burst('{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0});
    hits_over(first - 8, now_tick + 8);
    drain();
    check(folds_model - folds_before == 3, $sformatf("%0d folds expected", folds_model - folds_before));
    copy_enable(1'b1);
    wait_cycles(100);

    // a swapping begin-of-spill that is folded swaps at the next copy's time
    $display("[cycle %0d] a swapping begin-of-spill folded by the copy after it", cycle);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < CODES; i++) begin
        window(1, 0, 1 - active_bank, s, i, CENTER_MAX - 4 * (CODES - i), error, value);
        if (error) fail($sformatf("load of slice %0d entry %0d refused", s, i));
      end
    end
    folds_before = folds_model;
    first = now_tick + 2;
    copy_enable(1'b1);
    copy_enable(1'b0);
    copy_enable(1'b1);
    begin_spill_copy();
    wait_cycles(3);
    copy_enable(1'b1);
    hits_over(first - 8, now_tick + 8);
    drain();
    check(folds_model - folds_before == 1, $sformatf("%0d fold expected", folds_model - folds_before));
    check(swaps_seen == 2 && swaps_model == 2, $sformatf("%0d swaps", swaps_seen));
    check(folds_seen == folds_model, $sformatf("%0d folds flagged, %0d expected", folds_seen,
                                               folds_model));
  endtask

  // upsets of the window's triplicated transfer state while accesses are in flight
  task automatic run_window_tmr();
    int targets[$];
    int upsets;
    int kind;
    int s;
    int bin;
    int wdata;
    bit error;
    int value;
    chan_enable = 16'h0003;
    copy_enable(1'b1);
    foreach (tmr_paths[i]) if (path_has(tmr_paths[i], "u_window")) targets.push_back(i);
    foreach (targets[i]) $display("  window state: %s (%0d bits)", tmr_paths[targets[i]],
                                  tmr_widths[targets[i]]);
    check(targets.size() == 3, $sformatf("%0d triplicated window registers found", targets.size()));
    if (targets.size() == 0) return;
    upsets = 0;
    for (int k = 0; k < 2 * CODES + 90; k++) begin
      // load slices 0 and 1 first, then mix reads, loads and refused writes
      kind = k < 2 * CODES ? 1 : $urandom_range(3);
      s = k < 2 * CODES ? k / CODES : $urandom_range(1);
      bin = k < 2 * CODES ? k % CODES : $urandom_range(CODES - 1);
      wdata = $urandom_range(CENTER_MAX);
      fork
        window(kind == 1 || kind == 3, kind == 2, kind == 3 ? active_bank : 1 - active_bank, s,
               bin, wdata, error, value);
        begin
          wait_cycles($urandom_range(5));
          upset_tmr(targets[$urandom_range(targets.size() - 1)], $urandom_range(2), $urandom);
        end
      join
      upsets++;
      case (kind)
        0: check(!error && value == tables[1 - active_bank][s][bin],
                 $sformatf("table read of slice %0d bin %0d: %0d, expected %0d", s, bin, value,
                           tables[1 - active_bank][s][bin]));
        1: check(!error, $sformatf("load of slice %0d bin %0d taken", s, bin));
        2: check(!error && value == 0, $sformatf("histogram read of an idle slice: %0d", value));
        default: check(error, "load of the active bank refused");
      endcase
    end
    check(tmr_seen >= upsets, $sformatf("tmr_error_o in %0d cycles after %0d upsets", tmr_seen,
                                        upsets));
    check(answer_count == upsets, $sformatf("%0d answers to %0d accesses", answer_count, upsets));
  endtask

  // core reset and fast reset in the middle of histograms
  task automatic run_reset();
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    start(16'h00FF, 12);
    while (h_run[0] || h_run[1] || h_run[2] || h_run[3]) traffic(16'h000F, 200, 2, KIND_PAIRED);
    traffic(16'h00F0, 300, 2, KIND_PAIRED);
    drain();
    for (int s = 0; s < 4; s++) wait_done(s);
    chan_enable = 16'h000F;
    begin_spill();
    traffic(16'h000F, 100, 2, KIND_PAIRED);
    drain();
    check(state.active_valid === 1'b1, "tables valid after the swap");

    $display("[cycle %0d] fast reset stops histograms, keeps tables and DONE", cycle);
    start(16'h0030, 12);
    traffic(16'h0030, 100, 2, KIND_PAIRED);
    drain();
    @(negedge clk);
    fast_in_reset = 1'b1;
    wait_cycles(6);
    @(negedge clk);
    fast_in_reset = 1'b0;
    wait_cycles(8);
    check(state.running == '0, "no histogram runs after a fast reset");
    check_state("after the fast reset");
    traffic(16'h000F, 200, 2, KIND_PAIRED);
    drain();

    $display("[cycle %0d] core reset in mid-traffic", cycle);
    start(16'h00F0, 12);
    for (int k = 0; k < 100; k++) void'(push_random($urandom_range(7), KIND_PAIRED));
    wait_cycles(20);
    reset_unit();
    check(state.running == '0 && state.done == '0 && state.skipped == '0 &&
          state.active_bank == 1'b0 && state.active_valid == 1'b0, "a core reset clears the calibration state");
    copy_enable(1'b1);
    traffic(16'h00FF, 300, 2, KIND_PAIRED);
    drain();
    check(calibrated_out > 0, "hits were calibrated before the reset");
  endtask

  // Bursts at one beat per cycle under random holds from the next unit, with window reads
  // keeping the tables busy at times
  task automatic run_hold();
    bit error;
    int value;
    bit bursts_done;
    chan_enable = '1;
    copy_enable(1'b1);
    bursts_done = 1'b0;
    fork
      begin
        for (int b = 0; b < 30; b++) begin
          for (int h = 0; h < 150; h++) void'(push_random($urandom_range(15), KIND_PAIRED));
          for (int k = 0; k < 5; k++) push_loss($urandom_range(15), $urandom_range(300));
          while (stim.size() > 0) @(posedge clk);
          wait_cycles($urandom_range(10, 60));
        end
        bursts_done = 1'b1;
      end
      begin
        while (!bursts_done) begin
          @(negedge clk);
          if ($urandom_range(9) == 0) begin
            held_runs++;
            hold = 1'b1;
            repeat ($urandom_range(3) == 0 ? $urandom_range(8, 40) : $urandom_range(1, 5))
              @(negedge clk);
            hold = 1'b0;
          end
        end
      end
      begin
        while (!bursts_done) begin
          window(0, 0, $urandom_range(1), $urandom_range(15), $urandom_range(CODES - 1), 0,
                 error, value);
          wait_cycles($urandom_range(5, 30));
        end
      end
    join
    hold = 1'b0;
    drain();
    $display("  %0d holds (%0d long), %0d held cycles, %0d beats left in the first cycles of a hold",
             held_runs, held_long_runs, held_cycles, beats_while_held);
    check(held_long_runs > 20 && beats_while_held > 20,
          "long holds met beats already taken, and those beats left");
  endtask

  // a flush drops the hit path and the unit carries on
  task automatic run_flush();
    chan_enable = '1;
    copy_enable(1'b0);
    for (int k = 0; k < 4; k++) begin
      for (int h = 0; h < 100; h++) void'(push_random($urandom_range(15), KIND_PAIRED));
      wait_cycles($urandom_range(20, 80));
      @(negedge clk);
      flush = 1'b1;
      flush_cycle = cycle + 1;
      reset_cycle = cycle + 1;
      @(negedge clk);
      flush = 1'b0;
      wait_cycles(200);
    end
    traffic('1, 400, 0, KIND_PAIRED);
    drain();
  endtask

  // a decreasing table loaded over the window makes ToTs negative, and they are sent as 0
  task automatic run_negative_tot();
    bit error;
    int value;
    int lead;
    int trail;
    int negative;
    chan_enable = 16'h0003;
    copy_enable(1'b1);

    // load slice 0 decreasing and slice 1 increasing into the inactive bank
    $display("[cycle %0d] load a decreasing table for slice 0 into bank %0d", cycle, 1 - active_bank);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < CODES; i++) begin
        window(1, 0, 1 - active_bank, s, i, s == 0 ? CENTER_MAX - 16 * i : 16 * i + 4, error, value);
        if (error) fail($sformatf("load of slice %0d entry %0d refused", s, i));
      end
    end
    begin_spill();

    // keys after the swap, trailing edge in a later bin of the same or the next tick
    wait_cycles(LAG_MAX);
    negative = 0;
    for (int h = 0; h < 400; h++) begin
      lead = $urandom_range(CODES - 2);
      trail = $urandom_range(lead + 1, CODES - 1);
      if (h % 4 == 3) begin
        push_hit(1, KIND_PAIRED, lead, $urandom_range(1), trail);
      end else begin
        push_hit(0, KIND_PAIRED, lead, h % 4 == 2, trail);
        if (h % 4 != 2) negative++;
      end
      if (h % 16 == 15) wait_cycles(16);
    end
    drain();
    check(swaps_seen == 1, $sformatf("%0d swap pulses", swaps_seen));
    check(calibrated_out == 400 && negative > 0,
          $sformatf("%0d of 400 hits calibrated, %0d with a ToT below 0 sent as 0", calibrated_out,
                    negative));
  endtask

  // a restart or an abort drops the channel's edges still waiting in the queue
  task automatic run_stale();
    logic [CHANNELS-1:0] restart;
    logic [CHANNELS-1:0] stop;
    chan_enable = 16'h0007;
    copy_enable(1'b1);
    start(16'h0007, 12);
    for (int round = 0; round < 6; round++) begin
      // wait for keys past the start time, so that the burst is counted
      wait_cycles(LAG_MAX);
      restart = 16'h0001 << (round % 3);
      stop = 16'h0001 << ((round + 1) % 3);
      $display("[cycle %0d] burst of 15 paired hits, then restart %04h and abort %04h", cycle,
               restart, stop);

      // Uncalibrated hits are taken one a cycle and leave the queue one per four cycles, so
      // 15 of them leave about 12 entries queued, short of a full queue.
      for (int h = 0; h < 15; h++) void'(push_random(h % 3, KIND_PAIRED));
      while (stim.size() > 0) @(posedge clk);
      @(negedge clk);
      calib_log2 = 5'd12;
      calib_start = restart;
      calib_abort = stop;
      calib_start_time = coarse_t'(now_tick + 2);
      @(negedge clk);
      calib_start = '0;
      calib_abort = '0;
      drain();
      check(state.running[round % 3] === 1'b1 && state.running[(round + 1) % 3] === 1'b0,
            $sformatf("slice %0d restarted and slice %0d stopped", round % 3, (round + 1) % 3));
      start(stop, 12);
    end

    // finish every histogram at a pace the queue keeps up with
    while (h_run[0] || h_run[1] || h_run[2]) traffic(16'h0007, 200, 3, KIND_PAIRED);
    drain();
    for (int s = 0; s < 3; s++) wait_done(s);
    check(skips_seen == 0, $sformatf("%0d skips with the queue never full", skips_seen));
    check_state("after the restarts");
    for (int s = 0; s < 3; s++) check_slice(s, 1'b1);
  endtask

  // single-bit errors in the table and histogram RAMs, corrected in the same cycles
  task automatic run_ecc_carry();
    int table_ram;
    int histogram_ram;
    int s;
    int lead;
    int trail;
    int hits;
    bit looked_up[CHANNELS][CODES];
    longint counts[CODES];
    longint table_least;
    longint filled;
    longint corrected_before;
    longint corrected;
    int bad;
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    histogram_ram = find_ram(1);

    // calibrate and swap in
    start(16'h00FF, 12);
    while (h_run[0] || h_run[1] || h_run[2] || h_run[3] || h_run[4] || h_run[5] || h_run[6] || h_run[7])
      traffic(16'h00FF, 400, 3, KIND_PAIRED);
    drain();
    for (int c = 0; c < 8; c++) wait_done(c);
    begin_spill();
    traffic(16'h00FF, 100, 2, KIND_PAIRED);
    drain();
    table_ram = find_ram(0, active_bank);
    check(table_ram >= 0 && histogram_ram >= 0 && table_ram != histogram_ram,
          "active table and histogram RAMs found");
    if (table_ram < 0 || histogram_ram < 0) return;

    // fill histogram bins of slices 0 to 3
    start(16'h000F, 16);
    wait_cycles(LAG_MAX);
    traffic(16'h000F, 300, 3, KIND_PAIRED);
    drain();
    filled = 0;
    for (int c = 0; c < 4; c++) for (int i = 0; i < CODES; i++) if (h_counts[c][i] > 0) filled++;

    // One hit in four goes to a histogram, so the queue keeps up, and the other hits' lookups
    // meet the histogram's reads in the same cycles.
    $display("[cycle %0d] single-bit errors in both RAMs, then 800 paired hits back to back", cycle);
    corrected_before = corrected_seen;
    flip_cycle = cycle;
    upset_ram_words(table_ram, $urandom, 1'b0);
    upset_ram_words(histogram_ram, $urandom, 1'b0);
    foreach (looked_up[c, i]) looked_up[c][i] = 1'b0;
    hits = 800;
    for (int h = 0; h < hits; h++) begin
      s = h % 4 == 0 ? (h / 4) % 4 : 4 + $urandom_range(3);
      lead = $urandom_range(CODES - 1);
      trail = $urandom_range(CODES - 1);
      push_hit(s, KIND_PAIRED, lead, 1 + $urandom_range(4), trail);
      looked_up[s][lead] = 1'b1;
      looked_up[s][trail] = 1'b1;
    end
    drain();

    // histograms exact, then every bin read once more over the window
    bad = 0;
    for (int c = 0; c < 4; c++) begin
      read_histogram(c, counts);
      for (int i = 0; i < CODES; i++) if (counts[i] != h_counts[c][i]) bad++;
    end
    check(bad == 0, $sformatf("histograms of slices 0 to 3 match the model after the errors (%0d bins off)", bad));
    wait_cycles(16);

    // Each filled bin is corrected once, by its first read after the upset, because every
    // read-modify-write stores a clean word. A table entry is corrected at least once if it
    // was looked up, and at most once a lookup.
    table_least = 0;
    foreach (looked_up[c, i]) table_least += looked_up[c][i];
    corrected = corrected_seen - corrected_before;
    check(uncorrectable_seen == 0, $sformatf("%0d uncorrectable errors", uncorrectable_seen));
    check(corrected >= filled + table_least && corrected <= filled + 2 * hits,
          $sformatf("%0d corrections counted, %0d histogram bins and %0d to %0d table lookups",
                    corrected, filled, table_least, 2 * hits));
    abort(16'h000F);
    for (int c = 0; c < 4; c++) model_stop(c);
  endtask

  // More uncorrectable errors than one a cycle: double-bit errors in both copies of the active
  // table meet back-to-back paired lookups, which find one a cycle, while window reads of
  // filled histogram bins with double-bit errors find more. The carry saturates, so fewer
  // errors are reported than were found, and still one in every cycle with a lookup error.
  task automatic run_ecc_saturate();
    int table_ram;
    int histogram_ram;
    int s;
    int bin;
    int hits;
    int filled_reads;
    int reads;
    int refused;
    longint found;
    longint reported;
    longint uncorrectable_before;
    bit error;
    int value;
    chan_enable = 16'h00FF;
    copy_enable(1'b1);
    histogram_ram = find_ram(1);

    // calibrate and swap in
    start(16'h00FF, 12);
    while (h_run[0] || h_run[1] || h_run[2] || h_run[3] || h_run[4] || h_run[5] || h_run[6] || h_run[7])
      traffic(16'h00FF, 400, 3, KIND_PAIRED);
    drain();
    for (int c = 0; c < 8; c++) wait_done(c);
    begin_spill();
    traffic(16'h00FF, 100, 2, KIND_PAIRED);
    drain();
    table_ram = find_ram(0, active_bank);
    check(table_ram >= 0 && histogram_ram >= 0 && table_ram != histogram_ram,
          "active table and histogram RAMs found");
    if (table_ram < 0 || histogram_ram < 0) return;

    // fill histogram bins of slices 0 to 3, then stop them, so that only window reads meet
    // their errors
    start(16'h000F, 16);
    wait_cycles(LAG_MAX);
    traffic(16'h000F, 300, 3, KIND_PAIRED);
    drain();
    abort(16'h000F);
    wait_cycles(16);

    $display("[cycle %0d] double-bit errors in both RAMs, then 400 paired hits back to back with window reads of the histogram",
             cycle);
    flip_cycle = cycle;
    table_broken = 1'b1;
    upset_ram_words(table_ram, $urandom, 1'b1);
    upset_ram_words(histogram_ram, $urandom, 1'b1);
    uncorrectable_before = uncorrectable_seen;
    hits = 400;
    for (int h = 0; h < hits; h++) begin
      push_hit(4 + $urandom_range(3), KIND_PAIRED, $urandom_range(CODES - 1), 1 + $urandom_range(4),
               $urandom_range(CODES - 1));
    end
    filled_reads = 0;
    reads = 0;
    refused = 0;
    while (stim.size() > 0) begin
      s = reads % 4;
      bin = (reads / 4) % CODES;
      window(0, 1, 0, s, bin, 0, error, value);
      if (error) refused++;
      if (h_counts[s][bin] > 0) filled_reads++;
      reads++;
    end
    drain();
    check(refused == 0, $sformatf("%0d of %0d histogram reads refused", refused, reads));
    wait_cycles(16);

    // Every edge lookup and every read of a filled bin finds its error
    found = 2 * hits + filled_reads;
    reported = uncorrectable_seen - uncorrectable_before;
    $display("  %0d uncorrectable errors found (%0d edge lookups, %0d of %0d histogram reads filled), %0d reported",
             found, 2 * hits, filled_reads, reads, reported);
    check(filled_reads > 8, $sformatf("%0d window reads of filled bins during the burst", filled_reads));
    check(reported >= 2 * hits && reported < found,
          $sformatf("%0d uncorrectable errors reported for %0d found, at least one a cycle with a lookup error and fewer than found",
                    reported, found));
  endtask

  //--------------------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------------------

  initial begin
    int first;
    int last;
    errors = 0;
    cycle = 0;
    now_tick = 1000;
    last_key = 0;
    wm_in_abs = 0;
    wm_taken_abs = 0;
    flush_cycle = -1;
    flip_cycle = -1000;
    reset_cycle = 0;
    upset_serial = 0;
    upset_one_word = 1'b0;
    upset_address = 0;
    folds_seen = 0;
    folds_model = 0;
    first_take_cycle = -1;
    last_take_cycle = -1;
    presenting = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    fast_in_reset = 1'b0;
    chan_enable = '0;
    hit_valid = 1'b0;
    loss_valid = 1'b0;
    hit_in = '0;
    watermark_in = '0;
    calib_enable = 1'b0;
    cfg_copy = 1'b0;
    cfg_time = '0;
    bos = 1'b0;
    bos_time = '0;
    calib_log2 = 5'd16;
    calib_start = '0;
    calib_abort = '0;
    calib_start_time = '0;
    access = '0;
    hold = 1'b0;
    held_for = 0;
    held_cycles = 0;
    held_runs = 0;
    held_long_runs = 0;
    beats_while_held = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    $display("scenario %s, watchdog %0d cycles", scenario, watchdog_cycles);
    draw_weights(0.32);
    model_reset();
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    wait_cycles(4);
    check(state.running == '0 && state.done == '0 && state.active_valid == 1'b0,
          "calibration state clear after reset");

    case (scenario)
      "basic": run_basic();
      "limits": begin
        if (!$value$plusargs("FIRST=%d", first)) first = 12;
        if (!$value$plusargs("LAST=%d", last)) last = 20;
        run_limits(first, last);
      end
      "swap": run_swap();
      "swap_engine": run_swap_engine();
      "apb": run_apb();
      "burst": run_burst();
      "ecc": run_ecc(1'b0);
      "ecc_double": run_ecc(1'b1);
      "tmr": run_tmr();
      "reset": run_reset();
      "flush": run_flush();
      "negative_tot": run_negative_tot();
      "stale": run_stale();
      "ecc_carry": run_ecc_carry();
      "ecc_saturate": run_ecc_saturate();
      "writeback": run_writeback();
      "writeback_pair": run_writeback_pair();
      "writeback_swap": run_writeback_swap();
      "swap_twice": run_swap_twice();
      "fold": run_fold();
      "window_tmr": run_window_tmr();
      "hold": run_hold();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    check(folds_seen == folds_model,
          $sformatf("%0d folded configuration copies flagged, %0d expected", folds_seen, folds_model));
    $display("%s: %0d hits (%0d calibrated) and %0d loss marks out, %0d swaps, %0d folds, %0d done pulses, %0d skips, %0d corrected, %0d uncorrectable, %0d TMR cycles",
             scenario, hits_out, calibrated_out, marks_out, swaps_seen, folds_seen, done_pulses,
             skips_seen, corrected_seen, uncorrectable_seen, tmr_seen);
    if (errors == 0) $display("PASS %s", scenario);
    else $error("FAIL %s: %0d errors", scenario, errors);
    $finish;
  end

endmodule
