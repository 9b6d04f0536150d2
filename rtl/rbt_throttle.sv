// Busy with hysteresis

`include "rbt_assert.svh"

module rbt_throttle
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  fill_t     trigger_fill_i,
    input  fill_t     frag_fill_i    [NUM_GROUPS],
    input  fill_t     readout_fill_i,
    // The reserved bits of the threshold registers are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  busy_reg_t busy_trigger_i,
    input  busy_reg_t busy_fragment_i,
    input  busy_reg_t busy_readout_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      busy_o,
    output logic      tmr_error_o
);

  localparam int unsigned Fills = NUM_GROUPS + 2;

  logic [Fills-1:0] above_high;
  logic [Fills-1:0] above_low;
  logic             any_high_q;
  logic             any_above_low_q;
  logic             busy_d;
  logic             busy_q;
  logic [      1:0] settle_d;
  logic [      1:0] settle_q;
  logic             busy_mismatch;
  logic             settle_mismatch;

  // compare every fill with its thresholds
  always_comb begin
    above_high[0] = trigger_fill_i > busy_trigger_i.high;
    above_low[0]  = trigger_fill_i > busy_trigger_i.low;
    above_high[1] = readout_fill_i > busy_readout_i.high;
    above_low[1]  = readout_fill_i > busy_readout_i.low;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      above_high[g+2] = frag_fill_i[g] > busy_fragment_i.high;
      above_low[g+2]  = frag_fill_i[g] > busy_fragment_i.low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_high_q <= 1'b1;
      any_above_low_q <= 1'b1;
    end else begin
      any_high_q <= |above_high;
      any_above_low_q <= |above_low;
    end
  end

  // Hold busy for two cycles after a core reset, while the fills are first compared
  assign settle_d = (settle_q != '0) ? settle_q - 1'b1 : '0;

  rbt_tmr_reg #(
      .WIDTH(2),
      .RESET_VALUE(2'd2)
  ) u_settle (
      .clk_i,
      .rst_ni,
      .d_i(settle_d),
      .q_o(settle_q),
      .mismatch_o(settle_mismatch)
  );

  // Busy is held high during a core reset, because no trigger can be taken then
  assign busy_d = (settle_q != '0) || (busy_q ? any_above_low_q : any_high_q);

  rbt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_busy (
      .clk_i,
      .rst_ni,
      .d_i(busy_d),
      .q_o(busy_q),
      .mismatch_o(busy_mismatch)
  );

  assign busy_o = busy_q;
  assign tmr_error_o = busy_mismatch || settle_mismatch;

  `RBT_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)
  `RBT_ASSERT(RiseNeedsHigh, !busy_q && busy_d |-> any_high_q || settle_q != '0, clk_i, rst_ni)

endmodule
