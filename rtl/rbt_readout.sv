// Readout FIFO and AXI4-Stream master

`include "rbt_assert.svh"

module rbt_readout
  import rbt_pkg::*;
#(
    parameter int unsigned DEPTH = READOUT_FIFO_DEPTH,
    parameter int unsigned SLACK = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic  [DATA_W-1:0] in_data_i,
    input  logic               in_last_i,
    output logic               ready_o,
    output logic  [DATA_W-1:0] m_axis_tdata_o,
    output logic               m_axis_tvalid_o,
    input  logic               m_axis_tready_i,
    output logic               m_axis_tlast_o,
    output fill_t              fill_o,
    output logic               count_ecc_corrected_o,
    output logic               count_ecc_uncorrectable_o,
    output logic               tmr_error_o
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned BankDepth = DEPTH / 2;
  localparam int unsigned WordW = DATA_W + 1;
  localparam int unsigned CodeW = WordW + secded_check_w(WordW);
  localparam int unsigned SkidDepth = 8;
  localparam int unsigned SkidFillW = $clog2(SkidDepth + 1);

  typedef logic [AddrW:0] pointer_t;

  typedef struct packed {
    pointer_t write;
    pointer_t read;
  } pointers_t;

  localparam pointers_t POINTERS_RESET = '0;

  pointers_t                 pointers_d;
  pointers_t                 pointers_q;
  pointer_t                  held;
  logic                      read_issue;
  logic      [    CodeW-1:0] write_code;
  logic      [          1:0] bank_req;
  logic      [          1:0] bank_we;
  logic      [    AddrW-2:0] bank_addr          [2];
  logic      [    CodeW-1:0] bank_rdata         [2];
  logic                      issue_q;
  logic                      issue_bank_q;
  logic                      code_valid_q;
  logic      [    CodeW-1:0] code_q;
  logic      [    WordW-1:0] decoded;
  logic                      single_error;
  logic                      double_error;
  logic                      decoded_valid_q;
  logic      [    WordW-1:0] decoded_q;
  logic                      corrected_q;
  logic                      uncorrectable_q;
  logic      [SkidFillW-1:0] skid_fill;
  logic                      skid_full;
  logic                      skid_empty;
  logic                      skid_pop;
  logic      [    WordW-1:0] skid_head;
  logic                      skid_tmr_error;
  logic      [          2:0] in_flight;
  logic                      out_load;
  logic                      out_valid_q;
  logic      [    WordW-1:0] out_q;
  logic                      ready_q;
  fill_t                     fill_q;
  logic                      pointers_tmr_error;

  // words held in the RAM banks
  assign held = pointers_q.write - pointers_q.read;
  assign in_flight = 3'(issue_q) + 3'(code_valid_q) + 3'(decoded_valid_q);

  // Writes never wait, so a read that meets a write on its bank waits one cycle. After one
  // such wait the two pointers sit on different banks and both run every cycle.
  assign read_issue = (held != '0)
      && ((SkidFillW + 1)'(skid_fill) + (SkidFillW + 1)'(in_flight) < (SkidFillW + 1)'(SkidDepth))
      && !(in_valid_i && (pointers_q.write[0] == pointers_q.read[0]));

  always_comb begin
    pointers_d = pointers_q;
    if (in_valid_i) begin
      pointers_d.write = pointers_q.write + 1'b1;
    end
    if (read_issue) begin
      pointers_d.read = pointers_q.read + 1'b1;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(pointers_t)),
      .RESET_VALUE(POINTERS_RESET)
  ) u_pointers (
      .clk_i,
      .rst_ni,
      .d_i(pointers_d),
      .q_o(pointers_q),
      .mismatch_o(pointers_tmr_error)
  );

  // encode and store
  rbt_secded_enc #(
      .DATA_W(WordW)
  ) u_encode (
      .data_i({in_last_i, in_data_i}),
      .code_o(write_code)
  );

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic write_here;
    logic read_here;

    assign write_here = in_valid_i && (pointers_q.write[0] == 1'(b));
    assign read_here = read_issue && (pointers_q.read[0] == 1'(b));
    assign bank_req[b] = write_here || read_here;
    assign bank_we[b] = write_here;
    assign bank_addr[b] = write_here ? pointers_q.write[AddrW-1:1] : pointers_q.read[AddrW-1:1];

    rbt_ram_1p #(
        .DEPTH(BankDepth),
        .WIDTH(CodeW)
    ) u_ram (
        .clk_i,
        .req_i(bank_req[b]),
        .we_i(bank_we[b]),
        .addr_i(bank_addr[b]),
        .wdata_i(write_code),
        .rdata_o(bank_rdata[b])
    );
  end

  // register read data, then decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      code_valid_q <= 1'b0;
      decoded_valid_q <= 1'b0;
      corrected_q <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      issue_q <= read_issue;
      code_valid_q <= issue_q;
      decoded_valid_q <= code_valid_q;
      corrected_q <= code_valid_q && single_error;
      uncorrectable_q <= code_valid_q && double_error;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_bank_q <= pointers_q.read[0];
    if (issue_q) begin
      code_q <= bank_rdata[issue_bank_q];
    end
    if (code_valid_q) begin
      decoded_q <= decoded;
    end
  end

  rbt_secded_dec #(
      .DATA_W(WordW)
  ) u_decode (
      .code_i(code_q),
      .data_o(decoded),
      .corrected_o(single_error),
      .uncorrectable_o(double_error)
  );

  assign count_ecc_corrected_o = corrected_q;
  assign count_ecc_uncorrectable_o = uncorrectable_q;

  // skid buffer sized for the reads in flight
  rbt_fifo #(
      .WIDTH(WordW),
      .DEPTH(SkidDepth)
  ) u_skid (
      .clk_i,
      .rst_ni,
      .clear_i(1'b0),
      .push_i(decoded_valid_q),
      .wdata_i(decoded_q),
      .full_o(skid_full),
      .pop_i(skid_pop),
      .rdata_o(skid_head),
      .empty_o(skid_empty),
      .fill_o(skid_fill),
      .tmr_error_o(skid_tmr_error)
  );

  // AXI4-Stream output register
  assign out_load = !out_valid_q || m_axis_tready_i;
  assign skid_pop = out_load && !skid_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= !skid_empty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop) begin
      out_q <= skid_head;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_q[DATA_W-1:0];
  assign m_axis_tlast_o  = out_q[DATA_W] && out_valid_q;

  // fill for busy and room for the builder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      fill_q  <= '0;
    end else begin
      ready_q <= held <= pointer_t'(DEPTH - SLACK);
      fill_q  <= fill_t'(held) + fill_t'(in_flight) + fill_t'(skid_fill) + fill_t'(out_valid_q);
    end
  end

  assign ready_o = ready_q;
  assign fill_o = fill_q;
  assign tmr_error_o = pointers_tmr_error || skid_tmr_error;

  // assertions
  `RBT_ASSERT_INIT(DepthEven, (DEPTH % 2 == 0) && (DEPTH > SLACK))
  `RBT_ASSERT(NoOverflow, in_valid_i |-> held < pointer_t'(DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(SkidNeverFull, decoded_valid_q |-> !skid_full, clk_i, rst_ni)
  `RBT_ASSERT(HeldUntilReady, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                              (m_axis_tdata_o) && $stable(m_axis_tlast_o), clk_i, rst_ni)
  `RBT_ASSERT(HeldBounded, held <= pointer_t'(DEPTH), clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(TvalidKnown, m_axis_tvalid_o, clk_i, rst_ni)
  `RBT_COVER(BankConflict, in_valid_i && held != '0 && !read_issue, clk_i, rst_ni)

endmodule
