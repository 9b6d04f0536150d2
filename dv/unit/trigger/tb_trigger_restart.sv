// Triggers across the end of a fast-domain block

`timescale 1ps / 1ps

module tb_trigger_restart;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned Consumers = NUM_GROUPS + 1;
  localparam int unsigned Builder = NUM_GROUPS;
  localparam int unsigned Rounds = 24;
  localparam int unsigned Burst = 20;
  localparam int unsigned WatchdogCycles = 400_000;

  // The builder waits this long after a burst, so that the expiry sweep visits every slot a
  // few times against the restarted count before the builder reads the flags.
  localparam int unsigned BuilderWait = 8 * TRIG_FIFO_DEPTH;

  logic                          clk;
  logic                          rst_n;
  logic                          timing_valid;
  timing_msg_t                   timing_msg;
  coarse_t                       now;
  spill_time_t                   spill_time;
  logic                          time_valid;
  logic                          restart;
  global_cfg_t                   cfg;
  run_cfg_t                      run_cfg;
  pack_cfg_t                     pack_cfg;
  frame_mark_t                   frame_mark;
  logic         [ Consumers-1:0] req_valid;
  request_t                      req                     [ Consumers];
  logic         [ Consumers-1:0] req_pop;
  logic         [NUM_GROUPS-1:0] req_stale;
  logic         [NUM_GROUPS-1:0] oldest_valid;
  coarse_t                       oldest_start            [NUM_GROUPS];
  fill_t                         fill;
  request_tag_t                  commit_tag;
  event_count_t                  commit_count;
  logic                          bos;
  logic                          spill_open;
  logic                          count_trigger;
  logic                          count_malformed;
  logic                          count_number_jump;
  logic                          count_resync_error;
  logic                          count_lost;
  logic                          count_dropped;
  logic                          count_expired;
  logic                          count_ecc_corrected;
  logic                          count_ecc_uncorrectable;
  logic                          count_frame;
  logic                          count_short_frame;
  logic                          count_ignored;
  logic                          tmr_error;

  rbt_trigger_unit dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .timing_valid_i           (timing_valid),
      .timing_msg_i             (timing_msg),
      .now_i                    (now),
      .spill_time_i             (spill_time),
      .time_valid_i             (time_valid),
      .restart_i                (restart),
      .cfg_i                    (cfg),
      .run_cfg_i                (run_cfg),
      .pack_cfg_i               (pack_cfg),
      .frame_mark_i             (frame_mark),
      .frame_open_i             (1'b0),
      .frame_open_start_i       ('0),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop),
      .req_stale_o              (req_stale),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .fill_o                   (fill),
      .commit_tag_o             (commit_tag),
      .commit_count_o           (commit_count),
      .bos_o                    (bos),
      .spill_open_o             (spill_open),
      .count_trigger_o          (count_trigger),
      .count_malformed_o        (count_malformed),
      .count_number_jump_o      (count_number_jump),
      .count_resync_error_o     (count_resync_error),
      .count_lost_o             (count_lost),
      .count_dropped_o          (count_dropped),
      .count_expired_o          (count_expired),
      .count_ecc_corrected_o    (count_ecc_corrected),
      .count_ecc_uncorrectable_o(count_ecc_uncorrectable),
      .count_frame_o            (count_frame),
      .count_short_frame_o      (count_short_frame),
      .count_ignored_o          (count_ignored),
      .tmr_error_o              (tmr_error)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #1608 clk = 1'b1;
      #1607 clk = 1'b0;
    end
  end

  int unsigned edges;
  int unsigned errors;

  task automatic fail(string what);
    errors++;
    $error("[%0d] %s", edges, what);
  endtask

  // ---------------------------------------------------------------------------------------
  // Time base model, after the interface specification
  // ---------------------------------------------------------------------------------------

  // The fast count C is 0 while the fast domain is in reset and advances two ticks a core
  // cycle otherwise. The core's now follows C and is held from the edge after the block
  // rises to the edge after it falls. Time turns invalid with the block and valid again at a
  // begin-of-spill.
  logic    fast_in_reset;
  coarse_t count;
  logic    bos_taken;

  assign bos_taken = timing_valid && timing_msg.kind == MSG_BOS;

  always @(posedge clk) begin
    edges <= edges + 1;
    count <= fast_in_reset ? '0 : count + coarse_t'(2);
    now <= restart ? now : count;
    time_valid <= restart ? 1'b0 : (time_valid || bos_taken);
    spill_time <= bos_taken ? '0 : spill_time + spill_time_t'(2);
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "[restart] watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------

  event_num_t  next_num;
  spill_num_t  spill_num;
  int unsigned sent;

  // First event number of each trigger sent in a burst, which must leave time-invalid
  bit          burst_number[event_num_t];

  // set up one message for the coming edge
  task automatic put(logic [2:0] kind);
    timing_msg_t msg;
    spill_time_t taken;
    taken = (kind == MSG_BOS) ? '0 : spill_time + spill_time_t'(2);
    msg = '0;
    msg.kind = kind;
    msg.event_type = 5'd3;
    msg.event_num = (kind == MSG_TRIGGER) ? next_num : '0;
    msg.spill_num = spill_num;
    msg.ref_tick = taken[REF_TICK_SHIFT+:REF_TICK_W] - cfg.resync_offset;
    timing_valid = 1'b1;
    timing_msg = msg;
    if (kind == MSG_TRIGGER) begin
      next_num++;
      sent++;
    end
  endtask

  task automatic quiet();
    timing_valid = 1'b0;
    timing_msg   = '0;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic send(logic [2:0] kind);
    @(negedge clk);
    put(kind);
    @(negedge clk);
    quiet();
  endtask

  task automatic begin_spill();
    spill_num++;
    send(MSG_BOS);
  endtask

  // ---------------------------------------------------------------------------------------
  // Consumers and checks
  // ---------------------------------------------------------------------------------------

  int unsigned pop_percent    [Consumers];
  bit          builder_hold;
  event_num_t  expect_num     [Consumers];
  int unsigned taken_events   [Consumers];
  int unsigned expired_pulses;
  int unsigned stale_seen;
  int unsigned runs_seen;

  // Pop at random, check the order and the flags of every request taken
  always @(negedge clk) begin
    for (int c = 0; c < Consumers; c++) begin
      logic pop;
      pop = rst_n && req_valid[c] && ($urandom_range(99) < pop_percent[c]);
      if (c == Builder && builder_hold) pop = 1'b0;
      req_pop[c] <= pop;
      if (pop) begin
        request_t r;
        r = req[c];
        if (r.event_num != expect_num[c]) begin
          fail($sformatf("consumer %0d took event %0d, expected %0d", c, r.event_num, expect_num[c]
               ));
        end
        if (r.expired) begin
          fail($sformatf("consumer %0d took event %0d with the expired flag", c, r.event_num));
        end
        if (burst_number.exists(r.event_num) && !r.flags.time_invalid) begin
          fail($sformatf("consumer %0d took event %0d without time_invalid", c, r.event_num));
        end
        if (c < NUM_GROUPS && req_stale[c]) stale_seen++;
        if (c == Builder && r.is_run) runs_seen++;
        expect_num[c] = r.event_num + event_num_t'(r.run_count);
        taken_events[c] += r.run_count;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (count_expired) expired_pulses++;
      if (tmr_error) fail("triplicated state disagrees");
      if (count_dropped) fail("a trigger was dropped");
    end
  end

  task automatic set_engines(int unsigned low, int unsigned high);
    for (int g = 0; g < NUM_GROUPS; g++) pop_percent[g] = $urandom_range(low, high);
  endtask

  // wait until every consumer has taken every entry
  task automatic drain();
    builder_hold = 1'b0;
    for (int c = 0; c < Consumers; c++) pop_percent[c] = 100;
    do @(negedge clk); while (fill != '0 || req_valid != '0);
  endtask

  // One fast reset. The pin is low for pin_cycles core cycles, the core blocks from the
  // second core edge after it falls and the fast domain resets from the next edge until the
  // pin rises. The core stops blocking settle cycles after C advances. A trigger comes on
  // each of the Burst edges from that advance on.
  task automatic fast_reset_burst(int unsigned pin_cycles, int unsigned settle);
    int unsigned burst_left;
    int unsigned i;
    burst_left = Burst;
    i = 0;
    while (i < pin_cycles + settle || burst_left != 0) begin
      @(negedge clk);
      fast_in_reset = i >= 3 && i < pin_cycles;
      restart = i >= 2 && i < pin_cycles + settle;
      if (i >= pin_cycles && burst_left != 0) begin
        burst_number[next_num] = 1'b1;
        put(MSG_TRIGGER);
        burst_left--;
      end else begin
        quiet();
      end
      i++;
    end
    @(negedge clk);
    quiet();
  endtask

  // ---------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------

  initial begin
    timing_valid = 1'b0;
    timing_msg = '0;
    restart = 1'b0;
    fast_in_reset = 1'b0;
    count = coarse_t'($urandom());
    now = count;
    time_valid = 1'b0;
    spill_time = '0;
    cfg = '0;
    cfg.latency = 14'd300;
    cfg.window = 11'd250;
    cfg.hit_limit = HIT_LIMIT_RESET;
    cfg.resync_offset = 16'($urandom());
    run_cfg = RUN_CFG_RESET;
    pack_cfg = PACK_CFG_RESET;
    frame_mark = '0;
    spill_num = 16'($urandom());
    next_num = 24'($urandom());
    sent = 0;
    builder_hold = 1'b0;
    expired_pulses = 0;
    stale_seen = 0;
    runs_seen = 0;
    for (int c = 0; c < Consumers; c++) begin
      pop_percent[c]  = 100;
      expect_num[c]   = next_num;
      taken_events[c] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    for (int round = 0; round < Rounds; round++) begin
      int unsigned pin_cycles;
      int unsigned settle;
      bit          preload;

      // Open a spill with valid time and let the count run, so that the held count lies
      // between about 1,000 and 16,000 ticks ahead of the restarted one
      begin_spill();
      idle($urandom_range(500, 8000));
      pin_cycles = $urandom_range(5, 45);
      settle = $urandom_range(4, 16);

      // Every third round fills the FIFO first, so that the burst overflows into a lost run
      preload = round % 3 == 2;
      set_engines(40, 100);
      builder_hold = 1'b1;
      if (preload) begin
        repeat (TRIG_FIFO_DEPTH - Burst / 2) begin
          send(MSG_TRIGGER);
          idle($urandom_range(0, 3));
        end
      end else begin
        repeat (3) begin
          send(MSG_TRIGGER);
          idle($urandom_range(0, 5));
        end
      end
      if (preload) set_engines(0, 0);
      $display("[restart] round %0d: pin low %0d cycles, block ends %0d cycles after C advances%s",
               round, pin_cycles, settle, preload ? ", FIFO filled" : "");
      fast_reset_burst(pin_cycles, settle);

      // Let the sweep look at the burst, then drain
      set_engines(40, 100);
      idle(BuilderWait);
      drain();
      idle($urandom_range(2, 20));
    end

    // Every event sent has been taken by every consumer
    for (int c = 0; c < Consumers; c++) begin
      if (taken_events[c] != sent) begin
        fail($sformatf("consumer %0d took %0d events of %0d", c, taken_events[c], sent));
      end
    end
    if (expired_pulses != 0) fail($sformatf("%0d requests counted as expired", expired_pulses));
    if (runs_seen == 0) fail("no burst overflowed into a lost run");
    $display("[restart] %0d events, %0d lost runs, %0d stale heads seen, %0d expiries counted",
             sent, runs_seen, stale_seen, expired_pulses);
    if (errors != 0) $fatal(1, "[restart] FAILED with %0d errors", errors);
    $display("[restart] PASSED after %0d cycles", edges);
    $finish;
  end

endmodule
