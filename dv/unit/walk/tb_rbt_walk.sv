// Walk correction unit testbench

`timescale 1ps / 1fs

// The model keeps its state in blocking assignments inside the clocked processes, and
// computes in int and longint before narrowing to port fields.
// verilator lint_off BLKSEQ
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL

module tb_rbt_walk;
  import rbt_pkg::*;

  localparam int CHANNELS = GROUP_CHANNELS;
  localparam int SEGMENTS = WALK_SEGMENTS;
  localparam longint WRAP = longint'(1) << COARSE_W;
  // beats between a take upstream and their arrival, as calibration's pipeline has them
  localparam int UPSTREAM = CALIB_LOOKUP_LATENCY;
  // ticks after a begin-of-spill for which upstream keeps its clamp armed
  localparam int FLOOR_ARMED = 64;
  localparam int ANSWER_LIMIT = 16;
  // bank bit of the unit's settled register, above its count of queued beats
  localparam int SETTLED_BANK_BIT = 4;

  // one input beat, keyed in absolute ticks
  typedef struct {
    bit     loss;
    hit_t   hit;
    longint key_tick;
  } beat_t;

  // one expected output beat
  typedef struct {
    bit     loss;
    hit_t   hit;
    bit     walk;
    int     correction;
    longint key_tick;
    longint floor_tick;
    bit     floor;
  } expect_t;

  // table state in force for hits keyed from one tick on
  typedef struct {
    longint              from;
    int                  shift;
    logic [CHANNELS-1:0] enable;
    int                  bank;
    logic [CHANNELS-1:0] valid;
    bit                  floor;
    longint              floor_tick;
  } epoch_t;

  // DUT ports
  logic                      clk;
  logic                      rst_n;
  logic                      flush;
  group_stream_t             stream_in;
  logic                      ready;
  walk_stream_t              stream_out;
  logic                      newest_bank;
  logic         [CHANNELS-1:0] newest_valid;
  logic                      swap_request;
  logic                      swap_ready;
  logic                      swap;
  logic         [CHANNELS-1:0] loaded_out;
  walk_access_t              access;
  walk_answer_t              answer;
  walk_state_t               state;
  logic                      swap_requested;
  logic                      swap_pulse;
  logic                      ecc_corrected;
  logic                      ecc_uncorrectable;
  logic         [CHANNELS-1:0] loss_pulse;
  logic                      tmr_error;

  // stimulus and upstream pipeline
  beat_t                     stim             [$];
  group_stream_t             upstream         [$];
  longint                    wm_tick;
  longint                    wm_sent;
  int                        hold_watermark;
  int                        gap_percent;
  longint                    cycle;
  longint                    watchdog_cycles;

  // model
  int                        offset_table     [2][CHANNELS][SEGMENTS];
  int                        slope_table      [2][CHANNELS][SEGMENTS];
  bit                        flipped_single   [2][CHANNELS][SEGMENTS];
  bit                        flipped_double   [2][CHANNELS][SEGMENTS];
  epoch_t                    epochs           [$];
  logic         [CHANNELS-1:0] loaded;
  bit                        requested;
  bit                        track_pending;
  longint                    calib_waiting    [$];
  longint                    folds_modelled;
  bit                        pending_model;
  int                        shadow_shift;
  logic         [CHANNELS-1:0] shadow_enable;
  expect_t                   expected         [$];

  // results
  string                     scenario;
  int                        errors;
  longint                    hits_out;
  longint                    marks_out;
  longint                    walked_out;
  longint                    clamped_low;
  longint                    clamped_high;
  longint                    clamped_floor;
  longint                    beyond_last;
  longint                    corrected_seen;
  longint                    uncorrectable_seen;
  longint                    loss_seen;
  longint                    swaps_seen;
  longint                    not_ready_cycles;
  longint                    writebacks_checked;
  longint                    out_wm_tick;
  bit                        upsets_allowed;
  longint                    upsets_done;
  longint                    upsets_with_older;

  rbt_walk dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .stream_i           (stream_in),
      .ready_o            (ready),
      .stream_o           (stream_out),
      .bank_i             (newest_bank),
      .valid_i            (newest_valid),
      .swap_request_i     (swap_request),
      .swap_ready_o       (swap_ready),
      .swap_i             (swap),
      .loaded_o           (loaded_out),
      .access_i           (access),
      .answer_o           (answer),
      .state_o            (state),
      .swap_requested_o   (swap_requested),
      .swap_o             (swap_pulse),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .loss_o             (loss_pulse),
      .tmr_error_o        (tmr_error)
  );

  initial clk = 1'b0;
  always #1607 clk = !clk;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  //--------------------------------------------------------------------------------------
  // Reference arithmetic, written apart from the design
  //--------------------------------------------------------------------------------------

  // Segment and position of a ToT
  function automatic void segment_of(int tot, int shift, output int segment, output int frac);
    segment = tot / (1 << shift);
    frac = tot % (1 << shift);
    if (segment >= SEGMENTS) begin
      segment = SEGMENTS - 1;
      frac = (1 << shift) - 1;
    end
  endfunction

  // Correction before the begin-of-spill floor, and whether a clamp acted
  function automatic int table_correction(int offset, int slope, int frac, int shift,
                                          output int raw);
    longint product;
    longint quotient;
    product = longint'(slope) * longint'(frac);
    quotient = product / (longint'(1) << shift);
    if (product < 0 && quotient * (longint'(1) << shift) != product) quotient--;
    raw = offset + int'(quotient);
    if (raw < 0) return 0;
    if (raw > WALK_CORR_MAX) return WALK_CORR_MAX;
    return raw;
  endfunction

  function automatic epoch_t epoch_at(longint tick);
    epoch_t e;
    e = epochs[0];
    foreach (epochs[i]) if (epochs[i].from <= tick) e = epochs[i];
    return e;
  endfunction

  // Expected output of one beat, from the tables in force at its key
  function automatic expect_t expect_of(beat_t b);
    expect_t e;
    epoch_t  epoch;
    int      slice;
    int      segment;
    int      frac;
    int      raw;
    int      limit;
    e = '{loss: b.loss, hit: b.hit, walk: 0, correction: 0, key_tick: b.key_tick,
          floor_tick: 0, floor: 0};
    if (b.loss) return e;
    epoch = epoch_at(b.key_tick);
    slice = b.hit.slice;
    if (b.hit.kind != KIND_PAIRED || !epoch.enable[slice] || !epoch.valid[slice]) return e;
    segment_of(b.hit.tot, epoch.shift, segment, frac);
    if (flipped_double[epoch.bank][slice][segment]) begin
      e.loss = 1'b1;
      return e;
    end
    e.walk = 1'b1;
    e.correction = table_correction(offset_table[epoch.bank][slice][segment],
                                    slope_table[epoch.bank][slice][segment], frac, epoch.shift,
                                    raw);
    if (raw < 0) clamped_low++;
    if (raw > WALK_CORR_MAX) clamped_high++;
    if (b.hit.tot >= (SEGMENTS << epoch.shift)) beyond_last++;
    if (epoch.floor && b.key_tick >= epoch.floor_tick &&
        b.key_tick < epoch.floor_tick + WALK_REACH) begin
      limit = int'(b.key_tick - epoch.floor_tick) * 512 + b.hit.fine;
      if (e.correction > limit) begin
        e.correction = limit;
        clamped_floor++;
      end
    end
    e.floor = epoch.floor;
    e.floor_tick = epoch.floor_tick;
    if (flipped_single[epoch.bank][slice][segment]) begin
      flipped_single[epoch.bank][slice][segment] = 1'b0;
    end
    return e;
  endfunction

  // Walk state that calibration's copies select for a beat at its key
  function automatic walk_select_t select_of(beat_t b);
    epoch_t       e;
    walk_select_t selection;
    e = epoch_at(b.key_tick);
    selection.walk = !b.loss && b.hit.kind == KIND_PAIRED && e.enable[b.hit.slice] &&
        e.valid[b.hit.slice];
    selection.bank = 1'(e.bank);
    selection.shift = walk_shift_t'(e.shift);
    selection.floor = e.floor && b.key_tick < e.floor_tick + FLOOR_ARMED;
    selection.floor_time = coarse_t'(e.floor_tick);
    return selection;
  endfunction

  //--------------------------------------------------------------------------------------
  // Upstream: takes a beat when the unit is ready, delivers it UPSTREAM cycles later, with
  // the walk state of its key and the bank settled at the watermark, as calibration does
  //--------------------------------------------------------------------------------------

  always @(posedge clk) begin
    group_stream_t beat;
    cycle++;
    if (cycle == watchdog_cycles) $fatal(1, "watchdog: %s still running after %0d cycles",
                                          scenario, cycle);
    if (rst_n !== 1'b1) begin
      upstream.delete();
      stream_in <= '0;
    end else begin
      if (ready !== 1'b1) not_ready_cycles++;
      beat = '0;
      if (stim.size() > 0) begin
        if (stim[0].key_tick > wm_tick) wm_tick = stim[0].key_tick;
      end
      if (ready === 1'b1 && stim.size() > 0 && $urandom_range(99) >= gap_percent) begin
        beat_t b;
        b = stim.pop_front();
        expected.push_back(expect_of(b));
        beat.hit_valid = !b.loss;
        beat.loss_valid = b.loss;
        beat.hit = b.hit;
        beat.walk = select_of(b);
      end
      // calibration held without taking keeps sending the watermark of its last taken beat
      if (hold_watermark > 0) hold_watermark--;
      else wm_sent = wm_tick;
      beat.watermark = coarse_t'(wm_sent);
      beat.walk_settled = 1'(epoch_at(wm_sent).bank);
      upstream.push_back(beat);
      if (upstream.size() > UPSTREAM) stream_in <= upstream.pop_front();
      else stream_in <= '{watermark: beat.watermark, walk_settled: beat.walk_settled, default: '0};
    end
    newest_bank  <= 1'(epochs[$].bank);
    newest_valid <= epochs[$].valid;
  end

  //--------------------------------------------------------------------------------------
  // Output monitor and counter pulses
  //--------------------------------------------------------------------------------------

  always @(posedge clk) begin
    expect_t e;
    longint  corrected;
    if (rst_n === 1'b1) begin
      if (ecc_corrected) corrected_seen++;
      if (ecc_uncorrectable) uncorrectable_seen++;
      if (swap_pulse) swaps_seen++;
      check(!tmr_error || upsets_allowed, "voter mismatch without an upset");
      check($countones(loss_pulse) <= 1, "more than one loss pulse in a cycle");
      if (loss_pulse != '0) loss_seen++;

      if (stream_out.hit_valid || stream_out.loss_valid) begin
        if (expected.size() == 0) begin
          check(0, "output beat without an expected beat");
        end else begin
          e = expected.pop_front();
          if (e.loss) marks_out++;
          else hits_out++;
          check(stream_out.loss_valid == e.loss && stream_out.hit_valid == !e.loss,
                $sformatf("beat keyed %0d: loss %0d, expected %0d", e.key_tick,
                          stream_out.loss_valid, e.loss));
          check(stream_out.hit.hit.key == e.hit.key && stream_out.hit.hit.slice == e.hit.slice,
                $sformatf("beat keyed %0d: key or slice changed", e.key_tick));
          if (e.loss) begin
            check(stream_out.loss_span == '0, "loss mark spans more than its key");
          end else begin
            check(stream_out.hit.hit == e.hit, $sformatf("beat keyed %0d: hit fields changed",
                                                         e.key_tick));
            check(stream_out.hit.walk == e.walk, $sformatf(
                  "hit keyed %0d slice %0d kind %0d tot %0d: walk mark %0d, expected %0d",
                  e.key_tick, e.hit.slice, e.hit.kind, e.hit.tot, stream_out.hit.walk, e.walk));
            check(int'(stream_out.hit.correction) == e.correction, $sformatf(
                  "hit keyed %0d slice %0d tot %0d: correction %0d, expected %0d", e.key_tick,
                  e.hit.slice, e.hit.tot, stream_out.hit.correction, e.correction));
            if (e.walk) walked_out++;
            // never before the begin-of-spill the hit is keyed at or after
            corrected = e.key_tick * 512 + e.hit.fine - stream_out.hit.correction;
            if (e.floor && e.key_tick >= e.floor_tick) begin
              check(corrected >= e.floor_tick * 512, $sformatf(
                    "hit keyed %0d corrected to %0d fine, before the spill start at %0d",
                    e.key_tick, corrected, e.floor_tick * 512));
            end
          end
        end
      end

      // the watermark never goes back and never passes a beat still to come
      if (out_wm_tick != 0) begin
        check(!time_before(stream_out.watermark, coarse_t'(out_wm_tick)),
              "output watermark went back");
      end
      out_wm_tick = stream_out.watermark;
      if (stream_out.hit_valid || stream_out.loss_valid) begin
        check(!time_before(stream_out.hit.hit.key.coarse, stream_out.watermark),
              "beat keyed before its watermark");
      end
    end
  end

  // A corrected lookup entry is written back to the bank read in the cycle after its data
  // came out, two cycles after the read
  typedef struct {
    int     bank;
    int     addr;
    longint due;
  } writeback_due_t;
  writeback_due_t writebacks_due[$];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      writeback_due_t left[$];
      left.delete();
      foreach (writebacks_due[i]) begin
        int b;
        b = writebacks_due[i].bank;
        if (dut.u_table.ram_req[b] && dut.u_table.ram_we[b] &&
            dut.u_table.ram_addr[b] == writebacks_due[i].addr) begin
          writebacks_checked++;
        end else begin
          left.push_back(writebacks_due[i]);
        end
      end
      writebacks_due = left;
      if (dut.u_table.look_corrected) begin
        writebacks_due.push_back('{bank: dut.u_table.look_q.bank, addr: dut.u_table.look_q.addr,
                                   due: cycle});
      end
      // report an overdue entry once
      left.delete();
      foreach (writebacks_due[i]) begin
        check(writebacks_due[i].due >= cycle, $sformatf(
              "corrected entry %0d of bank %0d not written back in time",
              writebacks_due[i].addr, writebacks_due[i].bank));
        if (writebacks_due[i].due >= cycle) left.push_back(writebacks_due[i]);
      end
      writebacks_due = left;
    end
  end

  //--------------------------------------------------------------------------------------
  // Stimulus tasks
  //--------------------------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every beat has come out
  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      if (stim.size() == 0 && expected.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  // One window access, as the register block sends it after moving its pointer
  task automatic window(bit write, int bank, int slice, int segment, int offset, int slope,
                        output bit error, output int rd_offset, output int rd_slope);
    int waited;
    @(posedge clk);
    access <= '{valid: 1'b1, write: write, bank: bank, slice: slice, segment: segment,
                wdata: '{slope: slope, offset: offset}};
    @(posedge clk);
    access <= '0;
    waited = 0;
    while (answer.done !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > ANSWER_LIMIT) begin
        check(0, "window access not answered");
        break;
      end
    end
    error = answer.error;
    rd_offset = answer.rdata.offset;
    rd_slope = answer.rdata.slope;
  endtask

  // Write one entry and keep the model in step with the answer
  task automatic write_entry(int bank, int slice, int segment, int offset, int slope,
                             bit expect_error);
    bit error;
    int rd_offset;
    int rd_slope;
    window(1'b1, bank, slice, segment, offset, slope, error, rd_offset, rd_slope);
    check(error == expect_error, $sformatf("write of bank %0d slice %0d segment %0d: error %0d",
                                           bank, slice, segment, error));
    if (!error) begin
      offset_table[bank][slice][segment] = offset;
      slope_table[bank][slice][segment] = slope;
      flipped_single[bank][slice][segment] = 1'b0;
      flipped_double[bank][slice][segment] = 1'b0;
      if (segment == SEGMENTS - 1) loaded[slice] = 1'b1;
    end
  endtask

  // Read one entry back and compare it with the model
  task automatic read_entry(int bank, int slice, int segment);
    bit error;
    int rd_offset;
    int rd_slope;
    window(1'b0, bank, slice, segment, 0, 0, error, rd_offset, rd_slope);
    check(!error, "window read refused");
    check(rd_offset == offset_table[bank][slice][segment] &&
          rd_slope == slope_table[bank][slice][segment],
          $sformatf("bank %0d slice %0d segment %0d reads %0d/%0d, expected %0d/%0d", bank,
                    slice, segment, rd_offset, rd_slope, offset_table[bank][slice][segment],
                    slope_table[bank][slice][segment]));
  endtask

  // Random entry, a quarter of them at the limits
  function automatic void draw_entry(output int offset, output int slope);
    case ($urandom_range(7))
      0: begin
        offset = 0;
        slope = -512;
      end
      1: begin
        offset = WALK_CORR_MAX;
        slope = 511;
      end
      default: begin
        offset = $urandom_range(WALK_CORR_MAX);
        slope = int'($urandom_range(1023)) - 512;
      end
    endcase
  endfunction

  // Load the tables of the given channels through the window, segment by segment as the
  // auto-incremented pointer walks them
  task automatic load_bank(int bank, logic [CHANNELS-1:0] channels, bit expect_error);
    int offset;
    int slope;
    for (int c = 0; c < CHANNELS; c++) begin
      if (!channels[c]) continue;
      for (int s = 0; s < SEGMENTS; s++) begin
        draw_entry(offset, slope);
        write_entry(bank, c, s, offset, slope, expect_error);
      end
    end
  endtask

  // Calibration's swap at a begin-of-spill, which it takes when the unit is ready for it
  function automatic bit swap_taken(bit spill);
    bit take;
    take = spill && swap_ready === 1'b1;
    check(take == (spill && requested && !(track_pending && pending_model)),
          $sformatf("swap ready %0d at a begin-of-spill, request %0d", swap_ready, requested));
    check(loaded_out == loaded, $sformatf("loaded tables %04h at a copy, expected %04h",
                                          loaded_out, loaded));
    return take;
  endfunction

  // A configuration copy at a key time, with its begin-of-spill when asked. The new state is
  // upstream's from the next beat on and the unit's newest from the next cycle on.
  task automatic copy(bit spill, longint tick);
    epoch_t e;
    e = epochs[$];
    e.from = tick;
    e.shift = shadow_shift;
    e.enable = shadow_enable;
    @(negedge clk);
    if (spill) begin
      e.floor = 1'b1;
      e.floor_tick = tick;
    end
    if (swap_taken(spill)) begin
      pending_model = track_pending;
      e.bank = 1 - e.bank;
      e.valid = loaded;
      loaded = '0;
      requested = 1'b0;
      swap <= 1'b1;
    end
    epochs.push_back(e);
    @(negedge clk);
    swap <= 1'b0;
  endtask

  // Calibration folded the newest waiting copy into the one just made: that copy's change
  // takes effect at the new copy's time, and a folded begin-of-spill sets no floor
  function automatic void model_fold();
    epoch_t kept;
    kept = epochs[$];
    if (!(kept.floor && kept.floor_tick == kept.from)) begin
      kept.floor = epochs[$-2].floor;
      kept.floor_tick = epochs[$-2].floor_tick;
    end
    epochs.delete(epochs.size() - 1);
    epochs[$] = kept;
  endfunction

  task automatic request_swap();
    @(posedge clk);
    swap_request <= 1'b1;
    requested = 1'b1;
    @(posedge clk);
    swap_request <= 1'b0;
  endtask

  // Hit with a calibrated fine time and ToT
  function automatic beat_t make_hit(longint tick, int slice, hit_kind_e kind, int fine, int tot);
    beat_t b;
    b.loss = 1'b0;
    b.key_tick = tick;
    b.hit = '0;
    b.hit.key.coarse = coarse_t'(tick);
    b.hit.key.pos = pos_t'(fine >> 4);
    b.hit.fine = fine_t'(fine);
    b.hit.slice = slice_t'(slice);
    b.hit.kind = kind;
    b.hit.tot = (kind == KIND_PAIRED) ? tot_t'(tot) : '0;
    return b;
  endfunction

  function automatic int random_tot(int shift);
    case ($urandom_range(5))
      0: return $urandom_range((1 << TOT_W) - 1);
      1: return (SEGMENTS << shift) + $urandom_range(3) - 2;
      2: return ($urandom_range(SEGMENTS - 1) << shift) + $urandom_range(1);
      3: return ((1 + $urandom_range(SEGMENTS - 1)) << shift) - 1;
      default: return $urandom_range((SEGMENTS << shift) - 1);
    endcase
  endfunction

  // Random hits from a tick on, a few ticks apart
  task automatic random_hits(inout longint tick, input int count, input int paired_percent);
    hit_kind_e kind;
    for (int i = 0; i < count; i++) begin
      tick += $urandom_range(3);
      if ($urandom_range(99) < paired_percent) kind = KIND_PAIRED;
      else kind = hit_kind_e'($urandom_range(3));
      if ($urandom_range(49) == 0) begin
        beat_t b;
        b = make_hit(tick, $urandom_range(CHANNELS - 1), KIND_LEADING, 0, 0);
        b.loss = 1'b1;
        stim.push_back(b);
      end else begin
        stim.push_back(make_hit(tick, $urandom_range(CHANNELS - 1), kind, $urandom_range(511),
                                random_tot(shadow_shift)));
      end
    end
  endtask

  // Flip one or two bits of a stored entry
  task automatic flip(int bank, int slice, int segment, bit two);
    int addr;
    int first;
    addr = slice * SEGMENTS + segment;
    first = $urandom_range(WALK_ENTRY_W + 5);
    @(negedge clk);
    if (bank == 0) begin
      dut.u_table.g_bank[0].u_ram.flip_bit(addr, first);
      if (two) dut.u_table.g_bank[0].u_ram.flip_bit(addr, (first + 1) % (WALK_ENTRY_W + 6));
    end else begin
      dut.u_table.g_bank[1].u_ram.flip_bit(addr, first);
      if (two) dut.u_table.g_bank[1].u_ram.flip_bit(addr, (first + 1) % (WALK_ENTRY_W + 6));
    end
    if (two) flipped_double[bank][slice][segment] = 1'b1;
    else flipped_single[bank][slice][segment] = 1'b1;
  endtask

  // Load bank 1 with every channel and swap it in at a begin-of-spill
  task automatic start_spill(inout longint tick);
    load_bank(1, '1, 1'b0);
    request_swap();
    tick += 20;
    copy(1'b1, tick);
    wait_cycles(10);
    tick += 40;
    wm_tick = tick;
    wait_cycles(20);
    check(state.swap_pending == 1'b0 && state.active_bank == 1'b1 && state.active_valid,
          "first bank swapped in");
  endtask

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // Arithmetic at one shift against the reference, clamps at 0 and 4,095 and past segment 31
  task automatic run_arith();
    longint tick;
    tick = 1000;
    start_spill(tick);
    random_hits(tick, 3000, 70);
    drain();
    // At the largest shift the 32 segments cover every ToT
    check(clamped_low > 0 && clamped_high > 0 &&
          (beyond_last > 0 || (SEGMENTS << shadow_shift) >= (1 << TOT_W)),
          $sformatf("arithmetic limits not reached: %0d low, %0d high, %0d past segment 31",
                    clamped_low, clamped_high, beyond_last));
  endtask

  // Every shift from 4 to 14 at the limits of its segments, each taking effect at a copy
  task automatic run_shifts();
    longint tick;
    int tots[$];
    tick = 1000;
    start_spill(tick);
    for (int k = WALK_SHIFT_MIN; k <= WALK_SHIFT_MAX; k++) begin
      shadow_shift = k;
      tick += 30;
      copy(1'b0, tick);
      tots = '{0, 1, (1 << k) - 1, 1 << k, (1 << k) + 1, (31 << k) - 1, 31 << k, (32 << k) - 1,
               32 << k, (32 << k) + 1, (1 << TOT_W) - 1};
      for (int c = 0; c < CHANNELS; c++) begin
        foreach (tots[i]) begin
          if (tots[i] < (1 << TOT_W)) begin
            stim.push_back(make_hit(tick, c, KIND_PAIRED, $urandom_range(511), tots[i]));
          end
        end
        tick++;
      end
      drain();
    end
    check(beyond_last > 0, "no ToT past the last segment");
  endtask

  // Swap at a begin-of-spill with hits keyed on both sides, writes refused until the stream
  // passes T, then a swap back
  task automatic run_swap();
    longint tick;
    longint spill;
    bit error;
    int rd_offset;
    int rd_slope;
    tick = 1000;
    start_spill(tick);
    for (int round = 0; round < 3; round++) begin
      int idle;
      idle = 1 - epochs[$].bank;
      load_bank(idle, '1, 1'b0);
      spill = tick + 200;
      random_hits(tick, 40, 80);
      for (int t = int'(spill - tick) - 30; t < int'(spill - tick); t++) begin
        stim.push_back(make_hit(tick + t, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                $urandom_range(511), random_tot(shadow_shift)));
      end
      tick = spill - 1;
      gap_percent = 70;
      request_swap();
      write_entry(idle, 0, 0, 1, 1, 1'b1);
      while (stim.size() > 12) @(posedge clk);
      copy(1'b1, spill);
      @(negedge clk);
      check(state.swap_pending, "swap not pending after the begin-of-spill");
      // refused writes change nothing
      write_entry(idle, 3, 5, 17, -3, 1'b1);
      write_entry(1 - idle, 3, 5, 17, -3, 1'b1);
      read_entry(idle, 3, 5);
      tick = spill;
      random_hits(tick, 200, 80);
      drain();
      gap_percent = 10;
      check(!state.swap_pending && state.active_bank == 1'(idle), "swap done once the stream passed T");
      write_entry(1 - idle, 2, 7, 100, -100, 1'b0);
      write_entry(idle, 2, 7, 100, -100, 1'b1);
      read_entry(1 - idle, 2, 7);
    end
    check(swaps_seen == 4, $sformatf("%0d swaps counted, 4 expected", swaps_seen));
  endtask

  // Large corrections on hits keyed just after a begin-of-spill stay at or after its T
  task automatic run_floor();
    longint tick;
    longint spill;
    tick = 1000;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int s = 0; s < SEGMENTS; s++) write_entry(1, c, s, WALK_CORR_MAX - s, 0, 1'b0);
    end
    request_swap();
    spill = tick + 20;
    copy(1'b1, spill);
    for (int round = 0; round < 8; round++) begin
      tick = spill - 3;
      for (int t = 0; t < 14; t++) begin
        for (int c = 0; c < 4; c++) begin
          stim.push_back(make_hit(tick, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                  $urandom_range(511), random_tot(shadow_shift)));
        end
        tick++;
      end
      drain();
      // keep the watermark within half the counter of the next begin-of-spill
      spill = tick + 10 + $urandom_range(20000);
      wm_tick = spill - 10;
      wait_cycles(10);
      copy(1'b1, spill);
    end
    check(clamped_floor > 0, "no correction met the begin-of-spill floor");
  endtask

  // Single-bit errors corrected and written back, double-bit errors dropping the hit
  task automatic run_ecc(bit two);
    longint tick;
    int segment;
    int frac;
    int slice;
    longint count_before;
    tick = 1000;
    start_spill(tick);
    for (int i = 0; i < CHANNELS; i++) begin
      beat_t b;
      slice = i;
      tick += 5;
      b = make_hit(tick, slice, KIND_PAIRED, $urandom_range(511), random_tot(shadow_shift));
      segment_of(b.hit.tot, shadow_shift, segment, frac);
      flip(1, slice, segment, two);
      stim.push_back(b);
      drain();
      count_before = corrected_seen;
      if (!two) begin
        read_entry(1, slice, segment);
        check(corrected_seen == count_before, "entry not written back after its corrected lookup");
      end
    end
    // a window read finds a flipped entry of the idle bank that has been loaded
    load_bank(0, 16'h0001, 1'b0);
    flip(0, 0, 9, 1'b0);
    count_before = corrected_seen;
    read_entry(0, 0, 9);
    wait_cycles(4);
    check(corrected_seen == count_before + 1, "window read of a flipped entry not counted");
    count_before = corrected_seen;
    read_entry(0, 0, 9);
    wait_cycles(4);
    check(corrected_seen == count_before, "window read's entry not written back");
    if (two) begin
      check(uncorrectable_seen == CHANNELS && loss_seen == CHANNELS && marks_out == CHANNELS,
            $sformatf("%0d uncorrectable, %0d loss pulses, %0d marks for %0d double errors",
                      uncorrectable_seen, loss_seen, marks_out, CHANNELS));
    end else begin
      check(corrected_seen == CHANNELS + 1 && writebacks_checked == CHANNELS,
            $sformatf("%0d corrected, %0d write-backs for %0d lookups and one read",
                      corrected_seen, writebacks_checked, CHANNELS));
    end
  endtask

  // Window reads of entries with a single-bit error count it only where the channel's table
  // in that bank is valid or loaded, also while a swap is pending and the two banks differ
  task automatic window_read_counts(int bank, int slice, int segment, bit counts, string what);
    longint counted;
    longint failed;
    bit     error;
    int     rd_offset;
    int     rd_slope;
    flip(bank, slice, segment, 1'b0);
    counted = corrected_seen;
    failed = uncorrectable_seen;
    if (counts) begin
      read_entry(bank, slice, segment);
    end else begin
      // an entry never written holds whatever the RAM started with
      window(1'b0, bank, slice, segment, 0, 0, error, rd_offset, rd_slope);
      check(!error, "window read refused");
    end
    wait_cycles(4);
    check(corrected_seen == counted + longint'(counts) && uncorrectable_seen == failed,
          $sformatf("window read of %s (bank %0d slice %0d segment %0d): %0d corrected and %0d uncorrectable counted, expected %0d and 0",
                    what, bank, slice, segment, corrected_seen - counted,
                    uncorrectable_seen - failed, counts));
    flipped_single[bank][slice][segment] = 1'b0;
  endtask

  task automatic run_window_ecc();
    longint tick;
    longint spill;
    tick = 1000;
    window_read_counts(0, 3, 4, 1'b0, "a table never loaded");
    start_spill(tick);
    window_read_counts(1, 5, 6, 1'b1, "the active bank");
    load_bank(0, 16'h00FF, 1'b0);
    window_read_counts(0, 2, 7, 1'b1, "a channel loaded in the idle bank");
    window_read_counts(0, 12, 7, 1'b0, "a channel not loaded in the idle bank");
    request_swap();
    spill = tick + 30;
    copy(1'b1, spill);
    @(negedge clk);
    check(state.swap_pending && state.active_bank == 1'b0, "swap pending while the stream waits");
    window_read_counts(0, 2, 9, 1'b1, "a channel valid in the new bank, swap pending");
    window_read_counts(0, 12, 9, 1'b0, "a channel not valid in the new bank, swap pending");
    window_read_counts(1, 12, 10, 1'b1, "a channel valid in the old bank, swap pending");
    tick = spill;
    random_hits(tick, 100, 80);
    drain();
    check(!state.swap_pending, "swap done once the stream passed T");
    window_read_counts(1, 12, 11, 1'b0, "the old bank after the swap, nothing loaded since");
    window_read_counts(0, 3, 12, 1'b1, "a channel valid in the active bank");
  endtask

  // Hits every cycle with window reads and write-backs taking the bank port
  task automatic run_backpressure();
    longint tick;
    int segment;
    int frac;
    bit error;
    int rd_offset;
    int rd_slope;
    tick = 1000;
    start_spill(tick);
    gap_percent = 0;
    for (int i = 0; i < 4000; i++) begin
      tick += $urandom_range(1);
      stim.push_back(make_hit(tick, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                              $urandom_range(511), random_tot(shadow_shift)));
    end
    while (stim.size() > 0) begin
      if ($urandom_range(3) == 0) begin
        window(1'b0, $urandom_range(1), $urandom_range(CHANNELS - 1), $urandom_range(31), 0, 0,
               error, rd_offset, rd_slope);
      end else begin
        wait_cycles(1);
      end
    end
    drain();
    check(not_ready_cycles > 0, "the unit never held calibration back");
  endtask

  // Copies on consecutive cycles with calibration's folds. Calibration keeps four copies,
  // drops those its watermark (wm_tick, which the unit sees some cycles later) has passed, and
  // folds a fifth into the newest of them.
  task automatic copy_burst(bit spills[$], longint ticks[$], longint watermark = -1);
    foreach (ticks[k]) begin
      epoch_t e;
      bit     folds;
      shadow_shift = $urandom_range(WALK_SHIFT_MIN, 10);
      shadow_enable = 16'($urandom()) | 16'h0101;
      e = epochs[$];
      e.from = ticks[k];
      e.shift = shadow_shift;
      e.enable = shadow_enable;
      if (k == 0 && watermark >= 0) begin
        wm_tick = watermark;
        hold_watermark = 3 + $urandom_range(6);
      end
      @(negedge clk);
      swap <= 1'b0;
      if (spills[k]) begin
        e.floor = 1'b1;
        e.floor_tick = ticks[k];
      end
      if (swap_taken(spills[k])) begin
        e.bank = 1 - e.bank;
        e.valid = loaded;
        loaded = '0;
        requested = 1'b0;
        swap <= 1'b1;
      end
      while (calib_waiting.size() > 0 && calib_waiting[0] <= wm_tick) begin
        void'(calib_waiting.pop_front());
      end
      folds = calib_waiting.size() == 4;
      if (folds) calib_waiting[$] = ticks[k];
      else calib_waiting.push_back(ticks[k]);
      epochs.push_back(e);
      if (folds) begin
        model_fold();
        folds_modelled++;
      end
    end
    @(negedge clk);
    swap <= 1'b0;
  endtask

  // Four copies wait in calibration. The watermark then passes them while calibration is held
  // for a few cycles, and a burst of five to eight copies follows, of which calibration folds
  // those that find four waiting. The unit follows the state each hit brings.
  task automatic run_fold_full();
    longint tick;
    longint base;
    int     idle;
    bit     spills[$];
    longint ticks[$];
    tick = 1000;
    start_spill(tick);
    for (int round = 0; round < 12; round++) begin
      idle = 1 - epochs[$].bank;
      load_bank(idle, 16'($urandom()), 1'b0);
      request_swap();
      calib_waiting.delete();
      base = tick + 20;
      spills.delete();
      ticks.delete();
      for (int k = 0; k < 4; k++) begin
        spills.push_back($urandom_range(3) == 0);
        ticks.push_back(base + k);
      end
      copy_burst(spills, ticks);
      spills.delete();
      ticks.delete();
      tick = base + 5;
      for (int k = 0; k < 5 + $urandom_range(3); k++) begin
        tick += 1 + $urandom_range(2);
        spills.push_back(k == 2 || $urandom_range(2) == 0);
        ticks.push_back(tick);
      end
      copy_burst(spills, ticks, base + 4);
      for (longint t = base + 4; t < ticks[$] + 12; t++) begin
        for (int h = 0; h < 3; h++) begin
          stim.push_back(make_hit(t, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                  $urandom_range(511), random_tot(shadow_shift)));
        end
      end
      drain();
      check(state.active_bank == 1'(idle) && !state.swap_pending, "swap of the burst done");
      tick = ticks[$] + 12;
      wm_tick = tick;
      wait_cycles(10);
    end
    $display("%0d copies folded", folds_modelled);
    check(folds_modelled > 0, "no copy folded");
  endtask

  // Five copies a few ticks apart while the stream waits before the first. Calibration folds
  // the fourth, a begin-of-spill with a swap, into the fifth, so the swap and the new settings
  // take effect at the fifth copy's time, and only a fifth that is itself a begin-of-spill
  // sets a floor there. Hits are keyed on every tick around the copies.
  task automatic run_fold();
    longint tick;
    longint first;
    longint spill_floor_before;
    int gap;
    int idle;
    bit spill;
    tick = 1000;
    start_spill(tick);
    for (int round = 0; round < 8; round++) begin
      idle = 1 - epochs[$].bank;
      load_bank(idle, 16'($urandom()), 1'b0);
      gap = 1 + $urandom_range(4);
      first = tick + 30;
      for (int c = 0; c < 5; c++) begin
        spill = (c == 3) || (c == 4 && round % 2 == 1) || (c < 3 && $urandom_range(2) == 0);
        shadow_shift = $urandom_range(WALK_SHIFT_MIN, 10);
        shadow_enable = 16'($urandom()) | 16'h0101;
        if (c == 3) request_swap();
        copy(spill, first + c * gap);
      end
      spill_floor_before = clamped_floor;
      model_fold();
      check(epochs[$].bank == idle, "model: the folded swap is not carried by the kept change");
      for (longint t = first - 4; t < first + 5 * gap + 12; t++) begin
        for (int h = 0; h < 3; h++) begin
          stim.push_back(make_hit(t, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                  $urandom_range(511), random_tot(shadow_shift)));
        end
      end
      drain();
      check(state.active_bank == 1'(idle) && !state.swap_pending,
            "swap of the folded begin-of-spill done once the stream passed the fifth copy");
      tick = first + 5 * gap + 12;
      wm_tick = tick;
      wait_cycles(10);
    end
    check(swaps_seen == 9, $sformatf("%0d swaps counted, 9 expected", swaps_seen));
    check(clamped_floor > 0, "no correction met a begin-of-spill floor");
  endtask

  // A begin-of-spill while the last swap is still pending keeps the banks and a request made
  // in between, and the next begin-of-spill after the stream passed swaps
  task automatic run_swap_pending();
    longint tick;
    longint first;
    longint second;
    int idle;
    tick = 1000;
    start_spill(tick);
    track_pending = 1'b1;
    for (int round = 0; round < 4; round++) begin
      idle = 1 - epochs[$].bank;
      load_bank(idle, 16'($urandom()), 1'b0);
      request_swap();
      first = tick + 30;
      second = first + 1 + $urandom_range(6);
      copy(1'b1, first);
      @(negedge clk);
      check(state.swap_pending && !swap_requested && state.active_bank == 1'(idle),
            "swap pending and the request cleared after the first begin-of-spill");
      request_swap();
      @(negedge clk);
      check(swap_requested, "request made while the swap is pending not shown");
      write_entry(1 - idle, 4, 31, 7, 7, 1'b1);
      copy(1'b1, second);
      @(negedge clk);
      check(swap_requested && state.swap_pending && state.active_bank == 1'(idle),
            "begin-of-spill during a pending swap changed the banks or the request");
      for (longint t = first - 4; t < second + 12; t++) begin
        for (int h = 0; h < 3; h++) begin
          stim.push_back(make_hit(t, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                  $urandom_range(511), random_tot(shadow_shift)));
        end
      end
      drain();
      pending_model = 1'b0;
      check(!state.swap_pending && swap_requested, "request kept once the pending swap ended");
      tick = second + 12;
      wm_tick = tick;
      wait_cycles(10);
      tick += 20;
      copy(1'b1, tick);
      @(negedge clk);
      check(!swap_requested && state.active_bank == 1'(1 - idle),
            "kept request swapped at the next begin-of-spill");
      random_hits(tick, 60, 80);
      drain();
      pending_model = 1'b0;
      tick += 20;
      wm_tick = tick;
      wait_cycles(10);
    end
    check(swaps_seen == 9, $sformatf("%0d swaps counted, 9 expected", swaps_seen));
  endtask

  // Flip one copy of the unit's settled bank registers: 0 the stream's, 1 the select stage's
  task automatic upset_settled(int which, int copy_index, int bit_index);
    upsets_done++;
    if (which == 0) begin
      if (dut.settled_q.older != '0) upsets_with_older++;
      dut.u_settled.upset(copy_index, bit_index);
    end else begin
      dut.u_select_settled.upset(copy_index, 0);
    end
  endtask

  // Hold one copy of a settled bank wrong while a window write to the old bank waits and a
  // request is made, then flip random copies while the pending swap ends under traffic. The
  // swap must stay pending, the write refused, and every hit as the model has it.
  task automatic run_upset();
    longint tick;
    longint first;
    int idle;
    int flagged;
    bit held_pending;
    tick = 1000;
    start_spill(tick);
    track_pending = 1'b1;
    idle = 1 - epochs[$].bank;
    load_bank(idle, 16'($urandom()), 1'b0);
    request_swap();
    first = tick + 30;
    copy(1'b1, first);
    @(negedge clk);
    check(state.swap_pending && !swap_requested, "swap pending before the upsets");
    upsets_allowed = 1'b1;

    // Each copy of both registers held wrong through a refused write, first with no request,
    // where only the pending swap refuses it, then with one, which must not become ready. The
    // copy is flipped after each falling edge and read before the next rising one, which
    // rewrites it.
    for (int asked = 0; asked < 2; asked++) begin
      if (asked == 1) request_swap();
      for (int which = 0; which < 2; which++) begin
        for (int c = 0; c < 3; c++) begin
          flagged = 0;
          held_pending = 1'b1;
          fork
            write_entry(1 - idle, 3, 5, 9, 9, 1'b1);
            repeat (ANSWER_LIMIT) begin
              @(negedge clk);
              if (tmr_error === 1'b1) flagged++;
              upset_settled(which, c, which == 0 ? SETTLED_BANK_BIT : 0);
              #1;
              held_pending &= state.swap_pending === 1'b1 && swap_ready === 1'b0 &&
                  dut.u_table.in_flight === 1'b1;
            end
          join
          check(held_pending, $sformatf(
                "register %0d copy %0d upset ended the pending swap, request %0d", which, c,
                asked));
          check(flagged > 0, $sformatf("register %0d copy %0d upset not flagged", which, c));
          wait_cycles(3);
          @(negedge clk);
          check(!tmr_error, $sformatf("register %0d copy %0d still flagged after the upsets",
                                      which, c));
        end
      end
    end
    $display("upset: every copy of the settled bank held wrong, swap still pending");

    // Random copies and bits while the hits keyed around the swap flow. Window reads of the
    // old bank hold lookups, so that beats of both banks wait in the queue.
    gap_percent = 0;
    for (longint t = first - 6; t < first + 12; t++) begin
      for (int h = 0; h < 3; h++) begin
        stim.push_back(make_hit(t, $urandom_range(CHANNELS - 1), KIND_PAIRED,
                                $urandom_range(511), random_tot(shadow_shift)));
      end
    end
    fork
      drain();
      while (stim.size() > 0) begin
        read_entry(1 - idle, $urandom_range(CHANNELS - 1), $urandom_range(SEGMENTS - 1));
      end
      repeat (400) begin
        int which;
        @(negedge clk);
        which = $urandom_range(1);
        if ($urandom_range(1) == 0 || dut.settled_q.older != '0) begin
          upset_settled(which, $urandom_range(2),
                        which == 0 ? $urandom_range(SETTLED_BANK_BIT) : 0);
        end
      end
    join
    drain();
    pending_model = 1'b0;
    wait_cycles(4);
    upsets_allowed = 1'b0;
    check(!state.swap_pending && swap_requested, "swap ended with the request kept");
    $display("upset: %0d upsets, %0d of them with queued beats of the old bank", upsets_done,
             upsets_with_older);
    check(upsets_with_older > 0, "no upset while queued beats carried the old bank");

    // The kept request swaps at the next begin-of-spill
    tick = first + 40;
    wm_tick = tick;
    wait_cycles(10);
    copy(1'b1, tick);
    random_hits(tick, 60, 80);
    drain();
  endtask

  // Everything at once, from a start near the counter wrap
  task automatic run_random();
    longint tick;
    longint spill;
    tick = WRAP - 500;
    start_spill(tick);
    for (int round = 0; round < 6; round++) begin
      int idle;
      idle = 1 - epochs[$].bank;
      shadow_enable = 16'($urandom());
      shadow_shift = $urandom_range(WALK_SHIFT_MIN, WALK_SHIFT_MAX);
      gap_percent = $urandom_range(50);
      tick += 10;
      copy(1'b0, tick);
      random_hits(tick, 300, 70);
      drain();
      load_bank(idle, 16'($urandom()), 1'b0);
      request_swap();
      spill = tick + 50;
      random_hits(tick, 10, 70);
      copy(1'b1, spill);
      tick = spill + $urandom_range(3);
      random_hits(tick, 300, 70);
      drain();
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    stream_in = '0;
    swap = 1'b0;
    newest_bank = 1'b0;
    newest_valid = '0;
    swap_request = 1'b0;
    access = '0;
    errors = 0;
    cycle = 0;
    wm_tick = 0;
    wm_sent = 0;
    hold_watermark = 0;
    out_wm_tick = 0;
    gap_percent = 10;
    loaded = '0;
    requested = 1'b0;
    track_pending = 1'b0;
    pending_model = 1'b0;
    folds_modelled = 0;
    upsets_allowed = 1'b0;
    upsets_done = 0;
    upsets_with_older = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "arith";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 400_000;
    if (!$value$plusargs("SHIFT=%d", shadow_shift)) shadow_shift = 9;
    shadow_enable = 16'hFFFF;
    if (scenario == "arith") shadow_enable = 16'hFF7E;
    if (scenario == "random") begin
      wm_tick = WRAP - 500;
      out_wm_tick = wm_tick;
    end
    epochs.push_back('{from: -WRAP, shift: shadow_shift, enable: shadow_enable, bank: 0,
                       valid: '0, floor: 1'b0, floor_tick: 0});
    $display("scenario %s, shift %0d, watchdog %0d cycles", scenario, shadow_shift,
             watchdog_cycles);
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);
    check(state.active_valid == 1'b0 && state.swap_pending == 1'b0 && state.loaded == '0,
          "tables invalid after reset");

    case (scenario)
      "arith": run_arith();
      "shifts": run_shifts();
      "swap": run_swap();
      "floor": run_floor();
      "ecc": run_ecc(1'b0);
      "ecc_double": run_ecc(1'b1);
      "backpressure": run_backpressure();
      "random": run_random();
      "fold": run_fold();
      "swap_pending": run_swap_pending();
      "fold_full": run_fold_full();
      "window_ecc": run_window_ecc();
      "upset": run_upset();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    drain();
    check(expected.size() == 0, "expected beats left over");
    $display("%s: %0d hits (%0d corrected) and %0d loss marks out, clamps %0d low %0d high %0d at the spill start, %0d past segment 31, %0d swaps, %0d corrected, %0d uncorrectable, %0d write-backs timed, %0d cycles not ready",
             scenario, hits_out, walked_out, marks_out, clamped_low, clamped_high, clamped_floor,
             beyond_last, swaps_seen, corrected_seen, uncorrectable_seen, writebacks_checked,
             not_ready_cycles);
    if (errors == 0) $display("PASS %s", scenario);
    else $error("FAIL %s: %0d errors", scenario, errors);
    $finish;
  end

endmodule
