// Event CRC insertion

`include "rbt_assert.svh"

module rbt_builder_crc
  import rbt_pkg::*;
#(
    parameter int unsigned CRC_LATENCY = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic              first_i,
    input  logic              last_i,
    output logic              valid_o,
    output logic [DATA_W-1:0] data_o,
    output logic              last_o
);

  logic [CRC_LATENCY-1:0] valid_q;
  logic [CRC_LATENCY-1:0] last_q;
  logic [     DATA_W-1:0] data_q      [CRC_LATENCY];
  logic                   crc_valid;
  logic [      CRC_W-1:0] crc;
  logic                   out_valid_q;
  logic [     DATA_W-1:0] out_data_q;
  logic                   out_last_q;

  rbt_crc32 u_crc (
      .clk_i,
      .rst_ni,
      .valid_i,
      .first_i,
      .last_i,
      .data_i,
      .crc_valid_o(crc_valid),
      .crc_o(crc)
  );

  // delay words to meet their CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[CRC_LATENCY-2:0], valid_i};
      out_valid_q <= valid_q[CRC_LATENCY-1];
    end
  end

  always_ff @(posedge clk_i) begin
    last_q <= {last_q[CRC_LATENCY-2:0], last_i};
    data_q[0] <= data_i;
    for (int unsigned i = 1; i < CRC_LATENCY; i++) begin
      data_q[i] <= data_q[i-1];
    end
  end

  // fill the trailer's CRC field
  always_ff @(posedge clk_i) begin
    out_last_q <= last_q[CRC_LATENCY-1];
    out_data_q <= data_q[CRC_LATENCY-1];
    if (last_q[CRC_LATENCY-1]) begin
      out_data_q[CRC_W-1:0] <= crc;
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;
  assign last_o  = out_last_q && out_valid_q;

  `RBT_ASSERT(CrcAligned, crc_valid == (valid_q[CRC_LATENCY-1] && last_q[CRC_LATENCY-1]), clk_i,
              rst_ni)
  `RBT_ASSERT(TrailerCrcZero, valid_i && last_i |-> data_i[CRC_W-1:0] == '0, clk_i, rst_ni)

endmodule
