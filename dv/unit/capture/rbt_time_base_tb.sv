// Time base testbench

`timescale 1ps / 1ps

module rbt_time_base_tb;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned HALF_FAST = 800;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned COUNT_RANGE = 1 << COARSE_W;

  logic clk_fast = 1'b0;
  logic clk_core = 1'b0;
  logic rst_fast_n = 1'b0;
  logic rst_core_n = 1'b0;
  logic fast_in_reset = 1'b1;
  logic core_in_reset = 1'b1;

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
  logic                         timing_taken;
  tap_cycle_t                   coarse_tag;
  coarse_t     [NUM_GROUPS-1:0] now_fast;
  logic                         core_toggle;
  coarse_t                      now;
  coarse_t                      now_trigger;
  coarse_t     [NUM_GROUPS-1:0] now_next_group;
  spill_time_t                  spill_time;
  logic                         time_valid;
  run_cfg_t                     run_cfg = RUN_CFG_RESET;
  coarse_t                      bos_time;
  frame_mark_t                  frame_mark;
  logic                         frame_open;
  coarse_t                      frame_open_start;
  logic                         tmr_error;

  rbt_time_base dut (
      .clk_fast_i        (clk_fast),
      .rst_fast_ni       (rst_fast_n),
      .clk_core_i        (clk_core),
      .rst_core_ni       (rst_core_n),
      .fast_in_reset_i   (fast_in_reset),
      .core_in_reset_i   (core_in_reset),
      .core_ready_i      (core_ready),
      .timing_valid_i    (timing_valid),
      .timing_msg_i      (timing_msg),
      .timing_valid_o    (timing_taken),
      .coarse_tag_o      (coarse_tag),
      .now_fast_o        (now_fast),
      .core_toggle_o     (core_toggle),
      .now_o             (now),
      .now_trigger_o     (now_trigger),
      .now_next_group_o  (now_next_group),
      .spill_time_o      (spill_time),
      .time_valid_o      (time_valid),
      .run_cfg_i         (run_cfg),
      .bos_time_o        (bos_time),
      .frame_mark_o      (frame_mark),
      .frame_open_o      (frame_open),
      .frame_open_start_o(frame_open_start),
      .tmr_error_o       (tmr_error)
  );

  // Register block's ready flag: low in a core reset and high from the first edge after it,
  // unless the stimulus holds it low
  logic core_ready = 1'b0;
  bit   hold_not_ready = 0;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) core_ready <= 1'b0;
    else core_ready <= !hold_not_ready;
  end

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

  // ---------------------------------------------------------------------------------------
  // Active configuration as the registers give it: the shadow is copied at the edge after a
  // begin-of-spill is sampled, or at once by an apply while no spill is open
  // ---------------------------------------------------------------------------------------

  run_cfg_t shadow = RUN_CFG_RESET;
  run_cfg_t copy_value;
  bit       copy_next = 0;

  always @(posedge clk_core) begin
    if (!rst_core_n) begin
      run_cfg   <= RUN_CFG_RESET;
      copy_next <= 1'b0;
    end else begin
      if (copy_next) run_cfg <= copy_value;
      copy_next <= timing_valid && core_ready && timing_msg.kind == MSG_BOS;
      if (timing_valid && core_ready && timing_msg.kind == MSG_BOS) copy_value <= shadow;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Frame model, written from the interface specification. Core cycle n covers the ticks
  // N and N + 1, with N the C of the fast period that begins at its edge. A frame ends in
  // the cycle that holds its end tick, and its mark is seen in the next cycle. A boundary at
  // T cuts the open frame there unless the frame ends at T or before.
  // ---------------------------------------------------------------------------------------

  typedef struct {
    int unsigned due;
    event_num_t  number;
    coarse_t     start;
    window_t     length;
    bit          short_frame;
    bit          time_invalid;
    spill_time_t start_spill_time;
  } expected_mark_t;

  expected_mark_t expected_marks          [$];
  int unsigned    core_cycle = 0;
  coarse_t        core_count;
  bit             m_open = 0;
  coarse_t        m_start;
  int unsigned    m_length;
  event_num_t     m_number;
  longint         m_start_spill;
  bit             m_opened_last = 0;
  bit             m_waiting = 0;
  bit             m_invalid = 0;
  longint         m_bos_cycle;
  coarse_t        m_opened_time;
  int unsigned    marks_seen = 0;
  int unsigned    short_seen = 0;
  int unsigned    invalid_seen = 0;
  int unsigned    rollovers_in_frames = 0;
  int unsigned    odd_ends = 0;
  coarse_t        last_end;

  task automatic expect_mark(event_num_t number, coarse_t start, int unsigned length,
                             bit short_frame, bit time_invalid, longint start_spill);
    expected_marks.push_back('{due: core_cycle + 1, number: number, start: start,
                             length: window_t'(length), short_frame: short_frame,
                             time_invalid: time_invalid,
                             start_spill_time: spill_time_t'(start_spill)});
  endtask

  // compare the outputs of cycle n with the model's view after cycle n - 1
  task automatic check_frames(bit bos_at_edge, bit fast_reset_before);
    bit expected_valid;
    expected_valid = expected_marks.size() > 0 && expected_marks[0].due == core_cycle;
    if (frame_mark.valid !== expected_valid) begin
      fail($sformatf(
           "cycle %0d: frame mark valid %b, model %b%s",
           core_cycle,
           frame_mark.valid,
           expected_valid,
           expected_valid ? $sformatf(
               " (frame %0d)", expected_marks[0].number
           ) : ""
           ));
    end
    if (expected_valid) begin
      expected_mark_t e;
      e = expected_marks.pop_front();
      if (frame_mark.valid && (frame_mark.number != e.number || frame_mark.start != e.start ||
                               frame_mark.length != e.length ||
                               frame_mark.short_frame != e.short_frame ||
                               frame_mark.time_invalid != e.time_invalid ||
                               frame_mark.start_spill_time != e.start_spill_time)) begin
        fail($sformatf(
             "cycle %0d: mark %0d start %0d len %0d short %b invalid %b spill %0d, model %0d %0d %0d %b %b %0d",
             core_cycle,
             frame_mark.number,
             frame_mark.start,
             frame_mark.length,
             frame_mark.short_frame,
             frame_mark.time_invalid,
             frame_mark.start_spill_time,
             e.number,
             e.start,
             e.length,
             e.short_frame,
             e.time_invalid,
             e.start_spill_time
             ));
      end
      marks_seen++;
      short_seen += int'(e.short_frame);
      invalid_seen += int'(e.time_invalid);
      if (!e.time_invalid) begin
        // C has passed the end by the time the mark is seen
        if (coarse_t'(count_model - (e.start + coarse_t'(e.length))) == 0 ||
            coarse_t'(count_model - (e.start + coarse_t'(e.length))) > 4) begin
          fail($sformatf(
               "cycle %0d: mark of frame ending at %0d seen at C %0d",
               core_cycle,
               coarse_t'(e.start + coarse_t'(e.length)),
               count_model
               ));
        end
        if (32'(e.start) + 32'(e.length) >= COUNT_RANGE) rollovers_in_frames++;
        if ((e.start + coarse_t'(e.length) - count_model) % 2 != 0) odd_ends++;
      end
    end

    // The open frame and its start; a begin-of-spill shows frame 0 for one cycle before
    // the new mode is known
    if (m_open && !m_waiting) begin
      if (frame_open !== 1'b1 || frame_open_start != m_start) begin
        fail($sformatf(
             "cycle %0d: open %b start %0d, model open from %0d",
             core_cycle,
             frame_open,
             frame_open_start,
             m_start
             ));
      end
    end else if (frame_open !== 1'b0 && !(m_opened_last && frame_open_start == m_opened_time)) begin
      fail($sformatf("cycle %0d: frame open from %0d, model has none", core_cycle, frame_open_start
           ));
    end

    // The trigger time of a begin-of-spill is shown from the cycle after its edge
    if (bos_at_edge && !fast_reset_before && bos_time != count_model) begin
      fail($sformatf("cycle %0d: bos_time %0d, trigger time %0d", core_cycle, bos_time, count_model
           ));
    end
  endtask

  // advance the model over cycle n. A begin-of-spill taken while the fast domain is blocked
  // opens a spill whose frames carry time_invalid; frame 0 is placed once the count runs, at
  // the begin-of-spill when that was less than 64 ticks before, else at that moment.
  task automatic model_frames(bit bos_taken, bit eos_taken, bit blocked_before, bit blocked);
    coarse_t n;
    int unsigned to_end;
    bit boundary;
    n = count_model;
    boundary = bos_taken || eos_taken;
    m_opened_last = 0;
    if (blocked) begin
      if (m_open && !m_waiting) begin
        expect_mark(m_number, m_start, 0, 1, 1, m_start_spill);
        m_open = 0;
      end
    end else if (m_open && m_waiting) begin
      longint since;
      since = 2 * (longint'(core_cycle) + 1 - m_bos_cycle);
      m_waiting = 0;
      if (since < 64) begin
        m_start = n + 2 - coarse_t'(since);
        m_start_spill = 0;
      end else begin
        m_start = n + 2;
        m_start_spill = since;
      end
    end else if (m_open) begin
      to_end = 32'(coarse_t'(m_start + coarse_t'(m_length) - n));
      if (to_end == 0 || (to_end == 1 && !boundary)) begin
        expect_mark(m_number, m_start, m_length, 0, m_invalid, m_start_spill);
        m_start = m_start + coarse_t'(m_length);
        m_number++;
        m_start_spill += m_length;
      end else if (boundary) begin
        expect_mark(m_number, m_start, 32'(coarse_t'(n - m_start)), 1, m_invalid, m_start_spill);
      end
    end
    if (eos_taken) m_open = 0;
    if (bos_taken) begin
      m_open = copy_value.mode == RUN_STREAMING;
      m_opened_last = 1;
      m_opened_time = n;
      m_start = n;
      m_length = copy_value.frame_length;
      m_number = 0;
      m_start_spill = 0;
      m_waiting = blocked_before || blocked;
      m_invalid = blocked_before || blocked;
      m_bos_cycle = core_cycle;
    end
  endtask

  // Core side: now is C of the fast period that begins at the core edge, spill time counts
  // two ticks a core cycle from the begin-of-spill, time_valid needs a begin-of-spill
  always @(posedge clk_core) begin
    bit bos_now;
    bit eos_now;
    bit fast_reset_now;
    bit core_running;
    bit error_at_edge;
    coarse_t [NUM_GROUPS-1:0] group_next;
    group_next = now_next_group;
    bos_now = timing_valid && core_ready && timing_msg.kind == MSG_BOS && rst_core_n;
    eos_now = timing_valid && core_ready && timing_msg.kind == MSG_EOS && rst_core_n;
    if (timing_taken !== (timing_valid && core_ready)) begin
      fail($sformatf("timing_valid_o %b with timing_valid_i %b and core_ready_i %b", timing_taken,
                     timing_valid, core_ready));
    end
    fast_reset_now = fast_in_reset;
    core_running = rst_core_n;
    error_at_edge = tmr_error;
    #2;
    // Assertion is asynchronous and release is taken at the next edge
    core_running &= rst_core_n;
    core_cycle++;
    core_count = count_model;
    if (!core_running) begin
      spill_known = 0;
      valid_model = 0;
      m_open = 0;
      m_waiting = 0;
      m_opened_last = 0;
      expected_marks.delete();
      if (frame_open !== 1'b0 || frame_mark.valid !== 1'b0) begin
        fail("frame open or marked during a core reset");
      end
    end else begin
      check_frames(bos_now, fast_reset_now);
      model_frames(bos_now, eos_now, fast_reset_now, fast_in_reset);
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
      if (now_trigger != now) begin
        fail($sformatf("trigger unit's copy of now %0d, shared now %0d", now_trigger, now));
      end
      // Each group registers the value its copy showed before the edge
      foreach (group_next[group]) begin
        if (group_next[group] != now) begin
          fail($sformatf("group %0d's next now %0d before the edge, shared now %0d after it", group,
                         group_next[group], now));
        end
      end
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

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------

  task automatic drive(logic [2:0] kind);
    timing_valid <= 1'b1;
    timing_msg <= '{
        kind: kind,
        event_type: 5'($urandom()),
        event_num: 24'($urandom()),
        spill_num: 16'($urandom()),
        ref_tick: 16'($urandom())
    };
  endtask

  task automatic send(logic [2:0] kind);
    @(posedge clk_core);
    drive(kind);
    @(posedge clk_core);
    timing_valid <= 1'b0;
  endtask

  // send a message whose trigger time is exactly the given tick
  task automatic send_at(logic [2:0] kind, coarse_t at);
    if ((at - core_count) % 2 != 0) fail($sformatf("send_at %0d: no core edge at that tick", at));
    forever begin
      @(posedge clk_core);
      #3;
      if (coarse_t'(core_count + 2) == at) break;
    end
    drive(kind);
    @(posedge clk_core);
    timing_valid <= 1'b0;
  endtask

  // send messages on consecutive core edges
  task automatic send_burst(logic [2:0] kinds[]);
    foreach (kinds[i]) begin
      @(posedge clk_core);
      drive(kinds[i]);
    end
    @(posedge clk_core);
    timing_valid <= 1'b0;
  endtask

  // end of the open frame, or of the next one when it is too close to reach
  function automatic coarse_t model_end();
    coarse_t e;
    e = m_start + coarse_t'(m_length);
    if (coarse_t'(e - core_count) < 6) e += coarse_t'(m_length);
    return e;
  endfunction

  function automatic coarse_t edge_before_end();
    coarse_t e;
    e = model_end();
    return ((e - core_count) % 2 == 0) ? e : e - 1;
  endfunction

  task automatic core_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk_core);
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

  // Reset the core domain alone, or both domains, and watch tmr_error_o stay low after it.
  // The fast side is blocked a core cycle ahead of the core reset, as the reset control does.
  task automatic reset_and_watch(bit both);
    @(negedge clk_core);
    core_in_reset <= 1'b1;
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
    repeat (2) @(posedge clk_core);
    @(negedge clk_core);
    core_in_reset <= 1'b0;
    repeat (40) @(posedge clk_core);
  endtask

  task automatic fast_reset();
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    repeat (2) @(posedge clk_fast);
    rst_fast_n <= 1'b0;
    repeat (20) @(posedge clk_fast);
    rst_fast_n <= 1'b1;
    repeat (4) @(posedge clk_fast);
    @(posedge clk_core);
    fast_in_reset <= 1'b0;
  endtask

  task automatic set_streaming(int unsigned length);
    shadow.mode = RUN_STREAMING;
    shadow.frame_length = window_t'(length);
  endtask

  task automatic set_triggered();
    shadow.mode = RUN_TRIGGERED;
  endtask

  // check the marks seen so far against a minimum and report progress
  task automatic report(string what, int unsigned marks_before);
    core_cycles(3);
    $display("[%0t]   %s: %0d frames", $time, what, marks_seen - marks_before);
    if (marks_seen == marks_before) fail($sformatf("%s: no frame ended", what));
  endtask

  initial begin
    int unsigned first_mark;
    repeat (4) @(posedge clk_core);
    rst_fast_n <= 1'b1;
    rst_core_n <= 1'b1;
    fast_in_reset <= 1'b0;
    repeat (2) @(posedge clk_core);
    @(negedge clk_core);
    core_in_reset <= 1'b0;

    $display("[%0t] counter, tag and now alignment", $time);
    repeat (200) @(posedge clk_fast);
    if (time_valid) fail("time valid seen_before any begin-of-spill");

    $display("[%0t] begin-of-spill and other kinds, triggered mode", $time);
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
    if (marks_seen != 0) fail("frames in triggered mode");

    $display("[%0t] streaming, 128-tick frames through two rollovers", $time);
    first_mark = marks_seen;
    set_streaming(128);
    send(MSG_BOS);
    core_cycles(70_000);
    report("128-tick frames", first_mark);

    $display("[%0t] begin-of-spill inside a frame, at a frame end and just before one", $time);
    first_mark = marks_seen;
    core_cycles($urandom_range(5, 60));
    send(MSG_BOS);
    core_cycles(200);
    send_at(MSG_BOS, model_end());
    core_cycles(150);
    send_at(MSG_BOS, model_end() - 2);
    core_cycles(150);
    report("begin-of-spill cuts", first_mark);

    $display("[%0t] streaming, 1,991-tick frames with odd ends through two rollovers", $time);
    first_mark = marks_seen;
    set_streaming(1991);
    send(MSG_BOS);
    core_cycles(70_000);
    report("1,991-tick frames", first_mark);

    $display("[%0t] begin-of-spill one tick before an odd end and at an even end", $time);
    first_mark = marks_seen;
    while ((model_end() - core_count) % 2 == 0) core_cycles(1);
    send_at(MSG_BOS, edge_before_end());
    core_cycles(600);
    while ((model_end() - core_count) % 2 != 0) core_cycles(1);
    send_at(MSG_BOS, model_end());
    core_cycles(600);
    // one tick after an odd end leaves a frame of one tick
    while ((model_end() - core_count) % 2 == 0) core_cycles(1);
    send_at(MSG_BOS, model_end() + 1);
    core_cycles(300);
    report("odd boundaries", first_mark);

    $display("[%0t] mode changes at begin-of-spill", $time);
    first_mark = marks_seen;
    set_streaming(129);
    send(MSG_BOS);
    core_cycles(1000);
    set_triggered();
    send(MSG_BOS);
    core_cycles(1000);
    set_streaming(200);
    send(MSG_BOS);
    core_cycles(1000);
    // back-to-back begin-of-spill, and an end-of-spill right after one
    send_burst('{MSG_BOS, MSG_BOS, MSG_EOS});
    core_cycles(300);
    send(MSG_BOS);
    core_cycles(300);
    send_burst('{MSG_BOS, MSG_BOS, MSG_BOS});
    core_cycles(300);
    report("mode changes", first_mark);

    $display("[%0t] end-of-spill inside a frame and at a frame end, apply while closed", $time);
    first_mark = marks_seen;
    send(MSG_BOS);
    core_cycles(777);
    send(MSG_EOS);
    core_cycles(500);
    send(MSG_EOS);
    if (frame_open) fail("frame open after end-of-spill");
    // an apply between spills changes nothing until the next begin-of-spill
    set_streaming(1000);
    @(posedge clk_core);
    run_cfg <= shadow;
    core_cycles(3000);
    send(MSG_BOS);
    core_cycles(4000);
    send_at(MSG_EOS, model_end());
    core_cycles(1500);
    send(MSG_BOS);
    core_cycles(100);
    send(MSG_TRIGGER);
    core_cycles(600);
    send_at(MSG_EOS, edge_before_end() - 2);
    core_cycles(1500);
    report("end-of-spill", first_mark);

    $display("[%0t] fast-domain reset in a frame, begin-of-spill during and after it", $time);
    first_mark = marks_seen;
    set_streaming(128);
    send(MSG_BOS);
    core_cycles(300 + $urandom_range(0, 63));
    fast_reset();
    core_cycles(300);
    if (frame_open) fail("frame open after a fast reset");

    // A begin-of-spill while the fast domain is blocked: frames carry time_invalid, and frame 0
    // starts at the begin-of-spill after a short block, or when the count runs after a long one
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    core_cycles(3);
    send(MSG_BOS);
    core_cycles(3);
    fast_in_reset <= 1'b0;
    core_cycles(300);
    if (time_valid) fail("begin-of-spill in a fast reset made time valid");
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    core_cycles(3);
    drive(MSG_BOS);
    @(posedge clk_core);
    timing_valid  <= 1'b0;
    fast_in_reset <= 1'b0;
    core_cycles(300);
    if (time_valid) fail("begin-of-spill at the end of a fast reset made time valid");
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    core_cycles(2);
    send(MSG_BOS);
    core_cycles(40);
    fast_in_reset <= 1'b0;
    core_cycles(500);
    send(MSG_EOS);
    core_cycles(50);
    // an end-of-spill in the block drops frame 0 before it starts
    @(posedge clk_core);
    fast_in_reset <= 1'b1;
    send(MSG_BOS);
    core_cycles(5);
    send(MSG_EOS);
    core_cycles(5);
    fast_in_reset <= 1'b0;
    core_cycles(300);
    if (frame_open) fail("frame open after an end-of-spill in a fast reset");
    fast_reset();
    core_cycles(10);
    send(MSG_BOS);
    core_cycles(400);
    report("fast reset", first_mark);
    if (invalid_seen == 0) fail("no frame ended by a fast reset");

    $display("[%0t] core-domain reset in a frame", $time);
    reset_and_watch(1'b0);
    if (frame_open) fail("frame open after a core reset");

    $display("[%0t] messages ignored while the register block is not ready", $time);
    hold_not_ready = 1;
    core_cycles(2);
    send(MSG_BOS);
    core_cycles(2);
    send(MSG_EOS);
    core_cycles(20);
    if (time_valid) fail("begin-of-spill taken while the register block was not ready");
    hold_not_ready = 0;
    core_cycles(2);
    set_triggered();
    send(MSG_BOS);
    core_cycles(20);
    if (!time_valid) fail("time not valid after the begin-of-spill that follows a core reset");

    $display("[%0t] fast-domain reset alone, triggered mode", $time);
    fast_reset();
    repeat (30) @(posedge clk_core);
    if (time_valid) fail("time valid after a fast reset without begin-of-spill");
    send(MSG_TRIGGER);
    repeat (5) @(posedge clk_core);
    send(MSG_BOS);
    repeat (5) @(posedge clk_core);
    if (!time_valid) fail("time not valid after the begin-of-spill that follows a fast reset");

    $display("[%0t] upsets of one copy of each triplicated counter", $time);
    set_streaming(300);
    send(MSG_BOS);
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
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_frame.upset(2, $bits(spill_time_t) + WINDOW_W + COARSE_W + 5);
    expect_tmr_error("upset of the frame start");
    @(negedge clk_core);
    upset_pending = 1;
    dut.u_frame.upset(1, $bits(spill_time_t) + WINDOW_W + 2 * COARSE_W + 2);
    expect_tmr_error("upset of the frame number");
    repeat (400) @(posedge clk_core);
    if (marks_seen == 0) fail("no frame after the upsets");

    $display("[%0t] reset of both domains after the upsets, no disagreement after it", $time);
    reset_and_watch(1'b1);

    $display("  frames %0d, short %0d, time invalid %0d, across a rollover %0d, odd ends %0d",
             marks_seen, short_seen, invalid_seen, rollovers_in_frames, odd_ends);
    if (rollovers_in_frames < 4 || odd_ends == 0 || short_seen < 8) begin
      fail("a frame case was not reached");
    end
    if (expected_marks.size() != 0) fail($sformatf("%0d marks never seen", expected_marks.size()));
    if (errors != 0) $fatal(1, "time base test FAILED with %0d errors", errors);
    $display("time base test PASSED");
    $finish;
  end

endmodule
