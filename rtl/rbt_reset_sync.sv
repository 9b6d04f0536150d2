// Reset synchronizer

`include "rbt_assert.svh"

module rbt_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  (* async_reg = "true" *) logic [STAGES-1:0] sync_q;

  // Clear at once, shift ones in on release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  if (STAGES < 2) begin : gen_stages_check
    $error("rbt_reset_sync: STAGES must be at least 2, got %0d", STAGES);
  end

  `RBT_ASSERT(ReleaseNotEarly, !rst_ni |=> !rst_no [* STAGES], clk_i, 1'b1)

endmodule
