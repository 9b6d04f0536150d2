// Level-1 hit buffer

`include "rbt_assert.svh"

module rbt_l1_buffer
  import rbt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  coarse_t                           now_i,
    input  latency_t                          latency_i,
    input  walk_stream_t                      stream_i,
    // age-out hold from the matching engine
    input  logic                              hold_valid_i,
    input  coarse_t                           hold_start_i,
    // oldest request the engine has not popped, from the trigger FIFO
    input  logic                              oldest_valid_i,
    input  coarse_t                           oldest_start_i,
    // ring read port
    input  logic                              ring_rd_req_i,
    input  logic         [     RING_ADDR_W:0] ring_rd_ptr_i,
    output logic                              ring_rd_gnt_o,
    output logic                              ring_rd_valid_o,
    output walk_hit_t                         ring_rd_hit_o,
    output logic                              ring_rd_error_o,
    // index read port
    input  logic                              index_rd_req_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_t                           index_rd_bucket_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              index_rd_gnt_o,
    output logic                              index_rd_valid_o,
    output logic         [     RING_ADDR_W:0] index_rd_ptr_o,
    output logic                              index_rd_error_o,
    // loss bits
    // Only the index bits of a bucket select its loss bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bucket_t                           loss_bucket_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              loss_bit_o,
    // ring state
    output logic                              started_o,
    output coarse_t                           ring_wm_o,
    output bucket_t                           fill_bucket_o,
    output coarse_t                           freed_key_o,
    output logic         [     RING_ADDR_W:0] head_o,
    output logic         [     RING_ADDR_W:0] tail_o,
    // counter pulses: bit 0 ring, bit 1 index
    output logic         [               1:0] ecc_corrected_o,
    output logic         [               1:0] ecc_uncorrectable_o,
    output logic         [GROUP_CHANNELS-1:0] ring_loss_o,
    output logic                              tmr_error_o
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  localparam int unsigned CODE_W = WALK_HIT_W + secded_check_w(WALK_HIT_W);
  localparam int unsigned CLEAR_AHEAD = INDEX_DEPTH / 8;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [INDEX_ADDR_W-1:0] index_t;
  typedef logic [INDEX_DEPTH-1:0] index_mask_t;

  typedef struct packed {
    logic    started;
    coarse_t wm;
    bucket_t claimed;
    coarse_t freed;
    ptr_t    head;
    ptr_t    tail;
  } ring_state_t;

  function automatic bucket_t bucket_of(coarse_t t);
    return bucket_t'(t >> BUCKET_SHIFT);
  endfunction

  function automatic logic bucket_before(bucket_t a, bucket_t b);
    return time_before({a, BUCKET_SHIFT'(0)}, {b, BUCKET_SHIFT'(0)});
  endfunction

  // Index entries at or after first, built one address bit at a time
  function automatic index_mask_t at_or_after(index_t first);
    index_mask_t mask;
    mask    = '0;
    mask[0] = 1'b1;
    for (int k = 0; k < INDEX_ADDR_W; k++) begin
      for (int i = 0; i < (1 << k); i++) begin
        mask[i+(1<<k)] = !first[k] || mask[i];
        mask[i]        = !first[k] && mask[i];
      end
    end
    return mask;
  endfunction

  // Index entries at or before last
  function automatic index_mask_t at_or_before(index_t last);
    index_mask_t mask;
    mask    = '0;
    mask[0] = 1'b1;
    for (int k = 0; k < INDEX_ADDR_W; k++) begin
      for (int i = 0; i < (1 << k); i++) begin
        mask[i+(1<<k)] = last[k] && mask[i];
        mask[i]        = last[k] || mask[i];
      end
    end
    return mask;
  endfunction

  logic                           beat_hit_valid_q;
  logic                           beat_loss_valid_q;
  logic                           beat_flushed_q;
  key_t                           beat_key_q;
  coarse_t                        beat_last_q;
  slice_t                         beat_slice_q;
  coarse_t                        beat_wm_q;
  logic        [      CODE_W-1:0] beat_code;
  logic        [      CODE_W-1:0] beat_code_q;

  ring_state_t                    state_d;
  ring_state_t                    state_q;
  logic                           state_mismatch;

  ptr_t                           occupancy;
  logic                           ring_full;
  logic                           ring_write;
  logic                           ring_drop;
  bucket_t                        hit_bucket;
  bucket_t                        claimed_now;
  logic                           first_beat;
  logic                           hit_segment;
  logic                           wm_segment;
  logic                           segment_push;
  bucket_t                        segment_end;
  ptr_t                           segment_ptr;

  logic        [ INDEX_DEPTH-1:0] loss_q;
  logic                           loss_set;
  /* verilator lint_off UNUSEDSIGNAL */
  bucket_t                        last_bucket;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t                         loss_first;
  index_t                         loss_last;
  index_mask_t                    range_after;
  index_mask_t                    range_before;
  logic                           range_wraps;
  index_mask_t                    loss_range;
  logic                           clear_valid;
  logic        [INDEX_ADDR_W-1:0] clear_index;

  logic                           ageout_req;
  // The index port takes the low bits of the bucket.
  /* verilator lint_off UNUSEDSIGNAL */
  bucket_t                        ageout_bucket;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ageout_gnt;
  logic                           ageout_apply;
  bucket_t                        ageout_target;
  logic                           index_valid;
  logic                           index_ageout;
  ptr_t                           index_ptr;
  logic                           index_error;
  logic                           apply_ahead;
  logic                           apply_in_ring;
  bucket_t                        freed_bucket;

  logic                           ram_req;
  logic        [ RING_ADDR_W-1:0] ram_addr;
  logic        [      CODE_W-1:0] ram_rdata;
  logic                           read_issued_q;
  walk_hit_t                      read_hit;
  logic                           read_corrected;
  logic                           read_uncorrectable;

  logic                           index_corrected;
  logic                           index_uncorrectable;
  logic                           index_tmr_error;
  logic                           ageout_tmr_error;

  // Register the beat and encode its hit
  rbt_secded_enc #(
      .DATA_W(WALK_HIT_W)
  ) u_enc (
      .data_i(stream_i.hit),
      .code_o(beat_code)
  );

  // A beat taken during a flush or at reset is marked, so the ring never starts from its
  // watermark, which may still hold the value from before the restart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_hit_valid_q  <= 1'b0;
      beat_loss_valid_q <= 1'b0;
      beat_flushed_q    <= 1'b1;
    end else begin
      beat_hit_valid_q  <= stream_i.hit_valid && !flush_i;
      beat_loss_valid_q <= stream_i.loss_valid && !flush_i;
      beat_flushed_q    <= flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_key_q <= stream_i.hit.hit.key;
    beat_last_q <= stream_i.hit.hit.key.coarse + (stream_i.loss_valid ? stream_i.loss_span : '0);
    beat_slice_q <= stream_i.hit.hit.slice;
    beat_wm_q <= stream_i.watermark;
    beat_code_q <= beat_code;
  end

  // Write side
  assign occupancy = state_q.head - state_q.tail;
  assign ring_full = occupancy[RING_ADDR_W];
  assign first_beat = !state_q.started && !flush_i && !beat_flushed_q;
  assign ring_write = beat_hit_valid_q && !ring_full && !flush_i;
  assign ring_drop = beat_hit_valid_q && ring_full && !flush_i;
  assign hit_bucket = bucket_of(beat_key_q.coarse);
  assign claimed_now = state_q.started ? state_q.claimed : bucket_of(beat_wm_q) - bucket_t'(1);

  // A bucket's index entry is the address of its first hit, or of the hit that follows it
  // once the watermark shows that the bucket holds none. Hits lead, so a bucket with an early
  // hit takes that hit's address even if the filler reaches it much later.
  assign hit_segment = beat_hit_valid_q && !flush_i && bucket_before(claimed_now, hit_bucket);
  assign wm_segment = state_q.started && !flush_i && bucket_before(
      state_q.claimed, bucket_of(state_q.wm)
  );
  assign segment_push = hit_segment || wm_segment;
  assign segment_end = hit_segment ? hit_bucket : bucket_of(state_q.wm);
  assign segment_ptr = hit_segment ? state_q.head : state_q.head + ptr_t'(ring_write);

  // Age-out result: move the tail only to an entry inside the ring
  assign freed_bucket = bucket_of(state_q.freed);
  assign apply_ahead = ageout_apply && bucket_before(freed_bucket, ageout_target);
  assign apply_in_ring = (index_ptr - state_q.tail) <= occupancy;

  always_comb begin
    state_d = state_q;
    if (flush_i) begin
      state_d = '0;
    end else begin
      // Start at the first watermark, the earliest key the ring can still take. Every
      // earlier key counts as freed, so a window that starts there is flagged incomplete.
      if (first_beat) begin
        state_d.started = 1'b1;
        state_d.freed   = beat_wm_q;
      end
      if (state_q.started || first_beat) state_d.wm = beat_wm_q;
      state_d.claimed = segment_push ? segment_end : claimed_now;
      if (ring_write) state_d.head = state_q.head + ptr_t'(1);
      if (apply_ahead) begin
        state_d.freed = {ageout_target, BUCKET_SHIFT'(0)};
        if (!index_error && apply_in_ring) state_d.tail = index_ptr;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(ring_state_t)),
      .RESET_VALUE('0)
  ) u_state_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(state_mismatch)
  );

  // Time index
  rbt_l1_index #(
      .CLEAR_AHEAD(CLEAR_AHEAD)
  ) u_index (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .start_i            (first_beat),
      .start_bucket_i     (bucket_of(beat_wm_q)),
      .segment_push_i     (segment_push),
      .segment_end_i      (segment_end),
      .segment_ptr_i      (segment_ptr),
      .fill_bucket_o      (fill_bucket_o),
      .clear_valid_o      (clear_valid),
      .clear_index_o      (clear_index),
      .engine_req_i       (index_rd_req_i),
      .engine_index_i     (index_rd_bucket_i[INDEX_ADDR_W-1:0]),
      .engine_gnt_o       (index_rd_gnt_o),
      .ageout_req_i       (ageout_req),
      .ageout_index_i     (ageout_bucket[INDEX_ADDR_W-1:0]),
      .ageout_gnt_o       (ageout_gnt),
      .rd_valid_o         (index_valid),
      .rd_ageout_o        (index_ageout),
      .rd_ptr_o           (index_ptr),
      .rd_uncorrectable_o (index_error),
      .ecc_corrected_o    (index_corrected),
      .ecc_uncorrectable_o(index_uncorrectable),
      .tmr_error_o        (index_tmr_error)
  );

  assign index_rd_valid_o = index_valid && !index_ageout;
  assign index_rd_ptr_o   = index_ptr;
  assign index_rd_error_o = index_error;

  // Age-out
  rbt_l1_ageout u_ageout (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .now_i         (now_i),
      .latency_i     (latency_i),
      .hold_valid_i  (hold_valid_i),
      .hold_start_i  (hold_start_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_start_i(oldest_start_i),
      .started_i     (state_q.started),
      .ring_wm_i     (state_q.wm),
      .fill_bucket_i (fill_bucket_o),
      .freed_bucket_i(freed_bucket),
      .index_req_o   (ageout_req),
      .index_bucket_o(ageout_bucket),
      .index_gnt_i   (ageout_gnt),
      .index_valid_i (index_valid && index_ageout),
      .apply_o       (ageout_apply),
      .apply_bucket_o(ageout_target),
      .tmr_error_o   (ageout_tmr_error)
  );

  // Loss bits, set by marks and drops, cleared ahead of the fill point. A mark sets every
  // bucket of its span in the cycle its watermark is published, so the engine never reads
  // a bit of the span before it is set.
  assign loss_set = (beat_loss_valid_q || ring_drop) && !flush_i;
  assign last_bucket = bucket_of(beat_last_q);
  assign loss_first = hit_bucket[INDEX_ADDR_W-1:0];
  assign loss_last = last_bucket[INDEX_ADDR_W-1:0];
  assign range_after = at_or_after(loss_first);
  assign range_before = at_or_before(loss_last);
  assign range_wraps = loss_last < loss_first;
  assign loss_range = range_wraps ? range_after | range_before : range_after & range_before;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q <= '0;
    end else if (flush_i) begin
      loss_q <= '0;
    end else begin
      for (int b = 0; b < INDEX_DEPTH; b++) begin
        if (loss_set && loss_range[b]) begin
          loss_q[b] <= 1'b1;
        end else if (clear_valid && clear_index == index_t'(b)) begin
          loss_q[b] <= 1'b0;
        end
      end
    end
  end

  assign loss_bit_o = loss_q[loss_bucket_i[INDEX_ADDR_W-1:0]];

  // Ring port: the write goes first
  assign ring_rd_gnt_o = ring_rd_req_i && !ring_write && !flush_i;
  assign ram_req = ring_write || ring_rd_gnt_o;
  assign ram_addr = ring_write ? state_q.head[RING_ADDR_W-1:0] : ring_rd_ptr_i[RING_ADDR_W-1:0];

  rbt_ram_1p #(
      .DEPTH(RING_DEPTH),
      .WIDTH(CODE_W)
  ) u_ring (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ring_write),
      .addr_i (ram_addr),
      .wdata_i(beat_code_q),
      .rdata_o(ram_rdata)
  );

  rbt_secded_dec #(
      .DATA_W(WALK_HIT_W)
  ) u_dec (
      .code_i         (ram_rdata),
      .data_o         (read_hit),
      .corrected_o    (read_corrected),
      .uncorrectable_o(read_uncorrectable)
  );

  // Register the decoded read and the counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issued_q       <= 1'b0;
      ring_rd_valid_o     <= 1'b0;
      ring_rd_error_o     <= 1'b0;
      ecc_corrected_o     <= '0;
      ecc_uncorrectable_o <= '0;
      ring_loss_o         <= '0;
    end else begin
      read_issued_q       <= ring_rd_gnt_o;
      ring_rd_valid_o     <= read_issued_q;
      ring_rd_error_o     <= read_uncorrectable;
      ecc_corrected_o     <= {index_corrected, read_issued_q && read_corrected};
      ecc_uncorrectable_o <= {index_uncorrectable, read_issued_q && read_uncorrectable};
      ring_loss_o         <= ring_drop ? GROUP_CHANNELS'(1) << beat_slice_q : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    ring_rd_hit_o <= read_hit;
  end

  // Outputs
  assign started_o   = state_q.started;
  assign ring_wm_o   = state_q.wm;
  assign freed_key_o = state_q.freed;
  assign head_o      = state_q.head;
  assign tail_o      = state_q.tail;
  assign tmr_error_o = state_mismatch || index_tmr_error || ageout_tmr_error;

  // Assertions
  `RBT_ASSERT_INIT(RingDepthPow2, (1 << RING_ADDR_W) == RING_DEPTH)
  `RBT_ASSERT(HitOrLoss, !(beat_hit_valid_q && beat_loss_valid_q), clk_i, rst_ni)
  `RBT_ASSERT(OccupancyBound, occupancy <= ptr_t'(RING_DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(NoWriteWhenFull, ring_write |-> occupancy < ptr_t'(RING_DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(HeadStep, !flush_i && !$past(flush_i) |-> state_q.head == $past(state_q.head)
                        || state_q.head == $past(state_q.head) + ptr_t'(1), clk_i, rst_ni)
  `RBT_ASSERT(TailForward, !flush_i && !$past(flush_i) |-> (state_q.tail - $past(state_q.tail)
                           ) <= $past(occupancy), clk_i, rst_ni)
  `RBT_ASSERT(WriteOnlyStarted, ring_write |-> state_q.started || first_beat, clk_i, rst_ni)
  `RBT_ASSERT(WatermarkMonotonic, state_q.started && !flush_i |-> !time_before(
                                  beat_wm_q, state_q.wm), clk_i, rst_ni)
  `RBT_ASSERT(
      HitNotBeforeWatermark,
      state_q.started && !flush_i && (beat_hit_valid_q || beat_loss_valid_q) |-> !time_before(
      beat_key_q.coarse, state_q.wm), clk_i, rst_ni)
  `RBT_ASSERT(LossSpanAheadOfClear, loss_set && state_q.started |-> bucket_before(
                                    last_bucket, fill_bucket_o + bucket_t'(CLEAR_AHEAD)), clk_i,
              rst_ni)
  `RBT_ASSERT(LossSpanForward, loss_set |-> !time_before(beat_last_q, beat_key_q.coarse), clk_i,
              rst_ni)
  `RBT_COVER(LossSpanCrossesBucket, beat_loss_valid_q && last_bucket != hit_bucket, clk_i, rst_ni)
  `RBT_ASSERT(FreedNotPastWatermark, state_q.started |-> !time_before(state_q.wm, state_q.freed),
              clk_i, rst_ni)
  `RBT_ASSERT(FreedNotPastIndex, state_q.started |-> !bucket_before(fill_bucket_o, freed_bucket),
              clk_i, rst_ni)
  `RBT_COVER(StartMidBucket, first_beat && beat_wm_q[BUCKET_SHIFT-1:0] != '0, clk_i, rst_ni)
  `RBT_ASSERT(AgeoutEntryInRing, apply_ahead && !index_error |-> apply_in_ring, clk_i, rst_ni)
  `RBT_ASSERT(ReadInRing, ring_rd_gnt_o |-> (ring_rd_ptr_i - state_q.tail) < occupancy, clk_i,
              rst_ni)
  `RBT_ASSERT_KNOWN(WriteKnown, ring_write, clk_i, rst_ni)
  `RBT_COVER(RingFullDrop, ring_drop, clk_i, rst_ni)
  `RBT_COVER(WriteWaitsRead, ring_rd_req_i && ring_write, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Ring writes in key order. The last key is forgotten a quarter turn of the count after
  // it, because the next key of a group quiet for half a turn compares as before it.
  localparam coarse_t ORDER_REACH = coarse_t'(1) << (COARSE_W - 2);
  key_t last_key_q;
  logic last_key_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_key_valid_q <= 1'b0;
    end else if (flush_i) begin
      last_key_valid_q <= 1'b0;
    end else if (ring_write) begin
      last_key_valid_q <= 1'b1;
      last_key_q       <= beat_key_q;
    end else if (coarse_t'(now_i - last_key_q.coarse) >= ORDER_REACH) begin
      last_key_valid_q <= 1'b0;
    end
  end

  `RBT_ASSERT(WriteKeyOrder,
              ring_write && last_key_valid_q |-> !time_before(beat_key_q.coarse, last_key_q.coarse
              ) && (beat_key_q.coarse != last_key_q.coarse || beat_key_q.pos >= last_key_q.pos),
              clk_i, rst_ni)

  // No age-out into the window of a request that has been waiting unchanged
  localparam int unsigned HOLD_SETTLE = 16;
  int unsigned hold_age_q;
  coarse_t     hold_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_age_q <= 0;
    end else if (!hold_valid_i || hold_start_i != hold_seen_q) begin
      hold_age_q <= 0;
    end else if (hold_age_q < HOLD_SETTLE) begin
      hold_age_q <= hold_age_q + 1;
    end
    hold_seen_q <= hold_start_i;
  end

  `RBT_ASSERT(AgeoutSparesRequest, apply_ahead && hold_age_q == HOLD_SETTLE |-> !bucket_before(
                                   bucket_of(hold_start_i), ageout_target) || time_before(
                                   hold_start_i, now_i - coarse_t'(EXPIRY_TICKS)), clk_i, rst_ni)
`endif

endmodule
