// Time base testbench

`timescale 1ps / 1ps

module rbt_time_base_tb;

  import rbt_pkg::*;

  localparam int unsigned HALF_FAST = 800;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk_fast = 1'b0;
  logic clk_core = 1'b0;
  logic rst_fast_n = 1'b0;
  logic rst_core_n = 1'b0;
  logic fast_in_reset = 1'b1;

  initial begin
    #(HALF_FAST);
    clk_fast = 1'b1;
    forever #(HALF_FAST) clk_fast = ~clk_fast;
  end

  initial begin
    #(HALF_FAST);
    clk_core = 1'b1;
    forever #(2 * HALF_FAST) clk_core = ~clk_core;
  end

  logic                         timing_valid = 1'b0;
  timing_msg_t                  timing_msg = '0;
  tap_cycle_t                   coarse_tag;
  coarse_t     [NUM_GROUPS-1:0] now_fast;
  logic                         core_toggle;
  coarse_t                      now;
  spill_time_t                  spill_time;
  logic                         time_valid;
  logic                         tmr_error;

  rbt_time_base dut (
      .clk_fast_i     (clk_fast),
      .rst_fast_ni    (rst_fast_n),
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .fast_in_reset_i(fast_in_reset),
      .timing_valid_i (timing_valid),
      .timing_msg_i   (timing_msg),
      .coarse_tag_o   (coarse_tag),
      .now_fast_o     (now_fast),
      .core_toggle_o  (core_toggle),
      .now_o          (now),
      .spill_time_o   (spill_time),
      .time_valid_o   (time_valid),
      .tmr_error_o    (tmr_error)
  );

  int      errors = 0;
  int      tmr_errors_seen = 0;
  bit      count_known = 0;
  coarse_t count_model;
  bit      spill_known = 0;
  longint  spill_model;
  bit      bos_pending = 0;
  bit      valid_model = 0;
  coarse_t now_before = '0;
  bit      upset_pending = 0;
  int      core_resets = 0;

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  // Fast side: C advances by one a period, the tag and every group copy follow it
  always @(posedge clk_fast) begin
    #1;
    if (!rst_fast_n) begin
      count_known = 0;
      if (coarse_tag != '0) fail($sformatf("coarse_tag_o %0d during a fast reset", coarse_tag));
    end else begin
      if (count_known && now_fast[0] != coarse_t'(count_model + 1)) begin
        fail($sformatf("C went from %0d to %0d", count_model, now_fast[0]));
      end
      count_model = now_fast[0];
      count_known = 1;
      if (coarse_tag != count_model[TAP_CYCLE_W-1:0]) begin
        fail($sformatf("coarse_tag_o %0d, C %0d", coarse_tag, count_model));
      end
      for (int g = 1; g < NUM_GROUPS; g++) begin
        if (now_fast[g] != count_model)
          fail($sformatf("group %0d copy %0d, C %0d", g, now_fast[g], count_model));
      end
    end
  end

  // Core side: now is C of the fast period that begins at the core edge, spill time counts
  // two ticks a core cycle from the begin-of-spill, time_valid needs a begin-of-spill
  always @(posedge clk_core) begin
    bit bos_now;
    bit fast_reset_now;
    bit core_running;
    bit error_at_edge;
    bos_now = timing_valid && timing_msg.kind == MSG_BOS && rst_core_n;
    fast_reset_now = fast_in_reset;
    core_running = rst_core_n;
    error_at_edge = tmr_error;
    #2;
    // Assertion is asynchronous and release is taken at the next edge
    core_running &= rst_core_n;
    if (!core_running) begin
      spill_known = 0;
      valid_model = 0;
    end else begin
      if (fast_reset_now) valid_model = 0;
      if (bos_now) begin
        spill_model = 0;
        spill_known = 1;
        if (!fast_reset_now) valid_model = 1;
      end else if (spill_known) begin
        spill_model += 2;
      end
      if (spill_known && spill_time != spill_time_t'(spill_model)) begin
        fail($sformatf("spill time %0d, expected %0d", spill_time, spill_model));
      end
      if (time_valid != valid_model)
        fail($sformatf("time_valid %0b, expected %0b", time_valid, valid_model));
      if (rst_fast_n && !fast_reset_now && now != now_fast[0]) begin
        fail($sformatf("core now %0d, C of the period from this core edge %0d", now, now_fast[0]));
      end
      // While the fast domain is blocked, now holds and nothing is taken from that domain
      if (fast_reset_now && now != now_before) begin
        fail($sformatf(
             "core now moved from %0d to %0d while the fast domain was blocked", now_before, now));
      end
      if (tmr_error) tmr_errors_seen++;
      // Every copy agrees after a reset, so the counter sees nothing before an upset
      if (error_at_edge && !upset_pending) begin
        fail($sformatf(
             "tmr_error_o high with no upset injected, %0d core resets so far", core_resets));
      end
    end
    now_before = now;
  end

  initial begin
    static int n = 0;
    forever begin
      @(posedge clk_fast);
      n++;
      if (n > WATCHDOG_CYCLES) $fatal(1, "watchdog: test did not finish");
    end
  end

  task automatic send(logic [2:0] kind);
    @(posedge clk_core);
    timing_valid <= 1'b1;
    timing_msg <= '{
        kind: kind,
        event_type: 5'($urandom()),
        event_num: 24'($urandom()),
        spill_num: 16'($urandom()),
        ref_tick: 16'($urandom())
    };
    @(posedge clk_core);
    timing_valid <= 1'b0;
  endtask

  task automatic expect_tmr_error(string what);
    int seen_before;
    seen_before = tmr_errors_seen;
    repeat (4) @(posedge clk_core);
    #3;
    if (tmr_errors_seen == seen_before) fail($sformatf("no disagreement reported after %s", what));
    else $display("[%0t] %s corrected and reported", $time, what);
    upset_pending = 0;
  endtask

  // Reset the core domain alone, or both domains, and watch tmr_error_o stay low after it
  task automatic reset_and_watch(bit both);
    @(posedge clk_core);
    if (both) fast_in_reset <= 1'b1;
    rst_core_n <= 1'b0;
    if (both) rst_fast_n <= 1'b0;
    repeat (4) @(posedge clk_core);
    rst_core_n <= 1'b1;
    if (both) rst_fast_n <= 1'b1;
    core_resets++;
    repeat (2) @(posedge clk_core);
    if (both) fast_in_reset <= 1'b0;
    repeat (40) @(posedge clk_core);
  endtask

  initial begin
    repeat (4) @(posedge clk_core);
    rst_fast_n <= 1'b1;
    rst_core_n <= 1'b1;
    fast_in_reset <= 1'b0;

    $display("[%0t] counter, tag and now alignment", $time);
    repeat (200) @(posedge clk_fast);
    if (time_valid) fail("time valid seen_before any begin-of-spill");

    $display("[%0t] begin-of-spill and other kinds", $time);
    send(MSG_BOS);
    repeat (30) @(posedge clk_core);
    send(MSG_TRIGGER);
    send(MSG_EOS);
    send(3'b110);
    send(3'b011);
    send(3'b000);
    repeat (5) @(posedge clk_core);
    send(MSG_BOS);
    send(MSG_BOS);
    repeat (20) @(posedge clk_core);
    if (!time_valid) fail("time not valid after begin-of-spill");

    $display("[%0t] fast-domain reset alone", $time);
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    repeat (2) @(posedge clk_fast);
    rst_fast_n <= 1'b0;
    repeat (20) @(posedge clk_fast);
    rst_fast_n <= 1'b1;
    repeat (4) @(posedge clk_fast);
    @(posedge clk_core);
    fast_in_reset <= 1'b0;
    repeat (30) @(posedge clk_core);
    if (time_valid) fail("time valid after a fast reset without begin-of-spill");
    send(MSG_TRIGGER);
    repeat (5) @(posedge clk_core);
    send(MSG_BOS);
    repeat (5) @(posedge clk_core);
    if (!time_valid) fail("time not valid after the begin-of-spill that follows a fast reset");

    $display("[%0t] core-domain reset alone, no disagreement after it", $time);
    reset_and_watch(1'b0);
    send(MSG_BOS);
    repeat (5) @(posedge clk_core);
    if (!time_valid) fail("time not valid after the begin-of-spill that follows a core reset");

    $display("[%0t] upsets of one copy of each triplicated counter", $time);
    repeat (10) @(posedge clk_core);
    @(negedge clk_fast);
    upset_pending = 1;
    dut.u_count.upset(1, 12);
    expect_tmr_error("upset of coarse count bit 12");
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_core.upset(0, $bits(spill_time_t) + 1 + 3);
    expect_tmr_error("upset of core now bit 3");
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_core.upset(2, 1 + 17);
    expect_tmr_error("upset of spill time bit 17");
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_core.upset(1, 0);
    expect_tmr_error("upset of time_valid");
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_toggle.upset(0, 0);
    expect_tmr_error("upset of the core phase toggle");
    repeat (20) @(posedge clk_core);

    $display("[%0t] reset of both domains after the upsets, no disagreement after it", $time);
    reset_and_watch(1'b1);

    if (errors != 0) $fatal(1, "time base test FAILED with %0d errors", errors);
    $display("time base test PASSED");
    $finish;
  end

endmodule
