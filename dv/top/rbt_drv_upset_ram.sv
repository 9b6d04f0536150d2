// Error agent bound into every RAM wrapper

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_upset_ram #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i
);

  int unsigned id;
  int unsigned serial;

  // register with the harness
  initial begin
    id = tb_top.ram_paths.size();
    tb_top.ram_paths.push_back($sformatf("%m"));
    tb_top.ram_depths.push_back(DEPTH);
    serial = 0;
  end

  // flip one bit, or two for an uncorrectable error, in one word or in every word
  always @(negedge clk_i) begin
    int unsigned first;
    int unsigned second;
    if (tb_top.upset_serial != serial) begin
      serial = tb_top.upset_serial;
      if (tb_top.upset_ram == 1 && tb_top.upset_status == 0 && tb_top.upset_target == id) begin
        for (int unsigned address = 0; address < DEPTH; address++) begin
          if (!tb_top.upset_all_words && address != tb_top.upset_address % DEPTH) continue;
          first = tb_top.upset_bit % WIDTH;
          rbt_ram_1p.flip_bit(address, first);
          if (tb_top.upset_double) begin
            second = (first + 1 + tb_top.upset_bit / WIDTH % (WIDTH - 1)) % WIDTH;
            rbt_ram_1p.flip_bit(address, second);
          end
        end
      end
    end
  end

endmodule
