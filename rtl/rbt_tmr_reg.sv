// Triplicated register

`include "rbt_assert.svh"

module rbt_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             mismatch_o
);

  // Three copies that synthesis must not merge
  (* keep = "true", dont_touch = "true" *)logic [WIDTH-1:0] copy0_q;
  (* keep = "true", dont_touch = "true" *)logic [WIDTH-1:0] copy1_q;
  (* keep = "true", dont_touch = "true" *)logic [WIDTH-1:0] copy2_q;
  (* keep = "true", dont_touch = "true" *)logic [WIDTH-1:0] vote;

  // The copies use plain always blocks, because the upset task writes them too in simulation.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy0_q <= RESET_VALUE;
    end else begin
      copy0_q <= d_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy1_q <= RESET_VALUE;
    end else begin
      copy1_q <= d_i;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy2_q <= RESET_VALUE;
    end else begin
      copy2_q <= d_i;
    end
  end

  // Vote bitwise
  assign vote = (copy0_q & copy1_q) | (copy0_q & copy2_q) | (copy1_q & copy2_q);
  assign q_o = vote;

  // Flag any disagreement
  assign mismatch_o = |((copy0_q ^ copy1_q) | (copy0_q ^ copy2_q));

  `RBT_ASSERT_INIT(WidthCheck, WIDTH > 0)
  `RBT_ASSERT_KNOWN(VoteKnown, q_o, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(MismatchKnown, mismatch_o, clk_i, rst_ni)
  `RBT_ASSERT(AgreedVote, mismatch_o || q_o == copy0_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Flip one bit of one copy
  task automatic upset(input int unsigned copy, input int unsigned bit_index);
    if (bit_index >= WIDTH || copy > 2) begin
      $fatal(1, "%m: upset of copy %0d bit %0d is out of range", copy, bit_index);
    end
    case (copy)
      0: copy0_q[bit_index] = ~copy0_q[bit_index];
      1: copy1_q[bit_index] = ~copy1_q[bit_index];
      default: copy2_q[bit_index] = ~copy2_q[bit_index];
    endcase
  endtask
`endif

endmodule
