// Fine-time stage

`include "rbt_assert.svh"

module rbt_fine_time
  import rbt_pkg::*;
#(
    // cycles from a lookup request to its fine values
    parameter int unsigned LOOKUP_LATENCY = 1,
    // answer lookups from the uncalibrated table instead of the lookup port
    parameter bit          CONSTANT_TABLE = 1'b1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          flush_i,
    input  logic          hit_valid_i,
    input  logic          loss_valid_i,
    input  raw_hit_t      hit_i,
    input  coarse_t       watermark_i,
    output logic          lookup_valid_o,
    output slice_t        lookup_slice_o,
    output pos_t          lookup_lead_pos_o,
    output pos_t          lookup_trail_pos_o,
    input  fine_t         lookup_lead_fine_i,
    input  fine_t         lookup_trail_fine_i,
    // walk table selection of the hit, and the settled walk bank
    input  walk_select_t  walk_i,
    input  logic          walk_settled_i,
    output group_stream_t stream_o,
    output logic          tmr_error_o
);

  localparam int unsigned STAGES = LOOKUP_LATENCY + 1;
  localparam int unsigned SIGNED_TOT_W = TOT_W + 2;
  localparam int unsigned SPAN_W = ORPHAN_W + POS_W;

  typedef logic [SPAN_W-1:0] span_t;

  typedef struct packed {
    logic         hit_valid;
    logic         loss_valid;
    raw_hit_t     hit;
    walk_select_t walk;
    coarse_t      watermark;
  } raw_beat_t;

  raw_beat_t     [      STAGES-1:0] beat;
  fine_t                            lead_fine;
  fine_t                            trail_fine;
  group_stream_t                    stream_d;
  group_stream_t                    stream_q;
  logic signed   [SIGNED_TOT_W-1:0] tot_wide;
  span_t                            mark_last;
  span_t                            mark_span;
  logic          [        STAGES:0] settled;
  logic          [        STAGES:1] settled_mismatch;

  // Request both edges' fine values. Without calibration's tables there is no walk selection.
  assign beat[0] = '{
          hit_valid: hit_valid_i,
          loss_valid: loss_valid_i,
          hit: hit_i,
          walk: CONSTANT_TABLE ? '0 : walk_i,
          watermark: watermark_i
      };
  assign lookup_valid_o = hit_valid_i || loss_valid_i;
  assign lookup_slice_o = hit_i.slice;
  assign lookup_lead_pos_o = hit_i.key.pos;
  assign lookup_trail_pos_o = hit_i.tot_pos;

  // Delay the beat by the lookup latency, watermark included
  for (genvar s = 1; s < STAGES; s++) begin : g_delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat[s] <= '0;
      end else if (flush_i) begin
        beat[s] <= '{
            hit_valid: 1'b0,
            loss_valid: 1'b0,
            hit: '0,
            walk: '0,
            watermark: beat[s-1].watermark
        };
      end else begin
        beat[s] <= beat[s-1];
      end
    end
  end

  // Delay the settled walk bank in triplicated stages beside the beat. A single copy would let
  // one upset end a pending walk swap early. A flush gives every stage the settled bank at
  // once, because the hits behind the old one are gone.
  assign settled[0] = CONSTANT_TABLE ? 1'b0 : walk_settled_i;

  if (CONSTANT_TABLE) begin : g_no_settled
    assign settled[STAGES:1] = '0;
    assign settled_mismatch  = '0;
  end else begin : g_settled
    for (genvar s = 1; s <= STAGES; s++) begin : g_stage
      rbt_tmr_reg #(
          .WIDTH(1)
      ) u_settled (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .d_i       (flush_i ? settled[0] : settled[s-1]),
          .q_o       (settled[s]),
          .mismatch_o(settled_mismatch[s])
      );
    end
  end

  assign tmr_error_o = |settled_mismatch;

  if (CONSTANT_TABLE) begin : g_constant_table
    // Uncalibrated fine value, the centre of the tap bin
    fine_t [LOOKUP_LATENCY-1:0] lead_q;
    fine_t [LOOKUP_LATENCY-1:0] trail_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lead_q  <= '0;
        trail_q <= '0;
      end else begin
        lead_q[0]  <= {lookup_lead_pos_o, 4'd8};
        trail_q[0] <= {lookup_trail_pos_o, 4'd8};
        for (int s = 1; s < LOOKUP_LATENCY; s++) begin
          lead_q[s]  <= lead_q[s-1];
          trail_q[s] <= trail_q[s-1];
        end
      end
    end

    assign lead_fine  = lead_q[LOOKUP_LATENCY-1];
    assign trail_fine = trail_q[LOOKUP_LATENCY-1];

    // The lookup port is left for the calibration table
    logic unused_lookup;
    assign unused_lookup = ^{lookup_lead_fine_i, lookup_trail_fine_i, lookup_valid_o,
                             lookup_slice_o};
  end else begin : g_lookup_port
    assign lead_fine  = lookup_lead_fine_i;
    assign trail_fine = lookup_trail_fine_i;
  end

  // ToT from the two calibrated edge times
  assign tot_wide = $signed(
      {2'b00, beat[STAGES-1].hit.tot_coarse, {FINE_W{1'b0}}}
  ) + $signed(
      {{(SIGNED_TOT_W - FINE_W) {1'b0}}, trail_fine}
  ) - $signed(
      {{(SIGNED_TOT_W - FINE_W) {1'b0}}, lead_fine}
  );

  // A loss mark brings the low bits of its last coarse time in the ToT fields
  assign mark_last = {beat[STAGES-1].hit.tot_coarse, beat[STAGES-1].hit.tot_pos};
  assign mark_span = mark_last - span_t'(beat[STAGES-1].hit.key.coarse);

  always_comb begin
    stream_d            = '0;
    stream_d.hit_valid  = beat[STAGES-1].hit_valid;
    stream_d.loss_valid = beat[STAGES-1].loss_valid;
    stream_d.watermark  = beat[STAGES-1].watermark;
    stream_d.hit.key    = beat[STAGES-1].hit.key;
    stream_d.hit.slice  = beat[STAGES-1].hit.slice;
    stream_d.hit.kind   = beat[STAGES-1].hit.kind;
    stream_d.hit.fine   = lead_fine;
    stream_d.walk       = beat[STAGES-1].walk;
    if (beat[STAGES-1].hit_valid && beat[STAGES-1].hit.kind == KIND_PAIRED) begin
      stream_d.hit.tot = (tot_wide < 0) ? '0 : tot_wide[TOT_W-1:0];
    end
    if (beat[STAGES-1].loss_valid) begin
      stream_d.loss_span = coarse_t'(mark_span);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
    end else if (flush_i) begin
      stream_q <= '{
          hit_valid: 1'b0,
          loss_valid: 1'b0,
          hit: '0,
          loss_span: '0,
          walk: '0,
          walk_settled: 1'b0,
          watermark: stream_d.watermark
      };
    end else begin
      stream_q <= stream_d;
    end
  end

  always_comb begin
    stream_o              = stream_q;
    stream_o.walk_settled = settled[STAGES];
  end

  `RBT_ASSERT_INIT(LatencyAtLeastOne, LOOKUP_LATENCY >= 1)
  `RBT_ASSERT(
      TotInRange,
      beat[STAGES-1].hit_valid && beat[STAGES-1].hit.kind == KIND_PAIRED |-> tot_wide < (1 <<< TOT_W),
      clk_i, rst_ni)
  // Only a decreasing table loaded over APB, or an entry lost to a double-bit error, can make a
  // calibrated ToT negative. The stage then sends 0.
  if (CONSTANT_TABLE) begin : g_uncalibrated_check
    `RBT_ASSERT(
        UncalibratedTotNotNegative,
        beat[STAGES-1].hit_valid && beat[STAGES-1].hit.kind == KIND_PAIRED |-> tot_wide >= 0, clk_i,
        rst_ni)
  end
  `RBT_COVER(NegativeTotClamped,
             beat[STAGES-1].hit_valid && beat[STAGES-1].hit.kind == KIND_PAIRED && tot_wide < 0,
             clk_i, rst_ni)
  `RBT_ASSERT(StreamOneKind, !(stream_o.hit_valid && stream_o.loss_valid), clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(StreamValidKnown, {stream_o.hit_valid, stream_o.loss_valid}, clk_i, rst_ni)

endmodule
