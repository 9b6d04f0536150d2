// TMR register testbench

module tb_rbt_tmr_reg;

  localparam int unsigned WIDTH = 12;
  localparam logic [WIDTH-1:0] RESET_VALUE = 12'hA5C;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned RANDOM_CYCLES = 2000;

  logic clk;
  logic rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic mismatch;
  logic bit_d;
  logic bit_q;
  logic bit_mismatch;
  int unsigned cycle;
  int unsigned errors;

  rbt_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (d),
      .q_o       (q),
      .mismatch_o(mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_dut_bit (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (bit_d),
      .q_o       (bit_q),
      .mismatch_o(bit_mismatch)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic expect_state(input logic [WIDTH-1:0] value, input logic flag, input string what);
    if (q !== value || mismatch !== flag) begin
      $error("%s: q %h mismatch %b, expected %h %b", what, q, mismatch, value, flag);
      errors++;
    end
  endtask

  initial begin
    logic [WIDTH-1:0] held;
    logic [WIDTH-1:0] expected;
    int unsigned bit_index;

    errors = 0;
    rst_n = 1'b0;
    d = '0;
    bit_d = 1'b0;
    repeat (3) @(negedge clk);

    // Reset value
    $display("reset value");
    expect_state(RESET_VALUE, 1'b0, "in reset");
    if (bit_q !== 1'b1 || bit_mismatch !== 1'b0) begin
      $error("in reset: one-bit register %b %b", bit_q, bit_mismatch);
      errors++;
    end
    rst_n = 1'b1;

    // Each clock loads d
    $display("random loads");
    for (int unsigned step = 0; step < RANDOM_CYCLES; step++) begin
      held = WIDTH'($urandom());
      d = held;
      bit_d = held[0];
      @(negedge clk);
      expect_state(held, 1'b0, "load");
      if (bit_q !== held[0] || bit_mismatch !== 1'b0) begin
        $error("load: one-bit register %b, expected %b", bit_q, held[0]);
        errors++;
      end
    end

    // One upset in any copy is outvoted, flagged for a cycle, and rewritten
    $display("single upsets on each copy");
    for (int unsigned copy = 0; copy < 3; copy++) begin
      for (int unsigned trial = 0; trial < WIDTH; trial++) begin
        held = WIDTH'($urandom());
        d = held;
        @(negedge clk);
        u_dut.upset(copy, trial);
        #1;
        expect_state(held, 1'b1, $sformatf("upset copy %0d bit %0d", copy, trial));
        d = ~held;
        @(negedge clk);
        expect_state(~held, 1'b0, $sformatf("after upset copy %0d bit %0d", copy, trial));
      end
      @(negedge clk);
      u_dut_bit.upset(copy, 0);
      #1;
      if (bit_q !== bit_d || bit_mismatch !== 1'b1) begin
        $error("one-bit upset copy %0d: %b %b", copy, bit_q, bit_mismatch);
        errors++;
      end
      @(negedge clk);
      if (bit_mismatch !== 1'b0) begin
        $error("one-bit upset copy %0d not rewritten", copy);
        errors++;
      end
    end

    // Two copies upset in one bit outvote the third
    $display("double upsets");
    for (int unsigned copy = 0; copy < 3; copy++) begin
      held = WIDTH'($urandom());
      d = held;
      bit_index = $urandom_range(WIDTH - 1);
      @(negedge clk);
      u_dut.upset(copy, bit_index);
      u_dut.upset((copy + 1) % 3, bit_index);
      #1;
      expected = held;
      expected[bit_index] = ~expected[bit_index];
      expect_state(expected, 1'b1, "double upset");
      @(negedge clk);
      expect_state(held, 1'b0, "after double upset");
    end

    // Upsets in different bits of different copies are all outvoted
    $display("upsets in different bits");
    held = WIDTH'($urandom());
    d = held;
    @(negedge clk);
    u_dut.upset(0, 0);
    u_dut.upset(1, 1);
    u_dut.upset(2, 2);
    #1;
    expect_state(held, 1'b1, "spread upsets");

    // Reset in mid-cycle takes effect at once
    $display("asynchronous reset");
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    expect_state(RESET_VALUE, 1'b0, "asynchronous reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_state(d, 1'b0, "after reset");

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_tmr_reg");
    $finish;
  end

endmodule
