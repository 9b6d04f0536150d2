// Rabat-TDC reset control

module rbt_reset_ctrl (
    input  logic clk_fast_i,
    input  logic rst_fast_ni,
    input  logic clk_core_i,
    input  logic rst_core_ni,
    output logic rst_fast_no,
    output logic rst_core_no,
    output logic fast_in_reset_o,
    output logic fast_in_reset_next_o,
    output logic core_in_reset_o
);

  `include "rbt_assert.svh"

  localparam int unsigned SYNC_STAGES = 2;
  // Core cycles (fast cycles on the fast side) that a block outlasts the reset behind it
  localparam int unsigned CORE_SETTLE = 4;
  localparam int unsigned FAST_SETTLE = 2 * CORE_SETTLE;

  logic both_n;
  logic fast_pin_n, core_pin_n;
  (* async_reg = "true" *)logic [SYNC_STAGES-1:0] fast_request_q;
  (* async_reg = "true" *)logic [SYNC_STAGES-1:0] core_request_q;
  logic fast_request, core_request;
  logic fast_hold_q, core_hold_q;
  logic fast_block_d, fast_block_q, core_block_q;
  logic [CORE_SETTLE-1:0] fast_settle_q;
  logic [FAST_SETTLE-1:0] core_settle_q;
  logic fast_gate_nq, core_gate_nq;

  // Reset everything at once only while both pins are low (power-up)
  assign both_n = rst_fast_ni || rst_core_ni;

  // Catch each pin on its own clock, however short the pulse, then synchronize its assertion
  rbt_reset_sync u_fast_catch (
      .clk_i (clk_fast_i),
      .rst_ni(rst_fast_ni),
      .rst_no(fast_pin_n)
  );

  rbt_reset_sync u_core_catch (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(core_pin_n)
  );

  always_ff @(posedge clk_fast_i or negedge both_n) begin
    if (!both_n) begin
      fast_request_q <= '1;
    end else begin
      fast_request_q <= {fast_request_q[SYNC_STAGES-2:0], !fast_pin_n};
    end
  end

  always_ff @(posedge clk_core_i or negedge both_n) begin
    if (!both_n) begin
      core_request_q <= '1;
    end else begin
      core_request_q <= {core_request_q[SYNC_STAGES-2:0], !core_pin_n};
    end
  end

  assign fast_request = fast_request_q[SYNC_STAGES-1];
  assign core_request = core_request_q[SYNC_STAGES-1];

  // Hold a request until its reset has been given, so a short pulse is never lost
  always_ff @(posedge clk_fast_i or negedge both_n) begin
    if (!both_n) begin
      fast_hold_q <= 1'b1;
    end else begin
      fast_hold_q <= fast_request || (fast_hold_q && fast_gate_nq);
    end
  end

  always_ff @(posedge clk_core_i or negedge both_n) begin
    if (!both_n) begin
      core_hold_q <= 1'b1;
    end else begin
      core_hold_q <= core_request || (core_hold_q && core_gate_nq);
    end
  end

  // A reset of one domain alone runs in this order (fast shown, core the mirror image):
  //   fast edges 1 to 4  the pin is caught and synchronized; fast_hold_q rises
  //   next core edge     fast_block_q rises, and with it the groups' copies loaded from
  //                      fast_block_d, so the core side drops capture lanes and marks time
  //                      invalid from the following core edge on
  //   next fast edge     the fast domain sees fast_block_q and clears fast_gate_nq,
  //                      which is the fast domain's reset
  //   release            the pin rises, fast_request falls about three fast edges later,
  //                      fast_gate_nq and fast_hold_q follow at the next fast edge, and
  //                      fast_block_q falls CORE_SETTLE core edges after the first core
  //                      edge that sees both
  // The receiving domain thus blocks before the resetting domain changes its outputs and
  // stays blocked until that domain has left reset. The block outlasts the release by a few
  // cycles because a domain leaving reset needs them to find the core phase again (from the
  // core toggle) and to refill its output pipelines.
  //
  // The core block is not quite the mirror image. It rises from the synchronized request, a
  // core cycle before core_hold_q, so that the fast flops loaded from it are high for a whole
  // fast cycle before the core reset asserts. Raising the core reset a cycle later instead
  // would leave the ports active past the assertion bound.
  assign fast_block_d = fast_hold_q || !fast_gate_nq || fast_settle_q[0];

  always_ff @(posedge clk_core_i or negedge both_n) begin
    if (!both_n) begin
      fast_settle_q <= '1;
      fast_block_q  <= 1'b1;
    end else begin
      if (fast_hold_q || !fast_gate_nq) begin
        fast_settle_q <= '1;
      end else begin
        fast_settle_q <= fast_settle_q >> 1;
      end
      fast_block_q <= fast_block_d;
    end
  end

  always_ff @(posedge clk_fast_i or negedge both_n) begin
    if (!both_n) begin
      core_settle_q <= '1;
      core_block_q  <= 1'b1;
    end else begin
      if (core_hold_q || !core_gate_nq) begin
        core_settle_q <= '1;
      end else begin
        core_settle_q <= core_settle_q >> 1;
      end
      core_block_q <= core_request || core_hold_q || !core_gate_nq || core_settle_q[0];
    end
  end

  // Assert a domain's reset only once the other domain blocks; release on the pin alone
  always_ff @(posedge clk_fast_i or negedge both_n) begin
    if (!both_n) begin
      fast_gate_nq <= 1'b0;
    end else if (fast_gate_nq) begin
      fast_gate_nq <= !(fast_hold_q && fast_block_q);
    end else begin
      fast_gate_nq <= !fast_request;
    end
  end

  always_ff @(posedge clk_core_i or negedge both_n) begin
    if (!both_n) begin
      core_gate_nq <= 1'b0;
    end else if (core_gate_nq) begin
      core_gate_nq <= !(core_hold_q && core_block_q);
    end else begin
      core_gate_nq <= !core_request;
    end
  end

  assign rst_fast_no = fast_gate_nq;
  assign rst_core_no = core_gate_nq;
  assign fast_in_reset_o = fast_block_q;
  assign fast_in_reset_next_o = fast_block_d;
  assign core_in_reset_o = core_block_q;

  // The receiving domain blocks for as long as the other domain is in reset
  `RBT_ASSERT(FastResetBlocked, !fast_gate_nq |-> fast_block_q, clk_core_i, both_n)
  `RBT_ASSERT(CoreResetBlocked, !core_gate_nq |-> core_block_q, clk_fast_i, both_n)

  // A domain's reset starts only after the other domain has blocked, unless both pins
  // were low since the last edge
`ifndef SYNTHESIS
  logic both_fast_q, both_core_q;
  always_ff @(posedge clk_fast_i or negedge both_n) begin
    if (!both_n) both_fast_q <= 1'b1;
    else both_fast_q <= 1'b0;
  end
  always_ff @(posedge clk_core_i or negedge both_n) begin
    if (!both_n) both_core_q <= 1'b1;
    else both_core_q <= 1'b0;
  end
`endif
  `RBT_ASSERT(FastAfterBlock, $fell(fast_gate_nq) |-> $past(fast_block_q) || both_fast_q,
              clk_fast_i, both_n)
  `RBT_ASSERT(CoreAfterBlock, $fell(core_gate_nq) |-> $past(core_block_q) || both_core_q,
              clk_core_i, both_n)

  // The fast side's registered copies of the core block are up in the fast cycle before the
  // core reset asserts
  `RBT_ASSERT(CoreBlockLeads, $fell(core_gate_nq) |-> $past(core_block_q, 2) || both_fast_q,
              clk_fast_i, both_n)

  // A copy loaded from the next block equals the block, unless both pins were low since the
  // last edge, which resets the core side's copies as well
  `RBT_ASSERT(NextBlockLeads, fast_in_reset_o == $past(fast_in_reset_next_o) || both_core_q,
              clk_core_i, both_n)

  // A request is held until the reset has been given
  `RBT_ASSERT(FastHeld, fast_hold_q && fast_gate_nq |=> fast_hold_q || !fast_gate_nq, clk_fast_i,
              both_n)
  `RBT_ASSERT(CoreHeld, core_hold_q && core_gate_nq |=> core_hold_q || !core_gate_nq, clk_core_i,
              both_n)

  `RBT_COVER(FastAlone, $fell(fast_gate_nq) && core_gate_nq, clk_fast_i, both_n)
  `RBT_COVER(CoreAlone, $fell(core_gate_nq) && fast_gate_nq, clk_core_i, both_n)

endmodule
