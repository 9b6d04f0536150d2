// Upsets in the netlists of triplicated registers

`timescale 1ps / 1ps

module rbt_gate_tb;

  localparam int unsigned HIGH_TIME = 1607;
  localparam int unsigned LOW_TIME = 1608;
  localparam int unsigned WIDTH = 8;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned TRAFFIC_CYCLES = 300;
  localparam int unsigned WATCHDOG_CYCLES = 2000;
  localparam logic [3:0] TMR_RESET = 4'b1010;

  logic clk;
  logic rst_n;
  logic clear;
  logic push;
  logic pop;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic full;
  logic empty;
  logic [2:0] fill;
  logic fifo_error;
  logic [3:0] tmr_d;
  logic [3:0] tmr_q;
  logic tmr_mismatch;

  logic [WIDTH-1:0] model_data[$];
  int unsigned model_write;
  int unsigned model_read;
  logic [3:0] model_tmr;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned upsets[3];

  rbt_fifo u_fifo (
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
      .tmr_error_o(fifo_error)
  );

  rbt_gate_tmr u_tmr (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .d_i       (tmr_d),
      .q_o       (tmr_q),
      .mismatch_o(tmr_mismatch)
  );

  `include "rbt_gate_flops.svh"

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever begin
      #HIGH_TIME clk = 1'b1;
      #LOW_TIME clk = 1'b0;
    end
  end

  initial begin
    cycle = 0;
    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(input string what);
    $error("%s", what);
    errors++;
  endfunction

  // Expected bit of a triplicated register
  function automatic logic model_bit(input string register, input int unsigned index);
    case (register)
      "u_fifo.u_write_ptr": return model_write[index];
      "u_fifo.u_read_ptr": return model_read[index];
      "u_fifo.u_fill": return 1'((model_data.size() >> index) & 1);
      "u_tmr.u_reg": return model_tmr[index];
      default: $fatal(1, "no model of register %s", register);
    endcase
    return 1'bx;
  endfunction

  task automatic check_outputs(input logic fifo_flag, input logic tmr_flag, input string what);
    int unsigned size = model_data.size();
    checks++;
    if (full !== (size == DEPTH) || empty !== (size == 0) || fill !== 3'(size)) begin
      fail($sformatf(
           "%s: full %b empty %b fill %0d, expected %0d entries", what, full, empty, fill, size));
    end
    if (size > 0 && rdata !== model_data[0]) begin
      fail($sformatf("%s: head %h, expected %h", what, rdata, model_data[0]));
    end
    if (fifo_error !== fifo_flag) begin
      fail($sformatf("%s: FIFO error flag %b, expected %b", what, fifo_error, fifo_flag));
    end
    if (tmr_q !== model_tmr || tmr_mismatch !== tmr_flag) begin
      fail($sformatf(
           "%s: register %b mismatch %b, expected %b %b",
           what,
           tmr_q,
           tmr_mismatch,
           model_tmr,
           tmr_flag
           ));
    end
  endtask

  // Drive legal random traffic after the falling edge
  task automatic drive_random();
    @(negedge clk);
    clear = $urandom_range(39) == 0;
    push  = model_data.size() < DEPTH && $urandom_range(99) < 55;
    pop   = model_data.size() > 0 && $urandom_range(99) < 45;
    wdata = WIDTH'($urandom);
    tmr_d = 4'($urandom);
  endtask

  // Take one rising edge into the model
  task automatic clock_edge();
    bit accept_push;
    bit accept_pop;
    @(posedge clk);
    if (clear) begin
      model_data.delete();
      model_write = 0;
      model_read  = 0;
    end else begin
      accept_push = push && model_data.size() < DEPTH;
      accept_pop  = pop && model_data.size() > 0;
      if (accept_pop) begin
        void'(model_data.pop_front());
        model_read = (model_read + 1) % DEPTH;
      end
      if (accept_push) begin
        model_data.push_back(wdata);
        model_write = (model_write + 1) % DEPTH;
      end
    end
    model_tmr = tmr_d;
    #1;
  endtask

  initial begin
    string register;
    logic  held;
    logic  in_fifo;

    errors = 0;
    checks = 0;
    upsets = '{default: 0};
    rst_n = 1'b1;
    clear = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    tmr_d = '0;
    model_write = 0;
    model_read = 0;
    model_tmr = TMR_RESET;

    // Confirm the netlists start unknown
    #50;
    $display("start: fill %b register %b", fill, tmr_q);
    if (!$isunknown(fill) || !$isunknown(tmr_q)) begin
      fail("the netlists do not start from X");
    end

    // Reset, then every output must be known
    rst_n = 1'b0;
    #50;
    check_outputs(1'b0, 1'b0, "in reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_outputs(1'b0, 1'b0, "after reset");
    clock_edge();
    if ($isunknown({full, empty, fill, fifo_error, tmr_q, tmr_mismatch})) begin
      fail("an output is unknown after reset");
    end
    $display("reset: every output known, the FIFO head stays unknown while empty");

    // Random traffic
    for (int unsigned step = 0; step < TRAFFIC_CYCLES; step++) begin
      drive_random();
      check_outputs(1'b0, 1'b0, "traffic");
      clock_edge();
    end
    clear = 1'b0;
    $display("traffic: %0d cycles, %0d checks, %0d errors", TRAFFIC_CYCLES, checks, errors);

    // Upset each copy flip-flop a quarter period after an edge
    for (int unsigned index = 0; index < COPY_FLOPS; index++) begin
      repeat (1 + $urandom_range(
          3
      )) begin
        drive_random();
        clock_edge();
      end
      #(HIGH_TIME / 2);
      register = flop_register[index];
      in_fifo = register.substr(0, 5) == "u_fifo";
      held = flop_state(index);
      if (held !== model_bit(register, flop_bit[index])) begin
        fail($sformatf(
             "%s copy %0d bit %0d holds %b before the upset",
             register,
             flop_copy[index],
             flop_bit[index],
             held
             ));
      end

      flop_force(index, !held);
      #10;
      flop_release(index);
      #10;
      if (flop_state(index) !== !held) begin
        fail($sformatf(
             "%s copy %0d bit %0d did not flip", register, flop_copy[index], flop_bit[index]));
      end
      check_outputs(in_fifo, !in_fifo, $sformatf(
                    "%s copy %0d bit %0d upset", register, flop_copy[index], flop_bit[index]));

      // The next edge must rewrite the copy and clear the flag
      drive_random();
      check_outputs(in_fifo, !in_fifo, "upset, new inputs");
      clock_edge();
      if (flop_state(index) !== model_bit(register, flop_bit[index])) begin
        fail($sformatf(
             "%s copy %0d bit %0d not rewritten by the edge",
             register,
             flop_copy[index],
             flop_bit[index]
             ));
      end
      check_outputs(1'b0, 1'b0, "edge after the upset");
      upsets[flop_copy[index]]++;
      $display("upset %0d: %s copy %0d bit %0d %b -> %b checked, %0d errors so far", index,
               register, flop_copy[index], flop_bit[index], held, !held, errors);
    end

    $display("upsets: copy0 %0d, copy1 %0d, copy2 %0d", upsets[0], upsets[1], upsets[2]);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $display("PASS: %0d checks, %0d upsets", checks, COPY_FLOPS);
    $finish;
  end

endmodule
