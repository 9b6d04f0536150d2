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

  // instance path holds the name given by +upset_only
  function automatic bit selected(string path);
    string name;
    if (!$value$plusargs("upset_only=%s", name)) return 1;
    for (int i = 0; i + name.len() <= path.len(); i++) begin
      if (path.substr(i, i + name.len() - 1) == name) return 1;
    end
    return 0;
  endfunction

  // register with the harness, all registers or only those +upset_only names
  initial begin
    serial = 0;
    id = '1;
    if (selected($sformatf("%m"))) begin
      id = tb_top.tmr_paths.size();
      tb_top.tmr_paths.push_back($sformatf("%m"));
      tb_top.tmr_widths.push_back(WIDTH);
    end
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
