// Control outputs known from reset on

`timescale 1ps / 1fs

module rbt_gate_reset_check
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input logic              clk_core_i,
    input logic              rst_fast_ni,
    input logic              rst_core_ni,
    input logic              busy_o,
    input logic [DATA_W-1:0] m_axis_tdata_o,
    input logic              m_axis_tvalid_o,
    input logic              m_axis_tlast_o,
    input logic              psel_i,
    input logic              penable_i,
    input logic              pwrite_i,
    input apb_data_t         prdata_o,
    input logic              pready_o,
    input logic              pslverr_o,
    input logic              irq_o
);

  // From two core edges into a reset of both domains on, every control output must be known
  // at every core edge.
  int unsigned reset_edges;
  int unsigned known_checks;
  bit reset_done;

  always @(posedge clk_core_i) begin
    if (!rst_core_ni && !rst_fast_ni) begin
      if (reset_edges < 2) reset_edges++;
    end
    if (reset_edges == 2 && rst_core_ni && rst_fast_ni && !reset_done) begin
      reset_done = 1'b1;
      $display("[%0.0f ns] reset check: left reset with busy %b, tvalid %b, irq %b, pready %b, pslverr %b",
               $realtime / 1000.0, busy_o, m_axis_tvalid_o, irq_o, pready_o, pslverr_o);
    end
    if (reset_edges == 2) known_checks++;
  end

  ControlKnown :
  assert property (@(posedge clk_core_i) reset_edges == 2 |->
                   !$isunknown({busy_o, m_axis_tvalid_o, irq_o, pready_o, pslverr_o}))
  else $error("reset check: a control output is unknown (busy %b, tvalid %b, irq %b, pready %b, pslverr %b)",
              busy_o, m_axis_tvalid_o, irq_o, pready_o, pslverr_o);

  ValidDataKnown :
  assert property (@(posedge clk_core_i) reset_edges == 2 && m_axis_tvalid_o |->
                   !$isunknown({m_axis_tdata_o, m_axis_tlast_o}))
  else $error("reset check: stream data unknown while valid");

  ReadDataKnown :
  assert property (@(posedge clk_core_i) reset_edges == 2 && psel_i && penable_i && pready_o
                   && !pwrite_i |-> !$isunknown(prdata_o))
  else $error("reset check: APB read data unknown while ready");

  final begin
    $display("reset check: %0d core edges checked, reset %s", known_checks,
             reset_done ? "left" : "never left");
    if (!reset_done || known_checks == 0) $error("reset check: the reset was never checked");
  end

endmodule

bind rbt_top rbt_gate_reset_check u_reset_check (.*);
