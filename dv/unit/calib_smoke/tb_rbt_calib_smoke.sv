// Calibration unit smoke test

`timescale 1ps / 1ps

module tb_rbt_calib_smoke;
  import rbt_pkg::*;

  localparam int CHANNEL = 3;
  localparam int OTHER = 5;
  localparam int LOG2 = 12;
  localparam int EDGES = 1 << LOG2;
  localparam int BINS = 32;
  localparam int WATCHDOG = 200000;

  // DUT ports
  logic                               clk;
  logic                               rst_n;
  logic                               flush;
  logic                               fast_in_reset;
  logic          [GROUP_CHANNELS-1:0] chan_enable;
  logic                               hit_valid;
  logic                               loss_valid;
  raw_hit_t                           hit;
  coarse_t                            watermark;
  logic                               ready;
  group_stream_t                      stream;
  logic                               calib_enable;
  logic                               cfg_copy;
  coarse_t                            cfg_time;
  logic                               bos;
  coarse_t                            bos_time;
  calib_log2_t                        calib_log2;
  logic          [GROUP_CHANNELS-1:0] calib_start;
  logic          [GROUP_CHANNELS-1:0] calib_abort;
  coarse_t                            calib_start_time;
  calib_access_t                      access;
  calib_answer_t                      answer;
  calib_state_t                       state;
  logic                               calib_done;
  logic          [               1:0] calib_skip;
  logic                               calib_swap;
  logic                               calib_fold;
  logic                               ecc_corrected;
  logic                               ecc_uncorrectable;
  logic                               tmr_error;

  // model state
  int                                 counts                [BINS];
  int                                 centers               [BINS];
  hit_t                               expected              [   $];
  int                                 errors;
  int                                 cycle;
  int                                 received;
  int                                 skips;
  int                                 corrected;
  int                                 uncorrectable;
  int                                 broken_pos;
  coarse_t                            now;
  coarse_t                            key_time;
  coarse_t                            swap_time;
  bit                                 calibrated_after_swap;

  rbt_calib u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .flush_i                  (flush),
      .fast_in_reset_i          (fast_in_reset),
      .chan_enable_i            (chan_enable),
      .hit_valid_i              (hit_valid),
      .loss_valid_i             (loss_valid),
      .hit_i                    (hit),
      .watermark_i              (watermark),
      .hold_i                   (1'b0),
      .ready_o                  (ready),
      .stream_o                 (stream),
      .calib_enable_i           (calib_enable),
      .cfg_copy_i               (cfg_copy),
      .cfg_time_i               (cfg_time),
      .bos_i                    (bos),
      .bos_time_i               (bos_time),
      .calib_log2_i             (calib_log2),
      .calib_start_i            (calib_start),
      .calib_abort_i            (calib_abort),
      .calib_start_time_i       (calib_start_time),
      .calib_access_i           (access),
      .calib_answer_o           (answer),
      .calib_state_o            (state),
      .calib_done_o             (calib_done),
      .calib_skip_o             (calib_skip),
      .calib_swap_o             (calib_swap),
      .calib_fold_o             (calib_fold),
      .calib_ecc_corrected_o    (ecc_corrected),
      .calib_ecc_uncorrectable_o(ecc_uncorrectable),
      .walk_cfg_i               ('0),
      .walk_swap_ready_i        (1'b0),
      .walk_loaded_i            ('0),
      .walk_bank_o              (),
      .walk_valid_o             (),
      .walk_swap_o              (),
      .tmr_error_o              (tmr_error)
  );

  // Clock, coarse time and watchdog
  initial clk = 1'b0;
  always #1607.5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    now <= now + coarse_t'(2);
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    if (rst_n && calib_skip != '0) skips++;
    if (rst_n && ecc_corrected) corrected++;
    if (rst_n && ecc_uncorrectable) uncorrectable++;
    if (rst_n && tmr_error) begin
      $error("voter mismatch without an upset");
      errors++;
    end
    if (rst_n && calib_fold) begin
      $error("configuration change folded with at most two waiting");
      errors++;
    end
  end

  // Check every hit that leaves against the model, in order, and that the watermark never
  // passes a hit that has not left yet
  always @(negedge clk) begin
    if (rst_n && !stream.hit_valid && expected.size() != 0 &&
        time_before(expected[0].key.coarse, stream.watermark)) begin
      $error("watermark %0d passed hit keyed %0d", stream.watermark, expected[0].key.coarse);
      errors++;
    end
    if (rst_n && stream.hit_valid) begin
      hit_t want;
      received++;
      if (expected.size() == 0) begin
        $error("unexpected hit slice %0d key %0d", stream.hit.slice, stream.hit.key);
        errors++;
      end else begin
        want = expected.pop_front();
        if (stream.hit !== want) begin
          $error("hit %0d: expected fine %0d tot %0d, seen fine %0d tot %0d (slice %0d pos %0d)",
                 received, want.fine, want.tot, stream.hit.fine, stream.hit.tot, stream.hit.slice,
                 stream.hit.key.pos);
          errors++;
        end
      end
    end
  end

  // Bin center as the specification defines it
  function automatic int center_of(int sum, int count, int log2);
    longint value;
    value = ((2 * longint'(sum) + count) * 256 + (longint'(1) << (log2 - 1))) >> log2;
    return value > 511 ? 511 : int'(value);
  endfunction

  function automatic int fine_of(int pos, bit use_table);
    return (use_table && pos != broken_pos) ? centers[pos] : pos * 16 + 8;
  endfunction

  // Send one hit and hold it until it is taken
  task automatic send(input int slice, input coarse_t coarse, input int lead, input int trail,
                      input int tot_coarse, input bit paired, input bit expect_it);
    hit_t want;
    bit   use_table;
    @(negedge clk);
    hit            = '0;
    hit.key.coarse = coarse;
    hit.key.pos    = pos_t'(lead);
    hit.slice      = slice_t'(slice);
    hit.kind       = paired ? KIND_PAIRED : KIND_LEADING;
    hit.tot_coarse = paired ? ORPHAN_W'(tot_coarse) : '0;
    hit.tot_pos    = paired ? pos_t'(trail) : '0;
    hit_valid      = 1'b1;
    watermark      = coarse;
    if (expect_it) begin
      use_table = calibrated_after_swap && slice == CHANNEL && !time_before(coarse, swap_time);
      want = '0;
      want.key = hit.key;
      want.slice = hit.slice;
      want.kind = hit.kind;
      want.fine = fine_t'(fine_of(lead, use_table));
      if (paired) begin
        longint tot;
        tot = longint'(tot_coarse) * 512 + fine_of(trail, use_table) - fine_of(lead, use_table);
        want.tot = tot_t'(tot < 0 ? 0 : tot);
      end
      expected.push_back(want);
    end
    while (!ready) @(negedge clk);
    @(negedge clk);
    hit_valid = 1'b0;
  endtask

  // One window access, answered within 16 cycles
  task automatic window(input bit write, input bit histogram, input bit bank, input int slice,
                        input int bin, input int wdata, output bit error, output int rdata);
    int waited;
    @(negedge clk);
    access = '{
        valid: 1'b1,
        write: write,
        histogram: histogram,
        bank: bank,
        slice: slice_t'(slice),
        bin: pos_t'(bin),
        wdata: calib_count_t'(wdata)
    };
    @(negedge clk);
    access = '0;
    waited = 1;
    while (!answer.done) begin
      @(negedge clk);
      waited++;
      if (waited > 16) begin
        $error("window access not answered within 16 cycles");
        errors++;
        break;
      end
    end
    error = answer.error;
    rdata = int'(answer.rdata);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Positions with uneven bin widths, as a tap line with errors gives them
  function automatic int draw_pos();
    int value;
    value = $urandom_range(0, 999);
    for (int p = 0; p < BINS; p++) begin
      value -= 20 + (p % 5) * 6 + ((p == 7) ? 20 : 0);
      if (value < 0) return p;
    end
    return $urandom_range(0, BINS - 1);
  endfunction

  initial begin
    bit error;
    int rdata;
    int sum;
    int lead;
    int trail;

    errors = 0;
    cycle = 0;
    received = 0;
    skips = 0;
    corrected = 0;
    uncorrectable = 0;
    broken_pos = -1;
    now = 16'd1000;
    calibrated_after_swap = 1'b0;
    swap_time = '0;
    rst_n = 1'b0;
    flush = 1'b0;
    fast_in_reset = 1'b0;
    chan_enable = GROUP_CHANNELS'(1) << CHANNEL;
    hit_valid = 1'b0;
    loss_valid = 1'b0;
    hit = '0;
    watermark = 16'd900;
    calib_enable = 1'b0;
    cfg_copy = 1'b0;
    cfg_time = '0;
    bos = 1'b0;
    bos_time = '0;
    calib_log2 = calib_log2_t'(LOG2);
    calib_start = '0;
    calib_abort = '0;
    calib_start_time = '0;
    access = '0;
    foreach (counts[b]) counts[b] = 0;
    idle(5);
    rst_n = 1'b1;
    idle(10);

    // Start the histogram of one channel
    $display("start channel %0d at %0d", CHANNEL, now);
    @(negedge clk);
    calib_start[CHANNEL] = 1'b1;
    calib_start_time = now;
    key_time = now;
    @(negedge clk);
    calib_start = '0;

    // Hits keyed before the start are not counted
    for (int i = 0; i < 8; i++) begin
      send(CHANNEL, key_time - coarse_t'(40 - i), 3, 4, 2, 1'b1, 1'b1);
      idle(4);
    end

    // Paired hits on the channel, and hits on another channel, up to exactly 2^N edges
    $display("sending %0d edges", EDGES);
    for (int i = 0; i < EDGES / 2; i++) begin
      lead  = draw_pos();
      trail = draw_pos();
      counts[lead]++;
      counts[trail]++;
      if (i % 3 == 0) key_time = key_time + coarse_t'(1);
      send(CHANNEL, key_time, lead, trail, 1 + (i % 7), 1'b1, 1'b1);
      if (i % 16 == 0) send(OTHER, key_time, lead, 0, 0, 1'b0, 1'b1);
      idle(5);
    end
    // Edges after the total is reached are ignored
    send(CHANNEL, key_time, 0, 0, 0, 1'b0, 1'b1);

    // Wait for the centers
    begin
      int waited;
      waited = 0;
      while (!state.done[CHANNEL] && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!state.done[CHANNEL] || state.running[CHANNEL]) begin
        $error("centers not written: done %b running %b", state.done[CHANNEL],
               state.running[CHANNEL]);
        errors++;
      end
    end
    $display("centers written at cycle %0d, %0d skip pulses", cycle, skips);
    if (skips != 0) begin
      $error("edges skipped at a low rate");
      errors++;
    end

    // Read the histogram and the inactive bank back
    sum = 0;
    for (int b = 0; b < BINS; b++) begin
      window(1'b0, 1'b1, 1'b0, CHANNEL, b, 0, error, rdata);
      if (error || rdata != counts[b]) begin
        $error("bin %0d: expected %0d, read %0d (error %b)", b, counts[b], rdata, error);
        errors++;
      end
      centers[b] = center_of(sum, counts[b], LOG2);
      sum += counts[b];
    end
    for (int b = 0; b < BINS; b++) begin
      window(1'b0, 1'b0, 1'b1, CHANNEL, b, 0, error, rdata);
      if (error || rdata != centers[b]) begin
        $error("entry %0d: expected center %0d, read %0d", b, centers[b], rdata);
        errors++;
      end
    end

    // A window read corrects a single-bit error in a complete table and counts it
    u_dut.u_table.g_bank[1].u_ram.flip_bit(CHANNEL * BINS + 10, 1);
    corrected = 0;
    window(1'b0, 1'b0, 1'b1, CHANNEL, 10, 0, error, rdata);
    idle(2);
    if (rdata != centers[10] || corrected != 1) begin
      $error("window read of a flipped entry: read %0d, %0d corrected", rdata, corrected);
      errors++;
    end

    // Writes to a histogram or the active bank are refused
    window(1'b1, 1'b1, 1'b0, CHANNEL, 0, 5, error, rdata);
    if (!error) begin
      $error("histogram write not refused");
      errors++;
    end
    window(1'b1, 1'b0, 1'b0, CHANNEL, 0, 5, error, rdata);
    if (!error) begin
      $error("active bank write not refused");
      errors++;
    end

    // Enable calibration and swap at a begin-of-spill
    $display("begin-of-spill at %0d", now);
    @(negedge clk);
    cfg_copy = 1'b1;
    bos = 1'b1;
    cfg_time = now;
    bos_time = now;
    swap_time = now;
    @(negedge clk);
    cfg_copy = 1'b0;
    bos = 1'b0;
    calib_enable = 1'b1;
    calibrated_after_swap = 1'b1;
    if (state.active_bank !== 1'b1 || !state.swap_pending || !state.active_valid ||
        state.done[CHANNEL]) begin
      $error("swap not taken: bank %b pending %b valid %b done %b", state.active_bank,
             state.swap_pending, state.active_valid, state.done[CHANNEL]);
      errors++;
    end
    window(1'b1, 1'b0, 1'b0, CHANNEL, 1, 77, error, rdata);
    if (!error) begin
      $error("write during the swap not refused");
      errors++;
    end

    // Hits keyed before the swap time stay uncalibrated, later ones use the new bank
    for (int i = 0; i < 40; i++) begin
      if (i == 20) key_time = swap_time;
      else key_time = key_time + coarse_t'(i % 2);
      send(CHANNEL, key_time, draw_pos(), draw_pos(), 3, 1'b1, 1'b1);
      if (i % 4 == 0) send(OTHER, key_time, 9, 0, 0, 1'b0, 1'b1);
    end
    idle(10);
    if (state.swap_pending) begin
      $error("swap still pending after the watermark passed its time");
      errors++;
    end

    // The old bank is now inactive and can be loaded
    window(1'b1, 1'b0, 1'b0, CHANNEL, 1, 77, error, rdata);
    window(1'b0, 1'b0, 1'b0, CHANNEL, 1, 0, error, rdata);
    if (error || rdata != 77) begin
      $error("inactive bank load: read %0d", rdata);
      errors++;
    end

    // A single-bit error in the active table is corrected and counted
    u_dut.u_table.g_bank[1].u_ram.flip_bit(CHANNEL * BINS + 6, 2);
    corrected = 0;
    key_time  = key_time + coarse_t'(1);
    send(CHANNEL, key_time, 6, 6, 1, 1'b1, 1'b1);
    idle(20);
    if (corrected == 0) begin
      $error("corrected table error not counted");
      errors++;
    end

    // A double-bit error gives that edge the uncalibrated value and is counted
    u_dut.u_table.g_bank[1].u_ram.flip_bit(CHANNEL * BINS + 12, 0);
    u_dut.u_table.g_bank[1].u_ram.flip_bit(CHANNEL * BINS + 12, 5);
    broken_pos = 12;
    uncorrectable = 0;
    key_time = key_time + coarse_t'(1);
    send(CHANNEL, key_time, 12, 0, 0, 1'b0, 1'b1);
    idle(20);
    if (uncorrectable != 1) begin
      $error("double-bit table error counted %0d times", uncorrectable);
      errors++;
    end

    idle(20);
    if (expected.size() != 0) begin
      $error("%0d hits never left", expected.size());
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL tb_rbt_calib_smoke: %0d errors", errors);
    $display("PASS tb_rbt_calib_smoke: %0d hits checked", received);
    $finish;
  end

endmodule
