// Frame marker properties of the time base

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_core_i) if (rst_core_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_core_i, rst_core_ni)
`endif

module rbt_frame_props
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input logic        clk_core_i,
    input logic        rst_core_ni,
    input logic        fast_in_reset_i,
    input logic        timing_valid_i,
    // Only the kind is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_msg_t timing_msg_i,
    input run_cfg_t    run_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input coarse_t     now_o,
    input frame_mark_t frame_mark_o,
    input logic        frame_open_o,
    input coarse_t     frame_open_start_o,
    // frame state behind the invariants
    input logic        frame_state_open_i,
    input logic        frame_confirm_i,
    input logic        frame_waiting_i,
    input logic        frame_invalid_i,
    input coarse_t     frame_finish_i,
    input window_t     frame_length_i
);

  logic    bos;
  logic    eos;
  logic    bos_q;
  logic    eos_q;
  logic    bos_2q;
  logic    eos_2q;
  logic    blocked_q;
  logic    clean_q;
  coarse_t boundary_time_q;
  logic    cut_open_q;
  coarse_t cut_start_q;
  window_t cut_length_q;
  logic    expect_valid_q;
  coarse_t expect_start_q;
  coarse_t mark_end;
  logic    boundary_clean;

  assign bos = timing_valid_i && timing_msg_i.kind == MSG_BOS;
  assign eos = timing_valid_i && timing_msg_i.kind == MSG_EOS;
  assign mark_end = frame_mark_o.start + coarse_t'(frame_mark_o.length);

  // Follow each spill boundary: taken, acted on with now at its trigger time, then marked
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      bos_q     <= 1'b0;
      eos_q     <= 1'b0;
      bos_2q    <= 1'b0;
      eos_2q    <= 1'b0;
      blocked_q <= 1'b0;
      clean_q   <= 1'b0;
    end else begin
      bos_q     <= bos;
      eos_q     <= eos;
      bos_2q    <= bos_q;
      eos_2q    <= eos_q;
      blocked_q <= fast_in_reset_i;
      clean_q   <= !blocked_q && !fast_in_reset_i;
    end
  end

  // Record the trigger time and the open frame that the boundary cuts
  always_ff @(posedge clk_core_i) begin
    boundary_time_q <= now_o;
    cut_open_q      <= frame_open_o && run_cfg_i.mode == RUN_STREAMING;
    cut_start_q     <= frame_open_start_o;
    cut_length_q    <= run_cfg_i.frame_length;
  end

  assign boundary_clean = (bos_2q || eos_2q) && clean_q && !fast_in_reset_i;

  // Expect each frame to start where the last one ended, and frame 0 at the begin-of-spill
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      expect_valid_q <= 1'b0;
    end else if (fast_in_reset_i) begin
      expect_valid_q <= 1'b0;
    end else if (bos_2q || eos_2q) begin
      expect_valid_q <= bos_2q && boundary_clean;
      expect_start_q <= boundary_time_q;
    end else if (frame_mark_o.valid) begin
      expect_valid_q <= !frame_mark_o.time_invalid;
      expect_start_q <= mark_end;
    end
  end

  // Frames tile time with no gap and no overlap
  `RBT_PROP(FramesTile,
            !frame_mark_o.valid || frame_mark_o.time_invalid || !expect_valid_q ||
            frame_mark_o.start == expect_start_q)
  `RBT_PROP(FrameNotEmpty,
            !frame_mark_o.valid || frame_mark_o.time_invalid || frame_mark_o.length != '0)

  // A spill boundary ends the open frame at its trigger time, short unless it ends there
  `RBT_PROP(BoundaryEndsFrame,
            !boundary_clean || !frame_mark_o.valid || mark_end == boundary_time_q)
  `RBT_PROP(BoundaryCutsFrame,
            !boundary_clean || !cut_open_q || cut_start_q == boundary_time_q ||
            (frame_mark_o.valid && frame_mark_o.start == cut_start_q))
  `RBT_PROP(CutFrameShort,
            !boundary_clean || !cut_open_q || !frame_mark_o.valid ||
            frame_mark_o.short_frame == (cut_start_q + coarse_t'(cut_length_q) != boundary_time_q))

  // Invariants that carry the induction: a running frame has the length in force, ends after
  // now, and starts where the frames before it ended
  coarse_t running_start;
  logic    settled;
  logic    frame_running;

  assign running_start = frame_open_start_o;
  assign settled = frame_state_open_i && !frame_confirm_i;
  assign frame_running = settled && !frame_waiting_i;

  `RBT_PROP(SettledLength, !settled || frame_length_i == run_cfg_i.frame_length)
  `RBT_PROP(SettledFinish,
            !settled || frame_finish_i == running_start + coarse_t'(frame_length_i))
  `RBT_PROP(RunningAhead,
            !frame_running || coarse_t'(now_o - running_start) <= coarse_t'(frame_length_i))
  `RBT_PROP(RunningTiled,
            !frame_running || !expect_valid_q || bos_2q || eos_2q || fast_in_reset_i ||
            running_start == (frame_mark_o.valid ? mark_end : expect_start_q))
  `RBT_PROP(WaitingInvalid, !frame_waiting_i || frame_invalid_i)
  `RBT_PROP(OneBoundaryAtOnce, !(bos_q && eos_q) && !(bos_2q && eos_2q))
  `RBT_PROP(FrameZeroAtBoundary,
            !frame_confirm_i ||
            (bos_2q && (frame_waiting_i || (clean_q && running_start == boundary_time_q))))
  `RBT_PROP(MarkBeforeOpen,
            !frame_mark_o.valid || frame_mark_o.time_invalid || !frame_open_o ||
            time_before(frame_mark_o.start, frame_open_start_o))

endmodule

`undef RBT_PROP
