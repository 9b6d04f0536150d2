// Ring fill monitor bound into every level-1 buffer

`timescale 1ps / 1fs

// verilator lint_off BLKSEQ

module rbt_mon_ring_fill #(
    parameter int unsigned WIDTH = 12
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] occupancy_i
);

  int unsigned id;

  // register with the testbench
  initial begin
    id = tb_top.ring_peaks.size();
    tb_top.ring_peaks.push_back(0);
    tb_top.ring_paths.push_back($sformatf("%m"));
    tb_top.ring_now.push_back(0);
  end

  // keep the present and the highest fill seen out of reset
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && !$isunknown(occupancy_i)) begin
      tb_top.ring_now[id] = occupancy_i;
      if (occupancy_i > tb_top.ring_peaks[id]) tb_top.ring_peaks[id] = occupancy_i;
    end
  end

endmodule

// The bind stands in this file, which only the RTL file list reads, because a netlist has
// no ring occupancy to watch.
bind rbt_l1_buffer rbt_mon_ring_fill #(
    .WIDTH(PTR_W)
) u_fill_monitor (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .occupancy_i(occupancy)
);
