// Rabat-TDC per-channel rate and loss monitors

module rbt_monitor
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  apb_data_t                    rate_gate_i,
    input  logic                         restart_i,
    input  logic      [NUM_CHANNELS-1:0] chan_hit_i,
    input  logic      [NUM_CHANNELS-1:0] chan_queue_loss_i,
    input  logic      [NUM_CHANNELS-1:0] chan_ring_loss_i,
    input  logic                         clear_i,
    output apb_data_t [NUM_CHANNELS-1:0] hits_o,
    output apb_data_t [NUM_CHANNELS-1:0] losses_o,
    output logic                         tmr_error_o
);

  `include "rbt_assert.svh"

  // Counters stay in flops: eight groups can each add a hit and a loss in the same cycle,
  // and a bank per group (16 words) is far below the size that the RAM wrapper maps to a
  // macro, so a RAM would save nothing and cost a read-modify-write pipeline.

  logic [NUM_CHANNELS-1:0] hit_q, queue_loss_q, ring_loss_q;
  apb_data_t gate_count_d, gate_count_q;
  logic gate_end;
  apb_data_t [NUM_CHANNELS-1:0] running_d, running_q;
  apb_data_t [NUM_CHANNELS-1:0] shown_d, shown_q;
  apb_data_t [NUM_CHANNELS-1:0] losses_d, losses_q;
  logic [NUM_CHANNELS-1:0][APB_DATA_W:0] running_sum, losses_sum;

  // Register the pulses from the groups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q        <= '0;
      queue_loss_q <= '0;
      ring_loss_q  <= '0;
    end else begin
      hit_q        <= chan_hit_i;
      queue_loss_q <= chan_queue_loss_i;
      ring_loss_q  <= chan_ring_loss_i;
    end
  end

  // Count the gate down; a new RATE_GATE drops the open gate and starts one of its own length
  assign gate_end = gate_count_q == '0;
  assign gate_count_d = (gate_end || restart_i) ? rate_gate_i - apb_data_t'(1) :
      gate_count_q - apb_data_t'(1);

  // Add the pulses with saturation
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      running_sum[c] = {1'b0, running_q[c]} + (APB_DATA_W + 1)'(hit_q[c]);
      losses_sum[c] = {1'b0, losses_q[c]} + (APB_DATA_W + 1)'(queue_loss_q[c]) +
          (APB_DATA_W + 1)'(ring_loss_q[c]);
      running_d[c] = running_sum[c][APB_DATA_W] ? '1 : running_sum[c][APB_DATA_W-1:0];
      losses_d[c] = losses_sum[c][APB_DATA_W] ? '1 : losses_sum[c][APB_DATA_W-1:0];
      shown_d[c] = shown_q[c];
      if (restart_i) begin
        running_d[c] = '0;
      end else if (gate_end) begin
        shown_d[c]   = running_d[c];
        running_d[c] = '0;
      end
      // clear_i comes one edge after the clear was taken, so the losses start again from this
      // cycle's pulses, as after a clear at that edge
      if (clear_i) begin
        losses_d[c] = apb_data_t'(queue_loss_q[c]) + apb_data_t'(ring_loss_q[c]);
      end
    end
  end

  // An upset of the gate count would stretch one gate by up to 2^32 cycles unseen, so it is
  // triplicated; the counts themselves are data.
  rbt_tmr_reg #(
      .WIDTH(APB_DATA_W),
      .RESET_VALUE(RATE_GATE_RESET - apb_data_t'(1))
  ) u_gate_count (
      .clk_i,
      .rst_ni,
      .d_i       (gate_count_d),
      .q_o       (gate_count_q),
      .mismatch_o(tmr_error_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      shown_q   <= '0;
      losses_q  <= '0;
    end else begin
      running_q <= running_d;
      shown_q   <= shown_d;
      losses_q  <= losses_d;
    end
  end

  assign hits_o   = shown_q;
  assign losses_o = losses_q;

  `RBT_ASSERT(GateNeverZero, rate_gate_i != '0, clk_i, rst_ni)
  `RBT_COVER(GateEnds, gate_end, clk_i, rst_ni)

endmodule
