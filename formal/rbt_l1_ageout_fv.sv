// Level-1 buffer age-out proof harness

module rbt_l1_ageout_fv
  import rbt_pkg::*;
#(
    parameter int unsigned LATENCY_MAX_FV = 224,
    parameter int unsigned WM_LAG_MAX = 128,
    // oldest live window start behind now: expiry plus the largest window
    parameter int unsigned LIVE_AGE_MAX = EXPIRY_TICKS + 128
) (
    input logic          clk_i,
    input logic          flush_i,
    input coarse_t       now_i,
    input latency_t      latency_i,
    input group_stream_t stream_i,
    input logic          hold_valid_i,
    input coarse_t       hold_start_i,
    input logic          oldest_valid_i,
    input coarse_t       oldest_start_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  logic                         rst_ni;
  logic                         boot_q = 1'b0;
  logic                         ring_rd_gnt;
  logic                         ring_rd_valid;
  hit_t                         ring_rd_hit;
  logic                         ring_rd_error;
  logic                         index_rd_gnt;
  logic                         index_rd_valid;
  logic    [         PTR_W-1:0] index_rd_ptr;
  logic                         index_rd_error;
  logic                         loss_bit;
  logic                         started;
  coarse_t                      ring_wm;
  bucket_t                      fill_bucket;
  bucket_t                      freed_bucket;
  logic    [         PTR_W-1:0] head;
  logic    [         PTR_W-1:0] tail;
  logic    [               1:0] ecc_corrected;
  logic    [               1:0] ecc_uncorrectable;
  logic    [GROUP_CHANNELS-1:0] ring_loss;
  logic                         tmr_error;

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  // Latency within the range scaled to the proof's counter width
  always_comb begin
`ifdef RBT_FV_INDEX_READ
    assume (!flush_i);
`endif
    assume (latency_i >= latency_t'(LATENCY_MIN));
    assume (latency_i <= latency_t'(LATENCY_MAX_FV));
  end

  // Holds name live requests, which expiry keeps within reach of now
  always_comb begin
    if (hold_valid_i) begin
      assume (!time_before(now_i, hold_start_i));
      assume (coarse_t'(now_i - hold_start_i) <= coarse_t'(LIVE_AGE_MAX));
    end
    if (oldest_valid_i) begin
      assume (!time_before(now_i, oldest_start_i));
      assume (coarse_t'(now_i - oldest_start_i) <= coarse_t'(LIVE_AGE_MAX));
    end
  end

  rbt_stream_env #(
      .WM_LAG_MAX(WM_LAG_MAX)
  ) u_env (
      .clk_i   (clk_i),
      .flush_i (flush_i),
      .now_i   (now_i),
      .stream_i(stream_i)
  );

  // The engine's ring and index reads are left to the matching proof
  rbt_l1_buffer u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .now_i              (now_i),
      .latency_i          (latency_i),
      .stream_i           (stream_i),
      .hold_valid_i       (hold_valid_i),
      .hold_start_i       (hold_start_i),
      .oldest_valid_i     (oldest_valid_i),
      .oldest_start_i     (oldest_start_i),
      .ring_rd_req_i      (1'b0),
      .ring_rd_ptr_i      ('0),
      .ring_rd_gnt_o      (ring_rd_gnt),
      .ring_rd_valid_o    (ring_rd_valid),
      .ring_rd_hit_o      (ring_rd_hit),
      .ring_rd_error_o    (ring_rd_error),
      .index_rd_req_i     (1'b0),
      .index_rd_bucket_i  ('0),
      .index_rd_gnt_o     (index_rd_gnt),
      .index_rd_valid_o   (index_rd_valid),
      .index_rd_ptr_o     (index_rd_ptr),
      .index_rd_error_o   (index_rd_error),
      .loss_bucket_i      ('0),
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
      .tmr_error_o        (tmr_error)
  );

  rbt_l1_buffer_props u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .now_i         (now_i),
      .latency_i     (latency_i),
      .stream_i      (stream_i),
      .hold_valid_i  (hold_valid_i),
      .hold_start_i  (hold_start_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_start_i(oldest_start_i),
      .started_o     (started),
      .ring_wm_o     (ring_wm),
      .fill_bucket_o (fill_bucket),
      .freed_bucket_o(freed_bucket),
      .head_o        (head),
      .tail_o        (tail)
  );

  // The unit's own invariants that its assertions state
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SegmentNoOverflow :
      assert (!(u_dut.u_index.segment_push_i && !flush_i && u_dut.u_index.segment_full));
      FillWithinSegment :
      assert (!u_dut.u_index.filling ||
                                 bucket_t'(u_dut.u_index.segment_head.last -
                                 u_dut.u_index.fill_q.fill) <
                                 bucket_t'(INDEX_DEPTH - INDEX_DEPTH / 8));
      AgeoutEntryInRing :
      assert (!(u_dut.apply_ahead && !u_dut.index_error) || u_dut.apply_in_ring);
      NoTmrError : assert (!tmr_error);
`ifdef RBT_FV_INDEX_READ
      // Age-out reads only index entries that the fill has written, also without a flush
      AgeoutReadsIndexed :
      assert (!(u_dut.index_valid && u_dut.index_ageout) || !u_dut.index_error);
`endif
    end
  end

  // Reach an age-out step while a request and a hit are watched
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      AgeoutWhileWatched :
      cover (u_dut.apply_ahead && u_props.request_watch_q &&
                                 u_props.hit_watch_q && u_props.hit_live);
    end
  end

endmodule
