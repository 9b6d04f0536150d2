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
    input  logic     oldest_valid_i,
    input  coarse_t  oldest_start_i,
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

  // The trigger FIFO's sweep visits an entry once per TRIG_FIFO_DEPTH cycles, so a request can
  // be marked expired up to 2 * TRIG_FIFO_DEPTH + 2 ticks after it passes the expiry age. The
  // floor trails the expiry age by more than that, so a request never loses hits to the floor
  // before its engine sees it expire.
  localparam int unsigned SWEEP_TICKS = 2 * TRIG_FIFO_DEPTH + 8;
  localparam int unsigned FLOOR_TICKS = EXPIRY_TICKS + SWEEP_TICKS;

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
  logic                     hold_valid_q;
  coarse_t                  hold_start_q;
  logic                     oldest_valid_q;
  coarse_t                  oldest_start_q;
  logic                     engine_older;
  coarse_t                  now_q;
  coarse_t                  latency_sum_q;
  coarse_t                  latency_bound_q;
  coarse_t                  expiry_bound_q;
  logic                     hold_valid_2q;
  coarse_t                  hold_start_2q;
  coarse_t                  soft_bound_q;
  coarse_t                  expiry_bound_2q;
  coarse_t                  clamped_bound_q;
  bucket_t                  ring_bound_q;
  bucket_t                  indexed_last_q;
  bucket_t                  target_q;
  bucket_t                  target_checked_q;
  logic                     target_ahead_q;
  logic    [AGE_STAGES-1:0] settled_q;
  logic                     hold_older;
  logic                     below_floor;
  logic                     wm_older;
  logic                     index_older;
  logic                     export_passed;
  logic                     index_done;

  function automatic logic bucket_before(coarse_t a, coarse_t b);
    return time_before(a & ~coarse_t'(BUCKET_TICKS - 1), b & ~coarse_t'(BUCKET_TICKS - 1));
  endfunction

  age_ctrl_t ctrl_d;
  age_ctrl_t ctrl_q;
  logic      ctrl_mismatch;

  // A trigger taken just before a latency decrease reaches the FIFO's export some cycles
  // later, and only the old latency covers its window until then. The bound therefore keeps
  // the larger latency for LATENCY_HOLD cycles after every decrease, longer than a trigger
  // takes from decode to the export.
  localparam int unsigned LATENCY_HOLD = 2 * TRIGGER_MARGIN;

  typedef logic [$clog2(LATENCY_HOLD+1)-1:0] hold_count_t;

  typedef struct packed {
    latency_t    last;
    latency_t    held;
    hold_count_t count;
  } latency_state_t;

  latency_state_t latency_d;
  latency_state_t latency_q;
  logic           latency_mismatch;

  // Follow an increase at once and a decrease once it has stood for LATENCY_HOLD cycles
  always_comb begin
    latency_d = latency_q;
    latency_d.last = latency_i;
    if (latency_i >= latency_q.held) begin
      latency_d.held  = latency_i;
      latency_d.count = '0;
    end else if (latency_i != latency_q.last) begin
      latency_d.count = hold_count_t'(LATENCY_HOLD);
    end else if (latency_q.count != '0) begin
      latency_d.count = latency_q.count - 1'b1;
    end else begin
      latency_d.held = latency_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(latency_state_t)),
      .RESET_VALUE('0)
  ) u_latency_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (latency_d),
      .q_o       (latency_q),
      .mismatch_o(latency_mismatch)
  );

  // Sample the inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q     <= 1'b0;
      oldest_valid_q   <= 1'b0;
      hold_valid_2q    <= 1'b0;
      target_ahead_q   <= 1'b0;
      target_checked_q <= '0;
      settled_q        <= '0;
    end else begin
      hold_valid_q <= hold_valid_i;
      oldest_valid_q <= oldest_valid_i;
      hold_valid_2q <= hold_valid_q || oldest_valid_q;
      settled_q <= flush_i ? '0 : {settled_q[AGE_STAGES-2:0], started_i};
      target_ahead_q <= settled_q[AGE_STAGES-1] && !flush_i && time_before(
          {freed_bucket_i, BUCKET_SHIFT'(0)}, {target_q, BUCKET_SHIFT'(0)}
      );
      // Keep the target that was checked, since target_q can move back meanwhile
      target_checked_q <= target_q;
    end
  end

  // One modular compare per stage
  assign engine_older = !oldest_valid_q || time_before(hold_start_q, oldest_start_q);
  assign hold_older = hold_valid_2q && time_before(hold_start_2q, latency_bound_q);
  assign below_floor = time_before(soft_bound_q, expiry_bound_2q);
  assign wm_older = time_before(ring_wm_i, clamped_bound_q);
  assign index_older = time_before(
      {indexed_last_q, BUCKET_SHIFT'(0)}, {ring_bound_q, BUCKET_SHIFT'(0)}
  );

  always_ff @(posedge clk_i) begin
    hold_start_q <= hold_start_i;
    oldest_start_q <= oldest_start_i;
    now_q <= now_i;
    latency_sum_q <= coarse_t'(latency_t'(latency_i > latency_q.held ? latency_i : latency_q.held))
        + coarse_t'(TRIGGER_MARGIN);

    // now - latency - margin, and the expiry floor
    latency_bound_q <= now_q - latency_sum_q;
    expiry_bound_q <= now_q - coarse_t'(FLOOR_TICKS);
    // older of the engine's request and the oldest one queued for it
    hold_start_2q <= hold_valid_q && engine_older ? hold_start_q : oldest_start_q;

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
          ctrl_d.target = target_checked_q;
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

  // A trigger taken after a latency increase can open a window behind a target that is being
  // applied, and a lost run can reach the FIFO long after its first trigger, so the export or
  // the engine's hold can show a start that the bound pipeline has already passed. Drop an
  // apply that would free the bucket of such a start, because the target was chosen before
  // the start was seen, and the next bound honours it. The freed point is not compared, since
  // an older export can stand for newer queued starts.
  assign export_passed = (oldest_valid_i && bucket_before(
      oldest_start_i, {ctrl_q.target, BUCKET_SHIFT'(0)}
  ) && !time_before(
      oldest_start_i, expiry_bound_q
  )) || (hold_valid_i && bucket_before(
      hold_start_i, {ctrl_q.target, BUCKET_SHIFT'(0)}
  ) && !time_before(
      hold_start_i, expiry_bound_q
  ));

  assign index_done = (ctrl_q.state == AGE_WAIT) && index_valid_i && !flush_i;
  assign index_req_o = (ctrl_q.state == AGE_READ) && !flush_i;
  assign index_bucket_o = ctrl_q.target;
  assign apply_o = index_done && !export_passed;
  assign apply_bucket_o = ctrl_q.target;
  assign tmr_error_o = ctrl_mismatch || latency_mismatch;

  // Assertions
`ifndef SYNTHESIS
  // Requests still pending from before a flush refer to the old time base. They are left out
  // of the check below until the FIFO has shown this engine nothing to hold.
  logic fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
    end else if (flush_i) begin
      fresh_q <= 1'b0;
    end else if (!oldest_valid_i) begin
      fresh_q <= 1'b1;
    end
  end

  // A window that has not lost its first bucket keeps it while its request is pending and
  // above the floor, whatever the latency did meanwhile
  `RBT_ASSERT(PendingWindowKept,
              apply_o && oldest_valid_i && fresh_q && !flush_i && !bucket_before(
              oldest_start_i, {freed_bucket_i, BUCKET_SHIFT'(0)}) && !time_before(
              oldest_start_i, now_i - coarse_t'(FLOOR_TICKS)) |-> !bucket_before(
              oldest_start_i, {apply_bucket_o, BUCKET_SHIFT'(0)}), clk_i, rst_ni)
`endif

  `RBT_ASSERT_INIT(FloorInRange, FLOOR_TICKS < (1 << (COARSE_W - 1)))
  `RBT_ASSERT(HeldLatencyNotBelow, latency_q.held >= latency_q.last, clk_i, rst_ni)
  `RBT_COVER(ApplyDropped, index_done && export_passed, clk_i, rst_ni)
  `RBT_ASSERT(GrantOnlyWhenAsked, index_gnt_i |-> index_req_o, clk_i, rst_ni)
  `RBT_ASSERT(ResultOnlyWhenWaiting, index_valid_i |-> ctrl_q.state == AGE_WAIT || flush_i || $past
                                     (flush_i), clk_i, rst_ni)
  `RBT_ASSERT(TargetIndexed, ctrl_q.state != AGE_IDLE |-> time_before(
                             {ctrl_q.target, BUCKET_SHIFT'(0)}, {fill_bucket_i, BUCKET_SHIFT'(0)}),
              clk_i, rst_ni)

endmodule
