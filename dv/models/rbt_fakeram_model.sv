// Behavioral one-port RAM macro

module rbt_fakeram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

`ifdef RBT_RAM_KNOWN_START
  // Start from contents that are known and the same in every instance, as a RAM holds some
  // value at power-up. The gate check compares two copies of a netlist run side by side.
  initial begin
    rd_out = '0;
    for (int unsigned address = 0; address < DEPTH; address++) begin
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem[address][bit_index] = ((address * 7 + bit_index * 3) % 5) == 0;
      end
    end
  end
`endif

  // Write, or register the read word; the output holds across writes
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        $error("%m: write enable unknown while enabled");
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

  // Flip one stored bit
  task automatic flip(input int unsigned addr, input int unsigned bit_index);
    if (addr >= DEPTH || bit_index >= WIDTH) begin
      $fatal(1, "%m: flip of address %0d bit %0d is out of range", addr, bit_index);
    end
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

endmodule
