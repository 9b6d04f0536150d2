// Rabat-TDC error and event counters

module rbt_regs_counters
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic      [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] pulse_i,
    input  logic                                           clear_i,
    output apb_data_t [NUM_COUNTERS-1:0]                   count_o,
    output logic      [NUM_COUNTERS-1:0]                   event_o
);

  `include "rbt_assert.svh"

  localparam int unsigned PART_BITS = 8;
  localparam int unsigned PARTS = NUM_CHANNELS / PART_BITS;
  localparam int unsigned PART_SUM_W = $clog2(PART_BITS + 1);
  localparam int unsigned SUM_W = $clog2(NUM_CHANNELS + 1);

  typedef logic [PART_SUM_W-1:0] part_sum_t;
  typedef logic [SUM_W-1:0] sum_t;

  logic [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] pulse_q;
  part_sum_t [NUM_COUNTERS-1:0][PARTS-1:0] part_d, part_q;
  sum_t [NUM_COUNTERS-1:0] sum_d, sum_q;
  logic [NUM_COUNTERS-1:0] event_d, event_q;
  apb_data_t [NUM_COUNTERS-1:0] count_d, count_q;

  // The pulses come over wires from every group and shared unit, so they are taken into flops
  // before they are added
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= '0;
    end else begin
      pulse_q <= pulse_i;
    end
  end

  // Count the pulses of each eight-source slice
  always_comb begin
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      event_d[n] = |pulse_i[n];
      for (int unsigned p = 0; p < PARTS; p++) begin
        part_d[n][p] = '0;
        for (int unsigned b = 0; b < PART_BITS; b++) begin
          part_d[n][p] += part_sum_t'(pulse_q[n][p*PART_BITS+b]);
        end
      end
    end
  end

  // Add the slices
  always_comb begin
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      sum_d[n] = '0;
      for (int unsigned p = 0; p < PARTS; p++) begin
        sum_d[n] += sum_t'(part_q[n][p]);
      end
    end
  end

  // Accumulate with saturation
  logic [NUM_COUNTERS-1:0][APB_DATA_W:0] total;
  always_comb begin
    for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
      total[n]   = {1'b0, count_q[n]} + (APB_DATA_W + 1)'(sum_q[n]);
      count_d[n] = total[n][APB_DATA_W] ? '1 : total[n][APB_DATA_W-1:0];
    end
  end

  // clear_i comes one edge after the clear was taken. It leaves the state that a clear at that
  // edge and a count at this one leave: the count and the sum at zero, and the slices with
  // the pulses taken at the clear's edge. Increments that would show up to two edges after
  // the clear's edge are lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q  <= '0;
      sum_q   <= '0;
      event_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      part_q  <= part_d;
      sum_q   <= '0;
      event_q <= event_d;
      count_q <= '0;
    end else begin
      part_q  <= part_d;
      sum_q   <= sum_d;
      event_q <= event_d;
      count_q <= count_d;
    end
  end

  assign count_o = count_q;
  assign event_o = event_q;

  `RBT_ASSERT_INIT(PartsCoverSources, PARTS * PART_BITS == NUM_CHANNELS)
  `RBT_ASSERT_KNOWN(CountKnown, count_q, clk_i, rst_ni)

endmodule
