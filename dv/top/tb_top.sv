// Top-level testbench

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
// Delays come from scenario arguments, and the models sample the resets on clock edges while
// the design takes them asynchronously.
// verilator lint_off ZERODLY
// verilator lint_off SYNCASYNCNET

module tb_top;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam realtime FastHalf = 803.75;
  localparam realtime FastPeriod = 2 * FastHalf;
  localparam realtime CorePeriod = 2 * FastPeriod;
  localparam real TickNs = 1.6075;
  localparam real TargetLatencyNs = 1000.0;

  // port signals
  logic                          clk_fast_i;
  logic                          rst_fast_ni;
  logic                          clk_core_i;
  logic                          rst_core_ni;
  logic       [NUM_CHANNELS-1:0] tap_valid_i;
  snapshot_t  [NUM_CHANNELS-1:0] tap_snapshot_i;
  tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle_i;
  tap_cycle_t                    coarse_tag_o;
  logic                          timing_valid_i;
  logic       [DATA_W-1:0]       timing_msg_i;
  logic                          busy_o;
  logic       [DATA_W-1:0]       m_axis_tdata_o;
  logic                          m_axis_tvalid_o;
  logic                          m_axis_tready_i;
  logic                          m_axis_tlast_o;
  logic                          psel_i;
  logic                          penable_i;
  logic                          pwrite_i;
  apb_addr_t                     paddr_i;
  apb_data_t                     pwdata_i;
  logic       [3:0]              pstrb_i;
  logic       [2:0]              pprot_i;
  apb_data_t                     prdata_o;
  logic                          pready_o;
  logic                          pslverr_o;
  logic                          irq_o;

  // clocks, edge-aligned: every core rising edge is a fast rising edge
  initial begin
    clk_fast_i = 1'b0;
    forever #(FastHalf) clk_fast_i = !clk_fast_i;
  end

  initial begin
    clk_core_i = 1'b0;
    #(FastHalf);
    forever begin
      clk_core_i = 1'b1;
      #(FastPeriod);
      clk_core_i = 1'b0;
      #(FastPeriod);
    end
  end

  // design under test
  rbt_top u_dut (
      .clk_fast_i    (clk_fast_i),
      .rst_fast_ni   (rst_fast_ni),
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .tap_valid_i   (tap_valid_i),
      .tap_snapshot_i(tap_snapshot_i),
      .tap_cycle_i   (tap_cycle_i),
      .coarse_tag_o  (coarse_tag_o),
      .timing_valid_i(timing_valid_i),
      .timing_msg_i  (timing_msg_i),
      .busy_o        (busy_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  // reference model and checker
  rbt_checker u_checker (
      .clk_fast_i    (clk_fast_i),
      .rst_fast_ni   (rst_fast_ni),
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .tap_valid_i   (tap_valid_i),
      .tap_snapshot_i(tap_snapshot_i),
      .tap_cycle_i   (tap_cycle_i),
      .coarse_tag_o  (coarse_tag_o),
      .timing_valid_i(timing_valid_i),
      .timing_msg_i  (timing_msg_i),
      .busy_o        (busy_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  // outside-world models
  rbt_drv_macro u_macro (
      .clk_fast_i    (clk_fast_i),
      .coarse_tag_i  (coarse_tag_o),
      .tap_valid_o   (tap_valid_i),
      .tap_snapshot_o(tap_snapshot_i),
      .tap_cycle_o   (tap_cycle_i)
  );

  rbt_drv_timing u_timing (
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .ready_i       (pready_o),
      .busy_i        (busy_o),
      .timing_valid_o(timing_valid_i),
      .timing_msg_o  (timing_msg_i)
  );

  rbt_drv_axis u_sink (
      .clk_core_i     (clk_core_i),
      .rst_core_ni    (rst_core_ni),
      .m_axis_tdata_i (m_axis_tdata_o),
      .m_axis_tvalid_i(m_axis_tvalid_o),
      .m_axis_tlast_i (m_axis_tlast_o),
      .m_axis_tready_o(m_axis_tready_i)
  );

  rbt_drv_apb u_apb (
      .clk_core_i(clk_core_i),
      .psel_o    (psel_i),
      .penable_o (penable_i),
      .pwrite_o  (pwrite_i),
      .paddr_o   (paddr_i),
      .pwdata_o  (pwdata_i),
      .pstrb_o   (pstrb_i),
      .pprot_o   (pprot_i),
      .prdata_i  (prdata_o),
      .pready_i  (pready_o),
      .pslverr_i (pslverr_o)
  );

  // fault-injection agents in every triplicated register and RAM wrapper
  bind rbt_tmr_reg rbt_drv_upset_tmr #(.WIDTH(WIDTH)) u_upset (.clk_i(clk_i));
  bind rbt_ram_1p rbt_drv_upset_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_upset (
      .clk_i(clk_i)
  );

  // and in the status FIFO of every matching engine, kept apart for the status scenario
  bind rbt_match_engine rbt_drv_upset_status #(
      .DEPTH(STATUS_FIFO_DEPTH),
      .WIDTH(STATUS_CODE_W)
  ) u_upset_status (
      .clk_i(clk_i)
  );

  // and in the fragment FIFO of every matching engine
  bind rbt_match_engine rbt_drv_upset_frag #(
      .DEPTH(FRAG_FIFO_DEPTH),
      .WIDTH(FRAG_CODE_W)
  ) u_upset_frag (
      .clk_i(clk_i)
  );

  // agent registry and the current request
  string       tmr_paths      [$];
  int unsigned tmr_widths     [$];
  string       ram_paths      [$];
  int unsigned ram_depths     [$];
  int unsigned ring_peaks     [$];
  string       ring_paths     [$];
  int unsigned ring_now       [$];
  string       status_paths   [$];
  int unsigned status_depths  [$];
  int unsigned status_words_hit;
  string       frag_paths     [$];
  int unsigned frag_depths    [$];
  int unsigned frag_words_hit;
  bit          upset_status;
  int unsigned upset_serial;
  bit          upset_walk_told;
  bit          upset_ram;
  int unsigned upset_target;
  int unsigned upset_copy;
  int unsigned upset_bit;
  int unsigned upset_address;
  bit          upset_double;
  bit          upset_all_words;

  // scenario state
  string       scenario;
  int unsigned failures;
  longint      watchdog_cycles;
  longint      core_cycles;
  latency_t    cfg_latency;
  int unsigned events_at_reset;
  realtime     last_core_release;
  apb_data_t   first_read_value;
  bit          debug_hits;
  bit          first_word_log;
  bit          first_read_error;

  // cycle watchdog
  always @(posedge clk_core_i) begin
    core_cycles++;
    if (core_cycles == watchdog_cycles) begin
      $fatal(1, "watchdog: scenario %s still running after %0d core cycles", scenario,
             core_cycles);
    end
  end

  // progress line every 50 us of simulated time
  initial begin
    forever begin
      #(50_000_000.0);
      $display("[%0.0f ns] %s: %0d triggers, %0d events, %0d snapshots, checker errors %0d",
               $realtime / 1000.0, scenario, u_timing.triggers_taken, u_sink.events.size(),
               u_macro.snapshots, checker_errors());
    end
  end

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  function automatic int unsigned checker_errors();
    return u_checker.errors();
  endfunction

  // first core edge after the last core release at which busy_o shows the end of the reset
  realtime release_busy_low;
  bit      busy_high_q;
  always @(posedge clk_core_i) begin
    if (busy_o === 1'b0 && busy_high_q && release_busy_low < last_core_release)
      release_busy_low = $realtime;
    busy_high_q = busy_o === 1'b1;
  end

  // An access presented during a core reset is taken at the first edge after the reset ends
  // and completes at the next, so busy_o shows the end one edge after it completes.
  function automatic bit release_access_timed(string what);
    real lag;
    lag = (release_busy_low - u_apb.last_done) / CorePeriod;
    $display("[%0.0f ns] %s after the core reset: %0d wait states, busy_o low %0.1f core cycles after it completed",
             $realtime / 1000.0, what, u_apb.wait_states, lag);
    return u_apb.last_done > last_core_release && release_busy_low > last_core_release &&
        lag > 0.5 && lag < 1.5;
  endfunction

  // record a scenario check
  function automatic void check(bit ok, string what);
    if (ok) begin
      $display("check passed: %s", what);
    end else begin
      failures++;
      $error("check failed: %s", what);
    end
  endfunction

  task automatic wait_ns(real ns);
    #(ns * 1000.0);
  endtask

  task automatic wait_core(int cycles);
    repeat (cycles) @(posedge clk_core_i);
  endtask

  // both domains in reset, released at a fast falling edge, away from every rising edge
  task automatic reset_all();
    rst_fast_ni = 1'b0;
    rst_core_ni = 1'b0;
    wait_core(16);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = 0;
    wait_core(8);
  endtask

  // channel configuration word
  function automatic apb_data_t chan_word(bit enable, edge_mode_e mode, int dead, int glitch);
    chan_cfg_reg_t word;
    word = '0;
    word.enable = enable;
    word.mode = mode;
    word.dead_time = dead_time_t'(dead);
    word.glitch = glitch_t'(glitch);
    return word;
  endfunction

  task automatic set_channels(int first, int count, bit enable, edge_mode_e mode, int dead,
                              int glitch);
    for (int c = first; c < first + count; c++) begin
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c), chan_word(enable, mode, dead, glitch));
    end
  endtask

  // shadow configuration; applied at the next begin-of-spill or by apply()
  task automatic configure(int latency, int window, int hit_limit = 2047, int orphan = 249);
    u_apb.write_ok(ADDR_LATENCY, apb_data_t'(latency));
    u_apb.write_ok(ADDR_WINDOW, apb_data_t'(window));
    u_apb.write_ok(ADDR_HIT_LIMIT, apb_data_t'(hit_limit));
    u_apb.write_ok(ADDR_ORPHAN_TIMEOUT, apb_data_t'(orphan));
    cfg_latency = latency_t'(latency);
  endtask

  task automatic apply();
    u_apb.write_ok(ADDR_CTRL, apb_data_t'(1 << CTRL_APPLY));
  endtask

  task automatic begin_spill();
    u_timing.begin_spill();
    wait_core(4);
  endtask

  task automatic read_counter(counter_e index, output apb_data_t value);
    u_apb.read_ok(ADDR_COUNTERS + apb_addr_t'(4 * index), value);
  endtask

  // triggers the core took since the last core reset
  function automatic int unsigned triggers_since_reset();
    int unsigned count;
    count = 0;
    foreach (u_timing.sent[i]) begin
      if (u_timing.sent[i].taken && u_timing.sent[i].sampled > last_core_release) count++;
    end
    return count;
  endfunction

  // stop the sources and wait until every taken trigger has left as an event or was dropped
  task automatic drain(real timeout_us);
    apb_data_t dropped;
    int unsigned expected;
    int unsigned received;
    realtime deadline;
    u_timing.source(0.0, 0);
    u_sink.stall_ppm = 0;
    u_sink.stall_left = 0;
    u_sink.hold_low = 0;
    u_sink.ready_percent = 100;
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    deadline = $realtime + timeout_us * 1.0e6;
    forever begin
      read_counter(CNT_DROPPED_EVENTS, dropped);
      expected = triggers_since_reset();
      received = u_sink.events.size() - events_at_reset;
      if (received + dropped >= expected) break;
      if ($realtime > deadline) begin
        check(0, $sformatf("drain: %0d of %0d events after %0.1f us (%0d dropped)", received,
                           expected, timeout_us, dropped));
        return;
      end
      wait_ns(1000.0);
    end
    wait_core(64);
    check(u_sink.events.size() - events_at_reset + dropped == expected,
          $sformatf("every trigger left as an event or was dropped (%0d events, %0d dropped, %0d triggers)",
                    u_sink.events.size() - events_at_reset, dropped, expected));
  endtask

  // fast period that begins at a given edge
  function automatic longint period_at(realtime moment);
    return longint'((moment - u_macro.first_edge) / FastPeriod);
  endfunction

  // taken trigger with a given event number, -1 when none
  function automatic int find_trigger(event_num_t number);
    for (int i = u_timing.sent.size() - 1; i >= 0; i--) begin
      if (u_timing.sent[i].taken && u_timing.sent[i].number == number) return i;
    end
    return -1;
  endfunction

  // first logged rising edge at or after a period
  function automatic int first_rise(longint period);
    int low;
    int high;
    int middle;
    low = 0;
    high = u_macro.rise_log.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (u_macro.rise_log[middle].period < period) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Count hits missing from or repeated in each event, against the delivered rising edges.
  // Valid only for clean traffic: one accepted pulse per rising edge, keyed on it, no bubbles,
  // no fast reset. Events flagged lost, expired or time_invalid are left out.
  task automatic count_hits(input int first_event, input int last_event, input int latency,
                            output longint lost, output longint duplicated,
                            output int counted);
    int trigger;
    longint start;
    int rise;
    int key;
    int expected[int];
    lost = 0;
    duplicated = 0;
    counted = 0;
    for (int e = first_event; e < last_event; e++) begin
      if (u_sink.events[e].request_flags.lost || u_sink.events[e].data_flags.expired ||
          u_sink.events[e].request_flags.time_invalid) continue;
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      counted++;
      start = period_at(u_timing.sent[trigger].sampled) - longint'(latency);
      expected.delete();
      for (rise = first_rise(start);
           rise < u_macro.rise_log.size() &&
           u_macro.rise_log[rise].period < start + longint'(u_sink.events[e].window_len);
           rise++) begin
        key = int'(u_macro.rise_log[rise].channel) * 4096 +
            int'(u_macro.rise_log[rise].period - start);
        if (expected.exists(key)) expected[key]++;
        else expected[key] = 1;
      end
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = int'(u_sink.hits[u_sink.events[e].first_hit + h].channel) * 4096 +
            int'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse);
        if (expected.exists(key) && expected[key] > 0) begin
          expected[key]--;
        end else begin
          duplicated++;
          if (debug_hits) $display("event %0d: unexpected hit channel %0d time %0d", e,
                                   key / 4096, key % 4096);
        end
      end
      foreach (expected[k]) begin
        lost += longint'(expected[k]);
        if (debug_hits && expected[k] > 0) begin
          $display("event %0d: missing hit channel %0d time %0d (window start period %0d)", e,
                   k / 4096, k % 4096, start);
        end
      end
    end
  endtask

  // worst and mean time from window close to the first event word
  task automatic measure_latency(input int first_event, input int last_event,
                                 input int latency, input int window, output real worst_ns,
                                 output real mean_ns, output int counted);
    int trigger;
    realtime close;
    real delay;
    real total;
    worst_ns = 0.0;
    total = 0.0;
    counted = 0;
    for (int e = first_event; e < last_event; e++) begin
      if (u_sink.events[e].request_flags.lost) continue;
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      close = u_timing.sent[trigger].sampled;
      if (window > latency) close += (window - latency) * FastPeriod;
      delay = (u_sink.events[e].first_word - close) / 1000.0;
      if (delay > worst_ns) worst_ns = delay;
      total += delay;
      counted++;
      if (first_word_log) begin
        $display("FIRST_WORD event=%0d close_ns=%0.1f delay_ns=%0.1f hits=%0d",
                 u_sink.events[e].number, close / 1000.0, delay, u_sink.events[e].hit_count);
      end
    end
    mean_ns = counted > 0 ? total / counted : 0.0;
  endtask

  // events that share at least one hit with another event
  function automatic int shared_hits(int latency);
    int trigger;
    longint start;
    longint key;
    int seen[longint];
    int shared;
    shared = 0;
    foreach (u_sink.events[e]) begin
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      start = period_at(u_timing.sent[trigger].sampled) - longint'(latency);
      for (int h = 0; h < u_sink.events[e].hit_count; h++) begin
        key = (start + longint'(u_sink.hits[u_sink.events[e].first_hit + h].rel_coarse)) * 128 +
            longint'(u_sink.hits[u_sink.events[e].first_hit + h].channel);
        if (seen.exists(key)) begin
          if (seen[key] == 1) shared++;
          seen[key]++;
        end else begin
          seen[key] = 1;
        end
      end
    end
    return shared;
  endfunction

  // clean traffic for the independent hit count
  task automatic clean_traffic();
    u_macro.bubble_ppm = 0;
    u_macro.width_min_ns = 3.0;
    u_macro.width_max_ns = 20.0;
    u_macro.long_width_ppm = 0;
    u_macro.gap_min_ns = 3.0;
    u_macro.log_rises = 1;
  endtask

  // reset and shadow configuration; channels follow, then start_run()
  task automatic bring_up(int latency, int window, int hit_limit = 2047, int orphan = 249);
    reset_all();
    configure(latency, window, hit_limit, orphan);
  endtask

  // apply the shadow configuration and open a spill
  task automatic start_run();
    apply();
    begin_spill();
  endtask

  // a trigger placed so that its window covers the next few periods
  task automatic trigger_over(int ahead_ticks);
    int wait_ticks;
    wait_ticks = int'(cfg_latency) - ahead_ticks - 4;
    if (wait_ticks > 0) wait_ns(wait_ticks * TickNs);
    u_timing.trigger();
  endtask

  // lower-case substring test on instance paths
  function automatic bit path_has(string path, string word);
    string lower;
    lower = path.tolower();
    for (int i = 0; i + word.len() <= lower.len(); i++) begin
      if (lower.substr(i, i + word.len() - 1) == word) return 1;
    end
    return 0;
  endfunction

  // flip one bit of one copy of a triplicated register
  task automatic upset_tmr(int unsigned target, int unsigned copy, int unsigned bit_index);
    u_checker.model.other_ram_upset(tmr_paths[target]);
    upset_ram = 0;
    upset_status = 0;
    upset_target = target;
    upset_copy = copy;
    upset_bit = bit_index;
    upset_serial++;
    $display("[%0.0f ns] upset copy %0d bit %0d of %s", $realtime / 1000.0, copy,
             bit_index % tmr_widths[target], tmr_paths[target]);
    wait_core(4);
  endtask

  // flip one or two bits in one word or every word of a RAM
  task automatic upset_words(int unsigned target, int unsigned address, int unsigned bit_index,
                             bit double, bit all_words);
    // every upset but one walk table entry's bounds the ECC counters from below only
    if (!upset_walk_told) u_checker.model.other_ram_upset(ram_paths[target]);
    upset_ram = 1;
    upset_status = 0;
    upset_target = target;
    upset_address = address;
    upset_bit = bit_index;
    upset_double = double;
    upset_all_words = all_words;
    upset_serial++;
    $display("[%0.0f ns] %s-bit error in %s of %s", $realtime / 1000.0, double ? "two" : "one",
             all_words ? "every word" : $sformatf("word %0d", address % ram_depths[target]),
             ram_paths[target]);
    wait_core(4);
  endtask

  // flip one or two bits in one word or every word of a status FIFO
  task automatic upset_status_words(int unsigned target, int unsigned address,
                                    int unsigned bit_index, bit double, bit all_words);
    u_checker.model.other_ram_upset(status_paths[target]);
    upset_ram = 0;
    upset_status = 1;
    upset_target = target;
    upset_address = address;
    upset_bit = bit_index;
    upset_double = double;
    upset_all_words = all_words;
    upset_serial++;
    $display("[%0.0f ns] %s-bit error in %s of %s", $realtime / 1000.0, double ? "two" : "one",
             all_words ? "every word" : $sformatf("word %0d", address % status_depths[target]),
             status_paths[target]);
    wait_core(4);
  endtask

  // traffic for the fault-injection runs
  task automatic upset_traffic();
    bring_up(400, 300);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 90;
    u_timing.source(2.0, 1);
    wait_ns(5000.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // upsets of single copies of triplicated registers under traffic
  task automatic run_upset_tmr();
    apb_data_t value;
    int upsets;
    upset_traffic();
    check(tmr_paths.size() > 0, $sformatf("%0d triplicated registers found", tmr_paths.size()));
    upsets = 0;
    for (int k = 0; k < 40 && tmr_paths.size() > 0; k++) begin
      upset_tmr($urandom_range(tmr_paths.size() - 1), $urandom_range(2), $urandom);
      upsets++;
      wait_ns(500.0 + $urandom_range(1000));
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
    read_counter(CNT_TMR_DISAGREE, value);
    check(value >= apb_data_t'(upsets), $sformatf("TMR_DISAGREE %0d after %0d upsets", value, upsets));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[8], "sticky tmr_disagree set");
  endtask

  // upsets of the time base's coarse and spill counts are corrected
  task automatic run_upset_coarse();
    int found;
    upset_traffic();
    found = 0;
    foreach (tmr_paths[i]) begin
      if (!path_has(tmr_paths[i], "time_base") || tmr_widths[i] < COARSE_W) continue;
      found++;
      upset_tmr(i, $urandom_range(2), 12);
      wait_ns(3000.0);
    end
    check(found > 0, "the time base's triplicated counters found and upset");
    if (found == 0) foreach (tmr_paths[i]) $display("  triplicated: %s (%0d bits)", tmr_paths[i], tmr_widths[i]);
    wait_ns(5000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
  endtask

  // single-bit errors in RAM words under traffic are corrected
  task automatic run_ecc_single();
    apb_data_t value;
    int unsigned order[];
    upset_traffic();
    check(ram_paths.size() > 0, $sformatf("%0d RAMs found", ram_paths.size()));
    // one bit in every word of each RAM once, so no word collects two
    order = new[ram_paths.size()];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      upset_words(order[i], 0, $urandom, 0, 1);
      wait_ns(300.0 + $urandom_range(600));
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
    read_counter(CNT_ECC_CORRECTED, value);
    check(value > 0, $sformatf("ECC_CORRECTED %0d", value));
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    check(value == 0, $sformatf("ECC_UNCORRECTABLE %0d after single-bit errors", value));
  endtask

  // uncorrectable errors in every pending status entry affect only those events
  task automatic run_status_error();
    apb_data_t value;
    upset_traffic();
    check(status_paths.size() == NUM_GROUPS,
          $sformatf("%0d status FIFOs found", status_paths.size()));
    status_words_hit = 0;
    foreach (status_paths[i]) begin
      u_sink.hold_low = 1;
      u_timing.burst(20);
      wait_ns(4000.0);
      upset_status_words(i, 0, $urandom, 1, 1);
      wait_core(8);
      u_sink.hold_low = 0;
      wait_ns(8000.0);
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);

    // every held entry was read once as uncorrectable and flagged its own event only
    $display("  %0d held status entries corrupted", status_words_hit);
    check(status_words_hit > 0, "a held status entry corrupted");
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    check(value == apb_data_t'(status_words_hit),
          $sformatf("ECC_UNCORRECTABLE %0d, expected %0d", value, status_words_hit));
    read_counter(CNT_ECC_CORRECTED, value);
    check(value == 0, $sformatf("ECC_CORRECTED %0d", value));
    read_counter(CNT_STATUS_ERRORS, value);
    check(value == apb_data_t'(status_words_hit),
          $sformatf("STATUS_ERRORS %0d, expected %0d", value, status_words_hit));
  endtask

  // every edge mode, the filters and a few register accesses
  task automatic run_smoke();
    apb_data_t value;
    bit error;
    reset_all();

    // identity, range checks and byte strobes
    u_apb.read_ok(ADDR_ID, value);
    check(value == ID_VALUE, $sformatf("ID reads 0x%08h", value));
    u_apb.read_ok(ADDR_VERSION, value);
    check(value == VERSION_VALUE, $sformatf("VERSION reads 0x%08h", value));
    u_apb.write(ADDR_WINDOW, 32'd0, 4'b1111, error);
    check(error, "WINDOW of 0 is refused");
    u_apb.write(ADDR_LATENCY, 32'd15, 4'b1111, error);
    check(error, "LATENCY of 15 is refused");
    u_apb.write(ADDR_ID, 32'd0, 4'b1111, error);
    check(error, "write to ID is refused");
    u_apb.read(12'hFFC, value, error);
    check(error, "read of an unmapped address is refused");
    u_apb.read(ADDR_VERSION + 12'd2, value, error);
    check(error, "read of an unaligned address is refused");
    u_apb.write(ADDR_LATENCY, 32'hFFFF_FF40, 4'b0001, error);
    u_apb.read_ok(ADDR_LATENCY, value);
    check(!error && value == 32'h0000_1F40, $sformatf("LATENCY low-byte write reads 0x%08h", value));

    // modes on group 0 and a paired group with filters
    set_channels(0, 4, 1, MODE_LEADING, 2, 0);
    set_channels(4, 4, 1, MODE_TRAILING, 2, 0);
    set_channels(8, 4, 1, MODE_PAIRED, 2, 0);
    set_channels(12, 1, 1, MODE_OFF, 2, 0);
    set_channels(13, 1, 0, MODE_LEADING, 2, 0);
    set_channels(14, 1, 1, MODE_LEADING, 2, 16);
    set_channels(15, 1, 1, MODE_PAIRED, 40, 0);
    for (int c = 16; c < 32; c++) set_channels(c, 1, 1, MODE_PAIRED, 2 + 4 * (c % 16), c % 8);
    configure(400, 200, 2047, 50);
    apply();
    begin_spill();

    // traffic with short and long pulses
    u_macro.width_min_ns = 0.3;
    u_macro.width_max_ns = 30.0;
    u_macro.long_width_ns = 150.0;
    u_macro.long_width_ppm = 50_000;
    u_macro.bubble_ppm = 20_000;
    u_macro.set_rate(0, 32, 4.0);
    u_sink.ready_percent = 80;
    wait_ns(1000.0);
    u_timing.source(0.4, 1);
    wait_ns(60_000.0);
    u_timing.burst(3);
    wait_ns(20_000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(60.0);

    check(u_sink.kind_count[KIND_LEADING] > 0, "LEADING hits seen");
    check(u_sink.kind_count[KIND_TRAILING] > 0, "TRAILING hits seen");
    check(u_sink.kind_count[KIND_PAIRED] > 0, "PAIRED hits seen");
    check(u_sink.kind_count[KIND_ORPHAN] > 0, "ORPHAN hits seen");
  endtask

  // back-to-back triggers whose windows share hits
  task automatic run_overlap();
    longint lost;
    longint duplicated;
    int counted;
    bring_up(300, 600);
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    set_channels(16, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, 32, 5.0);
    u_sink.keep_hits = 1;
    wait_ns(2000.0);
    for (int k = 0; k < 30; k++) begin
      u_timing.burst($urandom_range(6, 2));
      wait_ns(1500.0 + $urandom_range(1500));
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
    count_hits(0, u_sink.events.size(), 300, lost, duplicated, counted);
    check(counted > 60, $sformatf("%0d events counted", counted));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit once in its event (%0d missing, %0d repeated)", lost, duplicated));
    check(shared_hits(300) > 100, $sformatf("%0d hits shared by several events", shared_hits(300)));
  endtask

  // windows straddling the coarse rollover, over several rollovers
  task automatic run_rollover();
    longint lost;
    longint duplicated;
    int counted;
    int rollovers;
    coarse_t target;
    bring_up(5000, 200);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 16, 1, MODE_LEADING, 2, 0);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, 32, 3.0);
    u_sink.keep_hits = 1;
    u_timing.source(0.05, 1);
    rollovers = 0;
    if (!$value$plusargs("rollovers=%d", rollovers)) rollovers = 3;

    // aim a few triggers so that their windows straddle C = 0
    for (int r = 0; r < rollovers; r++) begin
      for (int k = 0; k < 4; k++) begin
        target = coarse_t'(5000 - 190 + 45 * k);
        while (u_macro.coarse_now != target) @(posedge clk_fast_i);
        u_timing.trigger();
      end
      $display("[%0.0f ns] rollover %0d crossed", $realtime / 1000.0, r + 1);
      wait_ns(1000.0);
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
    count_hits(0, u_sink.events.size(), 5000, lost, duplicated, counted);
    check(counted >= 4 * rollovers, $sformatf("%0d events counted", counted));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit once in its event (%0d missing, %0d repeated)", lost, duplicated));
  endtask

  // trigger FIFO overflow in bursts, across a begin-of-spill and a number jump, and a full run queue
  task automatic run_trigger_overflow();
    apb_data_t value;
    longint lost_before;
    bring_up(7963, 62);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    wait_ns(2000.0);

    $display("[%0.0f ns] burst of 45", $realtime / 1000.0);
    u_timing.burst(45);
    wait_ns(30_000.0);
    check(u_sink.lost_events >= 8, $sformatf("%0d lost events after a burst of 45",
                                              u_sink.lost_events));

    $display("[%0.0f ns] burst across begin-of-spill", $realtime / 1000.0);
    lost_before = u_sink.lost_events;
    u_timing.burst(40);
    u_timing.begin_spill();
    u_timing.burst(10);
    wait_ns(30_000.0);
    check(u_sink.lost_events - lost_before >= 12, $sformatf(
          "%0d lost events around begin-of-spill", u_sink.lost_events - lost_before));

    $display("[%0.0f ns] burst across a number jump", $realtime / 1000.0);
    lost_before = u_sink.lost_events;
    u_timing.burst(36);
    u_timing.jump(100);
    u_timing.burst(10);
    wait_ns(30_000.0);
    check(u_sink.lost_events - lost_before >= 10, $sformatf(
          "%0d lost events around a number jump", u_sink.lost_events - lost_before));
    check(u_sink.jump_events > 0, "number_jump flagged");

    $display("[%0.0f ns] run queue overflow", $realtime / 1000.0);
    u_timing.burst(33);
    for (int k = 0; k < 8; k++) begin
      u_timing.jump(3);
      u_timing.burst(2);
    end
    wait_ns(1000.0);
    u_macro.set_rate(0, 16, 0.0);
    drain(60.0);
    read_counter(CNT_DROPPED_EVENTS, value);
    check(value > 0, $sformatf("%0d events dropped at a full run queue", value));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == u_sink.lost_events, $sformatf("LOST_TRIGGERS %0d matches %0d lost events",
                                                 value, u_sink.lost_events));
  endtask

  // a lost run closes once the FIFO has room, so later triggers enter
  task automatic run_lost_run_close();
    realtime burst_end;
    int trigger;
    int late_lost;
    int late_taken;
    bring_up(16, 1991);
    set_channels(0, 8, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 8, 1.0);
    wait_ns(4000.0);
    u_timing.burst(40);
    while (u_timing.pending() > 0) wait_core(1);
    burst_end = $realtime;
    u_timing.source(2.0, 0);
    wait_ns(60_000.0);
    u_macro.set_rate(0, 8, 0.0);
    drain(40.0);

    // a trigger taken well after the FIFO began to drain must not be lost
    late_lost = 0;
    late_taken = 0;
    foreach (u_sink.events[e]) begin
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      if (u_timing.sent[trigger].sampled > burst_end + 5_000_000.0) begin
        late_taken++;
        late_lost += u_sink.events[e].request_flags.lost;
      end
    end
    check(u_sink.lost_events >= 8, $sformatf("%0d lost events in the burst", u_sink.lost_events));
    check(late_taken > 100 && late_lost == 0,
          $sformatf("%0d of %0d later triggers lost", late_lost, late_taken));
  endtask

  // ring overflow in the middle of long windows
  task automatic run_ring_overflow();
    apb_data_t value;
    bring_up(15926, 1991);
    set_channels(32, 16, 1, MODE_LEADING, 2, 0);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 1.0);
    u_macro.set_rate(32, 16, 8.0);
    u_timing.source(0.2, 1);
    wait_ns(45_000.0);
    u_macro.set_rate(32, 16, 0.0);
    wait_ns(10_000.0);
    u_macro.set_rate(0, 16, 0.0);
    drain(80.0);
    read_counter(CNT_RING_LOSSES, value);
    check(value > 0, $sformatf("RING_LOSSES %0d", value));
    check(u_sink.loss_mask_events > 0, $sformatf("%0d events with a loss mask bit",
                                                  u_sink.loss_mask_events));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[5], "sticky hit_lost set");
  endtask

  // a leading edge whose trailing edge never comes
  task automatic run_orphan();
    int hits_after;
    int first_after;
    bring_up(200, 300, 2047, 100);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    u_macro.set_rate(3, 1, 0.0);
    u_sink.keep_hits = 1;
    u_timing.source(1.0, 1);
    wait_ns(10_000.0);

    // channel 3 rises and stays high; channel 7 gives an orphan with a late trailing edge
    void'(u_macro.inject(3, 20.0, 0.0));
    u_macro.set_rate(7, 1, 0.0);
    void'(u_macro.inject(7, 25.0, 300.0));
    trigger_over(20);
    wait_ns(40_000.0);
    first_after = u_sink.events.size();
    wait_ns(10_000.0);
    u_macro.set_rate(0, 16, 0.0);
    drain(40.0);

    check(u_sink.kind_count[KIND_ORPHAN] >= 2, $sformatf("%0d orphan hits",
                                                         u_sink.kind_count[KIND_ORPHAN]));
    hits_after = 0;
    for (int e = first_after; e < u_sink.events.size(); e++) hits_after += u_sink.events[e].hit_count;
    check(hits_after > 0, $sformatf("group 0 still delivers hits (%0d) after the open edge",
                                    hits_after));
  endtask

  // begin-of-spill with events pending and new configuration applied at it
  task automatic run_bos_config();
    apb_data_t value;
    bit error;
    int old_events;
    int new_events;
    int wrong;
    int trigger;
    realtime bos_time;
    bring_up(3000, 62);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 16, 1, MODE_LEADING, 2, 0);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    wait_ns(6000.0);

    // shadow writes in an open spill
    configure(1000, 300);
    set_channels(16, 16, 1, MODE_TRAILING, 5, 0);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[0] && value[3], $sformatf("STATUS 0x%08h: spill open and shadow pending", value));
    u_apb.write(ADDR_CTRL, apb_data_t'(1 << CTRL_APPLY), 4'b1111, error);
    check(error, "APPLY in an open spill is refused");
    u_apb.read_ok(ADDR_WINDOW + ACTIVE_OFFSET, value);
    check(value == 62, $sformatf("active WINDOW still 62 (%0d)", value));

    // pending triggers, then begin-of-spill and a trigger right after it
    u_timing.burst(10);
    wait_ns(500.0);
    u_timing.burst(10);
    u_timing.begin_spill();
    u_timing.trigger();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    bos_time = u_timing.bos_sampled;
    wait_ns(2000.0);
    u_timing.source(0.5, 1);
    wait_ns(20_000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);

    u_apb.read_ok(ADDR_WINDOW + ACTIVE_OFFSET, value);
    check(value == 300, $sformatf("active WINDOW 300 after begin-of-spill (%0d)", value));
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[3], "shadow_pending clear after begin-of-spill");

    // each event carries the window in force when its trigger was taken
    old_events = 0;
    new_events = 0;
    wrong = 0;
    foreach (u_sink.events[e]) begin
      if (u_sink.events[e].request_flags.lost) continue;
      trigger = find_trigger(u_sink.events[e].number);
      if (trigger < 0) continue;
      if (u_timing.sent[trigger].sampled < bos_time) begin
        old_events++;
        wrong += u_sink.events[e].window_len != 62;
      end else begin
        new_events++;
        wrong += u_sink.events[e].window_len != 300;
      end
    end
    check(old_events == 20 && new_events > 5 && wrong == 0,
          $sformatf("windows: %0d old, %0d new, %0d wrong", old_events, new_events, wrong));
  endtask

  // output stalled for longer than one counter period
  task automatic run_long_stall();
    bring_up(7963, 200);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    u_timing.source(1.0, 1);
    wait_ns(5_000.0);
    $display("[%0.0f ns] output stalled", $realtime / 1000.0);
    u_sink.hold_low = 1;
    wait_ns(110_000.0);
    $display("[%0.0f ns] output released", $realtime / 1000.0);
    u_sink.hold_low = 0;
    wait_ns(5_000.0);
    u_macro.set_rate(0, 16, 0.0);
    drain(60.0);
    check(u_sink.expired_events > 0, $sformatf("%0d events flagged expired",
                                                u_sink.expired_events));
  endtask

  // hold one domain in reset with an APB read and a trigger lined up for its first cycle
  task automatic reset_alone(bit fast, real before_edge_ps, output apb_data_t value,
                             output bit error, output event_num_t number);
    @(negedge clk_core_i);
    #(CorePeriod / 2 - before_edge_ps);
    if (fast) rst_fast_ni = 1'b0;
    else rst_core_ni = 1'b0;
    $display("[%0.0f ns] %s reset asserted %0.0f ps before a core edge", $realtime / 1000.0,
             fast ? "fast" : "core", before_edge_ps);
    wait_core(20);

    // hold both until the first edge at which the core domain takes transfers
    @(negedge clk_core_i);
    number = u_timing.next_number;
    if (!fast) u_timing.hold_until_ready = 1;
    u_timing.trigger();
    fork
      if (fast) u_apb.read(ADDR_STATUS, first_read_value, first_read_error);
      else u_apb.read_at_release(ADDR_STATUS, first_read_value, first_read_error);
    join_none
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    if (fast) begin
      rst_fast_ni = 1'b1;
    end else begin
      rst_core_ni = 1'b1;
      last_core_release = $realtime;
      events_at_reset = u_sink.events.size();
    end
    wait_core(4);
    while (u_apb.busy || u_timing.hold_until_ready) wait_core(1);
    value = first_read_value;
    error = first_read_error;
  endtask

  // a core reset alone in mid-traffic
  task automatic run_reset_core();
    apb_data_t value;
    bit error;
    event_num_t number;
    int trigger_event;
    bring_up(400, 300);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 70;
    u_timing.source(0.5, 1);
    wait_ns(15_000.0);

    for (int k = 0; k < 2; k++) begin
      reset_alone(0, k == 0 ? 5.0 : 1300.0, value, error, number);
      wait_core(4);
      check(!error && release_access_timed("STATUS read"),
            $sformatf("STATUS read in the first cycle after core reset %0d", k + 1));
      u_apb.read_ok(ADDR_ID, value);
      check(value == ID_VALUE, "ID after core reset");
      u_apb.read_ok(ADDR_LATENCY + ACTIVE_OFFSET, value);
      check(value == 32'(LATENCY_RESET), $sformatf("active LATENCY back to reset value (%0d)", value));

      // the first trigger leaves with the reset configuration
      u_timing.source(0.0, 0);
      wait_ns(14_000.0);
      trigger_event = -1;
      for (int e = events_at_reset; e < u_sink.events.size(); e++) begin
        if (u_sink.events[e].number == number) trigger_event = e;
      end
      check(trigger_event >= 0, $sformatf("trigger %0d in the first cycle after core reset left",
                                          number));

      // program again and resume
      set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
      configure(400, 300);
      begin_spill();
      u_timing.source(0.5, 1);
      wait_ns(15_000.0);
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
  endtask

  // a fast reset alone in mid-traffic
  task automatic run_reset_fast();
    apb_data_t value;
    bit error;
    event_num_t number;
    int trigger_event;
    bring_up(400, 300);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 70;
    u_timing.source(0.5, 1);
    wait_ns(15_000.0);

    for (int k = 0; k < 2; k++) begin
      reset_alone(1, k == 0 ? 5.0 : 700.0, value, error, number);
      check(!error && !value[1] && u_apb.last_waits == 0,
            $sformatf("STATUS 0x%08h in the first cycle after fast reset %0d (%0d wait states)",
                      value, k + 1, u_apb.last_waits));
      u_apb.read_ok(ADDR_STICKY, value);
      check(value[11], "sticky time_invalid set");
      wait_ns(5_000.0);
      trigger_event = -1;
      foreach (u_sink.events[e]) if (u_sink.events[e].number == number) trigger_event = e;
      check(trigger_event >= 0 && u_sink.events[trigger_event].request_flags.time_invalid &&
            u_sink.events[trigger_event].hit_count == 0,
            $sformatf("trigger %0d in the first cycle after fast reset left flagged time_invalid",
                      number));
      begin_spill();
      u_apb.read_ok(ADDR_STATUS, value);
      check(value[1], "time valid after begin-of-spill");
      wait_ns(15_000.0);
    end
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
  endtask

  // random traffic at a corner of the parameter range
  task automatic run_corner(int latency, int window, int dead);
    apb_data_t value;
    edge_mode_e mode;
    bring_up(latency, window);
    for (int c = 0; c < 48; c++) begin
      mode = edge_mode_e'($urandom_range(2));
      set_channels(c, 1, 1, mode, dead, $urandom_range(3) == 0 ? $urandom_range(16) : 0);
      u_macro.set_rate(c, 1, 0.5 + 0.1 * $urandom_range(35));
    end
    start_run();
    u_macro.width_min_ns = 0.5;
    u_macro.width_max_ns = 60.0;
    u_macro.bubble_ppm = 5000;
    u_sink.ready_percent = 75;
    u_sink.stall_ppm = 200;
    u_sink.stall_max_cycles = 3000;
    u_timing.source(0.3, 1);
    for (int k = 0; k < 6; k++) begin
      for (int r = 0; r < 4; r++) begin
        wait_ns(2_000.0 + $urandom_range(1000));
        u_macro.ring_burst($urandom_range(32), $urandom_range(16, 6), 1.0, 3.0, 12.0);
      end
      u_timing.burst($urandom_range(40, 5));
    end
    wait_ns(10_000.0);
    u_macro.set_rate(0, 48, 0.0);
    drain(80.0);
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == u_sink.lost_events, $sformatf("LOST_TRIGGERS %0d matches %0d lost events",
                                                 value, u_sink.lost_events));
  endtask

  // shortest latency, paired mode, window hits queued behind a 16-channel burst
  task automatic run_dr1();
    longint lost;
    longint duplicated;
    int counted;
    bring_up(16, 40);
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_sink.keep_hits = 1;
    wait_ns(1000.0);
    for (int k = 0; k < 40; k++) begin
      u_macro.ring_burst(0, 16, 2.0, 1.5, 10.0);
      for (int h = 0; h < 6; h++) begin
        void'(u_macro.inject($urandom_range(15), 6.0 + 3.0 * h + 2.0 * (real'($urandom_range(99)) / 100.0),
                             4.0));
      end
      wait_ns(12.0 * TickNs);
      u_timing.trigger();
      wait_ns(1500.0 + $urandom_range(500));
    end
    drain(20.0);
    count_hits(0, u_sink.events.size(), 16, lost, duplicated, counted);
    check(counted == 40, $sformatf("%0d events counted", counted));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit once in its event (%0d missing, %0d repeated)", lost, duplicated));
  endtask

  // short in-period pulses and gaps with bubbles
  task automatic run_dr3();
    bring_up(500, 300);
    set_channels(0, 8, 1, MODE_LEADING, 2, 0);
    set_channels(8, 8, 1, MODE_PAIRED, 2, 0);
    set_channels(16, 8, 1, MODE_TRAILING, 2, 0);
    start_run();
    u_macro.width_min_ns = 0.1;
    u_macro.width_max_ns = 2.0;
    u_macro.gap_min_ns = 0.2;
    u_macro.bubble_ppm = 200_000;
    u_macro.jitter_bins = 0.3;
    u_macro.set_rate(0, 24, 20.0);
    u_timing.source(1.0, 1);
    wait_ns(30_000.0);
    u_macro.set_rate(0, 24, 0.0);
    drain(20.0);
    check(u_macro.two_edge_snapshots > 500, $sformatf("%0d snapshots with two transitions",
                                                      u_macro.two_edge_snapshots));
    check(u_macro.bubbles > 500, $sformatf("%0d bubbles", u_macro.bubbles));
  endtask

  // malformed kinds, broken reference ticks, number jumps and spills
  task automatic run_timing_errors();
    apb_data_t value;
    bring_up(400, 100);
    u_apb.write_ok(ADDR_RESYNC_OFFSET, 32'd77);
    u_timing.resync_offset = 16'd77;
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    u_timing.malformed_ppm = 30_000;
    u_timing.bad_ref_ppm = 30_000;
    u_timing.jump_ppm = 30_000;
    u_timing.source(1.0, 1);
    for (int k = 0; k < 5; k++) begin
      wait_ns(4_000.0);

      // force one jump per spill, so the check never rests on the random draw
      u_timing.jump(5 + k);
      wait_ns(4_000.0);
      u_timing.end_spill();
      wait_ns(2_000.0);
      u_timing.begin_spill();
    end
    u_timing.malformed_ppm = 0;
    u_timing.bad_ref_ppm = 0;
    u_timing.jump_ppm = 0;
    u_macro.set_rate(0, 16, 0.0);
    drain(20.0);
    read_counter(CNT_MALFORMED, value);
    check(longint'(value) == u_timing.malformed_sent, $sformatf("MALFORMED %0d of %0d sent", value,
                                                      u_timing.malformed_sent));
    read_counter(CNT_RESYNC_ERRORS, value);
    check(longint'(value) == u_timing.bad_ref_sent, $sformatf("RESYNC_ERRORS %0d of %0d sent", value,
                                                    u_timing.bad_ref_sent));
    check(u_sink.jump_events > 0, $sformatf("%0d events flagged number_jump", u_sink.jump_events));
  endtask

  // group of a ring fill monitor, from its instance path
  function automatic int ring_group(int unsigned id);
    string path;
    int group;
    path = ring_paths[id];
    for (int i = 0; i + 10 <= path.len(); i++) begin
      if (path.substr(i, i + 9) == "gen_group[") begin
        group = 0;
        for (int j = i + 10; j < path.len() && path[j] >= "0" && path[j] <= "9"; j++)
          group = group * 10 + (path[j] - "0");
        return group;
      end
    end
    return id;
  endfunction

  // highest level-1 ring fill of each group since bring-up
  task automatic report_ring_fill(output int unsigned low);
    int unsigned peak;
    int unsigned by_group[int];
    string line;
    low = 0;
    if (ring_peaks.size() == 0) begin
      $display("TARGET ring_fill not measured, no level-1 buffer in RTL");
      return;
    end
    peak = 0;
    low  = RING_DEPTH;
    foreach (ring_peaks[id]) begin
      if (ring_peaks[id] > peak) peak = ring_peaks[id];
      if (ring_peaks[id] < low) low = ring_peaks[id];
      by_group[ring_group(id)] = ring_peaks[id];
    end
    $display("TARGET ring_fill peak=%0d lowest_group_peak=%0d depth=%0d groups=%0d", peak, low,
             RING_DEPTH, ring_peaks.size());
    line = "";
    foreach (by_group[g]) line = {line, $sformatf(" g%0d=%0d", g, by_group[g])};
    $display("TARGET ring_fill group_peaks%s", line);
  endtask

  // rated load: loss, duplication and latency from window close to the first word
  task automatic run_target_rated();
    longint lost;
    longint duplicated;
    int counted;
    int measured;
    int events;
    int latency;
    real rate;
    int unsigned peak_min;
    int unsigned low;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    real worst_ns;
    real mean_ns;
    if (!$value$plusargs("events=%d", events)) events = 2000;
    if (!$value$plusargs("latency=%d", latency)) latency = 7963;
    if (!$value$plusargs("rate=%f", rate)) rate = 2.0;
    if (!$value$plusargs("ring_peak_min=%d", peak_min)) peak_min = 0;
    bring_up(latency, 62);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();
    u_macro.set_rate(0, NUM_CHANNELS, rate);
    u_sink.keep_hits = 1;
    wait_ns(13_000.0);
    u_timing.source(1.0, 1);
    while (u_timing.triggers_taken < longint'(events)) wait_ns(1000.0);
    u_timing.source(0.0, 0);
    wait_ns(2000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    drain(40.0);
    count_hits(0, u_sink.events.size(), latency, lost, duplicated, counted);
    measure_latency(0, u_sink.events.size(), latency, 62, worst_ns, mean_ns, measured);
    $display("TARGET loss events=%0d lost_hits=%0d duplicated_hits=%0d", counted, lost,
             duplicated);
    $display("TARGET latency worst_ns=%0.1f mean_ns=%0.1f events=%0d", worst_ns, mean_ns,
             measured);
    report_ring_fill(low);

    // the windows sample the hits, and the loss counters cover the rest
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    check(queue_losses == 0 && ring_losses == 0,
          $sformatf("QUEUE_LOSSES %0d, RING_LOSSES %0d", queue_losses, ring_losses));
    check(counted >= events && lost == 0 && duplicated == 0,
          $sformatf("no hit lost or duplicated at %0.2f MHz per channel", rate));
    check(u_sink.lost_events == 0, $sformatf("%0d events lost", u_sink.lost_events));
    check(worst_ns <= TargetLatencyNs, "first word within 1 us of window close");
    if (peak_min > 0) begin
      check(ring_peaks.size() == NUM_GROUPS && low >= peak_min,
            $sformatf("every ring reached %0d hits (lowest group peak %0d)", peak_min, low));
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Walk correction helpers
  //--------------------------------------------------------------------------------------

  task automatic walk_set_shift(int k);
    u_apb.write_ok(ADDR_WALK_SHIFT, apb_data_t'(k));
  endtask

  // Set or clear CHAN_CFG.walk, keeping the channels' other shadow fields
  task automatic walk_enable(int first, int count, bit on);
    apb_data_t word;
    for (int c = first; c < first + count; c++) begin
      word = apb_data_t'(u_checker.model.regs.chan_shadow[c]);
      word[CHAN_CFG_WALK_BIT] = on;
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c), word);
    end
  endtask

  // Load one channel's table into its group's inactive bank, segments 0 to 31 in order
  task automatic walk_load(int channel, rbt_ref_walk_pkg::ref_walk_table_t entries,
                           output bit refused);
    bit error;
    apb_data_t address;
    address = (apb_data_t'(u_checker.walk_inactive_bank(channel / GROUP_CHANNELS)) << 12) |
        (apb_data_t'(channel) << 5);
    refused = 1'b0;
    u_apb.write(ADDR_WALK_ADDR, address, 4'b1111, error);
    if (error) begin
      refused = 1'b1;
      return;
    end
    for (int e = 0; e < rbt_ref_walk_pkg::REF_WALK_SEGMENTS; e++) begin
      u_apb.write(ADDR_WALK_DATA, rbt_ref_walk_pkg::rbt_ref_walk::word_of_entry(entries[e]),
                  4'b1111, error);
      if (error) begin
        refused = 1'b1;
        return;
      end
    end
  endtask

  task automatic walk_load_range(int first, int count, rbt_ref_walk_pkg::ref_walk_table_t entries);
    bit refused;
    int refusals;
    refusals = 0;
    for (int c = first; c < first + count; c++) begin
      walk_load(c, entries, refused);
      refusals += refused;
    end
    check(refusals == 0, $sformatf("walk tables of channels %0d to %0d loaded (%0d refused)",
                                   first, first + count - 1, refusals));
  endtask

  task automatic walk_request_swap(logic [NUM_GROUPS-1:0] groups);
    u_apb.write_ok(ADDR_WALK_SWAP, apb_data_t'(groups));
  endtask

  // Wait until no swap is requested or pending in the model
  task automatic walk_wait_settled(real timeout_us);
    realtime limit;
    limit = $realtime + timeout_us * 1.0e6;
    while (!u_checker.walk_settled() && $realtime < limit) wait_core(8);
    check(u_checker.walk_settled(), "walk swaps settled");
  endtask

  task automatic walk_swap(logic [NUM_GROUPS-1:0] groups);
    walk_request_swap(groups);
    begin_spill();
    walk_wait_settled(20.0);
  endtask

  // One or two bits of a table entry flipped; a double-bit error is told to the model
  task automatic walk_upset_entry(int channel, int bank, int segment, bit double);
    int target;
    int g;
    g = channel / GROUP_CHANNELS;
    target = -1;
    foreach (ram_paths[i])
    if (path_has(ram_paths[i], $sformatf("gen_group[%0d].", g)) &&
        path_has(ram_paths[i], $sformatf("u_walk.u_table.g_bank[%0d].", bank)))
      target = i;
    check(target >= 0, $sformatf("walk table RAM of group %0d bank %0d found", g, bank));
    if (target < 0) return;
    if (double) u_checker.walk_break_entry(channel, bank, segment);
    else u_checker.model.walk_flip_entry(channel, bank, segment);
    upset_walk_told = 1'b1;
    upset_words(target, ((channel % GROUP_CHANNELS) << 5) | segment, $urandom, double, 0);
    upset_walk_told = 1'b0;
  endtask

  // scenario groups, each with its own dispatch task
  `include "scn_hardening.svh"
  `include "scn_regs.svh"
  `include "scn_corners.svh"
  `include "scn_calib.svh"
  `include "scn_stream.svh"
  `include "scn_review.svh"
  `include "scn_resets.svh"
  `include "scn_release.svh"
  `include "scn_review_late.svh"
  `include "scn_rings.svh"
  `include "scn_random.svh"
  `include "scn_walk.svh"
  `include "scn_walk_review.svh"
  `include "scn_review_more.svh"
  `include "scn_counters.svh"
  `include "scn_config_edges.svh"
  `include "scn_trigger_stall.svh"
  `include "scn_reset_start.svh"
  `include "scn_reset_core_start.svh"
  // The coverage build of this testbench runs no packed-format scenario, so they stay out of
  // it to keep its compile time down.
`ifndef VERILATOR
  `include "scn_pack.svh"
  `include "scn_pack_review.svh"
  `include "scn_apply.svh"
`endif
  // A netlist holds none of the signals that the boundary checks watch
`ifndef RBT_GATE_NETLIST
  `include "chk_group_boundary.svh"
`endif

  //--------------------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------------------

  initial begin
    real watchdog_us;
    failures = 0;
    upset_serial = 0;
    core_cycles = 0;
    last_core_release = 0;
    events_at_reset = 0;

    // Assert both resets with a falling edge before the first clock edge. A pin that starts
    // low gives no edge, so flops and reset synchronizers would keep their random start
    // values until the first clock.
    rst_fast_ni = 1'b1;
    rst_core_ni = 1'b1;
    #1;
    rst_fast_ni = 1'b0;
    rst_core_ni = 1'b0;

    if (!$value$plusargs("scenario=%s", scenario)) $fatal(1, "no +scenario= given");
    debug_hits = $test$plusargs("debug_hits");
    first_word_log = $test$plusargs("first_word_log");
    if (!$value$plusargs("watchdog_us=%f", watchdog_us)) watchdog_us = 1000.0;
    watchdog_cycles = longint'(watchdog_us * 311.04);
    $display("scenario %s, watchdog %0.0f us", scenario, watchdog_us);

    case (scenario)
      "smoke": run_smoke();
      "overlap": run_overlap();
      "rollover": run_rollover();
      "trigger_overflow": run_trigger_overflow();
      "lost_run_close": run_lost_run_close();
      "ring_overflow": run_ring_overflow();
      "orphan": run_orphan();
      "bos_config": run_bos_config();
      "long_stall": run_long_stall();
      "reset_core": run_reset_core();
      "reset_fast": run_reset_fast();
      "corner_short": run_corner(16, 1, 2);
      "corner_short_wide": run_corner(16, 1991, 63);
      "corner_long": run_corner(15926, 1, 63);
      "corner_long_wide": run_corner(15926, 1991, 2);
      "dr1": run_dr1();
      "dr3": run_dr3();
      "timing_errors": run_timing_errors();
      "target_rated": run_target_rated();
      "upset_tmr": run_upset_tmr();
      "upset_coarse": run_upset_coarse();
      "ecc_single": run_ecc_single();
      "status_error": run_status_error();
      default: begin
        bit found;
        found = 1'b0;
        dispatch_hardening(scenario, found);
        if (!found) dispatch_regs(scenario, found);
        if (!found) dispatch_corners(scenario, found);
        if (!found) dispatch_calib(scenario, found);
        if (!found) dispatch_stream(scenario, found);
        if (!found) dispatch_review(scenario, found);
        if (!found) dispatch_resets(scenario, found);
        if (!found) dispatch_release(scenario, found);
        if (!found) dispatch_review_late(scenario, found);
        if (!found) dispatch_rings(scenario, found);
        if (!found) dispatch_random(scenario, found);
        if (!found) dispatch_walk(scenario, found);
        if (!found) dispatch_walk_review(scenario, found);
        if (!found) dispatch_review_more(scenario, found);
        if (!found) dispatch_counters(scenario, found);
        if (!found) dispatch_config_edges(scenario, found);
        if (!found) dispatch_trigger_stall(scenario, found);
        if (!found) dispatch_reset_start(scenario, found);
        if (!found) dispatch_reset_core_start(scenario, found);
`ifndef VERILATOR
        if (!found) dispatch_pack(scenario, found);
        if (!found) dispatch_pack_review(scenario, found);
        if (!found) dispatch_apply(scenario, found);
`endif
        if (!found) $fatal(1, "unknown scenario %s", scenario);
      end
    endcase

    // final report
    u_checker.report();
    $display("%s: %0d triggers, %0d events (%0d lost, %0d expired, %0d partial), %0d snapshots",
             scenario, u_timing.triggers_taken, u_sink.events.size(), u_sink.lost_events,
             u_sink.expired_events, u_sink.partial_events, u_macro.snapshots);
    check(checker_errors() == 0, $sformatf("checker reports %0d errors", checker_errors()));
    if (failures == 0) $display("PASS %s", scenario);
    else $error("FAIL %s: %0d checks failed", scenario, failures);
    $finish;
  end

endmodule
