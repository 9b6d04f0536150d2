// Upset agent bound into every triplicated register

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_upset_tmr #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i
);

  int unsigned id;
  int unsigned serial;

  // register with the harness
  initial begin
    id = tb_top.tmr_paths.size();
    tb_top.tmr_paths.push_back($sformatf("%m"));
    tb_top.tmr_widths.push_back(WIDTH);
    serial = 0;
  end

  // flip one bit of one copy away from the clock edge
  always @(negedge clk_i) begin
    if (tb_top.upset_serial != serial) begin
      serial = tb_top.upset_serial;
      if (tb_top.upset_ram == 0 && tb_top.upset_status == 0 && tb_top.upset_target == id) begin
        rbt_tmr_reg.upset(tb_top.upset_copy % 3, tb_top.upset_bit % WIDTH);
      end
    end
  end

endmodule
