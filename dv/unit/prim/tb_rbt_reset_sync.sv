// Reset synchronizer testbench

module tb_rbt_reset_sync;

  localparam int unsigned WATCHDOG_CYCLES = 2000;

  logic clk;
  logic rst_n;
  logic rst2_n;
  logic rst3_n;
  int unsigned cycle;
  int unsigned errors;

  rbt_reset_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst2_n)
  );

  rbt_reset_sync #(
      .STAGES(3)
  ) u_dut3 (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst3_n)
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

  // Wait a random time after the falling edge, never onto the rising edge
  task automatic random_offset();
    int unsigned offset;
    offset = $urandom_range(7) + 1;
    if (offset >= 5) offset++;
    repeat (offset) #1;
  endtask

  task automatic expect_outputs(input logic value2, input logic value3, input string what);
    if (rst2_n !== value2 || rst3_n !== value3) begin
      $error("%s: outputs %b %b, expected %b %b", what, rst2_n, rst3_n, value2, value3);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(negedge clk);
    expect_outputs(1'b0, 1'b0, "in reset");

    for (int unsigned trial = 0; trial < 20; trial++) begin
      // Release at a random point in the cycle, then count rising edges
      $display("trial %0d: release", trial);
      random_offset();
      rst_n = 1'b1;
      for (int unsigned edge_count = 1; edge_count <= 3; edge_count++) begin
        @(posedge clk);
        #1;
        expect_outputs(edge_count >= 2, edge_count >= 3, $sformatf("edge %0d", edge_count));
      end
      repeat ($urandom_range(5)) @(negedge clk);

      // Assert between edges: both outputs fall without a clock
      random_offset();
      rst_n = 1'b0;
      #1;
      expect_outputs(1'b0, 1'b0, "asynchronous assert");
      repeat ($urandom_range(3) + 1) @(negedge clk);
      expect_outputs(1'b0, 1'b0, "held in reset");
    end

    // A pulse shorter than a cycle still resets
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    expect_outputs(1'b1, 1'b1, "released");
    #2 rst_n = 1'b0;
    #1 rst_n = 1'b1;
    expect_outputs(1'b0, 1'b0, "short pulse");
    repeat (4) @(negedge clk);
    expect_outputs(1'b1, 1'b1, "after short pulse");

    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_reset_sync");
    $finish;
  end

endmodule
