// Netlist of the top level in the top-level testbench

`timescale 1ps / 1fs

// The testbench reaches into the RTL hierarchy only from the upset scenarios. Stand-ins keep
// those paths, and the netlist test never runs these scenarios.
module rbt_gate_status_stand_in;
  task automatic upset(input int unsigned copy, input int unsigned bit_index);
    $fatal(1, "%m: no RTL register to upset (copy %0d bit %0d) in the netlist test", copy,
           bit_index);
  endtask
endmodule

module rbt_gate_engine_stand_in;
  rbt_gate_status_stand_in u_status_data ();
endmodule

module rbt_gate_group_stand_in;
  rbt_gate_engine_stand_in u_match_engine ();
endmodule

module rbt_top
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                          clk_fast_i,
    input  logic                          rst_fast_ni,
    input  logic                          clk_core_i,
    input  logic                          rst_core_ni,
    input  logic       [NUM_CHANNELS-1:0] tap_valid_i,
    input  snapshot_t  [NUM_CHANNELS-1:0] tap_snapshot_i,
    input  tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle_i,
    output tap_cycle_t                    coarse_tag_o,
    input  logic                          timing_valid_i,
    input  logic       [      DATA_W-1:0] timing_msg_i,
    output logic                          busy_o,
    output logic       [      DATA_W-1:0] m_axis_tdata_o,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic                          m_axis_tlast_o,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  apb_addr_t                     paddr_i,
    input  apb_data_t                     pwdata_i,
    input  logic       [             3:0] pstrb_i,
    input  logic       [             2:0] pprot_i,
    output apb_data_t                     prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o
);

  // Synthesized top level, renamed
  rbt_top_netlist u_netlist (.*);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
    rbt_gate_group_stand_in u_group ();
  end

  // Reset check: from two core edges into a reset of both domains on, every control output
  // must be known at every core edge.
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
