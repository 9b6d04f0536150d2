// Unit-specific stimulus and flag probes of the upset harness

`ifdef RBT_GATE_REGS

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam apb_addr_t PROBE_ADDR = ADDR_COUNTERS + apb_addr_t'(4 * CNT_TMR_DISAGREE);

  // The disturbed twin's lead in disagreements after the last probe
  longint probe_lead = 0;

  // Keep random accesses off the disagreement counter, the sticky bits, the status and the
  // control register. These read differently in the disturbed twin once it has counted, and a
  // counter clear between an upset and its probe would hide the count. The counter's own
  // input pulse stays low, because a pulse in the cycle of a disagreement would absorb it.
  task automatic unit_adjust_inputs();
    if (in_paddr_i inside {PROBE_ADDR, ADDR_STICKY, ADDR_STATUS, ADDR_CTRL}) in_paddr_i = ADDR_ID;
    in_cnt_pulse_i[CNT_TMR_DISAGREE*NUM_CHANNELS+:NUM_CHANNELS] = '0;
  endtask

  // Count the disagreement counter's pulse as driven, since unit_adjust_inputs holds it low
  task automatic unit_exempt_inputs();
    seen_high_cnt_pulse_i[CNT_TMR_DISAGREE*NUM_CHANNELS+:NUM_CHANNELS] = '1;
  endtask

  // Read the disagreement counter of both twins; the disturbed one must gain on the other
  task automatic unit_probe_flag(inout bit flagged);
    @(negedge clk_fast);
    in_psel_i = 1'b1;
    in_penable_i = 1'b0;
    in_pwrite_i = 1'b0;
    in_paddr_i = PROBE_ADDR;
    repeat (2) @(negedge clk_fast);
    in_penable_i = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 32; wait_cycle++) begin
      @(negedge clk_fast);
      if (ref_pready_o === 1'b1 && hit_pready_o === 1'b1) break;
    end
    if (ref_pready_o !== 1'b1 || hit_pready_o !== 1'b1) begin
      fail("the counter probe got no ready");
    end else begin
      if (longint'(hit_prdata_o) - longint'(ref_prdata_o) > probe_lead) flagged = 1'b1;
      probe_lead = longint'(hit_prdata_o) - longint'(ref_prdata_o);
    end
    $display("probe: TMR_DISAGREE %0d in the disturbed twin, %0d in the other", hit_prdata_o,
             ref_prdata_o);

    // Read ID, because the read data holds the counter until the next read
    @(negedge clk_fast);
    in_penable_i = 1'b0;
    in_paddr_i = ADDR_ID;
    repeat (2) @(negedge clk_fast);
    in_penable_i = 1'b1;
    for (int unsigned wait_cycle = 0; wait_cycle < 32; wait_cycle++) begin
      @(negedge clk_fast);
      if (ref_pready_o === 1'b1 && hit_pready_o === 1'b1) break;
    end
    repeat (2) @(negedge clk_fast);
    in_psel_i = 1'b0;
    in_penable_i = 1'b0;
    repeat (2) @(negedge clk_fast);
  endtask

`else

  task automatic unit_adjust_inputs();
  endtask

  task automatic unit_exempt_inputs();
  endtask

  task automatic unit_probe_flag(inout bit flagged);
  endtask

`endif
