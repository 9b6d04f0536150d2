// Time-walk correction unit of a group

`include "rbt_assert.svh"

module rbt_walk
  import rbt_pkg::*;
#(
    // beats that can still arrive once ready_o is low, counting the cycle it falls
    parameter int unsigned SKID = CALIB_LOOKUP_LATENCY + 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    // hit stream from calibration and to the level-1 buffer
    input  group_stream_t                      stream_i,
    output logic                               ready_o,
    output walk_stream_t                       stream_o,
    // newest bank and valid tables of calibration's copies, swap request and swap
    input  logic                               bank_i,
    input  logic          [GROUP_CHANNELS-1:0] valid_i,
    input  logic                               swap_request_i,
    output logic                               swap_ready_o,
    input  logic                               swap_i,
    output logic          [GROUP_CHANNELS-1:0] loaded_o,
    // table window
    input  walk_access_t                       access_i,
    output walk_answer_t                       answer_o,
    // state and counter pulses
    output walk_state_t                        state_o,
    output logic                               swap_requested_o,
    output logic                               swap_o,
    output logic                               ecc_corrected_o,
    output logic                               ecc_uncorrectable_o,
    output logic          [GROUP_CHANNELS-1:0] loss_o,
    output logic                               tmr_error_o
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_FILL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FRAC_W = WALK_SHIFT_MAX;
  localparam int unsigned PRODUCT_W = WALK_SLOPE_W + FRAC_W;
  localparam int unsigned SUM_W = WALK_OFFSET_W + 2;
  localparam int unsigned ECC_CARRY_W = 3;
  localparam int unsigned ECC_CARRY_MAX = (1 << ECC_CARRY_W) - 1;

  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [ECC_CARRY_W-1:0] ecc_carry_t;
  typedef logic [ECC_CARRY_W:0] ecc_total_t;

  // settled bank of the newest beat, and the queued beats at the head that still carry the
  // other bank
  typedef struct packed {
    logic                    bank;
    logic [QUEUE_FILL_W-1:0] older;
  } settled_t;

  // beat while its entry is read
  typedef struct packed {
    group_stream_t beat;
    logic          walk;
    walk_shift_t   shift;
    frac_t         frac;
    walk_corr_t    limit;
  } read_stage_t;

  // beat with its entry
  typedef struct packed {
    group_stream_t beat;
    logic          walk;
    walk_shift_t   shift;
    frac_t         frac;
    walk_corr_t    limit;
    walk_entry_t   entry;
  } entry_stage_t;

  // beat with the product of slope and position
  typedef struct packed {
    group_stream_t            beat;
    logic                     walk;
    walk_shift_t              shift;
    walk_corr_t               limit;
    logic [WALK_OFFSET_W-1:0] offset;
    product_t                 product;
  } product_stage_t;

  group_stream_t                     head;
  logic                              queue_empty;
  logic           [QUEUE_FILL_W-1:0] queue_fill;
  logic                              queue_full;
  logic                              queue_push;
  logic                              queue_pop;
  logic                              queue_tmr_error;
  coarse_t                           watermark_q;
  settled_t                          settled_d;
  settled_t                          settled_q;
  logic                              settled_mismatch;
  logic                              head_settled;

  coarse_t                           floor_distance;
  walk_corr_t                        limit;

  group_stream_t                     select_d;
  group_stream_t                     select_q;
  logic                              select_settled_d;
  logic                              select_settled;
  logic                              select_settled_mismatch;
  logic                              settled_tmr_error;
  read_stage_t                       read_d;
  read_stage_t                       read_q;
  entry_stage_t                      entry_q;
  product_stage_t                    product_q;
  walk_stream_t                      out_d;
  walk_stream_t                      out_q;

  logic                              stall;
  logic                              lookup_valid;
  logic                              lookup_gnt;
  walk_segment_t                     segment;
  frac_t                             frac;
  logic                              past_last;
  walk_entry_t                       entry;
  logic                              entry_uncorrectable;
  logic                              drop;
  product_t                          product;
  product_t                          scaled;
  sum_t                              sum;
  walk_corr_t                        clamped;

  logic           [             1:0] table_corrected;
  logic           [             1:0] table_uncorrectable;
  logic                              table_tmr_error;
  ecc_carry_t                        corrected_carry_q;
  ecc_carry_t                        uncorrectable_carry_q;
  ecc_total_t                        corrected_total;
  ecc_total_t                        uncorrectable_total;

  // Queue hits and loss marks. Empty beats are not queued, so their watermark is taken up
  // once the queue is empty. A flush empties every stage and loads each with the newest
  // watermark, so the unit adds one register, not its latency, to the group's flush tail.
  assign queue_push = (stream_i.hit_valid || stream_i.loss_valid) && !flush_i;
  assign queue_pop = !stall && !queue_empty && !flush_i;
  assign ready_o = queue_fill <= QUEUE_FILL_W'(QUEUE_DEPTH - SKID);

  rbt_fifo #(
      .WIDTH($bits(group_stream_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .push_i     (queue_push),
      .wdata_i    (stream_i),
      .full_o     (queue_full),
      .pop_i      (queue_pop),
      .rdata_o    (head),
      .empty_o    (queue_empty),
      .fill_o     (queue_fill),
      .tmr_error_o(queue_tmr_error)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else begin
      watermark_q <= stream_i.watermark;
    end
  end

  // Keep the settled bank like the watermark, and count the queued beats that were pushed
  // before it last changed. These carry the other bank, because a swap waits until every hit
  // of the one before has been looked up. The queue holds no copy of the bank, so that one
  // upset cannot end a pending swap early. A flush settles the newest bank, because the beats
  // still on their way from calibration may bring an older one.
  always_comb begin
    settled_d.bank  = stream_i.walk_settled;
    settled_d.older = settled_q.older - QUEUE_FILL_W'(queue_pop && settled_q.older != '0);
    if (flush_i) begin
      settled_d.bank  = bank_i;
      settled_d.older = '0;
    end else if (stream_i.walk_settled != settled_q.bank) begin
      settled_d.older = queue_fill - QUEUE_FILL_W'(queue_pop);
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(settled_t))
  ) u_settled (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (settled_d),
      .q_o       (settled_q),
      .mismatch_o(settled_mismatch)
  );

  assign head_settled = (settled_q.older != '0) ? !settled_q.bank : settled_q.bank;

  // Tables, with the bank the hit being looked up settles
  rbt_walk_table u_table (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .flush_i              (flush_i),
      .settled_bank_i       (select_settled),
      .lookup_valid_i       (lookup_valid),
      .lookup_bank_i        (select_q.walk.bank),
      .lookup_addr_i        ({select_q.hit.slice, segment}),
      .lookup_gnt_o         (lookup_gnt),
      .entry_o              (entry),
      .entry_uncorrectable_o(entry_uncorrectable),
      .newest_valid_i       (valid_i),
      .newest_bank_i        (bank_i),
      .swap_request_i       (swap_request_i),
      .swap_ready_o         (swap_ready_o),
      .swap_i               (swap_i),
      .loaded_o             (loaded_o),
      .access_i             (access_i),
      .answer_o             (answer_o),
      .state_o              (state_o),
      .swap_requested_o     (swap_requested_o),
      .swap_o               (swap_o),
      .ecc_corrected_o      (table_corrected),
      .ecc_uncorrectable_o  (table_uncorrectable),
      .tmr_error_o          (table_tmr_error)
  );

  // Take the queue head with the walk state calibration selected for it. Its settled bank is
  // held apart in triplicated form.
  always_comb begin
    select_d = select_q;
    select_settled_d = select_settled;
    if (flush_i) begin
      select_d = '0;
      select_d.watermark = stream_i.watermark;
      select_settled_d = bank_i;
    end else if (!stall) begin
      select_d = '0;
      if (queue_empty) begin
        select_d.watermark = watermark_q;
        select_settled_d   = settled_q.bank;
      end else begin
        select_d = head;
        select_d.walk_settled = 1'b0;
        select_settled_d = head_settled;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_select_settled (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (select_settled_d),
      .q_o       (select_settled),
      .mismatch_o(select_settled_mismatch)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= select_d;
    end
  end

  // Find the segment and the position in it. A ToT past the last segment takes the end of the
  // last one.
  always_comb begin
    logic  [TOT_W-1:0] above;
    frac_t             mask;
    above = select_q.hit.tot >> select_q.walk.shift;
    mask = ~(frac_t'('1) << select_q.walk.shift);
    past_last = above >= TOT_W'(WALK_SEGMENTS);
    if (past_last) begin
      segment = walk_segment_t'(WALK_SEGMENTS - 1);
      frac = mask;
    end else begin
      segment = walk_segment_t'(above);
      frac = frac_t'(select_q.hit.tot) & mask;
    end
  end

  // Limit the correction of a hit keyed less than WALK_REACH after the last begin-of-spill,
  // so that it never moves to before the spill's start
  assign floor_distance = select_q.hit.key.coarse - select_q.walk.floor_time;

  always_comb begin
    limit = walk_corr_t'(WALK_CORR_MAX);
    if (select_q.walk.floor && floor_distance < coarse_t'(WALK_REACH)) begin
      limit = {floor_distance[WALK_CORR_W-FINE_W-1:0], select_q.hit.fine};
    end
  end

  // Read the entry, holding the beat while the bank port is taken
  assign lookup_valid = select_q.walk.walk;
  assign stall = lookup_valid && !lookup_gnt;

  always_comb begin
    read_d = '{
        beat: select_q,
        walk: select_q.walk.walk,
        shift: select_q.walk.shift,
        frac: frac,
        limit: limit
    };
    if (flush_i || stall) begin
      read_d = '0;
      read_d.beat.watermark = flush_i ? stream_i.watermark : read_q.beat.watermark;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= read_d;
    end
  end

  // Replace a hit whose entry cannot be read by a loss mark at its raw key
  assign drop = read_q.walk && entry_uncorrectable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (flush_i) begin
      entry_q <= '0;
      entry_q.beat.watermark <= stream_i.watermark;
    end else begin
      entry_q <= '{
          beat: read_q.beat,
          walk: read_q.walk && !drop,
          shift: read_q.shift,
          frac: read_q.frac,
          limit: read_q.limit,
          entry: entry
      };
      if (drop) begin
        entry_q.beat.hit_valid  <= 1'b0;
        entry_q.beat.loss_valid <= 1'b1;
        entry_q.beat.loss_span  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_o <= '0;
    end else begin
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        loss_o[s] <= drop && !flush_i && read_q.beat.hit.slice == slice_t'(s);
      end
    end
  end

  // Multiply the slope by the position in the segment
  assign product = product_t'(entry_q.entry.slope) * product_t'({1'b0, entry_q.frac});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else if (flush_i) begin
      product_q <= '0;
      product_q.beat.watermark <= stream_i.watermark;
    end else begin
      product_q <= '{
          beat: entry_q.beat,
          walk: entry_q.walk,
          shift: entry_q.shift,
          limit: entry_q.limit,
          offset: entry_q.entry.offset,
          product: product
      };
    end
  end

  // Scale, add the offset, clamp to the table range and to the spill's start
  assign scaled = product_q.product >>> product_q.shift;
  assign sum = $signed({2'b00, product_q.offset}) + sum_t'(scaled);

  always_comb begin
    if (sum < 0) begin
      clamped = '0;
    end else if (sum > sum_t'(WALK_CORR_MAX)) begin
      clamped = walk_corr_t'(WALK_CORR_MAX);
    end else begin
      clamped = walk_corr_t'(sum);
    end
    if (clamped > product_q.limit) clamped = product_q.limit;
  end

  always_comb begin
    out_d = '{
        hit_valid: product_q.beat.hit_valid,
        loss_valid: product_q.beat.loss_valid,
        hit: '{hit: product_q.beat.hit, walk: product_q.walk, correction: '0},
        loss_span: product_q.beat.loss_span,
        watermark: product_q.beat.watermark
    };
    if (product_q.walk) out_d.hit.correction = clamped;
    if (flush_i) begin
      out_d.hit_valid  = 1'b0;
      out_d.loss_valid = 1'b0;
      out_d.hit        = '0;
      out_d.loss_span  = '0;
      out_d.watermark  = stream_i.watermark;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  assign stream_o = out_q;

  assign settled_tmr_error = settled_mismatch || select_settled_mismatch;

  // Count up to two ECC events a cycle, one per cycle out, and carry the rest
  assign corrected_total = ecc_total_t'(corrected_carry_q) + ecc_total_t'(table_corrected);
  assign uncorrectable_total = ecc_total_t'(uncorrectable_carry_q) +
      ecc_total_t'(table_uncorrectable);

  function automatic ecc_carry_t carry_of(ecc_total_t total);
    ecc_carry_t carry;
    carry = '0;
    if (total > ecc_total_t'(ECC_CARRY_MAX) + ecc_total_t'(1)) begin
      carry = ecc_carry_t'(ECC_CARRY_MAX);
    end else if (total != '0) begin
      carry = ecc_carry_t'(total - ecc_total_t'(1));
    end
    return carry;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_carry_q     <= '0;
      uncorrectable_carry_q <= '0;
      ecc_corrected_o       <= 1'b0;
      ecc_uncorrectable_o   <= 1'b0;
      tmr_error_o           <= 1'b0;
    end else begin
      corrected_carry_q     <= carry_of(corrected_total);
      uncorrectable_carry_q <= carry_of(uncorrectable_total);
      ecc_corrected_o       <= corrected_total != '0;
      ecc_uncorrectable_o   <= uncorrectable_total != '0;
      tmr_error_o           <= queue_tmr_error || table_tmr_error || settled_tmr_error;
    end
  end

  `RBT_ASSERT_INIT(SkidFitsQueue, SKID >= 1 && SKID < QUEUE_DEPTH)
  `RBT_ASSERT(QueueNeverOverflows, !(queue_push && queue_full), clk_i, rst_ni)
  `RBT_ASSERT(
      ScaledInSlopeRange,
      product_q.walk |-> scaled >= -(1 <<< (WALK_SLOPE_W - 1)) && scaled < (1 <<< (WALK_SLOPE_W - 1)),
      clk_i, rst_ni)
  `RBT_ASSERT(MarkOnlyOnHits,
              stream_o.hit.walk |-> stream_o.hit_valid && stream_o.hit.hit.kind == KIND_PAIRED,
              clk_i, rst_ni)
  `RBT_ASSERT(CorrectionOnlyWithMark, !stream_o.hit.walk |-> stream_o.hit.correction == '0, clk_i,
              rst_ni)
  `RBT_ASSERT(StreamOneKind, !(stream_o.hit_valid && stream_o.loss_valid), clk_i, rst_ni)
  `RBT_ASSERT(
      BankSettledOrNewest,
      select_q.walk.walk |-> select_q.walk.bank == select_settled || select_q.walk.bank == bank_i,
      clk_i, rst_ni)
  `RBT_ASSERT(HeadSettledAsSent, !queue_empty |-> head_settled == head.walk_settled, clk_i, rst_ni)
  `RBT_ASSERT(OlderBeatsQueued, settled_q.older <= queue_fill, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ReadyKnown, ready_o, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(StreamValidKnown, {stream_o.hit_valid, stream_o.loss_valid}, clk_i, rst_ni)
  `RBT_COVER(QueueBacksUp, !ready_o, clk_i, rst_ni)
  `RBT_COVER(BeatInSkid, !ready_o && queue_push, clk_i, rst_ni)
  `RBT_COVER(LookupStalled, stall, clk_i, rst_ni)
  `RBT_COVER(HitDropped, drop, clk_i, rst_ni)
  `RBT_COVER(SegmentPastLast, select_q.walk.walk && past_last, clk_i, rst_ni)
  `RBT_COVER(CorrectionClampedLow, product_q.walk && sum < 0, clk_i, rst_ni)
  `RBT_COVER(CorrectionClampedHigh, product_q.walk && sum > sum_t'(WALK_CORR_MAX), clk_i, rst_ni)
  `RBT_COVER(
      CorrectionAtFloor,
      product_q.walk && clamped == product_q.limit && product_q.limit != walk_corr_t'(WALK_CORR_MAX),
      clk_i, rst_ni)

endmodule
