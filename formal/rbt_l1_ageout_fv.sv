// Level-1 buffer age-out proof harness

module rbt_l1_ageout_fv
  import rbt_pkg::*;
#(
    parameter int unsigned LATENCY_MAX_FV = 224,
    parameter int unsigned WM_LAG_MAX = 128,
    // oldest live window start behind now: expiry plus the largest window
    parameter int unsigned LIVE_AGE_MAX = EXPIRY_TICKS + 128,
    // trigger FIFO in front of age-out, with one engine and the event builder
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic          clk_i,
    input logic          flush_i,
    input coarse_t       now_i,
    input latency_t      latency_i,
    input walk_stream_t  stream_i,
    input logic          hold_valid_i,
    input coarse_t       hold_start_i,
    input logic          oldest_valid_i,
    input coarse_t       oldest_start_i,
    // requests pushed, taken and finished by the engine, popped by the builder
    input logic          push_i,
    input logic          push_reads_i,
    input logic          take_i,
    input logic          done_i,
    input logic          builder_pop_i
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  logic                         rst_ni;
  logic                         boot_q = 1'b0;
  logic                         ring_rd_gnt;
  logic                         ring_rd_valid;
  walk_hit_t                    ring_rd_hit;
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
  coarse_t                      freed_key;
  assign freed_bucket = bucket_t'(freed_key >> BUCKET_SHIFT);
  logic    [         PTR_W-1:0] head;
  logic    [         PTR_W-1:0] tail;
  logic    [               1:0] ecc_corrected;
  logic    [               1:0] ecc_uncorrectable;
  logic    [GROUP_CHANNELS-1:0] ring_loss;
  logic                         tmr_error;

  logic                         hold_valid;
  coarse_t                      hold_start;
  logic                         oldest_valid;
  coarse_t                      oldest_start;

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

`ifdef RBT_FV_QUEUE
  // Requests enter the trigger FIFO with windows opened at the latency in force, so the
  // latency steps between pushes reorder their starts. The engine takes them in order and
  // holds each until it is done; the FIFO's export holds the ones it has not taken.
  localparam int unsigned QueueW = $clog2(QUEUE_DEPTH);

  typedef logic [QueueW:0] queue_ptr_t;

  request_t                 push_entry;
  logic                     push;
  logic                     fifo_full;
  fill_t                    fifo_fill;
  logic     [          1:0] fifo_req_valid;
  request_t                 fifo_req               [2];
  logic     [          1:0] fifo_pop;
  logic     [          0:0] fifo_oldest_valid;
  coarse_t                  fifo_oldest_start      [1];
  logic                     fifo_expired;
  logic                     fifo_corrected;
  logic                     fifo_uncorrectable;
  logic                     fifo_tmr_error;
  logic                     take;
  logic                     busy_q;
  coarse_t                  busy_start_q;
  logic                     busy_reads_q;
  queue_ptr_t               queue_write_q;
  queue_ptr_t               queue_read_q;
  coarse_t                  queue_start_q          [QUEUE_DEPTH];
  logic     [QUEUE_DEPTH-1:0] queue_reads_q;
  logic     [QUEUE_DEPTH-1:0] queue_seen_q;

  // Expiry makes the engine finish or skip a request before it ages out of reach
  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      logic [QueueW-1:0] offset;
      offset = QueueW'(k) - queue_read_q[QueueW-1:0];
      if ({1'b0, offset} < queue_ptr_t'(queue_write_q - queue_read_q)) begin
        assume (coarse_t'(now_i - queue_start_q[k]) <= coarse_t'(LIVE_AGE_MAX));
      end
    end
    if (busy_q) assume (coarse_t'(now_i - busy_start_q) <= coarse_t'(LIVE_AGE_MAX));
  end

  always_comb begin
    assume (!flush_i);
    push_entry = '0;
    push_entry.window_start = now_i - coarse_t'(latency_i);
    push_entry.arrival = now_i;
    push_entry.flags.time_invalid = !push_reads_i;
  end

  assign push = push_i && !fifo_full;
  assign take = take_i && !busy_q && fifo_req_valid[0];
  assign fifo_pop = {builder_pop_i && fifo_req_valid[1], take};

  rbt_trigger_fifo #(
      .DEPTH      (QUEUE_DEPTH),
      .CONSUMERS  (2),
      .START_REACH(LATENCY_MAX_FV + TRIGGER_MARGIN)
  ) u_fifo (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .now_i                    (now_i),
      .restart_i                (1'b0),
      .push_i                   (push),
      .push_entry_i             (push_entry),
      .full_o                   (fifo_full),
      .fill_o                   (fifo_fill),
      .req_valid_o              (fifo_req_valid),
      .req_o                    (fifo_req),
      .req_pop_i                (fifo_pop),
      .req_stale_o              (),
      .oldest_valid_o           (fifo_oldest_valid),
      .oldest_start_o           (fifo_oldest_start),
      .count_expired_o          (fifo_expired),
      .count_ecc_corrected_o    (fifo_corrected),
      .count_ecc_uncorrectable_o(fifo_uncorrectable),
      .tmr_error_o              (fifo_tmr_error)
  );

  // Shadow of the engine's queue, and the request it works on
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_seen_q  <= '0;
    end else begin
      queue_seen_q <= '1;
      if (push) begin
        queue_write_q <= queue_write_q + 1'b1;
        queue_start_q[queue_write_q[QueueW-1:0]] <= push_entry.window_start;
        queue_reads_q[queue_write_q[QueueW-1:0]] <= push_reads_i;
        queue_seen_q[queue_write_q[QueueW-1:0]] <= 1'b0;
      end
      if (take) begin
        queue_read_q <= queue_read_q + 1'b1;
        busy_q       <= 1'b1;
        busy_start_q <= queue_start_q[queue_read_q[QueueW-1:0]];
        busy_reads_q <= queue_reads_q[queue_read_q[QueueW-1:0]];
      end else if (done_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign hold_valid   = busy_q && busy_reads_q;
  assign hold_start   = busy_start_q;
  assign oldest_valid = fifo_oldest_valid[0];
  assign oldest_start = fifo_oldest_start[0];

  // Every live request the engine has not taken starts no earlier than the FIFO's export,
  // from the second cycle after its push
  logic queue_covered;

  always_comb begin
    queue_covered = 1'b1;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      logic [QueueW-1:0] offset;
      offset = QueueW'(k) - queue_read_q[QueueW-1:0];
      if ({1'b0, offset} < queue_ptr_t'(queue_write_q - queue_read_q) && queue_reads_q[k] &&
          queue_seen_q[k] && coarse_t'(now_i - queue_start_q[k]) <= coarse_t'(EXPIRY_TICKS) &&
          (!oldest_valid || time_before(queue_start_q[k], oldest_start))) begin
        queue_covered = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      QueuedStartExported : assert (queue_covered);
    end
  end

  // Age-out bound of the specification: the older of now - latency - margin and every
  // pending start, not behind the expiry floor, and the newest bucket it has reached
  localparam int unsigned FloorTicks = EXPIRY_TICKS + 2 * TRIG_FIFO_DEPTH + 8;

  (* anyseq *) logic pick_queued;
  coarse_t    spec_bound;
  bucket_t    reached_q;
  logic       reached_valid_q;
  logic       watch_q;
  logic       watch_guarded_q;
  logic       watch_taken_q;
  coarse_t    watch_start_q;
  queue_ptr_t watch_ahead_q;

  function automatic logic bucket_before(coarse_t a, coarse_t b);
    return time_before(a & ~coarse_t'(BUCKET_TICKS - 1), b & ~coarse_t'(BUCKET_TICKS - 1));
  endfunction

  always_comb begin
    spec_bound = now_i - coarse_t'(latency_i) - coarse_t'(TRIGGER_MARGIN);
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      logic [QueueW-1:0] offset;
      offset = QueueW'(k) - queue_read_q[QueueW-1:0];
      if ({1'b0, offset} < queue_ptr_t'(queue_write_q - queue_read_q) && queue_reads_q[k] &&
          time_before(queue_start_q[k], spec_bound)) begin
        spec_bound = queue_start_q[k];
      end
    end
    if (busy_q && busy_reads_q && time_before(busy_start_q, spec_bound)) spec_bound = busy_start_q;
    if (time_before(spec_bound, now_i - coarse_t'(FloorTicks))) begin
      spec_bound = now_i - coarse_t'(FloorTicks);
    end
  end

  // Watch one request from its push until the engine is done with it. It is guarded when
  // its window starts in the newest bucket the bound reached before it, or later.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reached_valid_q <= 1'b0;
      watch_q <= 1'b0;
    end else begin
      if (!reached_valid_q || bucket_before({reached_q, BUCKET_SHIFT'(0)}, spec_bound)) begin
        reached_q <= bucket_t'(spec_bound >> BUCKET_SHIFT);
      end
      reached_valid_q <= 1'b1;
      if (!watch_q) begin
        if (push && push_reads_i && pick_queued) begin
          watch_q         <= 1'b1;
          watch_taken_q   <= 1'b0;
          watch_start_q   <= push_entry.window_start;
          watch_ahead_q   <= queue_write_q - queue_read_q - queue_ptr_t'(take);
          watch_guarded_q <= reached_valid_q && started && !bucket_before(
              push_entry.window_start, {reached_q, BUCKET_SHIFT'(0)}
          ) && !bucket_before(
              push_entry.window_start, spec_bound
          ) && !bucket_before(
              push_entry.window_start, {freed_bucket, BUCKET_SHIFT'(0)}
          );
        end
      end else if (watch_taken_q) begin
        if (done_i && !take) watch_q <= 1'b0;
      end else if (take) begin
        if (watch_ahead_q == '0) watch_taken_q <= 1'b1;
        else watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && watch_q && watch_guarded_q &&
        !time_before(watch_start_q, now_i - coarse_t'(EXPIRY_TICKS))) begin
      AgeoutSparesQueued : assert (!bucket_before(watch_start_q, {freed_bucket, BUCKET_SHIFT'(0)}));
    end
  end
`else
  assign hold_valid   = hold_valid_i;
  assign hold_start   = hold_start_i;
  assign oldest_valid = oldest_valid_i;
  assign oldest_start = oldest_start_i;
`endif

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
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid),
      .oldest_start_i     (oldest_start),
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
      .freed_key_o        (freed_key),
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
      .hold_valid_i  (hold_valid),
      .hold_start_i  (hold_start),
      .oldest_valid_i(oldest_valid),
      .oldest_start_i(oldest_start),
      .started_o     (started),
      .ring_wm_o     (ring_wm),
      .fill_bucket_o (fill_bucket),
      .freed_key_o(freed_key),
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
