// Reset control testbench

module tb_rbt_reset_ctrl;

  localparam int unsigned SCENARIOS = 300;
  localparam int unsigned FAST_HALF = 5;
  localparam int unsigned FAST_PERIOD = 2 * FAST_HALF;
  localparam int unsigned CORE_PERIOD = 2 * FAST_PERIOD;
  // Bounds from a pin edge to the internal reset edge
  localparam int unsigned FAST_ASSERT_MAX = 12 * FAST_PERIOD;
  localparam int unsigned CORE_ASSERT_MAX = 10 * CORE_PERIOD;
  localparam int unsigned RELEASE_MAX = 6 * CORE_PERIOD;
  localparam int unsigned WATCHDOG_TIME = 20_000_000;

  logic clk_fast, clk_core;
  logic rst_fast_n, rst_core_n;
  logic rst_fast, rst_core;
  logic fast_in_reset, fast_in_reset_next, core_in_reset;
  int unsigned errors;

  // Times of the last edges, and counts of internal resets given
  time fast_pin_fell, fast_pin_rose, core_pin_fell, core_pin_rose;
  time fast_block_rose, core_block_rose;
  int unsigned fast_resets, core_resets;
  bit both_low_seen;
  int unsigned core_edges, core_edges_at_fall;
  int unsigned seen_at_edge[4];

  rbt_reset_ctrl dut (
      .clk_fast_i     (clk_fast),
      .rst_fast_ni    (rst_fast_n),
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .rst_fast_no    (rst_fast),
      .rst_core_no    (rst_core),
      .fast_in_reset_o     (fast_in_reset),
      .fast_in_reset_next_o(fast_in_reset_next),
      .core_in_reset_o(core_in_reset)
  );

  // Edge-aligned clocks, core at half the fast rate
  initial begin
    clk_fast = 1'b1;
    forever #(FAST_HALF) clk_fast = ~clk_fast;
  end

  initial begin
    clk_core = 1'b1;
    forever #(FAST_PERIOD) clk_core = ~clk_core;
  end

  initial begin
    #(WATCHDOG_TIME);
    $fatal(1, "watchdog: no finish by %0t", $time);
  end

  function automatic void fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endfunction

  always @(posedge clk_core) core_edges++;

  // Record pin and block edges
  always @(negedge rst_fast_n) begin
    fast_pin_fell = $time;
    core_edges_at_fall = core_edges;
    if (!rst_core_n) both_low_seen = 1'b1;
  end
  always @(posedge rst_fast_n) fast_pin_rose = $time;
  always @(negedge rst_core_n) begin
    core_pin_fell = $time;
    if (!rst_fast_n) both_low_seen = 1'b1;
  end
  always @(posedge rst_core_n) core_pin_rose = $time;
  // The core sees a fast pin at the second or third core edge after it falls
  always @(posedge fast_in_reset) begin
    int unsigned edges;
    fast_block_rose = $time;
    edges = core_edges - core_edges_at_fall;
    if (rst_core_n && rst_core && !rst_fast_n) begin
      if (edges < 2 || edges > 3) begin
        fail($sformatf("core saw the fast pin at core edge %0d after it fell", edges));
      end else begin
        seen_at_edge[edges]++;
      end
    end
  end
  always @(posedge core_in_reset) core_block_rose = $time;

  // Model a group's capture mask, loaded from the next and the current block and held up in a
  // core reset
  logic capture_mask;
  time  capture_mask_rose;

  always @(posedge clk_core or negedge rst_core) begin
    if (!rst_core) capture_mask <= 1'b1;
    else capture_mask <= fast_in_reset_next || fast_in_reset;
  end

  always @(posedge capture_mask) capture_mask_rose = $time;
  always @(negedge capture_mask) begin
    if (!rst_fast && (rst_fast_n || rst_core_n)) fail("capture mask fell while fast is in reset");
  end

  // Model a capture channel's flush, loaded from the core block at fast edges and held up in a
  // fast reset
  logic capture_flush;
  time  capture_flush_rose;

  always @(posedge clk_fast or negedge rst_fast) begin
    if (!rst_fast) capture_flush <= 1'b1;
    else capture_flush <= core_in_reset;
  end

  always @(posedge capture_flush) capture_flush_rose = $time;

  // A reset alone starts at an edge of its own clock, after the other side has blocked
  always @(negedge rst_fast) begin
    fast_resets++;
    if (rst_fast_n || rst_core_n) begin
      if ($time % FAST_PERIOD != 0) fail("fast reset asserted off a fast edge");
      if (!fast_in_reset || fast_block_rose >= $time) fail("fast reset before the core blocked");
      if (!capture_mask || capture_mask_rose >= $time) fail("fast reset before the capture mask");
      if ($time - fast_pin_fell > FAST_ASSERT_MAX) fail("fast reset asserted late");
    end
  end

  always @(negedge rst_core) begin
    core_resets++;
    if (rst_fast_n || rst_core_n) begin
      if ($time % CORE_PERIOD != 0) fail("core reset asserted off a core edge");
      if (!core_in_reset || core_block_rose >= $time)
        fail("core reset before the fast side blocked");
      if (!capture_flush || capture_flush_rose >= $time) fail("core reset before the capture flush");
      if ($time - core_pin_fell > CORE_ASSERT_MAX) fail("core reset asserted late");
    end
  end

  // Release is synchronous, and never while the pin is low
  always @(posedge rst_fast) begin
    if ($time % FAST_PERIOD != 0) fail("fast reset released off a fast edge");
    if (!rst_fast_n) fail("fast reset released while its pin is low");
    if ($time - fast_pin_rose > RELEASE_MAX) fail("fast reset released late");
  end

  always @(posedge rst_core) begin
    if ($time % CORE_PERIOD != 0) fail("core reset released off a core edge");
    if (!rst_core_n) fail("core reset released while its pin is low");
    if ($time - core_pin_rose > RELEASE_MAX) fail("core reset released late");
  end

  // The blocks stay up while the other domain is in reset
  always @(negedge fast_in_reset) if (!rst_fast) fail("core unblocked while fast is in reset");
  always @(negedge core_in_reset) if (!rst_core) fail("fast side unblocked while core is in reset");

  // Step off the clock edges, where a pin change would race the clock in zero-delay simulation
  task automatic off_edge();
    if ($time % FAST_HALF == 0) #1;
  endtask

  // Pull a pin low for a random time
  task automatic pulse_fast(int unsigned width);
    off_edge();
    rst_fast_n = 1'b0;
    #(width);
    off_edge();
    rst_fast_n = 1'b1;
  endtask

  task automatic pulse_core(int unsigned width);
    off_edge();
    rst_core_n = 1'b0;
    #(width);
    off_edge();
    rst_core_n = 1'b1;
  endtask

  function automatic int unsigned random_width();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(1, FAST_PERIOD);
      1: return $urandom_range(1, 4 * CORE_PERIOD);
      default: return $urandom_range(1, 60 * CORE_PERIOD);
    endcase
  endfunction

  // Wait until both domains are out of reset and unblocked
  task automatic settle();
    #(20 * CORE_PERIOD);
    if (!rst_fast || !rst_core || fast_in_reset || core_in_reset) begin
      fail($sformatf(
           "not settled: resets %b%b blocks %b%b", rst_fast, rst_core, fast_in_reset, core_in_reset
           ));
    end
  endtask

  initial begin
    int unsigned kind, fast_before, core_before;
    errors = 0;
    fast_resets = 0;
    core_resets = 0;
    both_low_seen = 1'b0;
    fast_block_rose = 0;
    core_block_rose = 0;

    // Power-up with both pins low
    $display("tb_rbt_reset_ctrl: power-up");
    rst_fast_n = 1'b0;
    rst_core_n = 1'b0;
    #(5 * CORE_PERIOD + 3);
    if (rst_fast || rst_core || !fast_in_reset || !core_in_reset) fail("power-up reset state");
    rst_core_n = 1'b1;
    #(6);
    rst_fast_n = 1'b1;
    settle();

    $display("tb_rbt_reset_ctrl: %0d random reset scenarios", SCENARIOS);
    for (int s = 0; s < SCENARIOS; s++) begin
      kind = $urandom_range(0, 4);
      fast_before = fast_resets;
      core_before = core_resets;
      both_low_seen = 1'b0;
      #($urandom_range(1, 3 * CORE_PERIOD));
      case (kind)
        0: pulse_fast(random_width());
        1: pulse_core(random_width());
        2: begin
          // Overlapping resets, the second starting while the first is in progress
          fork
            pulse_fast(random_width());
            begin
              #($urandom_range(0, 20 * CORE_PERIOD));
              pulse_core(random_width());
            end
          join
        end
        3: begin
          fork
            pulse_core(random_width());
            begin
              #($urandom_range(0, 20 * CORE_PERIOD));
              pulse_fast(random_width());
            end
          join
        end
        default: begin
          // A core reset while the fast domain was in reset, released first
          off_edge();
          rst_fast_n = 1'b0;
          #($urandom_range(1, 10 * CORE_PERIOD));
          pulse_core(random_width());
          #($urandom_range(1, 10 * CORE_PERIOD));
          off_edge();
          rst_fast_n = 1'b1;
        end
      endcase
      settle();

      // Every pulse gave its own domain a reset, and a lone pulse left the other domain alone
      if ((kind != 1) && fast_resets == fast_before) fail("fast pulse gave no fast reset");
      if ((kind != 0) && core_resets == core_before) fail("core pulse gave no core reset");
      if (kind == 0 && core_resets != core_before) fail("fast pulse reset the core domain");
      if (kind == 1 && fast_resets != fast_before) fail("core pulse reset the fast domain");
      if (s % 50 == 49) $display("tb_rbt_reset_ctrl: %0d scenarios done", s + 1);
    end

    $display("tb_rbt_reset_ctrl: fast pin seen at core edge 2 after it fell %0d times, 3 %0d times",
             seen_at_edge[2], seen_at_edge[3]);
    if (seen_at_edge[2] == 0 || seen_at_edge[3] == 0) fail("a core edge of the fast block not reached");
    if (errors != 0) $fatal(1, "tb_rbt_reset_ctrl: %0d errors", errors);
    $display("tb_rbt_reset_ctrl: PASS");
    $finish;
  end

endmodule
