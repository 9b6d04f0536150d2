// Hit packer

`include "rbt_assert.svh"

module rbt_packer
  import rbt_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ready_i,
    input  logic                   start_i,
    input  pack_cfg_t              cfg_i,
    input  window_t                window_i,
    input  logic                   hit_valid_i,
    input  channel_t               channel_i,
    input  hit_kind_e              kind_i,
    input  logic                   walk_i,
    input  window_t                rel_coarse_i,
    input  fine_t                  fine_i,
    input  tot_t                   tot_i,
    input  logic                   flush_i,
    output logic                   enable_o,
    output logic                   busy_o,
    output logic                   word_valid_o,
    output logic      [DATA_W-1:0] word_o,
    output logic                   tmr_error_o
);

  localparam int unsigned POSITION_W = $clog2(PACK_PAYLOAD_W);
  localparam int unsigned LENGTH_W = $clog2(PACK_RECORD_MAX + 1);
  localparam int unsigned SPAN = PACK_PAYLOAD_W - 1 + PACK_RECORD_MAX;
  localparam int unsigned TOTAL_W = $clog2(SPAN + 1);
  localparam int unsigned EXTRA_W = $clog2(WINDOW_W + 1);
  localparam int unsigned TIME_BASE = PACK_HEAD_W + FINE_W;
  localparam int unsigned TAIL_W = 2 + TOT_W;

  typedef logic [PACK_RECORD_MAX-1:0] record_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [TOTAL_W-1:0] total_t;
  typedef logic [EXTRA_W-1:0] extra_t;
  typedef logic [SPAN-1:0] span_t;

  // Settings of the event and the fill of the partial word, triplicated. An upset here would
  // shift every later record of the event under a good CRC.
  typedef struct packed {
    logic      enable;
    pack_tot_t tot_bits;
    extra_t    extra;
    logic      hit_valid;
    logic      record_valid;
    position_t fill;
  } state_t;

  typedef struct packed {
    channel_t  channel;
    hit_kind_e kind;
    logic      walk;
    window_t   rel_coarse;
    fine_t     fine;
    tot_t      tot;
  } hit_fields_t;

  state_t                            state_d;
  state_t                            state_q;
  logic                              state_mismatch;

  hit_fields_t                       hit_q;
  record_t                           record_d;
  record_t                           record_q;
  length_t                           length_d;
  length_t                           length_q;
  logic         [PACK_PAYLOAD_W-2:0] partial_d;
  logic         [PACK_PAYLOAD_W-2:0] partial_q;

  extra_t                            extra_d;
  window_t                           time_mask;
  logic                              paired;
  logic                              short_tot;
  logic         [        TAIL_W-1:0] tail;
  span_t                             span;
  total_t                            total;
  logic                              full;
  logic                              flush_now;
  packed_word_t                      word;

  // bits of window - 1, once per event
  always_comb begin
    window_t last;
    last = window_i - 1'b1;
    extra_d = '0;
    for (int unsigned i = 0; i < WINDOW_W; i++) begin
      if (last[i]) begin
        extra_d = extra_t'(i + 1);
      end
    end
  end

  // build the record of the registered hit
  assign time_mask = ~(window_t'('1) << state_q.extra);
  assign paired = hit_q.kind == KIND_PAIRED;

  // A setting of 19 or more takes the full field every time, so the record never outgrows
  // its bound and still decodes.
  assign short_tot = (state_q.tot_bits < pack_tot_t'(TOT_W)) &&
      ((hit_q.tot >> state_q.tot_bits) == '0);
  assign tail = {hit_q.tot, !short_tot, hit_q.walk};

  always_comb begin
    record_d = record_t'({
      hit_q.rel_coarse & time_mask, hit_q.fine, hit_q.kind, hit_q.channel, 1'b1
    });
    length_d = length_t'(TIME_BASE) + length_t'(state_q.extra);
    if (paired) begin
      record_d = record_d | (record_t'(tail) << (length_t'(TIME_BASE) + length_t'(state_q.extra)));
      length_d = length_d + length_t'(2) +
          (short_tot ? length_t'(state_q.tot_bits) : length_t'(TOT_W));
    end
  end

  // append the record at the fill and take out a full word
  assign span = span_t'(partial_q) | (span_t'(record_q) << state_q.fill);
  assign total = total_t'(state_q.fill) + total_t'(length_q);
  assign full = state_q.record_valid && (total >= total_t'(PACK_PAYLOAD_W));
  assign flush_now = flush_i && !state_q.hit_valid && !state_q.record_valid && (state_q.fill != '0);

  always_comb begin
    word.tag = TAG_PACKED;
    word.payload = full ? span[PACK_PAYLOAD_W-1:0] : {1'b0, partial_q};
  end

  assign word_valid_o = ready_i && (full || flush_now);
  assign word_o = word;
  assign busy_o = state_q.hit_valid || state_q.record_valid || (state_q.fill != '0);
  assign enable_o = state_q.enable;

  // advance with ready only
  always_comb begin
    state_d   = state_q;
    partial_d = partial_q;
    if (start_i) begin
      state_d.enable = cfg_i.enable;
      state_d.tot_bits = cfg_i.tot_bits;
      state_d.extra = extra_d;
    end
    if (ready_i) begin
      state_d.hit_valid = hit_valid_i && state_q.enable;
      state_d.record_valid = state_q.hit_valid;
      if (full) begin
        state_d.fill = position_t'(total - total_t'(PACK_PAYLOAD_W));
        partial_d = (PACK_PAYLOAD_W - 1)'(span >> PACK_PAYLOAD_W);
      end else if (state_q.record_valid) begin
        state_d.fill = position_t'(total);
        partial_d = span[PACK_PAYLOAD_W-2:0];
      end else if (flush_now) begin
        state_d.fill = '0;
        partial_d = '0;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(state_t)),
      .RESET_VALUE('0)
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(state_mismatch)
  );

  assign tmr_error_o = state_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      partial_q <= partial_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_i && hit_valid_i) begin
      hit_q <= '{
          channel: channel_i,
          kind: kind_i,
          walk: walk_i,
          rel_coarse: rel_coarse_i,
          fine: fine_i,
          tot: tot_i
      };
    end
    if (ready_i && state_q.hit_valid) begin
      record_q <= record_d;
      length_q <= length_d;
    end
  end

  // assertions
  `RBT_ASSERT(FillBelowWord, state_q.fill < position_t'(PACK_PAYLOAD_W), clk_i, rst_ni)
  `RBT_ASSERT(PartialAboveFillZero, (partial_q >> state_q.fill) == '0, clk_i, rst_ni)
  `RBT_ASSERT(
      RecordFits,
      state_q.record_valid |-> length_q <= length_t'(PACK_RECORD_MAX) && (record_q >> length_q) == '0,
      clk_i, rst_ni)
  `RBT_ASSERT(NoWordUnpacked, word_valid_o |-> state_q.enable, clk_i, rst_ni)
  `RBT_ASSERT(WordOnlyReady, word_valid_o |-> ready_i, clk_i, rst_ni)
  `RBT_ASSERT(StartIdle, start_i |-> !busy_o, clk_i, rst_ni)
  `RBT_ASSERT(HitOnlyReady, hit_valid_i |-> ready_i && state_q.enable, clk_i, rst_ni)
  `RBT_ASSERT(HitTimeInWindow, state_q.hit_valid |-> (hit_q.rel_coarse & ~time_mask) == '0, clk_i,
              rst_ni)
  `RBT_ASSERT(
      TotBitsInRange,
      state_q.hit_valid |-> state_q.tot_bits inside {[pack_tot_t'(PACK_TOT_MIN) : pack_tot_t'(PACK_TOT_MAX)]},
      clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(WordValidKnown, word_valid_o, clk_i, rst_ni)
  `RBT_COVER(RecordLeading, ready_i && state_q.hit_valid && hit_q.kind == KIND_LEADING, clk_i,
             rst_ni)
  `RBT_COVER(RecordTrailing, ready_i && state_q.hit_valid && hit_q.kind == KIND_TRAILING, clk_i,
             rst_ni)
  `RBT_COVER(RecordOrphan, ready_i && state_q.hit_valid && hit_q.kind == KIND_ORPHAN, clk_i, rst_ni)
  `RBT_COVER(RecordPairedShort, ready_i && state_q.hit_valid && paired && short_tot, clk_i, rst_ni)
  `RBT_COVER(RecordPairedFull, ready_i && state_q.hit_valid && paired && !short_tot, clk_i, rst_ni)
  `RBT_COVER(RecordCrossesWord, ready_i && full && total > total_t'(PACK_PAYLOAD_W), clk_i, rst_ni)
  `RBT_COVER(RecordEndsWord, ready_i && full && total == total_t'(PACK_PAYLOAD_W), clk_i, rst_ni)
  `RBT_COVER(PartialFlushed, ready_i && flush_now, clk_i, rst_ni)
  `RBT_COVER(StalledWithRecord, !ready_i && state_q.record_valid, clk_i, rst_ni)

endmodule
