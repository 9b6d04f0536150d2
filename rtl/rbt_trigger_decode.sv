// Timing message decode

`include "rbt_assert.svh"

module rbt_trigger_decode
  import rbt_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        timing_valid_i,
    input  timing_msg_t timing_msg_i,
    input  coarse_t     now_i,
    input  spill_time_t spill_time_i,
    input  logic        time_valid_i,
    input  logic        restart_i,
    input  latency_t    latency_i,
    input  window_t     window_i,
    input  hit_limit_t  hit_limit_i,
    input  pack_cfg_t   pack_i,
    input  ref_tick_t   resync_offset_i,
    input  logic        streaming_i,
    output logic        trigger_valid_o,
    output request_t    trigger_o,
    output logic        trigger_old_o,
    output logic        now_old_o,
    output logic        seal_o,
    output logic        bos_o,
    output logic        spill_open_o,
    output logic        resync_bad_o,
    output logic        count_trigger_o,
    output logic        count_malformed_o,
    output logic        count_number_jump_o,
    output logic        count_resync_error_o,
    output logic        count_ignored_o,
    output logic        tmr_error_o
);

  // message as sampled, then with its times attached
  typedef struct packed {
    logic        trigger;
    logic        bos;
    logic        eos;
    event_type_t event_type;
    event_num_t  event_num;
    spill_num_t  spill_num;
    ref_tick_t   ref_tick;
    ref_tick_t   ref_expected;
    coarse_t     window_start;
    coarse_t     arrival;
    spill_time_t spill_time;
    window_t     window_len;
    hit_limit_t  hit_limit;
    pack_cfg_t   pack;
    logic        time_valid;
    logic        ignored;
  } message_t;

  // check state kept across messages
  typedef struct packed {
    event_num_t expected;
    logic       have_count;
    logic       seen_bos;
    logic       resync_armed;
    logic       resync_bad;
    logic       spill_open;
  } check_state_t;

  localparam check_state_t CHECK_RESET = '0;

  // Valid bits of the pipeline. A false or lost trigger_valid would add or lose a request
  // that no check sees, so the steps are triplicated like the check state. So are the old
  // count marks, because a false one makes the FIFO read every queued request as stale.
  typedef struct packed {
    logic sample_valid;
    logic message_valid;
    logic time_valid_prev;
    logic trigger_valid;
    logic seal;
    logic blocked;
    logic message_old;
    logic trigger_old;
  } steps_t;

  logic         sample_valid_q;
  timing_msg_t  sample_q;
  logic         is_trigger;
  logic         is_bos;
  logic         is_eos;
  logic         well_formed;
  message_t     message_d;
  message_t     message_q;
  logic         message_valid_q;
  logic         time_valid_prev_q;
  check_state_t state_d;
  check_state_t state_q;
  logic         resync_checked;
  logic         resync_fail;
  logic         number_jump;
  logic         time_valid_fell;
  request_t     trigger_d;
  logic         trigger_valid_q;
  request_t     trigger_q;
  logic         seal_q;
  steps_t       steps_d;
  steps_t       steps_q;
  logic         steps_tmr_error;
  logic         state_tmr_error;
  logic         now_old;

  // sample the message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else if (timing_valid_i) begin
      sample_q <= timing_msg_i;
    end
  end

  // decode the kind
  assign is_trigger = sample_q.kind == MSG_TRIGGER;
  assign is_bos = sample_q.kind == MSG_BOS;
  assign is_eos = sample_q.kind == MSG_EOS;
  assign well_formed = is_trigger || is_bos || is_eos;

  // Now still shows the count of before the block in the cycle after restart_i falls, as
  // the time base holds it by one more edge.
  assign now_old = restart_i || steps_q.blocked;

  // attach times of the sampling edge and the settings in force
  always_comb begin
    message_d.trigger = is_trigger;
    message_d.bos = is_bos;
    message_d.eos = is_eos;
    message_d.event_type = sample_q.event_type;
    message_d.event_num = sample_q.event_num;
    message_d.spill_num = sample_q.spill_num;
    message_d.ref_tick = sample_q.ref_tick;
    message_d.window_start = now_i - coarse_t'(latency_i);
    message_d.arrival = now_i;
    message_d.spill_time = is_bos ? '0 : spill_time_i;
    message_d.ref_expected = message_d.spill_time[REF_TICK_SHIFT+:REF_TICK_W] - resync_offset_i;
    message_d.window_len = window_i;
    message_d.hit_limit = hit_limit_i;
    message_d.pack = pack_i;
    message_d.time_valid = time_valid_i;
    message_d.ignored = streaming_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      message_q <= '0;
    end else if (sample_valid_q && well_formed) begin
      message_q <= message_d;
    end
  end

  // Check event number and resync. Triggers ignored in streaming mode take part as well.
  assign time_valid_fell = time_valid_prev_q && !message_q.time_valid;
  assign resync_checked = message_valid_q
      && (message_q.bos || (state_q.resync_armed && !time_valid_fell));
  assign resync_fail = resync_checked && (message_q.ref_tick != message_q.ref_expected);
  assign number_jump = message_q.trigger && state_q.have_count
      && (message_q.event_num != state_q.expected);

  always_comb begin
    state_d = state_q;
    if (time_valid_fell) begin
      state_d.resync_armed = 1'b0;
    end
    if (resync_checked) begin
      state_d.resync_bad = resync_fail;
    end
    if (message_valid_q) begin
      if (message_q.trigger) begin
        state_d.expected   = message_q.event_num + 1'b1;
        state_d.have_count = 1'b1;
      end
      if (message_q.bos) begin
        state_d.have_count = 1'b0;
        state_d.seen_bos = 1'b1;
        state_d.resync_armed = 1'b1;
        state_d.spill_open = 1'b1;
      end
      if (message_q.eos) begin
        state_d.spill_open = 1'b0;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(check_state_t)),
      .RESET_VALUE(CHECK_RESET)
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(state_tmr_error)
  );

  // build the request
  always_comb begin
    trigger_d = '0;
    trigger_d.event_num = message_q.event_num;
    trigger_d.run_count = run_count_t'(1);
    trigger_d.event_type = message_q.event_type;
    trigger_d.spill_num = message_q.spill_num;
    trigger_d.spill_time = message_q.spill_time;
    trigger_d.window_start = message_q.window_start;
    trigger_d.window_len = message_q.window_len;
    trigger_d.hit_limit = message_q.hit_limit;
    trigger_d.pack = message_q.pack;
    trigger_d.arrival = message_q.arrival;
    trigger_d.flags.number_jump = number_jump;
    trigger_d.flags.time_invalid = !message_q.time_valid;
    trigger_d.flags.resync_error = state_q.resync_bad;
    trigger_d.flags.no_spill = !state_q.seen_bos;
  end

  // step the valid bits
  always_comb begin
    steps_d = steps_q;
    steps_d.sample_valid = timing_valid_i;
    steps_d.message_valid = sample_valid_q && well_formed;
    if (message_valid_q) begin
      steps_d.time_valid_prev = message_q.time_valid;
    end
    steps_d.trigger_valid = message_valid_q && message_q.trigger && !message_q.ignored;
    steps_d.seal = message_valid_q && message_q.bos;
    steps_d.blocked = restart_i;
    if (sample_valid_q && well_formed) begin
      steps_d.message_old = now_old;
    end
    if (message_valid_q && message_q.trigger) begin
      steps_d.trigger_old = steps_q.message_old;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(steps_t)),
      .RESET_VALUE('0)
  ) u_steps (
      .clk_i,
      .rst_ni,
      .d_i(steps_d),
      .q_o(steps_q),
      .mismatch_o(steps_tmr_error)
  );

  assign sample_valid_q = steps_q.sample_valid;
  assign message_valid_q = steps_q.message_valid;
  assign time_valid_prev_q = steps_q.time_valid_prev;
  assign trigger_valid_q = steps_q.trigger_valid;
  assign seal_q = steps_q.seal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q <= '0;
    end else begin
      if (message_valid_q && message_q.trigger) begin
        trigger_q <= trigger_d;
      end
    end
  end

  assign trigger_valid_o = trigger_valid_q;
  assign trigger_o = trigger_q;
  assign trigger_old_o = steps_q.trigger_old;
  assign now_old_o = now_old;
  assign seal_o = seal_q;
  assign bos_o = sample_valid_q && is_bos;
  assign spill_open_o = state_q.spill_open;
  assign resync_bad_o = state_q.resync_bad;
  assign tmr_error_o = state_tmr_error || steps_tmr_error;

  // counter pulses
  assign count_trigger_o = message_valid_q && message_q.trigger;
  assign count_malformed_o = sample_valid_q && !well_formed;
  assign count_number_jump_o = message_valid_q && number_jump;
  assign count_resync_error_o = resync_fail;
  assign count_ignored_o = message_valid_q && message_q.trigger && message_q.ignored;

  // assertions
  `RBT_ASSERT(KindOneHot, message_valid_q |-> $onehot({message_q.trigger, message_q.bos,
                                                       message_q.eos}), clk_i, rst_ni)
  `RBT_ASSERT(BosOnlyWellFormed, bos_o |-> well_formed, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(SampleValidKnown, sample_valid_q, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(TriggerValidKnown, trigger_valid_q, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(OldKnown, {now_old, steps_q.trigger_old}, clk_i, rst_ni)

endmodule
