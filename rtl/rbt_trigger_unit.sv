// Trigger unit

`include "rbt_assert.svh"

module rbt_trigger_unit
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
#(
    localparam int unsigned Consumers = NUM_GROUPS + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          timing_valid_i,
    input  timing_msg_t                   timing_msg_i,
    input  coarse_t                       now_i,
    input  spill_time_t                   spill_time_i,
    input  logic                          time_valid_i,
    input  logic                          restart_i,
    // Only latency, window, hit limit and resync offset are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                   cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the mode is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                      run_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pack_cfg_t                     pack_cfg_i,
    input  frame_mark_t                   frame_mark_i,
    input  logic                          frame_open_i,
    input  coarse_t                       frame_open_start_i,
    output logic         [ Consumers-1:0] req_valid_o,
    output request_t                      req_o                    [ Consumers],
    input  logic         [ Consumers-1:0] req_pop_i,
    output logic         [NUM_GROUPS-1:0] req_stale_o,
    output logic         [NUM_GROUPS-1:0] oldest_valid_o,
    output coarse_t                       oldest_start_o           [NUM_GROUPS],
    output fill_t                         fill_o,
    output request_tag_t                  commit_tag_o,
    output event_count_t                  commit_count_o,
    output logic                          bos_o,
    output logic                          spill_open_o,
    output logic                          count_trigger_o,
    output logic                          count_malformed_o,
    output logic                          count_number_jump_o,
    output logic                          count_resync_error_o,
    output logic                          count_lost_o,
    output logic                          count_dropped_o,
    output logic                          count_expired_o,
    output logic                          count_ecc_corrected_o,
    output logic                          count_ecc_uncorrectable_o,
    output logic                          count_frame_o,
    output logic                          count_short_frame_o,
    output logic                          count_ignored_o,
    output logic                          tmr_error_o
);

  // counter pulses, registered on the way out
  typedef struct packed {
    logic trigger;
    logic malformed;
    logic number_jump;
    logic resync_error;
    logic lost;
    logic dropped;
    logic expired;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic frame;
    logic short_frame;
    logic ignored;
  } counts_t;

  logic                      trigger_valid;
  request_t                  trigger;
  logic                      trigger_old;
  logic                      now_old;
  logic                      fifo_restart;
  logic                      resync_bad;
  logic                      frame_valid;
  request_t                  frame;
  logic                      request_valid;
  request_t                  request;
  logic                      seal;
  logic                      fifo_full;
  logic                      push;
  request_t                  push_entry;
  logic                      decode_tmr_error;
  logic                      framer_tmr_error;
  logic                      runs_tmr_error;
  logic                      fifo_tmr_error;
  counts_t                   counts_d;
  counts_t                   counts_q;

  logic     [NUM_GROUPS-1:0] fifo_oldest_valid;
  coarse_t                   fifo_oldest_start [NUM_GROUPS];

  // decode and check messages
  rbt_trigger_decode u_decode (
      .clk_i,
      .rst_ni,
      .timing_valid_i,
      .timing_msg_i,
      .now_i,
      .spill_time_i,
      .time_valid_i,
      .restart_i,
      .latency_i(cfg_i.latency),
      .window_i(cfg_i.window),
      .hit_limit_i(cfg_i.hit_limit),
      .pack_i(pack_cfg_i),
      .resync_offset_i(cfg_i.resync_offset),
      .streaming_i(run_cfg_i.mode == RUN_STREAMING),
      .trigger_valid_o(trigger_valid),
      .trigger_o(trigger),
      .trigger_old_o(trigger_old),
      .now_old_o(now_old),
      .seal_o(seal),
      .bos_o,
      .spill_open_o,
      .resync_bad_o(resync_bad),
      .count_trigger_o(counts_d.trigger),
      .count_malformed_o(counts_d.malformed),
      .count_number_jump_o(counts_d.number_jump),
      .count_resync_error_o(counts_d.resync_error),
      .count_ignored_o(counts_d.ignored),
      .tmr_error_o(decode_tmr_error)
  );

  // turn frame marks into requests and hold age-out at the open frame
  rbt_stream_framer u_framer (
      .clk_i,
      .rst_ni,
      .timing_valid_i,
      .timing_msg_i,
      .now_i,
      .hit_limit_i(cfg_i.hit_limit),
      .pack_i(pack_cfg_i),
      .resync_bad_i(resync_bad),
      .frame_mark_i,
      .frame_open_i,
      .frame_open_start_i,
      .request_valid_o(frame_valid),
      .request_o(frame),
      .fifo_oldest_valid_i(fifo_oldest_valid),
      .fifo_oldest_start_i(fifo_oldest_start),
      .oldest_valid_o,
      .oldest_start_o,
      .count_frame_o(counts_d.frame),
      .count_short_frame_o(counts_d.short_frame),
      .tmr_error_o(framer_tmr_error)
  );

  // Frames and triggers never meet, as triggers make no request in streaming mode and the
  // mode changes only at begin-of-spill.
  assign request_valid = trigger_valid || frame_valid;
  assign request = frame_valid ? frame : trigger;

  // enter the FIFO or a lost run
  rbt_trigger_runs u_runs (
      .clk_i,
      .rst_ni,
      .trigger_valid_i(request_valid),
      .trigger_i(request),
      .seal_i(seal),
      .fifo_full_i(fifo_full),
      .push_o(push),
      .push_entry_o(push_entry),
      .commit_tag_o,
      .commit_count_o,
      .count_lost_o(counts_d.lost),
      .count_dropped_o(counts_d.dropped),
      .tmr_error_o(runs_tmr_error)
  );

  // Hold the FIFO's restart while now shows the count of before the block, and in the cycle
  // that offers a trigger whose starts were taken from that count. Such a trigger is pushed
  // in that cycle or joins a lost run, and nothing pushed before it reads hits of the
  // restarted count. Frames take their starts from the running count.
  assign fifo_restart = now_old || (trigger_valid && trigger_old);

  // hold requests for the nine consumers
  rbt_trigger_fifo u_fifo (
      .clk_i,
      .rst_ni,
      .now_i,
      .restart_i(fifo_restart),
      .push_i(push),
      .push_entry_i(push_entry),
      .full_o(fifo_full),
      .fill_o,
      .req_valid_o,
      .req_o,
      .req_pop_i,
      .req_stale_o,
      .oldest_valid_o(fifo_oldest_valid),
      .oldest_start_o(fifo_oldest_start),
      .count_expired_o(counts_d.expired),
      .count_ecc_corrected_o(counts_d.ecc_corrected),
      .count_ecc_uncorrectable_o(counts_d.ecc_uncorrectable),
      .tmr_error_o(fifo_tmr_error)
  );

  // register the counter pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q <= '0;
    end else begin
      counts_q <= counts_d;
    end
  end

  assign count_trigger_o = counts_q.trigger;
  assign count_malformed_o = counts_q.malformed;
  assign count_number_jump_o = counts_q.number_jump;
  assign count_resync_error_o = counts_q.resync_error;
  assign count_lost_o = counts_q.lost;
  assign count_dropped_o = counts_q.dropped;
  assign count_expired_o = counts_q.expired;
  assign count_ecc_corrected_o = counts_q.ecc_corrected;
  assign count_ecc_uncorrectable_o = counts_q.ecc_uncorrectable;
  assign count_frame_o = counts_q.frame;
  assign count_short_frame_o = counts_q.short_frame;
  assign count_ignored_o = counts_q.ignored;

  assign tmr_error_o = decode_tmr_error || framer_tmr_error || runs_tmr_error || fifo_tmr_error;

  `RBT_ASSERT_KNOWN(TimingValidKnown, timing_valid_i, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ReqValidKnown, req_valid_o, clk_i, rst_ni)
  `RBT_ASSERT(ConfigInRange, cfg_i.latency >= latency_t'(LATENCY_MIN), clk_i, rst_ni)
  `RBT_ASSERT(FrameOrTrigger, !(trigger_valid && frame_valid), clk_i, rst_ni)

  // A block lasts three cycles or more, so every request taken before it is pushed within it,
  // the frame that it ends among them.
  `RBT_ASSERT(BlockOutlastsRequests, $rose(restart_i) |=> restart_i ##1 restart_i, clk_i, rst_ni)

endmodule
