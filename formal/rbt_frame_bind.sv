// Frame marker properties bound into every time base

bind rbt_time_base rbt_frame_props u_frame_props (
    .clk_core_i        (clk_core_i),
    .rst_core_ni       (rst_core_ni),
    .fast_in_reset_i   (fast_in_reset_i),
    .timing_valid_i    (timing_valid_o),
    .timing_msg_i      (timing_msg_i),
    .run_cfg_i         (run_cfg_i),
    .now_o             (now_o),
    .frame_mark_o      (frame_mark_o),
    .frame_open_o      (frame_open_o),
    .frame_open_start_o(frame_open_start_o),
    .frame_state_open_i(frame_q.open),
    .frame_confirm_i   (frame_q.confirm),
    .frame_waiting_i   (frame_q.waiting),
    .frame_invalid_i   (frame_q.invalid),
    .frame_finish_i    (frame_q.finish),
    .frame_length_i    (frame_q.length)
);
