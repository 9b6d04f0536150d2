// Error agent bound into every matching engine's fragment FIFO

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes.
// verilator lint_off BLKSEQ

module rbt_drv_upset_frag #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 2
) (
    input logic clk_i
);

  // Targets of this agent are numbered apart from those of the other agents
  localparam int unsigned TARGET_BASE = 1 << 20;

  int unsigned id;
  int unsigned serial;

  // register with the harness
  initial begin
    id = tb_top.frag_paths.size();
    tb_top.frag_paths.push_back($sformatf("%m"));
    tb_top.frag_depths.push_back(DEPTH);
    serial = 0;
  end

  // Flip one bit, or two, in one word or in every word, and count the words held then. Every
  // held word is read later, and a free word is written before it is read.
  always @(negedge clk_i) begin
    int unsigned first;
    int unsigned second;
    int unsigned held;
    int unsigned offset;
    if (tb_top.upset_serial != serial) begin
      serial = tb_top.upset_serial;
      if (tb_top.upset_target == TARGET_BASE + id) begin
        held = int'(rbt_match_engine.u_frag_fifo.fill_o);
        for (int unsigned address = 0; address < DEPTH; address++) begin
          if (!tb_top.upset_all_words && address != tb_top.upset_address % DEPTH) continue;
          offset = (address + DEPTH - int'(rbt_match_engine.u_frag_fifo.read_ptr_q)) % DEPTH;
          if (offset < held) tb_top.frag_words_hit++;
          first = tb_top.upset_bit % WIDTH;
          rbt_match_engine.u_frag_fifo.flip_bit(address, first);
          if (tb_top.upset_double) begin
            second = (first + 1 + tb_top.upset_bit / WIDTH % (WIDTH - 1)) % WIDTH;
            rbt_match_engine.u_frag_fifo.flip_bit(address, second);
          end
        end
      end
    end
  end

endmodule
