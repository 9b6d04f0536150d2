// One RAM macro of a given shape

`include "rbt_assert.svh"

module rbt_ram_macro #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 39
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // Pick the platform macro by shape
  if (DEPTH == 2048 && WIDTH == 39) begin : gen_macro
    fakeram7_2048x39 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : gen_macro
    fakeram7_256x32 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : gen_macro
    fakeram7_256x34 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : gen_macro
    fakeram7_256x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 128 && WIDTH == 64) begin : gen_macro
    fakeram7_128x64 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 21) begin : gen_macro
    fakeram7_64x21 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : gen_macro
    fakeram7_64x25 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : gen_macro
    fakeram7_64x28 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : gen_macro
    fakeram7_64x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : gen_macro
    fakeram_256x128 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : gen_macro
    fakeram_256x64 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 512 && WIDTH == 8) begin : gen_macro
    fakeram_512x8 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : gen_macro
    fakeram_32x46 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 20) begin : gen_macro
    fakeram_64x20 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : gen_macro
    fakeram_64x22 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : gen_unsupported
    $error("rbt_ram_macro: no platform macro is %0d x %0d", DEPTH, WIDTH);
  end

  `RBT_ASSERT(AccessKnown, ce_i !== 1'b1 || !$isunknown({we_i, addr_i}), clk_i, 1'b1)

`ifndef SYNTHESIS
  // Flip one stored bit of the macro model
  task automatic flip(input int unsigned addr, input int unsigned bit_index);
    gen_macro.u_ram.flip(addr, bit_index);
  endtask
`endif

endmodule
