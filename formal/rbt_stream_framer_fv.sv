// Streaming framer proof harness: frame markers of the time base and the framer

module rbt_stream_framer_fv
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
#(
    parameter int unsigned FRAME_MAX_FV = FRAME_MIN + 63,
    // oldest window start that the trigger FIFO exports, behind now
    parameter int unsigned FIFO_LAG_MAX = 512,
    localparam int unsigned Engines = NUM_GROUPS
) (
    input logic                      clk_i,
    input logic                      fast_in_reset_i,
    input coarse_t                   ahead_i,
    input logic                      timing_valid_i,
    input msg_kind_e                 timing_kind_i,
    input spill_num_t                timing_spill_i,
    input logic                      apply_i,
    input run_cfg_t                  shadow_i,
    input hit_limit_t                hit_limit_i,
    input pack_cfg_t                 pack_i,
    input logic                      resync_bad_i,
    input logic        [Engines-1:0] fifo_oldest_valid_i,
    input coarse_t                   fifo_oldest_start_i[Engines]
);

  logic                      rst_ni;
  logic                      boot_q = 1'b0;
  timing_msg_t               timing_msg;
  run_cfg_t                  run_cfg_q;
  run_cfg_t                  copy_q;
  logic                      copy_next_q;
  logic                      spill_open_q;
  logic                      running;
  coarse_t                   ahead_q;
  tap_cycle_t                coarse_tag;
  coarse_t    [NUM_GROUPS-1:0] now_fast;
  logic                      core_toggle;
  coarse_t                   now;
  spill_time_t               spill_time;
  logic                      time_valid;
  coarse_t                   bos_time;
  frame_mark_t               frame_mark;
  logic                      frame_open;
  coarse_t                   frame_open_start;
  logic                      time_base_tmr_error;
  logic                      request_valid;
  request_t                  request;
  logic        [Engines-1:0] oldest_valid;
  coarse_t                   oldest_start[Engines];
  logic                      count_frame;
  logic                      count_short_frame;
  logic                      framer_tmr_error;

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  always_comb begin
    timing_msg           = '0;
    timing_msg.kind      = timing_kind_i;
    timing_msg.spill_num = timing_spill_i;
  end

  // Active configuration: copied at the edge after a begin-of-spill, or applied while no
  // spill is open
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cfg_q    <= RUN_CFG_RESET;
      copy_next_q  <= 1'b0;
      spill_open_q <= 1'b0;
    end else begin
      if (copy_next_q) begin
        run_cfg_q <= copy_q;
      end else if (apply_i && !spill_open_q) begin
        run_cfg_q <= shadow_i;
      end
      copy_next_q <= timing_valid_i && timing_kind_i == MSG_BOS;
      if (timing_valid_i && timing_kind_i == MSG_BOS) spill_open_q <= 1'b1;
      if (timing_valid_i && timing_kind_i == MSG_EOS) spill_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (timing_valid_i && timing_kind_i == MSG_BOS) copy_q <= shadow_i;
  end

  // The fast count runs two ticks a core cycle and restarts anywhere after a fast reset. The
  // time base's own copies of it are cut by the proof script and driven from ahead_i, because
  // the proof steps both clock domains together.
  assign running = !u_time_base.blocked_seen_q;

  always_ff @(posedge clk_i) ahead_q <= ahead_i;

  // The reset controller blocks the fast domain for five core cycles or more, its settle time
  // and the cycle of the reset itself. Four are assumed.
  localparam int unsigned BLOCK_MIN = 4;

  logic [BLOCK_MIN-1:0] block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      block_q <= {block_q[BLOCK_MIN-2:0], fast_in_reset_i};
    end
  end

  always_comb begin
    if (!rst_ni) assume (ahead_i == '0);
    if (rst_ni && running && !fast_in_reset_i) assume (ahead_i == ahead_q + coarse_t'(2));
    if (rst_ni && block_q[0] && !fast_in_reset_i) assume (block_q == '1);
    assume (u_time_base.ahead_q == ahead_i);
    assume (u_time_base.ahead_copy_q == ahead_i);
    assume (shadow_i.frame_length >= window_t'(FRAME_MIN));
    assume (shadow_i.frame_length <= window_t'(FRAME_MAX_FV));
    assume (shadow_i.mode inside {RUN_TRIGGERED, RUN_STREAMING});
    if (timing_valid_i) assume (timing_kind_i inside {MSG_TRIGGER, MSG_BOS, MSG_EOS});
    // Every engine sees the same FIFO export, as the engines are alike
    for (int unsigned g = 1; g < Engines; g++) begin
      assume (fifo_oldest_valid_i[g] == fifo_oldest_valid_i[0]);
      assume (fifo_oldest_start_i[g] == fifo_oldest_start_i[0]);
    end
    for (int unsigned g = 0; g < Engines; g++) begin
      if (fifo_oldest_valid_i[g]) begin
        assume (!time_before(now, fifo_oldest_start_i[g]));
        assume (coarse_t'(now - fifo_oldest_start_i[g]) <= coarse_t'(FIFO_LAG_MAX));
      end
    end
  end

  rbt_time_base u_time_base (
      .clk_fast_i        (clk_i),
      .rst_fast_ni       (rst_ni),
      .clk_core_i        (clk_i),
      .rst_core_ni       (rst_ni),
      .fast_in_reset_i   (fast_in_reset_i),
      .core_ready_i      (1'b1),
      .timing_valid_i    (timing_valid_i),
      .timing_msg_i      (timing_msg),
      .coarse_tag_o      (coarse_tag),
      .now_fast_o        (now_fast),
      .core_toggle_o     (core_toggle),
      .now_o             (now),
      .spill_time_o      (spill_time),
      .time_valid_o      (time_valid),
      .run_cfg_i         (run_cfg_q),
      .bos_time_o        (bos_time),
      .frame_mark_o      (frame_mark),
      .frame_open_o      (frame_open),
      .frame_open_start_o(frame_open_start),
      .tmr_error_o       (time_base_tmr_error)
  );

  rbt_stream_framer u_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .timing_valid_i     (timing_valid_i),
      .timing_msg_i       (timing_msg),
      .now_i              (now),
      .hit_limit_i        (hit_limit_i),
      .pack_i             (pack_i),
      .resync_bad_i       (resync_bad_i),
      .frame_mark_i       (frame_mark),
      .frame_open_i       (frame_open),
      .frame_open_start_i (frame_open_start),
      .request_valid_o    (request_valid),
      .request_o          (request),
      .fifo_oldest_valid_i(fifo_oldest_valid_i),
      .fifo_oldest_start_i(fifo_oldest_start_i),
      .oldest_valid_o     (oldest_valid),
      .oldest_start_o     (oldest_start),
      .count_frame_o      (count_frame),
      .count_short_frame_o(count_short_frame),
      .tmr_error_o        (framer_tmr_error)
  );

  rbt_frame_props u_frame_props (
      .clk_core_i        (clk_i),
      .rst_core_ni       (rst_ni),
      .fast_in_reset_i   (fast_in_reset_i),
      .timing_valid_i    (timing_valid_i),
      .timing_msg_i      (timing_msg),
      .run_cfg_i         (run_cfg_q),
      .now_o             (now),
      .frame_mark_o      (frame_mark),
      .frame_open_o      (frame_open),
      .frame_open_start_o(frame_open_start),
      .frame_state_open_i(u_time_base.frame_q.open),
      .frame_confirm_i   (u_time_base.frame_q.confirm),
      .frame_waiting_i   (u_time_base.frame_q.waiting),
      .frame_invalid_i   (u_time_base.frame_q.invalid),
      .frame_finish_i    (u_time_base.frame_q.finish),
      .frame_length_i    (u_time_base.frame_q.length)
  );

  rbt_framer_props #(
      .REACH(FRAME_MAX_FV + 4)
  ) u_framer_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now),
      .frame_mark_i      (frame_mark),
      .frame_open_i      (frame_open),
      .frame_open_start_i(frame_open_start),
      .request_valid_o   (request_valid),
      .request_o         (request),
      .fifo_oldest_valid_i(fifo_oldest_valid_i),
      .fifo_oldest_start_i(fifo_oldest_start_i),
      .oldest_valid_o    (oldest_valid),
      .oldest_start_o    (oldest_start),
      .held_i            (u_framer.state_q.held)
  );

  // Reach a frame cut short by a begin-of-spill, with a clean start
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CutByBos :
      cover (frame_mark.valid && frame_mark.short_frame && !frame_mark.time_invalid &&
             frame_mark.length > window_t'(2) && u_frame_props.bos_2q);
    end
  end

  // Reach a run of marks longer than the hold, and a jump of now with a mark still held
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      MarksInRun : cover (frame_mark.valid && u_framer_props.past_valid_q == '1);
      HeldAcrossJump :
      cover (u_framer_props.restart && u_framer_props.past_valid_q != '0);
    end
  end

  // Frames open only inside a spill, so an apply never changes the length of an open frame
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FrameInsideSpill : assert (!u_time_base.frame_q.open || spill_open_q || u_time_base.eos_seen_q);
    end
  end

  // Keep the proof's copies of the inputs in step with the time base's own
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BoundariesInStep :
      assert (u_time_base.bos_seen_q == u_frame_props.bos_q &&
              u_time_base.eos_seen_q == u_frame_props.eos_q &&
              u_time_base.blocked_seen_q == u_frame_props.blocked_q);
      NowFollowsCount : assert (!running || now == ahead_q);
      ConfigInRange :
      assert (run_cfg_q.frame_length >= window_t'(FRAME_MIN) &&
              run_cfg_q.frame_length <= window_t'(FRAME_MAX_FV) &&
              (!copy_next_q || (copy_q.frame_length >= window_t'(FRAME_MIN) &&
                                copy_q.frame_length <= window_t'(FRAME_MAX_FV))));
    end
  end

  // A fast reset closes the frames and ends the marks for the whole block, and now jumps only
  // around a block, so no frame opens while a mark from before a jump is still held
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ClosedInBlock : assert (!(frame_open && block_q[0]));
      NoMarkInBlock : assert (!(frame_mark.valid && block_q[0] && block_q[1]));
      JumpInBlock : assert (!u_framer_props.restart || block_q[0] || block_q[1]);
      EndedMarksGone :
      assert (!frame_open || (u_framer_props.held_valid & ~u_framer_props.held_fresh) == '0);
    end
  end

  // No error is reported without an upset
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoFalseError : assert (!time_base_tmr_error && !framer_tmr_error);
    end
  end

endmodule
