// Error agent bound into every matching engine's status FIFO

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes.
// verilator lint_off BLKSEQ

module rbt_drv_upset_status #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 2
) (
    input logic clk_i
);

  int unsigned id;
  int unsigned serial;

  // register with the harness
  initial begin
    id = tb_top.status_paths.size();
    tb_top.status_paths.push_back($sformatf("%m"));
    tb_top.status_depths.push_back(DEPTH);
    serial = 0;
  end

  // Flip one bit, or two, in one word or in every word, and count the entries held then.
  // Every held entry is read later, and a free word is written before it is read.
  always @(negedge clk_i) begin
    int unsigned first;
    int unsigned second;
    int unsigned held;
    int unsigned offset;
    if (tb_top.upset_serial != serial) begin
      serial = tb_top.upset_serial;
      if (tb_top.upset_status == 1 && tb_top.upset_target == id) begin
        held = int'(rbt_match_engine.u_status_fifo.fill_o);
        for (int unsigned address = 0; address < DEPTH; address++) begin
          if (!tb_top.upset_all_words && address != tb_top.upset_address % DEPTH) continue;
          offset = (address + DEPTH - int'(rbt_match_engine.u_status_fifo.read_ptr_q)) % DEPTH;
          if (offset < held) tb_top.status_words_hit++;
          first = tb_top.upset_bit % WIDTH;
          rbt_match_engine.u_status_fifo.flip_bit(address, first);
          if (tb_top.upset_double) begin
            second = (first + 1 + tb_top.upset_bit / WIDTH % (WIDTH - 1)) % WIDTH;
            rbt_match_engine.u_status_fifo.flip_bit(address, second);
          end
        end
      end
    end
  end

endmodule
