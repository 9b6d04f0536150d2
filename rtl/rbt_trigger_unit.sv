// Trigger unit

`include "rbt_assert.svh"

module rbt_trigger_unit
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
#(
    localparam int unsigned Consumers = NUM_GROUPS + 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         timing_valid_i,
    input  timing_msg_t                  timing_msg_i,
    input  coarse_t                      now_i,
    input  spill_time_t                  spill_time_i,
    input  logic                         time_valid_i,
    // Only latency, window, hit limit and resync offset are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [ Consumers-1:0] req_valid_o,
    output request_t                     req_o                    [ Consumers],
    input  logic        [ Consumers-1:0] req_pop_i,
    output logic        [NUM_GROUPS-1:0] oldest_valid_o,
    output coarse_t                      oldest_start_o           [NUM_GROUPS],
    output fill_t                        fill_o,
    output logic                         bos_o,
    output logic                         spill_open_o,
    output logic                         count_trigger_o,
    output logic                         count_malformed_o,
    output logic                         count_number_jump_o,
    output logic                         count_resync_error_o,
    output logic                         count_lost_o,
    output logic                         count_dropped_o,
    output logic                         count_expired_o,
    output logic                         count_ecc_corrected_o,
    output logic                         count_ecc_uncorrectable_o,
    output logic                         tmr_error_o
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
  } counts_t;

  logic     trigger_valid;
  request_t trigger;
  logic     seal;
  logic     fifo_full;
  logic     push;
  request_t push_entry;
  logic     decode_tmr_error;
  logic     runs_tmr_error;
  logic     fifo_tmr_error;
  counts_t  counts_d;
  counts_t  counts_q;

  // decode and check messages
  rbt_trigger_decode u_decode (
      .clk_i,
      .rst_ni,
      .timing_valid_i,
      .timing_msg_i,
      .now_i,
      .spill_time_i,
      .time_valid_i,
      .latency_i(cfg_i.latency),
      .window_i(cfg_i.window),
      .hit_limit_i(cfg_i.hit_limit),
      .resync_offset_i(cfg_i.resync_offset),
      .trigger_valid_o(trigger_valid),
      .trigger_o(trigger),
      .seal_o(seal),
      .bos_o,
      .spill_open_o,
      .count_trigger_o(counts_d.trigger),
      .count_malformed_o(counts_d.malformed),
      .count_number_jump_o(counts_d.number_jump),
      .count_resync_error_o(counts_d.resync_error),
      .tmr_error_o(decode_tmr_error)
  );

  // enter the FIFO or a lost run
  rbt_trigger_runs u_runs (
      .clk_i,
      .rst_ni,
      .trigger_valid_i(trigger_valid),
      .trigger_i(trigger),
      .seal_i(seal),
      .fifo_full_i(fifo_full),
      .push_o(push),
      .push_entry_o(push_entry),
      .count_lost_o(counts_d.lost),
      .count_dropped_o(counts_d.dropped),
      .tmr_error_o(runs_tmr_error)
  );

  // hold requests for the nine consumers
  rbt_trigger_fifo u_fifo (
      .clk_i,
      .rst_ni,
      .now_i,
      .push_i(push),
      .push_entry_i(push_entry),
      .full_o(fifo_full),
      .fill_o,
      .req_valid_o,
      .req_o,
      .req_pop_i,
      .oldest_valid_o,
      .oldest_start_o,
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

  assign tmr_error_o = decode_tmr_error || runs_tmr_error || fifo_tmr_error;

  `RBT_ASSERT_KNOWN(TimingValidKnown, timing_valid_i, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ReqValidKnown, req_valid_o, clk_i, rst_ni)
  `RBT_ASSERT(ConfigInRange, cfg_i.latency >= latency_t'(LATENCY_MIN), clk_i, rst_ni)

endmodule
