// Matching properties bound into the matching engine testbench

bind tb_rbt_match_engine rbt_match_props u_match_props (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .flush_i       (flush),
    .now_i         (now),
    .stream_i      (stream),
    .head_i        (head),
    .freed_bucket_i(freed_bucket),
    .req_valid_i   (req_valid),
    .req_i         (req),
    .req_pop_i     (req_pop),
    .frag_push_i   (dut.emit),
    .frag_i        (dut.frag_in),
    .status_push_i (dut.status_push),
    .status_i      (dut.status_in),
    .ring_rd_gnt_i (ring_rd_gnt),
    .ring_rd_valid_i(ring_rd_valid),
    .engine_state_i(dut.ctrl_q.state),
    .inflight_i    (dut.ctrl_q.inflight),
    .compare_valid_i({dut.s2_valid_q, dut.s1_valid_q}),
    .count_i       (dut.ctrl_q.count),
    .request_tag_i (dut.ctrl_q.request_tag)
);
