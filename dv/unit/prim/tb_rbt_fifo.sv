// FIFO testbench

module tb_rbt_fifo;

  localparam int unsigned CONFIGS = 4;
  localparam int unsigned CONFIG_DEPTH[CONFIGS] = '{4, 5, 2, 16};
  localparam int unsigned CONFIG_WIDTH[CONFIGS] = '{8, 16, 1, 33};
  localparam int unsigned RANDOM_CYCLES = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic clk;
  logic rst_n = 1'b0;
  int unsigned cycle;
  int unsigned errors;
  logic [CONFIGS-1:0] done;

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

  for (genvar g = 0; g < CONFIGS; g++) begin : gen_config
    localparam int unsigned DEPTH = CONFIG_DEPTH[g];
    localparam int unsigned WIDTH = CONFIG_WIDTH[g];
    localparam int unsigned FILL_W = $clog2(DEPTH + 1);

    typedef logic [WIDTH-1:0] word_t;

    logic clear;
    logic push;
    word_t wdata;
    logic full;
    logic pop;
    word_t rdata;
    logic empty;
    logic [FILL_W-1:0] fill;
    logic tmr_error;
    word_t model[$];

    rbt_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .clear_i    (clear),
        .push_i     (push),
        .wdata_i    (wdata),
        .full_o     (full),
        .pop_i      (pop),
        .rdata_o    (rdata),
        .empty_o    (empty),
        .fill_o     (fill),
        .tmr_error_o(tmr_error)
    );

    function automatic word_t random_word();
      word_t word;
      word = '0;
      for (int unsigned base = 0; base < WIDTH; base += 32) begin
        word = (word << 32) | word_t'($urandom());
      end
      return word;
    endfunction

    // Compare the outputs with the model
    task automatic check(input string what, input logic expect_tmr_error);
      if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH) ||
          fill !== FILL_W'(model.size()) || tmr_error !== expect_tmr_error) begin
        $error("depth %0d %s: empty %b full %b fill %0d tmr %b, model holds %0d", DEPTH, what,
               empty, full, fill, tmr_error, model.size());
        errors++;
      end else if (model.size() != 0 && rdata !== model[0]) begin
        $error("depth %0d %s: head %h, expected %h", DEPTH, what, rdata, model[0]);
        errors++;
      end
    endtask

    // Drive one cycle and update the model as the FIFO will
    task automatic step(input logic do_push, input logic do_pop, input logic do_clear);
      push  = do_push;
      pop   = do_pop;
      clear = do_clear;
      wdata = random_word();
      @(negedge clk);
      if (do_clear) begin
        model.delete();
      end else begin
        if (do_pop) void'(model.pop_front());
        if (do_push) model.push_back(wdata);
      end
      push  = 1'b0;
      pop   = 1'b0;
      clear = 1'b0;
    endtask

    initial begin
      logic want_push;
      logic want_pop;

      push = 1'b0;
      pop = 1'b0;
      clear = 1'b0;
      wdata = '0;
      done[g] = 1'b0;
      wait (rst_n === 1'b1);
      @(negedge clk);
      check("after reset", 1'b0);

      // Fill to full, then drain to empty
      $display("depth %0d: fill and drain", DEPTH);
      while (model.size() < DEPTH) begin
        step(1'b1, 1'b0, 1'b0);
        check("filling", 1'b0);
      end
      repeat (2) begin
        step(1'b0, 1'b0, 1'b0);
        check("held full", 1'b0);
      end
      step(1'b0, 1'b1, 1'b0);
      step(1'b1, 1'b1, 1'b0);
      check("push and pop below full", 1'b0);
      while (model.size() > 0) begin
        step(1'b0, 1'b1, 1'b0);
        check("draining", 1'b0);
      end
      step(1'b1, 1'b0, 1'b0);
      step(1'b1, 1'b1, 1'b0);
      check("push and pop at one entry", 1'b0);

      // Random traffic with an occasional clear
      $display("depth %0d: random traffic", DEPTH);
      for (int unsigned index = 0; index < RANDOM_CYCLES; index++) begin
        want_push = ($urandom_range(99) < ((index / 500) % 2 == 1 ? 70 : 40)) && !full;
        want_pop  = ($urandom_range(99) < ((index / 500) % 2 == 1 ? 40 : 70)) && !empty;
        step(want_push, want_pop, $urandom_range(299) == 0);
        check("random", 1'b0);
      end

      // Clear with a push and pop in the same cycle
      while (model.size() < DEPTH - 1) step(1'b1, 1'b0, 1'b0);
      step(1'b1, 1'b1, 1'b1);
      check("clear", 1'b0);

      // One upset pointer or fill copy is outvoted, flagged and rewritten
      $display("depth %0d: upsets", DEPTH);
      for (int unsigned copy = 0; copy < 3; copy++) begin
        for (int unsigned target = 0; target < 3; target++) begin
          while (model.size() < (DEPTH + 1) / 2) step(1'b1, 1'b0, 1'b0);
          case (target)
            0: u_dut.u_write_ptr.upset(copy, $urandom_range($clog2(DEPTH) - 1));
            1: u_dut.u_read_ptr.upset(copy, $urandom_range($clog2(DEPTH) - 1));
            default: u_dut.u_fill.upset(copy, $urandom_range(FILL_W - 1));
          endcase
          #1;
          check($sformatf("upset copy %0d of register %0d", copy, target), 1'b1);
          step(1'b1, 1'b1, 1'b0);
          check("after upset", 1'b0);
          step(1'b0, 1'b1, 1'b0);
          check("after upset", 1'b0);
        end
      end

      // Drain and check the last words
      while (model.size() > 0) begin
        step(1'b0, 1'b1, 1'b0);
        check("final drain", 1'b0);
      end

      $display("depth %0d: done", DEPTH);
      done[g] = 1'b1;
    end
  end

  // Reset, then finish when every configuration is done
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done === 1'b1);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_fifo");
    $finish;
  end

endmodule
