// Time base

`include "rbt_assert.svh"

module rbt_time_base
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                         clk_fast_i,
    input  logic                         rst_fast_ni,
    input  logic                         clk_core_i,
    input  logic                         rst_core_ni,
    input  logic                         fast_in_reset_i,
    input  logic                         core_in_reset_i,
    input  logic                         core_ready_i,
    input  logic                         timing_valid_i,
    // Only the kind is decoded here; the trigger unit reads the other fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_msg_t                  timing_msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         timing_valid_o,
    output tap_cycle_t                   coarse_tag_o,
    output coarse_t     [NUM_GROUPS-1:0] now_fast_o,
    output logic                         core_toggle_o,
    output coarse_t                      now_o,
    output coarse_t                      now_trigger_o,
    output coarse_t     [NUM_GROUPS-1:0] now_next_group_o,
    output spill_time_t                  spill_time_o,
    output logic                         time_valid_o,
    // Only the mode and the frame length are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                     run_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output coarse_t                      bos_time_o,
    output frame_mark_t                  frame_mark_o,
    output logic                         frame_open_o,
    output coarse_t                      frame_open_start_o,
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
  // copies are kept apart so that each drives only its own group. A second flop of C + 1 feeds
  // the trigger unit's copy of now, so that its load stays off the frame adders behind the
  // first, and one more per group feeds that group's now.
  tap_cycle_t coarse_tag_q;
  coarse_t    ahead_q;

  (* keep = "true", dont_touch = "true" *) coarse_t [NUM_GROUPS-1:0] now_fast_q;
  (* keep = "true", dont_touch = "true" *) coarse_t ahead_copy_q;
  (* keep = "true", dont_touch = "true" *) coarse_t [NUM_GROUPS-1:0] ahead_group_q;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      coarse_tag_q  <= '0;
      now_fast_q    <= '0;
      ahead_q       <= coarse_t'(1);
      ahead_copy_q  <= coarse_t'(1);
      ahead_group_q <= {NUM_GROUPS{coarse_t'(1)}};
    end else begin
      coarse_tag_q  <= count_d[TAP_CYCLE_W-1:0];
      now_fast_q    <= {NUM_GROUPS{count_d}};
      ahead_q       <= count_q + coarse_t'(2);
      ahead_copy_q  <= count_q + coarse_t'(2);
      ahead_group_q <= {NUM_GROUPS{count_q + coarse_t'(2)}};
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

  // Sample the toggle for the fast side, held while the registered core block is up so that
  // the core reset's clear of the toggle is never sampled. The hold ends at a core edge, as
  // in the capture groups.
  logic toggle_hold_q;
  logic toggle_fast_q;
  logic toggle_fast_mismatch;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      toggle_hold_q <= 1'b0;
    end else begin
      toggle_hold_q <= core_in_reset_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_toggle_fast (
      .clk_i     (clk_fast_i),
      .rst_ni    (rst_fast_ni),
      .d_i       (toggle_hold_q ? toggle_fast_q : toggle_q),
      .q_o       (toggle_fast_q),
      .mismatch_o(toggle_fast_mismatch)
  );

  // Fast disagreements, collected over a core cycle so the core samples each one once
  logic core_edge;
  logic phase_mismatch;
  logic fast_mismatch;
  logic fast_seen_q;
  logic fast_error_q;

  rbt_time_phase u_phase (
      .clk_i        (clk_fast_i),
      .rst_ni       (rst_fast_ni),
      .core_toggle_i(toggle_fast_q),
      .core_edge_o  (core_edge),
      .tmr_error_o  (phase_mismatch)
  );

  assign fast_mismatch = count_mismatch || toggle_fast_mismatch || phase_mismatch;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      fast_seen_q  <= 1'b0;
      fast_error_q <= 1'b0;
    end else if (core_edge) begin
      fast_seen_q  <= 1'b0;
      fast_error_q <= fast_seen_q || fast_mismatch;
    end else begin
      fast_seen_q <= fast_seen_q || fast_mismatch;
    end
  end

  // Take timing messages from the first edge at which the register block takes APB transfers
  // after a core reset, so both core-side ports leave reset together. pready_o is low outside
  // the access phase, so the gate takes the register block's own ready flag. The trigger unit
  // takes the gated valid from here.
  logic timing_valid;

  assign timing_valid   = timing_valid_i && core_ready_i;
  assign timing_valid_o = timing_valid;

  // Begin-of-spill, well-formed kinds only
  logic bos;

  assign bos = timing_valid && timing_msg_i.kind == MSG_BOS;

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

  // Copies of now for each group and for the trigger unit, each loaded with the shared one's
  // value and voted on its own, so that no single voter drives a net across the die. A group
  // takes the value of its copy's next cycle and registers it at its own boundary, so its now
  // equals the shared one.
  coarse_t [NUM_GROUPS:0] now_copy_d;
  coarse_t [NUM_GROUPS:0] now_copy_q;
  logic    [NUM_GROUPS:0] now_copy_mismatch;

  for (genvar copy = 0; copy <= NUM_GROUPS; copy++) begin : g_now_copy
    if (copy < NUM_GROUPS) begin : g_group
      assign now_copy_d[copy] = fast_in_reset_i ? now_copy_q[copy] : ahead_group_q[copy];
    end else begin : g_trigger
      assign now_copy_d[copy] = fast_in_reset_i ? now_copy_q[copy] : ahead_copy_q;
    end

    rbt_tmr_reg #(
        .WIDTH(COARSE_W)
    ) u_now (
        .clk_i     (clk_core_i),
        .rst_ni    (rst_core_ni),
        .d_i       (now_copy_d[copy]),
        .q_o       (now_copy_q[copy]),
        .mismatch_o(now_copy_mismatch[copy])
    );
  end

  assign now_o            = core_q.now;
  assign now_next_group_o = now_copy_d[NUM_GROUPS-1:0];
  assign now_trigger_o    = now_copy_q[NUM_GROUPS];
  assign spill_time_o     = core_q.spill_time;
  assign time_valid_o     = core_q.time_valid;

  // Frame markers. Begin-of-spill and end-of-spill are acted on in the cycle after their sampling
  // edge, when now is their trigger time. The new mode is visible one cycle later, so a
  // begin-of-spill opens frame 0 at once and the next cycle keeps it only in streaming mode.
  typedef struct packed {
    coarse_t     bos_time;
    logic        open;
    logic        confirm;
    logic        waiting;
    logic        invalid;
    event_num_t  number;
    coarse_t     start;
    coarse_t     finish;
    window_t     length;
    spill_time_t start_spill_time;
  } frame_state_t;

  typedef struct packed {
    frame_state_t frame;
    frame_mark_t  mark;
  } frame_next_t;

  logic         eos;
  logic         bos_seen_q;
  logic         eos_seen_q;
  logic         blocked_seen_q;
  frame_state_t frame_d;
  frame_state_t frame_q;
  logic         frame_mismatch;
  frame_mark_t  mark_d;
  frame_mark_t  mark_q;
  frame_next_t  frame_option   [2];
  logic         streaming;
  logic         kept;
  logic         placed;
  logic         cut;
  logic         due;
  logic         whole;
  logic         recent;
  coarse_t      to_end;
  coarse_t      elapsed;
  window_t      length;

  assign eos = timing_valid && timing_msg_i.kind == MSG_EOS;

  // Register spill boundaries, and whether the fast domain was blocked when they were taken
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      bos_seen_q     <= 1'b0;
      eos_seen_q     <= 1'b0;
      blocked_seen_q <= 1'b0;
    end else begin
      bos_seen_q     <= bos;
      eos_seen_q     <= eos;
      blocked_seen_q <= fast_in_reset_i;
    end
  end

  assign streaming = run_cfg_i.mode == RUN_STREAMING;
  assign kept = frame_q.open && (!frame_q.confirm || streaming);
  assign placed = kept && !frame_q.waiting;
  assign cut = bos_seen_q || eos_seen_q;
  assign to_end = frame_q.finish - core_q.now;
  assign elapsed = core_q.now - frame_q.start;
  assign length = frame_q.confirm ? run_cfg_i.frame_length : frame_q.length;

  // The end falls on now or now + 1, so C passes it within this cycle
  assign due = frame_q.open && !frame_q.confirm && !frame_q.waiting && to_end[COARSE_W-1:1] == '0;

  // A boundary cuts the frame unless the frame ends exactly there
  assign whole = due && !(cut && to_end[0]);

  // A begin-of-spill taken while the fast domain was blocked has no trigger time yet. Spill
  // time counts from it all the same, so once the count runs again frame 0 is placed that many
  // ticks back, as long as no frame end can have passed meanwhile. Both placements are
  // computed from registered values, and a message in this cycle only selects, because the
  // timing message port leaves no time for the adders behind its decode.
  spill_time_t resume_spill_time;
  coarse_t     resume_back;
  coarse_t     finish_now;
  coarse_t     finish_back;

  assign resume_spill_time = core_q.spill_time + SPILL_STEP;
  assign recent = resume_spill_time < spill_time_t'(FRAME_MIN / 2);
  assign resume_back = core_d.now - coarse_t'(resume_spill_time);
  assign finish_now = core_d.now + coarse_t'(length);
  assign finish_back = resume_back + coarse_t'(length);

  // Make the next frame state both with and without a begin-of-spill in this cycle, so that
  // the message only picks one. The mark does not depend on the message.
  function automatic frame_next_t frame_next(logic bos_now);
    frame_state_t frame;
    frame_mark_t  mark;
    frame = frame_q;
    mark  = '0;
    if (bos_now) frame.bos_time = core_d.now;

    // Keep or drop the frame opened by the last begin-of-spill
    if (frame_q.confirm) begin
      frame.confirm = 1'b0;
      frame.open = streaming;
      frame.length = run_cfg_i.frame_length;
      frame.finish = frame_q.start + coarse_t'(run_cfg_i.frame_length);
    end

    // Common fields of the frame that ends
    mark.number = frame_q.number;
    mark.start = frame_q.start;
    mark.start_spill_time = frame_q.start_spill_time;
    mark.time_invalid = frame_q.invalid;

    if (fast_in_reset_i) begin
      // End a placed frame at once, flagged and without hits
      mark.valid = placed;
      mark.short_frame = 1'b1;
      mark.time_invalid = 1'b1;
      if (!frame_q.waiting) begin
        frame.open = 1'b0;
        frame.confirm = 1'b0;
      end
    end else if (frame_q.waiting) begin
      // Place frame 0 now that the count runs
      frame.waiting = 1'b0;
      if (recent && !bos_now) begin
        frame.start = resume_back;
        frame.finish = finish_back;
        frame.start_spill_time = '0;
      end else begin
        frame.start = core_d.now;
        frame.finish = finish_now;
        frame.start_spill_time = bos_now ? '0 : resume_spill_time;
      end
    end else if (whole) begin
      // Send the whole frame and open the next one at its end
      mark.valid = 1'b1;
      mark.length = frame_q.length;
      frame.number = frame_q.number + 1'b1;
      frame.start = frame_q.finish;
      frame.finish = frame_q.finish + coarse_t'(frame_q.length);
      frame.start_spill_time = frame_q.start_spill_time + spill_time_t'(frame_q.length);
    end else if (cut && placed) begin
      // Send the part before the boundary
      mark.valid = 1'b1;
      mark.short_frame = 1'b1;
      mark.length = window_t'(elapsed);
    end

    // Close at end-of-spill, open frame 0 at begin-of-spill
    if (eos_seen_q) begin
      frame.open = 1'b0;
      frame.confirm = 1'b0;
      frame.waiting = 1'b0;
    end
    if (bos_seen_q) begin
      frame.open = 1'b1;
      frame.confirm = 1'b1;
      frame.waiting = blocked_seen_q || fast_in_reset_i;
      frame.invalid = blocked_seen_q || fast_in_reset_i;
      frame.number = '0;
      frame.start = core_q.now;
      frame.start_spill_time = '0;
    end
    return '{frame: frame, mark: mark};
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      frame_option[k] = frame_next(k[0]);
    end
    frame_d = frame_option[bos].frame;
    mark_d  = frame_option[0].mark;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(frame_state_t))
  ) u_frame (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (frame_d),
      .q_o       (frame_q),
      .mismatch_o(frame_mismatch)
  );

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      mark_q <= '0;
    end else begin
      mark_q <= mark_d;
    end
  end

  assign bos_time_o         = frame_q.bos_time;
  assign frame_mark_o       = mark_q;
  assign frame_open_o       = frame_q.open && !frame_q.waiting;
  assign frame_open_start_o = frame_q.start;

  logic tmr_error_q;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      tmr_error_q <= 1'b0;
    end else begin
      tmr_error_q <= core_mismatch || (now_copy_mismatch != '0) || toggle_mismatch || frame_mismatch ||
          (fast_error_q && !fast_in_reset_i);
    end
  end

  assign tmr_error_o = tmr_error_q;

  // The tag follows C and every group copy equals the vote
  `RBT_ASSERT(TagFollowsCount, coarse_tag_o == count_q[TAP_CYCLE_W-1:0], clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(CopiesFollowCount, now_fast_o == {NUM_GROUPS{count_q}}, clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(AheadFollowsCount, ahead_q == count_q + coarse_t'(1), clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(GroupAheadFollowsCount, ahead_group_q == {NUM_GROUPS{count_q + coarse_t'(1)}},
              clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(CountAdvances, $past(rst_fast_ni) |-> count_q == $past(count_q) + coarse_t'(1),
              clk_fast_i, rst_fast_ni)

  // Spill time advances two ticks a core cycle and clears at begin-of-spill
  `RBT_ASSERT(SpillTimeSteps, $past(rst_core_ni) && !$past(bos) |-> spill_time_o == $past
                              (spill_time_o) + SPILL_STEP, clk_core_i, rst_core_ni)
  `RBT_ASSERT(SpillTimeClears, $past(rst_core_ni) && $past(bos) |-> spill_time_o == '0, clk_core_i,
              rst_core_ni)
  `RBT_ASSERT(NowAdvances, time_valid_o && $past(time_valid_o) |-> now_o == $past(now_o)
                           + coarse_t'(2), clk_core_i, rst_core_ni)
  `RBT_ASSERT(GroupCopiesLead, $past(rst_core_ni) |-> {NUM_GROUPS{now_o}} == $past(now_next_group_o
                                                                                      ),
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(NowHeldWhileBlocked, $past(rst_core_ni) && $past(fast_in_reset_i) |-> $stable(now_o),
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(ValidOnlyAfterBos, $rose(time_valid_o) |-> $past(bos), clk_core_i, rst_core_ni)

  // Frames stay in the programmed range, end after they start and open only in valid time
  `RBT_ASSERT(
      FrameLengthInRange,
      frame_q.open && !frame_q.confirm |-> frame_q.length >= window_t'(FRAME_MIN) && frame_q.length <= window_t'(FRAME_MAX),
      clk_core_i, rst_core_ni)
  `RBT_ASSERT(
      FinishFollowsStart,
      frame_q.open && !frame_q.confirm |-> frame_q.finish == frame_q.start + coarse_t'(frame_q.length),
      clk_core_i, rst_core_ni)
  `RBT_ASSERT(FrameInsideLength,
              frame_q.open && !frame_q.confirm |-> elapsed <= coarse_t'(frame_q.length),
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(MarkNotEmpty, mark_q.valid && !mark_q.time_invalid |-> mark_q.length != '0,
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(OpenOnlyInValidTime,
              frame_q.open && !frame_q.confirm && !frame_q.invalid |-> time_valid_o, clk_core_i,
              rst_core_ni)
  `RBT_ASSERT(BosTimeIsNow, bos_seen_q && !blocked_seen_q |-> bos_time_o == now_o, clk_core_i,
              rst_core_ni)
  `RBT_COVER(FrameCutByBos, mark_d.valid && mark_d.short_frame && bos_seen_q, clk_core_i,
             rst_core_ni)
  `RBT_COVER(FrameEndsAtBos, whole && bos_seen_q, clk_core_i, rst_core_ni)
  `RBT_COVER(FramePlacedAfterBlock, frame_q.waiting && frame_q.open && !fast_in_reset_i,
             clk_core_i, rst_core_ni)

endmodule
