// Packer against a changed copy of itself

module packer_equiv
  import rbt_pkg::*;
(
    input logic      clk_i,
    input logic      ready_i,
    input logic      start_i,
    input pack_cfg_t cfg_i,
    input window_t   window_i,
    input logic      hit_valid_i,
    input channel_t  channel_i,
    input hit_kind_e kind_i,
    input logic      walk_i,
    input window_t   rel_coarse_i,
    input fine_t     fine_i,
    input tot_t      tot_i,
    input logic      flush_i
);

  logic                    boot_q = 1'b0;
  logic                    rst_ni;
  logic                    gold_enable;
  logic                    gold_busy;
  logic                    gold_word_valid;
  logic       [DATA_W-1:0] gold_word;
  logic                    gold_error;
  logic                    gate_enable;
  logic                    gate_busy;
  logic                    gate_word_valid;
  logic       [DATA_W-1:0] gate_word;
  logic                    gate_error;

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  // Hits come as the event builder sends them: only with ready, to a packed event
  always_comb begin
    if (hit_valid_i) assume (ready_i && gold_enable);
  end

  rbt_packer u_gold (
      .clk_i,
      .rst_ni,
      .ready_i,
      .start_i,
      .cfg_i,
      .window_i,
      .hit_valid_i,
      .channel_i,
      .kind_i,
      .walk_i,
      .rel_coarse_i,
      .fine_i,
      .tot_i,
      .flush_i,
      .enable_o    (gold_enable),
      .busy_o      (gold_busy),
      .word_valid_o(gold_word_valid),
      .word_o      (gold_word),
      .tmr_error_o (gold_error)
  );

  rbt_packer_gate u_gate (
      .clk_i,
      .rst_ni,
      .ready_i,
      .start_i,
      .cfg_i,
      .window_i,
      .hit_valid_i,
      .channel_i,
      .kind_i,
      .walk_i,
      .rel_coarse_i,
      .fine_i,
      .tot_i,
      .flush_i,
      .enable_o    (gate_enable),
      .busy_o      (gate_busy),
      .word_valid_o(gate_word_valid),
      .word_o      (gate_word),
      .tmr_error_o (gate_error)
  );

  // Same outputs, and the state that reaches them agrees wherever it is used
  always_comb begin
    if (rst_ni) begin
      assert (gold_enable == gate_enable && gold_busy == gate_busy);
      assert (gold_word_valid == gate_word_valid && gold_word == gate_word);
      assert (gold_error == gate_error);
      assert (u_gold.state_q == u_gate.state_q && u_gold.partial_q == u_gate.partial_q);
      assert (!u_gold.state_q.record_valid ||
              (u_gold.record_q == u_gate.record_q && u_gold.length_q == u_gate.length_q));
      assert (!u_gold.state_q.hit_valid || u_gold.hit_q == u_gate.hit_q);
    end
  end

endmodule
