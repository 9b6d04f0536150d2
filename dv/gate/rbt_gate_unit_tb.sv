// Upsets in a unit netlist against its undisturbed twin

`timescale 1ps / 1ps

module rbt_gate_unit_tb;

  localparam int unsigned FAST_HALF = 804;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned WARMUP_CYCLES = 200;
  localparam int unsigned WINDOW_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 8;

  logic clk_fast;
  logic clk_core;
  logic rst_n;

  int unsigned kind_upsets[string];
  int unsigned kind_corrected[string];
  int unsigned kind_flagged[string];

  `include "rbt_gate_unit_ports.svh"
  `include "rbt_gate_unit_flops.svh"

  int unsigned errors;
  int unsigned checks;
  int unsigned cycles;
  bit upset_done;

  function automatic void fail(input string what);
    $error("%s: %s", UNIT, what);
    errors++;
  endfunction

  `include "rbt_gate_unit_hooks.svh"

  // Edge-aligned clocks, the core clock at half the fast rate
  initial begin
    clk_fast = 1'b0;
    forever #(FAST_HALF) clk_fast = !clk_fast;
  end

  initial begin
    clk_core = 1'b0;
    #(FAST_HALF);
    forever begin
      clk_core = 1'b1;
      #(2 * FAST_HALF);
      clk_core = 1'b0;
      #(2 * FAST_HALF);
    end
  end

  // One fast cycle of random inputs, with the twins compared before the inputs change
  task automatic traffic_cycle(input string what, input bit flags_allowed);
    string name;
    @(negedge clk_fast);
    cycles++;
    checks++;
    name = differing_output();
    if (name != "") begin
      fail($sformatf("%s: output %s differs from the twin at cycle %0d", what, name, cycles));
    end
    if (!flags_allowed && !flags_quiet(upset_done)) begin
      fail($sformatf("%s: a voter flag is raised without an upset at cycle %0d", what, cycles));
    end
    drive_inputs();
    unit_adjust_inputs();
    record_inputs();
  endtask

  initial begin
    string kind;
    logic held;
    bit flagged;

    errors = 0;
    checks = 0;
    cycles = 0;
    upset_done = 1'b0;
    clear_inputs();

    // Give the resets a falling edge, since the netlists start from X
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    $display("%s: %0d upsets planned, flag ports %0d", UNIT, UPSETS, FLAG_PORTS);
    repeat (RESET_CYCLES) @(posedge clk_core);
    @(negedge clk_fast);
    rst_n = 1'b1;
    if (FLAG_PORTS > 0 && !flags_known()) fail("a voter flag is unknown after reset");

    // Random traffic with both twins alike
    repeat (WARMUP_CYCLES) traffic_cycle("traffic", 1'b0);
    $display("%s: %0d cycles of traffic, %0d errors", UNIT, cycles, errors);

    for (int unsigned number = 0; number < UPSETS; number++) begin
      kind = upset_kind[number];
      if (!kind_upsets.exists(kind)) begin
        kind_upsets[kind] = 0;
        kind_corrected[kind] = 0;
        kind_flagged[kind] = 0;
      end
      repeat (1 + $urandom_range(3)) traffic_cycle("before the upset", 1'b0);

      // Flip the copy in the disturbed twin, halfway through a fast cycle
      #(FAST_HALF / 2);
      held = hit_state(number);
      if (held !== ref_state(number) || $isunknown(held)) begin
        fail($sformatf("%s copy %0d bit %0d holds %b, the twin %b, before the upset",
                       upset_register[number], upset_copy[number], upset_bit[number], held,
                       ref_state(number)));
      end
      upset_force(number, !held);
      #10;
      upset_release(number);
      #10;
      kind_upsets[kind]++;
      upset_done = 1'b1;
      if (hit_state(number) !== !held) begin
        fail($sformatf("%s copy %0d bit %0d did not flip", upset_register[number],
                       upset_copy[number], upset_bit[number]));
        continue;
      end

      // Outputs must stay with the twin, the flag must rise, and an edge must rewrite the copy
      flagged = 1'b0;
      for (int unsigned cycle = 0; cycle < WINDOW_CYCLES; cycle++) begin
        flagged |= flag_raised();
        traffic_cycle($sformatf("%s copy %0d upset", upset_register[number], upset_copy[number]),
                      1'b1);
        flagged |= flag_raised();
      end
      unit_probe_flag(flagged);
      if (hit_state(number) !== ref_state(number)) begin
        fail($sformatf("%s copy %0d bit %0d not rewritten after %0d cycles",
                       upset_register[number], upset_copy[number], upset_bit[number],
                       WINDOW_CYCLES));
      end else begin
        kind_corrected[kind]++;
      end
      if (flagged) kind_flagged[kind]++;
      else begin
        fail($sformatf("%s copy %0d bit %0d upset not flagged", upset_register[number],
                       upset_copy[number], upset_bit[number]));
      end
      repeat (SETTLE_CYCLES) traffic_cycle("after the upset", 1'b0);
      $display("upset %0d: %s (%s) copy %0d bit %0d %b -> %b, %s, %0d errors so far", number,
               upset_register[number], kind, upset_copy[number], upset_bit[number], held, !held,
               flagged ? "flagged" : "not flagged", errors);
    end

    // Check that the traffic drove every input bit both ways
    unit_exempt_inputs();
    $display("inputs: %s %0d of %0d bits driven both ways", UNIT, toggled_bits(), INPUT_BITS);
    if (untoggled_inputs() != "") fail($sformatf("inputs never driven both ways:%s", untoggled_inputs()));

    // Summary per kind
    foreach (kind_upsets[name]) begin
      $display("KIND %s | %s | upsets %0d | corrected %0d | flagged %0d", UNIT, name,
               kind_upsets[name], kind_corrected[name], kind_flagged[name]);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors in %0d checks", UNIT, errors, checks);
    end
    $display("PASS %s: %0d checks, %0d upsets", UNIT, checks, UPSETS);
    $finish;
  end

endmodule
