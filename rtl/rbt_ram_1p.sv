// One-port RAM

`include "rbt_assert.svh"

module rbt_ram_1p #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS = 4096;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_BITS;

  // Platform macros, area in 0.001 um2 from their Liberty files
  localparam int unsigned MACROS = 15;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{
      2048,
      256,
      256,
      256,
      128,
      64,
      64,
      64,
      64,
      256,
      256,
      512,
      32,
      64,
      64
  };
  localparam int unsigned MACRO_WIDTH[MACROS] = '{
      39,
      32,
      34,
      256,
      64,
      21,
      25,
      28,
      256,
      128,
      64,
      8,
      46,
      20,
      22
  };
  localparam int unsigned MACRO_AREA[MACROS] = '{
      3353857,
      343985,
      365484,
      2751883,
      343985,
      56435,
      67185,
      75247,
      1517411,
      1375941,
      687971,
      171993,
      61810,
      53748,
      59122
  };

  // Prefer the macro of this depth with the least area, else the deepest divisor of the depth
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_depth;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned rows;
    int unsigned columns;
    best = MACROS;
    best_depth = 0;
    best_area = 0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      if (MACRO_DEPTH[macro] <= DEPTH && DEPTH % MACRO_DEPTH[macro] == 0) begin
        rows = DEPTH / MACRO_DEPTH[macro];
        columns = (WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro];
        area = longint'(rows) * longint'(columns) * longint'(MACRO_AREA[macro]);
        if (MACRO_DEPTH[macro] > best_depth ||
            (MACRO_DEPTH[macro] == best_depth && area < best_area)) begin
          best = macro;
          best_depth = MACRO_DEPTH[macro];
          best_area = area;
        end
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = USE_FLOPS ? MACROS : pick_macro();
  localparam bit SUPPORTED = USE_FLOPS || MACRO < MACROS;
  localparam int unsigned TILE_DEPTH = (USE_FLOPS || !SUPPORTED) ? DEPTH : MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = (USE_FLOPS || !SUPPORTED) ? WIDTH : MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = DEPTH / TILE_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

`ifndef SYNTHESIS
  // Error injection requests, applied by whichever storage holds the bit
  int unsigned flip_addr_log[$];
  int unsigned flip_bit_log [$];
  int unsigned flip_count;

  // Flip one stored bit
  task automatic flip_bit(input int unsigned addr, input int unsigned bit_index);
    if (addr >= DEPTH || bit_index >= WIDTH) begin
      $fatal(1, "%m: flip of address %0d bit %0d is out of range", addr, bit_index);
    end
    flip_addr_log.push_back(addr);
    flip_bit_log.push_back(bit_index);
    flip_count++;
  endtask
`endif

  if (!SUPPORTED) begin : gen_unsupported
    $error("rbt_ram_1p: no macro tiling for %0d x %0d bits", DEPTH, WIDTH);

  end else if (USE_FLOPS) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Plain always block, because the error injection also writes the array in simulation.
    always @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    int unsigned flip_done;
    initial flip_done = 0;
    always @(flip_count) begin
      while (flip_done < flip_addr_log.size()) begin
        mem_q[flip_addr_log[flip_done]][flip_bit_log[flip_done]] ^= 1'b1;
        flip_done++;
      end
    end
`endif

  end else begin : gen_macros
    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] row_rdata    [ROWS];
    logic [   ROW_W-1:0] row;

    assign wdata_padded = PADDED_W'(wdata_i);

    // Row of the request
    if (ROWS > 1) begin : gen_row_select
      assign row = ROW_W'(addr_i >> TILE_ADDR_W);
    end else begin : gen_single_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      for (genvar c = 0; c < COLUMNS; c++) begin : gen_column
        rbt_ram_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (req_i && row == ROW_W'(r)),
            .we_i   (we_i),
            .addr_i (addr_i[TILE_ADDR_W-1:0]),
            .wdata_i(wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata_o(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );

`ifndef SYNTHESIS
        int unsigned flip_done;
        initial flip_done = 0;
        always @(flip_count) begin
          while (flip_done < flip_addr_log.size()) begin
            if (flip_addr_log[flip_done] / TILE_DEPTH == r &&
                flip_bit_log[flip_done] / TILE_WIDTH == c) begin
              u_macro.flip(flip_addr_log[flip_done] % TILE_DEPTH,
                           flip_bit_log[flip_done] % TILE_WIDTH);
            end
            flip_done++;
          end
        end
`endif
      end
    end

    // Steer the read data by the row of the last read; padding bits are never read
    if (ROWS == 1) begin : gen_read_single
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end else begin : gen_read_rows
      logic [ROW_W-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end

      if (ROWS == 2 ** ROW_W) begin : gen_rows_full
        assign rdata_o = row_rdata[row_q][WIDTH-1:0];
      end else begin : gen_rows_bounded
        assign rdata_o = (row_q < ROW_W'(ROWS)) ? row_rdata[row_q][WIDTH-1:0] : '0;
      end
    end
  end

  // RAMs have no reset, so these checks hold from the first clock and let an unknown request pass.
  `RBT_ASSERT(AccessKnown, req_i !== 1'b1 || !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  if (DEPTH != 2 ** ADDR_W) begin : gen_address_check
    `RBT_ASSERT(AddressInRange, req_i !== 1'b1 || addr_i <= ADDR_W'(DEPTH - 1), clk_i, 1'b1)
  end

endmodule
