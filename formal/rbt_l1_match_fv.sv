// Matching proof harness: level-1 buffer and matching engine

module rbt_l1_match_fv
  import rbt_pkg::*;
#(
    parameter int unsigned LATENCY_MAX_FV = 224,
    parameter int unsigned WINDOW_MAX_FV = 128,
    parameter int unsigned WM_LAG_MAX = 128,
    // sweep reach of the trigger FIFO in ticks
    parameter int unsigned SWEEP_TICKS = 2 * (TRIG_FIFO_DEPTH + 4)
) (
    input logic          clk_i,
    input coarse_t       now_i,
    input latency_t      latency_i,
    input group_stream_t stream_i,
    input logic          req_new_i,
    input request_t      req_new_entry_i,
    input logic          req_expire_i,
    input logic          status_pop_i,
    input logic          frag_pop_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  logic                           rst_ni;
  logic                           boot_q = 1'b0;
  logic                           flush;
  logic                           req_valid_q;
  request_t                       req_q;
  logic                           req_pop;
  logic                           hold_valid;
  logic                           oldest_valid_q;
  coarse_t                        oldest_start_q;
  coarse_t                        hold_start;
  logic                           ring_rd_req;
  logic      [         PTR_W-1:0] ring_rd_ptr;
  logic                           ring_rd_gnt;
  logic                           ring_rd_valid;
  hit_t                           ring_rd_hit;
  logic                           ring_rd_error;
  logic                           index_rd_req;
  bucket_t                        index_rd_bucket;
  logic                           index_rd_gnt;
  logic                           index_rd_valid;
  logic      [         PTR_W-1:0] index_rd_ptr;
  logic                           index_rd_error;
  bucket_t                        loss_bucket;
  logic                           loss_bit;
  logic                           started;
  coarse_t                        ring_wm;
  bucket_t                        fill_bucket;
  bucket_t                        freed_bucket;
  logic      [         PTR_W-1:0] head;
  logic      [         PTR_W-1:0] tail;
  logic      [               1:0] ecc_corrected;
  logic      [               1:0] ecc_uncorrectable;
  logic      [GROUP_CHANNELS-1:0] ring_loss;
  logic                           buffer_tmr_error;
  logic                           status_valid;
  status_t                        status;
  logic                           frag_valid;
  fragment_t                      frag;
  fill_t                          frag_fill;
  logic                           engine_tmr_error;
  coarse_t                        req_age;
  coarse_t                        new_age;

  // Reset in the first cycle; flushes are left to the age-out proof
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;
  assign flush  = 1'b0;

  always_comb begin
    assume (latency_i >= latency_t'(LATENCY_MIN));
    assume (latency_i <= latency_t'(LATENCY_MAX_FV));
  end

  rbt_stream_env #(
      .WM_LAG_MAX(WM_LAG_MAX)
  ) u_env (
      .clk_i   (clk_i),
      .flush_i (flush),
      .now_i   (now_i),
      .stream_i(stream_i)
  );

  // Hits with equal keys come in ascending slice order, and fine time follows the tap position
  key_t   last_key_q;
  slice_t last_slice_q;
  logic   last_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (stream_i.hit_valid) begin
      last_valid_q <= 1'b1;
      last_key_q   <= stream_i.hit.key;
      last_slice_q <= stream_i.hit.slice;
    end
  end

`ifdef RBT_FV_NARROW
  // Latency holds still, and hits differ only in key and slice, because kind and ToT pass the
  // ring as plain data. This narrows the search for the deep bounded check.
  latency_t latency_q;

  always_ff @(posedge clk_i) latency_q <= latency_i;

  always_comb begin
    if (rst_ni) assume (latency_i == latency_q);
    assume (stream_i.hit.kind == hit_kind_e'(0));
    assume (stream_i.hit.tot == '0);
  end
`endif

  always_comb begin
    if (stream_i.hit_valid) begin
      assume (stream_i.hit.fine == fine_t'({stream_i.hit.key.pos, 4'd8}));
      if (last_valid_q && stream_i.hit.key == last_key_q)
        assume (stream_i.hit.slice > last_slice_q);
    end
  end

  // Request at the head of the trigger FIFO: stable until popped, expired bit sticky
  assign req_age = now_i - req_q.window_start;
  assign new_age = now_i - req_new_entry_i.window_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_valid_q) begin
      req_valid_q <= !req_pop;
    end else begin
      req_valid_q <= req_new_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!req_valid_q) begin
      req_q <= req_new_entry_i;
    end else if (req_expire_i) begin
      req_q.expired <= 1'b1;
    end
  end

  // The trigger FIFO exports the request a cycle later as the oldest one not popped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_valid_q <= 1'b0;
    end else begin
      oldest_valid_q <= req_valid_q && !req_pop && !req_q.is_run && !req_q.flags.time_invalid &&
                        !req_q.expired;
    end
  end

  always_ff @(posedge clk_i) oldest_start_q <= req_q.window_start;

  always_comb begin
    if (!req_valid_q && req_new_i) begin
      assume (!req_new_entry_i.expired);
      assume (req_new_entry_i.window_len >= window_t'(WINDOW_MIN));
      assume (req_new_entry_i.window_len <= window_t'(WINDOW_MAX_FV));
      if (!req_new_entry_i.is_run) begin
        assume (new_age >= coarse_t'(LATENCY_MIN));
        assume (new_age <= coarse_t'(EXPIRY_TICKS));
      end
    end
    if (req_valid_q && !req_q.is_run && !req_q.expired) begin
      if (req_expire_i) assume (req_age > coarse_t'(EXPIRY_TICKS));
      if (req_age > coarse_t'(EXPIRY_TICKS + SWEEP_TICKS)) assume (req_expire_i);
    end
    if (!status_valid) assume (!status_pop_i);
    if (!frag_valid) assume (!frag_pop_i);
  end

  rbt_l1_buffer u_buffer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .now_i              (now_i),
      .latency_i          (latency_i),
      .stream_i           (stream_i),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid_q),
      .oldest_start_i     (oldest_start_q),
      .ring_rd_req_i      (ring_rd_req),
      .ring_rd_ptr_i      (ring_rd_ptr),
      .ring_rd_gnt_o      (ring_rd_gnt),
      .ring_rd_valid_o    (ring_rd_valid),
      .ring_rd_hit_o      (ring_rd_hit),
      .ring_rd_error_o    (ring_rd_error),
      .index_rd_req_i     (index_rd_req),
      .index_rd_bucket_i  (index_rd_bucket),
      .index_rd_gnt_o     (index_rd_gnt),
      .index_rd_valid_o   (index_rd_valid),
      .index_rd_ptr_o     (index_rd_ptr),
      .index_rd_error_o   (index_rd_error),
      .loss_bucket_i      (loss_bucket),
      .loss_bit_o         (loss_bit),
      .started_o          (started),
      .ring_wm_o          (ring_wm),
      .fill_bucket_o      (fill_bucket),
      .freed_bucket_o     (freed_bucket),
      .head_o             (head),
      .tail_o             (tail),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ring_loss_o        (ring_loss),
      .tmr_error_o        (buffer_tmr_error)
  );

  rbt_match_engine u_engine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .req_valid_i      (req_valid_q),
      .req_i            (req_q),
      .req_pop_o        (req_pop),
      .req_stale_i      (1'b0),
      .hold_valid_o     (hold_valid),
      .hold_start_o     (hold_start),
      .ring_rd_req_o    (ring_rd_req),
      .ring_rd_ptr_o    (ring_rd_ptr),
      .ring_rd_gnt_i    (ring_rd_gnt),
      .ring_rd_valid_i  (ring_rd_valid),
      .ring_rd_hit_i    (ring_rd_hit),
      .ring_rd_error_i  (ring_rd_error),
      .index_rd_req_o   (index_rd_req),
      .index_rd_bucket_o(index_rd_bucket),
      .index_rd_gnt_i   (index_rd_gnt),
      .index_rd_valid_i (index_rd_valid),
      .index_rd_ptr_i   (index_rd_ptr),
      .index_rd_error_i (index_rd_error),
      .loss_bucket_o    (loss_bucket),
      .loss_bit_i       (loss_bit),
      .started_i        (started),
      .ring_wm_i        (ring_wm),
      .fill_bucket_i    (fill_bucket),
      .freed_bucket_i   (freed_bucket),
      .head_i           (head),
      .tail_i           (tail),
      .status_valid_o   (status_valid),
      .status_o         (status),
      .status_pop_i     (status_pop_i),
      .status_corrected_o(),
      .status_uncorrectable_o(),
      .frag_valid_o     (frag_valid),
      .frag_o           (frag),
      .frag_pop_i       (frag_pop_i),
      .frag_fill_o      (frag_fill),
      .tmr_error_o      (engine_tmr_error)
  );

  rbt_match_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .now_i         (now_i),
      .stream_i      (stream_i),
      .head_i        (head),
      .freed_bucket_i(freed_bucket),
      .req_valid_i   (req_valid_q),
      .req_i         (req_q),
      .req_pop_i     (req_pop),
      .frag_push_i   (u_engine.emit),
      .frag_i        (u_engine.frag_in),
      .status_push_i (u_engine.status_push),
      .status_i      (u_engine.status_in),
      .ring_rd_gnt_i (ring_rd_gnt),
      .ring_rd_valid_i(ring_rd_valid),
      .engine_state_i(u_engine.ctrl_q.state),
      .inflight_i    (u_engine.ctrl_q.inflight),
      .compare_valid_i({u_engine.s2_valid_q, u_engine.s1_valid_q}),
      .count_i       (u_engine.ctrl_q.count),
      .request_tag_i (u_engine.ctrl_q.request_tag)
  );

  // No error is reported without an upset
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoFalseError :
      assert (!(ring_rd_valid && ring_rd_error) && !buffer_tmr_error && !engine_tmr_error);
    end
  end

  // Reach a request that sends the watched hit without a flag
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CleanHit :
      cover (u_engine.status_push && u_props.watch_q && u_props.matches_q == 2'd1 && u_props.clean);
    end
  end

endmodule
