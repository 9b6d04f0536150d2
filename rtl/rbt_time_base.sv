// Time base

`include "rbt_assert.svh"

module rbt_time_base
  import rbt_pkg::*;
(
    input  logic                         clk_fast_i,
    input  logic                         rst_fast_ni,
    input  logic                         clk_core_i,
    input  logic                         rst_core_ni,
    input  logic                         fast_in_reset_i,
    input  logic                         timing_valid_i,
    // Only the kind is decoded here; the trigger unit reads the other fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_msg_t                  timing_msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tap_cycle_t                   coarse_tag_o,
    output coarse_t     [NUM_GROUPS-1:0] now_fast_o,
    output logic                         core_toggle_o,
    output coarse_t                      now_o,
    output spill_time_t                  spill_time_o,
    output logic                         time_valid_o,
    output logic                         tmr_error_o
);

  localparam spill_time_t SPILL_STEP = spill_time_t'(2);

  // Coarse count C, voted every cycle
  coarse_t count_d;
  coarse_t count_q;
  logic    count_mismatch;

  assign count_d = count_q + coarse_t'(1);

  rbt_tmr_reg #(
      .WIDTH(COARSE_W)
  ) u_count (
      .clk_i     (clk_fast_i),
      .rst_ni    (rst_fast_ni),
      .d_i       (count_d),
      .q_o       (count_q),
      .mismatch_o(count_mismatch)
  );

  // Tag to the macros, one copy of C per group and C + 1 for the core, each reloaded from the
  // vote. The core loads C + 1 from its own flop to keep the adder off the crossing. The group
  // copies are kept apart so that each drives only its own group.
  tap_cycle_t coarse_tag_q;
  coarse_t    ahead_q;

  (* keep = "true", dont_touch = "true" *) coarse_t [NUM_GROUPS-1:0] now_fast_q;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      coarse_tag_q <= '0;
      now_fast_q   <= '0;
      ahead_q      <= coarse_t'(1);
    end else begin
      coarse_tag_q <= count_d[TAP_CYCLE_W-1:0];
      now_fast_q   <= {NUM_GROUPS{count_d}};
      ahead_q      <= count_q + coarse_t'(2);
    end
  end

  assign coarse_tag_o = coarse_tag_q;
  assign now_fast_o   = now_fast_q;

  // Core phase toggle, held in core reset
  logic toggle_q;
  logic toggle_mismatch;

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_toggle (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (!toggle_q),
      .q_o       (toggle_q),
      .mismatch_o(toggle_mismatch)
  );

  assign core_toggle_o = toggle_q;

  // Fast disagreements, collected over a core cycle so the core samples each one once
  logic core_edge;
  logic phase_mismatch;
  logic fast_seen_q;
  logic fast_error_q;

  rbt_time_phase u_phase (
      .clk_i        (clk_fast_i),
      .rst_ni       (rst_fast_ni),
      .core_toggle_i(toggle_q),
      .core_edge_o  (core_edge),
      .tmr_error_o  (phase_mismatch)
  );

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      fast_seen_q  <= 1'b0;
      fast_error_q <= 1'b0;
    end else if (core_edge) begin
      fast_seen_q  <= 1'b0;
      fast_error_q <= fast_seen_q || count_mismatch || phase_mismatch;
    end else begin
      fast_seen_q <= fast_seen_q || count_mismatch || phase_mismatch;
    end
  end

  // Begin-of-spill, well-formed kinds only
  logic bos;

  assign bos = timing_valid_i && timing_msg_i.kind == MSG_BOS;

  // Core state: now loads C of the coming fast period; fast signals are ignored during a fast
  // reset, because that reset asserts without regard to the core clock.
  typedef struct packed {
    coarse_t     now;
    spill_time_t spill_time;
    logic        time_valid;
  } core_time_t;

  core_time_t core_d;
  core_time_t core_q;
  logic       core_mismatch;

  always_comb begin
    core_d.now        = fast_in_reset_i ? core_q.now : ahead_q;
    core_d.spill_time = bos ? '0 : core_q.spill_time + SPILL_STEP;
    if (fast_in_reset_i) begin
      core_d.time_valid = 1'b0;
    end else begin
      core_d.time_valid = core_q.time_valid || bos;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(core_time_t))
  ) u_core (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (core_d),
      .q_o       (core_q),
      .mismatch_o(core_mismatch)
  );

  assign now_o        = core_q.now;
  assign spill_time_o = core_q.spill_time;
  assign time_valid_o = core_q.time_valid;

  logic tmr_error_q;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      tmr_error_q <= 1'b0;
    end else begin
      tmr_error_q <= core_mismatch || toggle_mismatch || (fast_error_q && !fast_in_reset_i);
    end
  end

  assign tmr_error_o = tmr_error_q;

  // The tag follows C and every group copy equals the vote
  `RBT_ASSERT(TagFollowsCount, coarse_tag_o == count_q[TAP_CYCLE_W-1:0], clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(CopiesFollowCount, now_fast_o == {NUM_GROUPS{count_q}}, clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(AheadFollowsCount, ahead_q == count_q + coarse_t'(1), clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(CountAdvances, $past(rst_fast_ni) |-> count_q == $past(count_q) + coarse_t'(1),
              clk_fast_i, rst_fast_ni)

  // Spill time advances two ticks a core cycle and clears at begin-of-spill
  `RBT_ASSERT(SpillTimeSteps, $past(rst_core_ni) && !$past(bos) |-> spill_time_o == $past
                              (spill_time_o) + SPILL_STEP, clk_core_i, rst_core_ni)
  `RBT_ASSERT(SpillTimeClears, $past(rst_core_ni) && $past(bos) |-> spill_time_o == '0, clk_core_i,
              rst_core_ni)
  `RBT_ASSERT(NowAdvances, time_valid_o && $past(time_valid_o) |-> now_o == $past(now_o)
                           + coarse_t'(2), clk_core_i, rst_core_ni)
  `RBT_ASSERT(NowHeldWhileBlocked, $past(rst_core_ni) && $past(fast_in_reset_i) |-> $stable(now_o),
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(ValidOnlyAfterBos, $rose(time_valid_o) |-> $past(bos), clk_core_i, rst_core_ni)

endmodule
