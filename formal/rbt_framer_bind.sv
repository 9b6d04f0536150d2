// Streaming framer properties bound into every framer

bind rbt_stream_framer rbt_framer_props u_framer_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .now_i              (now_i),
    .frame_mark_i       (frame_mark_i),
    .frame_open_i       (frame_open_i),
    .frame_open_start_i (frame_open_start_i),
    .request_valid_o    (request_valid_o),
    .request_o          (request_o),
    .fifo_oldest_valid_i(fifo_oldest_valid_i),
    .fifo_oldest_start_i(fifo_oldest_start_i),
    .oldest_valid_o     (oldest_valid_o),
    .oldest_start_o     (oldest_start_o),
    .held_i             (state_q.held)
);
