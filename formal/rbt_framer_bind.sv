// Streaming framer properties bound into every framer

bind rbt_stream_framer rbt_framer_props u_framer_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .now_i             (now_i),
    .frame_mark_i      (frame_mark_i),
    .frame_open_i      (frame_open_i),
    .frame_open_start_i(frame_open_start_i),
    .request_valid_o   (request_valid_o),
    .request_o         (request_o),
    .oldest_valid_o    (oldest_valid_o),
    .oldest_start_o    (oldest_start_o),
    .hold_count_i      (state_q.hold_count),
    .hold_start_i      (state_q.hold_start)
);
