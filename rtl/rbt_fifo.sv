// Synchronous FIFO, first-word fall-through

`include "rbt_assert.svh"

module rbt_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       push_i,
    input  logic [          WIDTH-1:0] wdata_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          WIDTH-1:0] rdata_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] fill_o,
    output logic                       tmr_error_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned LAST = DEPTH - 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [FILL_W-1:0] fill_t;

  ptr_t write_ptr_d;
  ptr_t write_ptr_q;
  ptr_t read_ptr_d;
  ptr_t read_ptr_q;
  fill_t fill_d;
  fill_t fill_q;
  logic write_mismatch;
  logic read_mismatch;
  logic fill_mismatch;
  logic push;
  logic pop;
  logic [WIDTH-1:0] mem_q[DEPTH];

  assign full_o = fill_q == fill_t'(DEPTH);
  assign empty_o = fill_q == '0;
  assign push = push_i && !full_o;
  assign pop = pop_i && !empty_o;

  // Next pointers and fill; a clear drops the push and pop of its cycle
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    fill_d = fill_q;
    if (clear_i) begin
      write_ptr_d = '0;
      read_ptr_d = '0;
      fill_d = '0;
    end else begin
      if (push) begin
        write_ptr_d = (write_ptr_q == ptr_t'(LAST)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_d = (read_ptr_q == ptr_t'(LAST)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        fill_d = fill_q + 1'b1;
      end else if (pop && !push) begin
        fill_d = fill_q - 1'b1;
      end
    end
  end

  // Triplicated pointers and fill
  rbt_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_write_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (write_ptr_d),
      .q_o       (write_ptr_q),
      .mismatch_o(write_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH(PTR_W)
  ) u_read_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (read_ptr_d),
      .q_o       (read_ptr_q),
      .mismatch_o(read_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH(FILL_W)
  ) u_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fill_d),
      .q_o       (fill_q),
      .mismatch_o(fill_mismatch)
  );

  assign tmr_error_o = write_mismatch || read_mismatch || fill_mismatch;

  // Plain always block, because the error injection also writes the array in simulation.
  always @(posedge clk_i) begin
    if (push && !clear_i) begin
      mem_q[write_ptr_q] <= wdata_i;
    end
  end

  // Keep the read inside the array when the depth is no power of two
  if (DEPTH == 2 ** PTR_W) begin : gen_read_full
    assign rdata_o = mem_q[read_ptr_q];
  end else begin : gen_read_bounded
    assign rdata_o = (read_ptr_q <= ptr_t'(LAST)) ? mem_q[read_ptr_q] : '0;
  end
  assign fill_o = fill_q;

`ifndef SYNTHESIS
  int unsigned flips;

  // Flip one stored bit
  task automatic flip_bit(input int unsigned address, input int unsigned bit_index);
    if (address >= DEPTH || bit_index >= WIDTH) begin
      $fatal(1, "%m: flip of address %0d bit %0d is out of range", address, bit_index);
    end
    mem_q[address][bit_index] = ~mem_q[address][bit_index];
    flips++;
  endtask
`endif

  if (DEPTH < 2) begin : gen_depth_check
    $error("rbt_fifo: DEPTH must be at least 2, got %0d", DEPTH);
  end

`ifndef SYNTHESIS
  // Write pointer implied by read pointer and fill
  int unsigned expected_write;
  assign expected_write = (int'(read_ptr_q) + int'(fill_q) >= DEPTH) ?
      int'(read_ptr_q) + int'(fill_q) - DEPTH : int'(read_ptr_q) + int'(fill_q);

  if (DEPTH != 2 ** PTR_W) begin : gen_pointer_check
    `RBT_ASSERT(PointerBound, read_ptr_q <= ptr_t'(LAST) && write_ptr_q <= ptr_t'(LAST), clk_i,
                rst_ni)
  end

  `RBT_ASSERT(PointersConsistent, expected_write == int'(write_ptr_q), clk_i, rst_ni)
`endif

  `RBT_ASSERT(NoPushWhenFull, clear_i || !(push_i && full_o), clk_i, rst_ni)
  `RBT_ASSERT(NoPopWhenEmpty, clear_i || !(pop_i && empty_o), clk_i, rst_ni)
  `RBT_ASSERT(HeadStable, !empty_o && !pop_i && !clear_i |=> $stable(rdata_o) || $changed(flips),
              clk_i, rst_ni)
  `RBT_ASSERT(FillBound, fill_q <= fill_t'(DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(ClearEmpties, clear_i |=> empty_o, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(FlagsKnown, {full_o, empty_o, tmr_error_o}, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(HeadKnown, empty_o ? '0 : rdata_o, clk_i, rst_ni)

endmodule
