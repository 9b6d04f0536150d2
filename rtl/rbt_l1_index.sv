// Level-1 time index

`include "rbt_assert.svh"

module rbt_l1_index
  import rbt_pkg::*;
#(
    parameter int unsigned SEGMENT_DEPTH = 32,
    // buckets cleared this far ahead of the fill point have left the index long ago
    parameter int unsigned CLEAR_AHEAD   = INDEX_DEPTH / 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    // fill start and segments from the write side
    input  logic                       start_i,
    input  bucket_t                    start_bucket_i,
    input  logic                       segment_push_i,
    input  bucket_t                    segment_end_i,
    input  logic    [   RING_ADDR_W:0] segment_ptr_i,
    output bucket_t                    fill_bucket_o,
    output logic                       clear_valid_o,
    output logic    [INDEX_ADDR_W-1:0] clear_index_o,
    // read requests
    input  logic                       engine_req_i,
    input  logic    [INDEX_ADDR_W-1:0] engine_index_i,
    output logic                       engine_gnt_o,
    input  logic                       ageout_req_i,
    input  logic    [INDEX_ADDR_W-1:0] ageout_index_i,
    output logic                       ageout_gnt_o,
    // read result, two cycles after the grant
    output logic                       rd_valid_o,
    output logic                       rd_ageout_o,
    output logic    [   RING_ADDR_W:0] rd_ptr_o,
    output logic                       rd_uncorrectable_o,
    output logic                       ecc_corrected_o,
    output logic                       ecc_uncorrectable_o,
    output logic                       tmr_error_o
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  localparam int unsigned CODE_W = PTR_W + secded_check_w(PTR_W);
  localparam int unsigned SEGMENT_W = BUCKET_W + PTR_W;

  typedef struct packed {
    bucket_t          last;
    logic [PTR_W-1:0] ptr;
  } segment_t;

  typedef struct packed {
    logic    active;
    bucket_t fill;
  } fill_state_t;

  segment_t                                  segment_in;
  segment_t                                  segment_head;
  logic                                      segment_full;
  logic                                      segment_empty;
  logic                                      segment_pop;
  logic                                      segment_tmr_error;
  // The segment queue never fills under the stream's ordering rules, so its level is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(SEGMENT_DEPTH+1)-1:0] segment_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  fill_state_t                               fill_d;
  fill_state_t                               fill_q;
  logic                                      fill_mismatch;
  logic                                      filling;
  /* verilator lint_off UNUSEDSIGNAL */
  bucket_t                                   clear_bucket;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                      ram_req;
  logic                                      ram_we;
  logic        [           INDEX_ADDR_W-1:0] ram_addr;
  logic        [                 CODE_W-1:0] ram_wdata;
  logic        [                 CODE_W-1:0] ram_rdata;

  logic                                      issued_q;
  logic                                      issued_ageout_q;
  logic        [                  PTR_W-1:0] decoded_ptr;
  logic                                      decoded_corrected;
  logic                                      decoded_uncorrectable;

  // Segment queue
  assign segment_in = '{last: segment_end_i, ptr: segment_ptr_i};

  rbt_fifo #(
      .WIDTH(SEGMENT_W),
      .DEPTH(SEGMENT_DEPTH)
  ) u_segments (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .push_i     (segment_push_i && !flush_i),
      .wdata_i    (segment_in),
      .full_o     (segment_full),
      .pop_i      (segment_pop),
      .rdata_o    (segment_head),
      .empty_o    (segment_empty),
      .fill_o     (segment_fill),
      .tmr_error_o(segment_tmr_error)
  );

  // Fill one bucket per cycle from the oldest segment
  assign filling = fill_q.active && !segment_empty && !flush_i;
  assign segment_pop = filling && (fill_q.fill == segment_head.last);

  always_comb begin
    fill_d = fill_q;
    if (flush_i) begin
      fill_d = '0;
    end else if (start_i) begin
      fill_d.active = 1'b1;
      fill_d.fill   = start_bucket_i;
    end else if (filling) begin
      fill_d.fill = fill_q.fill + bucket_t'(1);
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(fill_state_t)),
      .RESET_VALUE('0)
  ) u_fill_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fill_d),
      .q_o       (fill_q),
      .mismatch_o(fill_mismatch)
  );

  assign fill_bucket_o = fill_q.fill;
  assign clear_valid_o = filling;
  assign clear_bucket  = fill_q.fill + bucket_t'(CLEAR_AHEAD);
  assign clear_index_o = clear_bucket[INDEX_ADDR_W-1:0];

  // Arbitrate the port: fill, then engine, then age-out
  assign engine_gnt_o  = engine_req_i && !filling;
  assign ageout_gnt_o  = ageout_req_i && !filling && !engine_req_i;

  always_comb begin
    ram_req = filling || engine_req_i || ageout_req_i;
    ram_we = filling;
    ram_addr = filling ? fill_q.fill[INDEX_ADDR_W-1:0] :
               engine_req_i ? engine_index_i : ageout_index_i;
  end

  rbt_secded_enc #(
      .DATA_W(PTR_W)
  ) u_enc (
      .data_i(segment_head.ptr),
      .code_o(ram_wdata)
  );

  rbt_ram_1p #(
      .DEPTH(INDEX_DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Decode the read data and register it
  rbt_secded_dec #(
      .DATA_W(PTR_W)
  ) u_dec (
      .code_i         (ram_rdata),
      .data_o         (decoded_ptr),
      .corrected_o    (decoded_corrected),
      .uncorrectable_o(decoded_uncorrectable)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q            <= 1'b0;
      issued_ageout_q     <= 1'b0;
      rd_valid_o          <= 1'b0;
      rd_ageout_o         <= 1'b0;
      ecc_corrected_o     <= 1'b0;
      ecc_uncorrectable_o <= 1'b0;
    end else begin
      issued_q            <= ram_req && !ram_we;
      issued_ageout_q     <= ageout_gnt_o;
      rd_valid_o          <= issued_q;
      rd_ageout_o         <= issued_ageout_q;
      ecc_corrected_o     <= issued_q && decoded_corrected;
      ecc_uncorrectable_o <= issued_q && decoded_uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_ptr_o           <= decoded_ptr;
    rd_uncorrectable_o <= decoded_uncorrectable;
  end

  assign tmr_error_o = fill_mismatch || segment_tmr_error;

  // Assertions
  `RBT_ASSERT_INIT(IndexDepthPow2, (1 << INDEX_ADDR_W) == INDEX_DEPTH)
  `RBT_ASSERT_INIT(IndexWithinBuckets, INDEX_ADDR_W <= BUCKET_W)
  `RBT_ASSERT(SegmentNoOverflow, segment_push_i && !flush_i |-> !segment_full, clk_i, rst_ni)
  `RBT_ASSERT(SegmentOnlyWhenActive, segment_push_i && !flush_i |-> fill_q.active || start_i,
              clk_i, rst_ni)
  `RBT_ASSERT(FillWithinSegment,
              filling |-> (segment_head.last - fill_q.fill) < bucket_t'(INDEX_DEPTH - CLEAR_AHEAD),
              clk_i, rst_ni)
  `RBT_ASSERT(OneReadGrant, !(engine_gnt_o && ageout_gnt_o), clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ResultKnown, rd_valid_o, clk_i, rst_ni)

endmodule
