// Triplicated register for the netlist check

module rbt_gate_tmr (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [3:0] d_i,
    output logic [3:0] q_o,
    output logic       mismatch_o
);

  // Mixed reset value, so both reset polarities of the copies are built
  rbt_tmr_reg #(
      .WIDTH      (4),
      .RESET_VALUE(4'b1010)
  ) u_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (d_i),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

endmodule
