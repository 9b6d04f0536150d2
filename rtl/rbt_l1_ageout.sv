// Level-1 age-out bound

`include "rbt_assert.svh"

module rbt_l1_ageout
  import rbt_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     flush_i,
    input  coarse_t  now_i,
    input  latency_t latency_i,
    input  logic     hold_valid_i,
    input  coarse_t  hold_start_i,
    input  logic     started_i,
    input  coarse_t  ring_wm_i,
    input  bucket_t  fill_bucket_i,
    input  bucket_t  freed_bucket_i,
    // index read of the new freed bucket
    output logic     index_req_o,
    output bucket_t  index_bucket_o,
    input  logic     index_gnt_i,
    input  logic     index_valid_i,
    // apply: the freed bucket moves to apply_bucket_o and the tail to the index entry
    output logic     apply_o,
    output bucket_t  apply_bucket_o,
    output logic     tmr_error_o
);

  // bound pipeline depth, held off this long after the buffer starts
  localparam int unsigned AGE_STAGES = 7;

  typedef enum logic [1:0] {
    AGE_IDLE = 2'd0,
    AGE_READ = 2'd1,
    AGE_WAIT = 2'd2
  } age_state_e;

  typedef struct packed {
    age_state_e state;
    bucket_t    target;
  } age_ctrl_t;

  // bound pipeline, recomputed every cycle, so it needs no triplication
  logic                       hold_valid_q;
  coarse_t                    hold_start_q;
  coarse_t                    now_q;
  coarse_t                    latency_sum_q;
  coarse_t                    latency_bound_q;
  coarse_t                    expiry_bound_q;
  logic                       hold_valid_2q;
  coarse_t                    hold_start_2q;
  coarse_t                    soft_bound_q;
  coarse_t                    expiry_bound_2q;
  coarse_t                    clamped_bound_q;
  bucket_t                    ring_bound_q;
  bucket_t                    indexed_last_q;
  bucket_t                    target_q;
  logic                       target_ahead_q;
  logic      [AGE_STAGES-1:0] settled_q;
  logic                       hold_older;
  logic                       below_floor;
  logic                       wm_older;
  logic                       index_older;

  age_ctrl_t                  ctrl_d;
  age_ctrl_t                  ctrl_q;
  logic                       ctrl_mismatch;

  // Sample the inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= 1'b0;
      hold_valid_2q  <= 1'b0;
      target_ahead_q <= 1'b0;
      settled_q      <= '0;
    end else begin
      hold_valid_q <= hold_valid_i;
      hold_valid_2q <= hold_valid_q;
      settled_q <= flush_i ? '0 : {settled_q[AGE_STAGES-2:0], started_i};
      target_ahead_q <= settled_q[AGE_STAGES-1] && !flush_i && time_before(
          {freed_bucket_i, BUCKET_SHIFT'(0)}, {target_q, BUCKET_SHIFT'(0)}
      );
    end
  end

  // One modular compare per stage
  assign hold_older = hold_valid_2q && time_before(hold_start_2q, latency_bound_q);
  assign below_floor = time_before(soft_bound_q, expiry_bound_2q);
  assign wm_older = time_before(ring_wm_i, clamped_bound_q);
  assign index_older = time_before(
      {indexed_last_q, BUCKET_SHIFT'(0)}, {ring_bound_q, BUCKET_SHIFT'(0)}
  );

  always_ff @(posedge clk_i) begin
    hold_start_q <= hold_start_i;
    now_q <= now_i;
    latency_sum_q <= coarse_t'(latency_i) + coarse_t'(TRIGGER_MARGIN);

    // now - latency - margin, and the expiry floor
    latency_bound_q <= now_q - latency_sum_q;
    expiry_bound_q <= now_q - coarse_t'(EXPIRY_TICKS);
    hold_start_2q <= hold_start_q;

    // oldest start a pending or coming request can have
    soft_bound_q <= hold_older ? hold_start_2q : latency_bound_q;
    expiry_bound_2q <= expiry_bound_q;

    // never older than the expiry floor
    clamped_bound_q <= below_floor ? expiry_bound_2q : soft_bound_q;

    // never past the ring watermark or the last indexed bucket
    ring_bound_q <= bucket_t'((wm_older ? ring_wm_i : clamped_bound_q) >> BUCKET_SHIFT);
    indexed_last_q <= fill_bucket_i - bucket_t'(1);
    target_q <= index_older ? indexed_last_q : ring_bound_q;
  end

  // Read the target's index entry, then apply it
  always_comb begin
    ctrl_d = ctrl_q;
    case (ctrl_q.state)
      AGE_IDLE: begin
        if (target_ahead_q) begin
          ctrl_d.state  = AGE_READ;
          ctrl_d.target = target_q;
        end
      end
      AGE_READ: begin
        if (index_gnt_i) ctrl_d.state = AGE_WAIT;
      end
      AGE_WAIT: begin
        if (index_valid_i) ctrl_d.state = AGE_IDLE;
      end
      default: ctrl_d.state = AGE_IDLE;
    endcase
    if (flush_i) ctrl_d = '0;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(age_ctrl_t)),
      .RESET_VALUE('0)
  ) u_ctrl_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_mismatch)
  );

  assign index_req_o    = (ctrl_q.state == AGE_READ) && !flush_i;
  assign index_bucket_o = ctrl_q.target;
  assign apply_o        = (ctrl_q.state == AGE_WAIT) && index_valid_i && !flush_i;
  assign apply_bucket_o = ctrl_q.target;
  assign tmr_error_o    = ctrl_mismatch;

  // Assertions
  `RBT_ASSERT(GrantOnlyWhenAsked, index_gnt_i |-> index_req_o, clk_i, rst_ni)
  `RBT_ASSERT(ResultOnlyWhenWaiting, index_valid_i |-> ctrl_q.state == AGE_WAIT || flush_i || $past
                                     (flush_i), clk_i, rst_ni)
  `RBT_ASSERT(TargetIndexed, ctrl_q.state != AGE_IDLE |-> time_before(
                             {ctrl_q.target, BUCKET_SHIFT'(0)}, {fill_bucket_i, BUCKET_SHIFT'(0)}),
              clk_i, rst_ni)

endmodule
