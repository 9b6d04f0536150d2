// Netlist of the top level in the top-level testbench

`timescale 1ps / 1fs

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

  // Stand-ins for the testbench's paths into the RTL
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
    rbt_gate_group_stand_in u_group ();
  end
  rbt_gate_trigger_stand_in u_trigger_unit ();

endmodule
