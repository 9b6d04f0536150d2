// Core phase tracker for fast-domain logic

`include "rbt_assert.svh"

module rbt_time_phase (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic core_toggle_i,
    output logic core_edge_o,
    output logic tmr_error_o
);

  typedef struct packed {
    logic [2:0]   known;
    logic         toggle;
    logic sample;
    logic         edge_next;
  } phase_t;

  phase_t phase_d;
  phase_t phase_q;
  logic   toggle;
  logic   known;

  always_comb begin
    // Realign the toggle to the core edges. It comes through one fast flop, so one more
    // makes it lag a whole core cycle.
    phase_d.toggle = core_toggle_i;
    toggle = phase_q.toggle;

    // Trust the sample only once it and the flop feeding the toggle in were loaded after the
    // reset, so no reset value passes for a core edge
    phase_d.known = {phase_q.known[1:0], 1'b1};
    known = phase_q.known[2];

    // The toggle differs from its last sample only during the second half of a core cycle,
    // so the coming fast edge is then also a core edge.
    phase_d.sample = toggle;
    phase_d.edge_next = known && phase_q.sample != toggle;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(phase_t))
  ) u_phase (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (phase_d),
      .q_o       (phase_q),
      .mismatch_o(tmr_error_o)
  );

  assign core_edge_o = phase_q.edge_next;

  // A running core never gives two core edges in a row
  `RBT_ASSERT(CoreEdgeAlternates, core_edge_o |=> !core_edge_o, clk_i, rst_ni)

endmodule
