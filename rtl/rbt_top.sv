// Rabat-TDC top level

module rbt_top
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                          clk_fast_i,
    input  logic                          rst_fast_ni,
    input  logic                          clk_core_i,
    input  logic                          rst_core_ni,
    // tap-latch macros (fast)
    input  logic       [NUM_CHANNELS-1:0] tap_valid_i,
    input  snapshot_t  [NUM_CHANNELS-1:0] tap_snapshot_i,
    input  tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle_i,
    output tap_cycle_t                    coarse_tag_o,
    // timing receiver (core)
    input  logic                          timing_valid_i,
    input  logic       [      DATA_W-1:0] timing_msg_i,
    output logic                          busy_o,
    // event data (core)
    output logic       [      DATA_W-1:0] m_axis_tdata_o,
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic                          m_axis_tlast_o,
    // control (core)
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  apb_addr_t                     paddr_i,
    input  apb_data_t                     pwdata_i,
    input  logic       [             3:0] pstrb_i,
    input  logic       [             2:0] pprot_i,
    output apb_data_t                     prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          irq_o
);

  `include "rbt_assert.svh"

  localparam int unsigned CONSUMERS = NUM_GROUPS + 1;
  localparam int unsigned BUILDER = NUM_GROUPS;

  // Resets
  logic rst_fast_n, rst_core_n;
  logic fast_in_reset, fast_in_reset_next, core_in_reset;

  rbt_reset_ctrl u_reset_ctrl (
      .clk_fast_i          (clk_fast_i),
      .rst_fast_ni         (rst_fast_ni),
      .clk_core_i          (clk_core_i),
      .rst_core_ni         (rst_core_ni),
      .rst_fast_no         (rst_fast_n),
      .rst_core_no         (rst_core_n),
      .fast_in_reset_o     (fast_in_reset),
      .fast_in_reset_next_o(fast_in_reset_next),
      .core_in_reset_o     (core_in_reset)
  );

  // Time base
  timing_msg_t timing_msg;
  coarse_t [NUM_GROUPS-1:0] now_fast;
  logic core_toggle;
  coarse_t now;
  coarse_t now_trigger;
  coarse_t [NUM_GROUPS-1:0] now_next_group;
  spill_time_t spill_time;
  logic time_valid;
  logic time_tmr_error;
  run_cfg_t run_cfg;
  pack_cfg_t pack_cfg;
  coarse_t bos_time;
  frame_mark_t frame_mark;
  logic frame_open;
  coarse_t frame_open_start;
  logic core_ready;
  logic timing_valid;

  assign timing_msg = timing_msg_t'(timing_msg_i);

  rbt_time_base u_time_base (
      .clk_fast_i        (clk_fast_i),
      .rst_fast_ni       (rst_fast_n),
      .clk_core_i        (clk_core_i),
      .rst_core_ni       (rst_core_n),
      .fast_in_reset_i   (fast_in_reset),
      .core_in_reset_i   (core_in_reset),
      .core_ready_i      (core_ready),
      .timing_valid_i    (timing_valid_i),
      .timing_msg_i      (timing_msg),
      .timing_valid_o    (timing_valid),
      .coarse_tag_o      (coarse_tag_o),
      .now_fast_o        (now_fast),
      .core_toggle_o     (core_toggle),
      .now_o             (now),
      .now_trigger_o     (now_trigger),
      .now_next_group_o  (now_next_group),
      .spill_time_o      (spill_time),
      .time_valid_o      (time_valid),
      .run_cfg_i         (run_cfg),
      .bos_time_o        (bos_time),
      .frame_mark_o      (frame_mark),
      .frame_open_o      (frame_open),
      .frame_open_start_o(frame_open_start),
      .tmr_error_o       (time_tmr_error)
  );

  // Registers
  global_cfg_t global_cfg;
  latency_t latency_next;
  chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;
  logic [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] cnt_pulse;
  logic [NUM_CHANNELS-1:0] chan_hit, chan_queue_loss, chan_ring_loss;
  logic bos, spill_open;
  logic cfg_copy;
  coarse_t cfg_time;
  calib_log2_t calib_log2;
  logic [NUM_CHANNELS-1:0] calib_start, calib_abort;
  coarse_t calib_start_time;
  calib_access_t [NUM_GROUPS-1:0] calib_access;
  calib_answer_t [NUM_GROUPS-1:0] calib_answer;
  calib_state_t [NUM_GROUPS-1:0] calib_state;
  logic [NUM_GROUPS-1:0] calib_done, calib_swap, calib_fold;
  logic [NUM_GROUPS-1:0][1:0] calib_skip;
  logic [NUM_GROUPS-1:0] calib_ecc_corrected, calib_ecc_uncorrectable;
  walk_cfg_t [NUM_GROUPS-1:0] walk_cfg;
  logic [NUM_GROUPS-1:0] walk_swap_request;
  walk_access_t [NUM_GROUPS-1:0] walk_access;
  walk_answer_t [NUM_GROUPS-1:0] walk_answer;
  walk_state_t [NUM_GROUPS-1:0] walk_state;
  logic [NUM_GROUPS-1:0] walk_swap_requested, walk_swap;
  logic [NUM_GROUPS-1:0] walk_ecc_corrected, walk_ecc_uncorrectable;
  logic [NUM_CHANNELS-1:0] chan_walk_loss;

  // Trigger unit
  logic [CONSUMERS-1:0] req_valid, req_pop;
  request_t req[CONSUMERS];
  fill_t trigger_fill;
  request_tag_t commit_tag;
  event_count_t commit_count;
  logic [NUM_GROUPS-1:0] req_stale;
  logic [NUM_GROUPS-1:0] oldest_valid;
  coarse_t oldest_start[NUM_GROUPS];
  logic count_trigger, count_malformed, count_number_jump, count_resync_error;
  logic count_lost, count_dropped, count_expired;
  logic count_frame, count_short_frame, count_ignored;
  logic trigger_ecc_corrected, trigger_ecc_uncorrectable;
  logic trigger_tmr_error;

  rbt_trigger_unit u_trigger_unit (
      .clk_i                    (clk_core_i),
      .rst_ni                   (rst_core_n),
      .timing_valid_i           (timing_valid),
      .timing_msg_i             (timing_msg),
      .now_i                    (now_trigger),
      .spill_time_i             (spill_time),
      .time_valid_i             (time_valid),
      .restart_i                (fast_in_reset),
      .cfg_i                    (global_cfg),
      .run_cfg_i                (run_cfg),
      .pack_cfg_i               (pack_cfg),
      .frame_mark_i             (frame_mark),
      .frame_open_i             (frame_open),
      .frame_open_start_i       (frame_open_start),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop),
      .req_stale_o              (req_stale),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .fill_o                   (trigger_fill),
      .commit_tag_o             (commit_tag),
      .commit_count_o           (commit_count),
      .bos_o                    (bos),
      .spill_open_o             (spill_open),
      .count_trigger_o          (count_trigger),
      .count_malformed_o        (count_malformed),
      .count_number_jump_o      (count_number_jump),
      .count_resync_error_o     (count_resync_error),
      .count_lost_o             (count_lost),
      .count_dropped_o          (count_dropped),
      .count_expired_o          (count_expired),
      .count_ecc_corrected_o    (trigger_ecc_corrected),
      .count_ecc_uncorrectable_o(trigger_ecc_uncorrectable),
      .count_frame_o            (count_frame),
      .count_short_frame_o      (count_short_frame),
      .count_ignored_o          (count_ignored),
      .tmr_error_o              (trigger_tmr_error)
  );

  // Eight groups
  logic [NUM_GROUPS-1:0] status_valid, status_pop, frag_valid, frag_pop;
  status_t status[NUM_GROUPS];
  walk_fragment_t frag[NUM_GROUPS];
  fill_t frag_fill[NUM_GROUPS];
  logic [NUM_CHANNELS-1:0] glitch, dead_drop, decode_repair, orphan, unpaired_trailing;
  logic [NUM_GROUPS-1:0][2:0] group_ecc_corrected, group_ecc_uncorrectable;
  logic [NUM_GROUPS-1:0] group_tmr_error;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
    localparam int unsigned FIRST = g * GROUP_CHANNELS;

    rbt_group #(
        .GROUP(group_t'(g))
    ) u_group (
        .clk_fast_i               (clk_fast_i),
        .rst_fast_ni              (rst_fast_n),
        .core_in_reset_i          (core_in_reset),
        .core_toggle_i            (core_toggle),
        .now_fast_i               (now_fast[g]),
        .tap_valid_i              (tap_valid_i[FIRST+:GROUP_CHANNELS]),
        .tap_snapshot_i           (tap_snapshot_i[FIRST+:GROUP_CHANNELS]),
        .tap_cycle_i              (tap_cycle_i[FIRST+:GROUP_CHANNELS]),
        .clk_core_i               (clk_core_i),
        .rst_core_ni              (rst_core_n),
        .fast_in_reset_i          (fast_in_reset),
        .fast_in_reset_next_i     (fast_in_reset_next),
        .now_next_i               (now_next_group[g]),
        .chan_cfg_i               (chan_cfg[FIRST+:GROUP_CHANNELS]),
        .orphan_timeout_i         (global_cfg.orphan_timeout),
        .latency_next_i           (latency_next),
        .calib_enable_i           (run_cfg.calib_enable),
        .cfg_copy_i               (cfg_copy),
        .cfg_time_i               (cfg_time),
        .bos_i                    (bos),
        .bos_time_i               (bos_time),
        .calib_log2_i             (calib_log2),
        .calib_start_i            (calib_start[FIRST+:GROUP_CHANNELS]),
        .calib_abort_i            (calib_abort[FIRST+:GROUP_CHANNELS]),
        .calib_start_time_i       (calib_start_time),
        .calib_access_i           (calib_access[g]),
        .calib_answer_o           (calib_answer[g]),
        .calib_state_o            (calib_state[g]),
        .calib_done_o             (calib_done[g]),
        .calib_skip_o             (calib_skip[g]),
        .calib_swap_o             (calib_swap[g]),
        .calib_fold_o             (calib_fold[g]),
        .calib_ecc_corrected_o    (calib_ecc_corrected[g]),
        .calib_ecc_uncorrectable_o(calib_ecc_uncorrectable[g]),
        .walk_cfg_i               (walk_cfg[g]),
        .walk_swap_request_i      (walk_swap_request[g]),
        .walk_access_i            (walk_access[g]),
        .walk_answer_o            (walk_answer[g]),
        .walk_state_o             (walk_state[g]),
        .walk_swap_requested_o    (walk_swap_requested[g]),
        .walk_swap_o              (walk_swap[g]),
        .walk_ecc_corrected_o     (walk_ecc_corrected[g]),
        .walk_ecc_uncorrectable_o (walk_ecc_uncorrectable[g]),
        .walk_loss_o              (chan_walk_loss[FIRST+:GROUP_CHANNELS]),
        .req_valid_i              (req_valid[g]),
        .req_i                    (req[g]),
        .req_pop_o                (req_pop[g]),
        .req_stale_i              (req_stale[g]),
        .oldest_valid_i           (oldest_valid[g]),
        .oldest_start_i           (oldest_start[g]),
        .status_valid_o           (status_valid[g]),
        .status_o                 (status[g]),
        .status_pop_i             (status_pop[g]),
        .frag_valid_o             (frag_valid[g]),
        .frag_o                   (frag[g]),
        .frag_pop_i               (frag_pop[g]),
        .frag_fill_o              (frag_fill[g]),
        .chan_hit_o               (chan_hit[FIRST+:GROUP_CHANNELS]),
        .glitch_o                 (glitch[FIRST+:GROUP_CHANNELS]),
        .dead_drop_o              (dead_drop[FIRST+:GROUP_CHANNELS]),
        .repair_o                 (decode_repair[FIRST+:GROUP_CHANNELS]),
        .orphan_o                 (orphan[FIRST+:GROUP_CHANNELS]),
        .unpaired_trailing_o      (unpaired_trailing[FIRST+:GROUP_CHANNELS]),
        .queue_loss_o             (chan_queue_loss[FIRST+:GROUP_CHANNELS]),
        .ring_loss_o              (chan_ring_loss[FIRST+:GROUP_CHANNELS]),
        .ecc_corrected_o          (group_ecc_corrected[g]),
        .ecc_uncorrectable_o      (group_ecc_uncorrectable[g]),
        .tmr_error_o              (group_tmr_error[g])
    );
  end

  // Event builder
  logic build_valid, build_last, build_ready;
  logic [DATA_W-1:0] build_data;
  logic count_event, count_truncated, count_status_error;
  logic builder_tmr_error;

  rbt_event_builder u_event_builder (
      .clk_i               (clk_core_i),
      .rst_ni              (rst_core_n),
      .req_valid_i         (req_valid[BUILDER]),
      .req_i               (req[BUILDER]),
      .req_pop_o           (req_pop[BUILDER]),
      .commit_tag_i        (commit_tag),
      .commit_count_i      (commit_count),
      .status_valid_i      (status_valid),
      .status_i            (status),
      .status_pop_o        (status_pop),
      .frag_valid_i        (frag_valid),
      .frag_i              (frag),
      .frag_pop_o          (frag_pop),
      .out_ready_i         (build_ready),
      .out_valid_o         (build_valid),
      .out_data_o          (build_data),
      .out_last_o          (build_last),
      .count_event_o       (count_event),
      .count_truncated_o   (count_truncated),
      .count_status_error_o(count_status_error),
      .tmr_error_o         (builder_tmr_error)
  );

  // Output and throttle
  fill_t readout_fill;
  logic readout_ecc_corrected, readout_ecc_uncorrectable;
  logic readout_tmr_error, throttle_tmr_error;
  logic busy;

  rbt_readout u_readout (
      .clk_i                    (clk_core_i),
      .rst_ni                   (rst_core_n),
      .in_valid_i               (build_valid),
      .in_data_i                (build_data),
      .in_last_i                (build_last),
      .ready_o                  (build_ready),
      .m_axis_tdata_o           (m_axis_tdata_o),
      .m_axis_tvalid_o          (m_axis_tvalid_o),
      .m_axis_tready_i          (m_axis_tready_i),
      .m_axis_tlast_o           (m_axis_tlast_o),
      .fill_o                   (readout_fill),
      .count_ecc_corrected_o    (readout_ecc_corrected),
      .count_ecc_uncorrectable_o(readout_ecc_uncorrectable),
      .tmr_error_o              (readout_tmr_error)
  );

  rbt_throttle u_throttle (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_n),
      .trigger_fill_i (trigger_fill),
      .frag_fill_i    (frag_fill),
      .readout_fill_i (readout_fill),
      .busy_trigger_i (global_cfg.busy_trigger),
      .busy_fragment_i(global_cfg.busy_fragment),
      .busy_readout_i (global_cfg.busy_readout),
      .busy_o         (busy),
      .tmr_error_o    (throttle_tmr_error)
  );

  assign busy_o = busy;

  // Gather the counter pulses, one row per counter
  always_comb begin
    cnt_pulse = '0;
    cnt_pulse[CNT_TRIGGERS][0] = count_trigger;
    cnt_pulse[CNT_MALFORMED][0] = count_malformed;
    cnt_pulse[CNT_NUMBER_JUMPS][0] = count_number_jump;
    cnt_pulse[CNT_RESYNC_ERRORS][0] = count_resync_error;
    cnt_pulse[CNT_LOST_TRIGGERS][0] = count_lost;
    cnt_pulse[CNT_DROPPED_EVENTS][0] = count_dropped;
    cnt_pulse[CNT_EXPIRED][0] = count_expired;
    cnt_pulse[CNT_GLITCHES] = glitch;
    cnt_pulse[CNT_DEAD_TIME_DROPS] = dead_drop;
    cnt_pulse[CNT_UNPAIRED_TRAILING] = unpaired_trailing;
    cnt_pulse[CNT_ORPHANS] = orphan;
    cnt_pulse[CNT_QUEUE_LOSSES] = chan_queue_loss;
    cnt_pulse[CNT_RING_LOSSES] = chan_ring_loss;
    cnt_pulse[CNT_ECC_CORRECTED][3*NUM_GROUPS-1:0] = group_ecc_corrected;
    cnt_pulse[CNT_ECC_CORRECTED][3*NUM_GROUPS] = readout_ecc_corrected;
    cnt_pulse[CNT_ECC_CORRECTED][3*NUM_GROUPS+1] = trigger_ecc_corrected;
    cnt_pulse[CNT_ECC_CORRECTED][3*NUM_GROUPS+2+:NUM_GROUPS] = calib_ecc_corrected;
    cnt_pulse[CNT_ECC_CORRECTED][4*NUM_GROUPS+2+:NUM_GROUPS] = walk_ecc_corrected;
    cnt_pulse[CNT_ECC_UNCORRECTABLE][3*NUM_GROUPS-1:0] = group_ecc_uncorrectable;
    cnt_pulse[CNT_ECC_UNCORRECTABLE][3*NUM_GROUPS] = readout_ecc_uncorrectable;
    cnt_pulse[CNT_ECC_UNCORRECTABLE][3*NUM_GROUPS+1] = trigger_ecc_uncorrectable;
    cnt_pulse[CNT_ECC_UNCORRECTABLE][3*NUM_GROUPS+2+:NUM_GROUPS] = calib_ecc_uncorrectable;
    cnt_pulse[CNT_ECC_UNCORRECTABLE][4*NUM_GROUPS+2+:NUM_GROUPS] = walk_ecc_uncorrectable;
    // One bit per source, because the register block counts the row once a cycle
    cnt_pulse[CNT_TMR_DISAGREE][0] = time_tmr_error;
    cnt_pulse[CNT_TMR_DISAGREE][1] = trigger_tmr_error;
    cnt_pulse[CNT_TMR_DISAGREE][2+:NUM_GROUPS] = group_tmr_error;
    cnt_pulse[CNT_TMR_DISAGREE][NUM_GROUPS+2] = builder_tmr_error;
    cnt_pulse[CNT_TMR_DISAGREE][NUM_GROUPS+3] = readout_tmr_error;
    cnt_pulse[CNT_TMR_DISAGREE][NUM_GROUPS+4] = throttle_tmr_error;
    cnt_pulse[CNT_EVENTS][0] = count_event;
    cnt_pulse[CNT_TRUNCATED][0] = count_truncated;
    cnt_pulse[CNT_STATUS_ERRORS][0] = count_status_error;
    cnt_pulse[CNT_FRAMES][0] = count_frame;
    cnt_pulse[CNT_SHORT_FRAMES][0] = count_short_frame;
    cnt_pulse[CNT_IGNORED_TRIGGERS][0] = count_ignored;
    cnt_pulse[CNT_CALIB_SKIPS][2*NUM_GROUPS-1:0] = calib_skip;
    cnt_pulse[CNT_CALIB_SWAPS][NUM_GROUPS-1:0] = calib_swap;
    cnt_pulse[CNT_DECODE_REPAIRS] = decode_repair;
    cnt_pulse[CNT_CALIB_FOLDS][NUM_GROUPS-1:0] = calib_fold;
    cnt_pulse[CNT_WALK_SWAPS][NUM_GROUPS-1:0] = walk_swap;
  end

  rbt_regs u_regs (
      .clk_i                (clk_core_i),
      .rst_ni               (rst_core_n),
      .psel_i               (psel_i),
      .penable_i            (penable_i),
      .pwrite_i             (pwrite_i),
      .paddr_i              (paddr_i),
      .pwdata_i             (pwdata_i),
      .pstrb_i              (pstrb_i),
      .pprot_i              (pprot_i),
      .prdata_o             (prdata_o),
      .pready_o             (pready_o),
      .pslverr_o            (pslverr_o),
      .core_ready_o         (core_ready),
      .bos_i                (bos),
      .spill_open_i         (spill_open),
      .time_valid_i         (time_valid),
      .fast_in_reset_i      (fast_in_reset),
      .busy_i               (busy),
      .now_i                (now),
      .bos_time_i           (bos_time),
      .cnt_pulse_i          (cnt_pulse),
      .chan_hit_i           (chan_hit),
      .chan_queue_loss_i    (chan_queue_loss),
      .chan_ring_loss_i     (chan_ring_loss),
      .chan_walk_loss_i     (chan_walk_loss),
      .global_cfg_o         (global_cfg),
      .latency_next_o       (latency_next),
      .chan_cfg_o           (chan_cfg),
      .run_cfg_o            (run_cfg),
      .pack_cfg_o           (pack_cfg),
      .cfg_copy_o           (cfg_copy),
      .cfg_time_o           (cfg_time),
      .calib_log2_o         (calib_log2),
      .calib_start_o        (calib_start),
      .calib_abort_o        (calib_abort),
      .calib_start_time_o   (calib_start_time),
      .calib_access_o       (calib_access),
      .calib_answer_i       (calib_answer),
      .calib_state_i        (calib_state),
      .calib_done_i         (calib_done),
      .walk_cfg_o           (walk_cfg),
      .walk_swap_request_o  (walk_swap_request),
      .walk_access_o        (walk_access),
      .walk_answer_i        (walk_answer),
      .walk_state_i         (walk_state),
      .walk_swap_requested_i(walk_swap_requested),
      .irq_o                (irq_o)
  );

`ifndef SYNTHESIS
  // A flop whose reset has been low since time zero sees no reset event in simulation and
  // takes its reset value only at its first clock edge, so the port checks in reset start
  // after the first core edge.
  // The check flag starts clear before any edge, which only an initial value can express.
  /* verilator lint_off PROCASSINIT */
  bit core_clocked = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk_core_i) core_clocked <= 1'b1;
`endif

  // AXI4-Stream master: data held while not accepted
  `RBT_ASSERT(AxisHold, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                        (m_axis_tdata_o) && $stable(m_axis_tlast_o), clk_core_i, rst_core_n)
  `RBT_ASSERT(AxisQuietInReset, core_clocked && !rst_core_n |-> !m_axis_tvalid_o, clk_core_i, 1'b1)
  `RBT_ASSERT_KNOWN(AxisValidKnown, m_axis_tvalid_o, clk_core_i, rst_core_n)
  `RBT_ASSERT_KNOWN(AxisDataKnown, m_axis_tvalid_o ? {m_axis_tdata_o, m_axis_tlast_o} : '0,
                    clk_core_i, rst_core_n)

  // APB4 slave
  `RBT_ASSERT(ApbSetupFirst, $rose(penable_i) |-> $past(psel_i && !penable_i), clk_core_i,
              rst_core_n)
  `RBT_ASSERT(ApbHeldInAccess, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                               (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable
                               (pstrb_i), clk_core_i, rst_core_n)
  `RBT_ASSERT(ApbNotReadyInReset, core_clocked && !rst_core_n |-> !pready_o, clk_core_i, 1'b1)
  `RBT_ASSERT(ApbErrorInAccess, pslverr_o |-> psel_i && penable_i && pready_o, clk_core_i,
              rst_core_n)
  `RBT_ASSERT_KNOWN(ApbReadKnown, psel_i && penable_i && pready_o ? prdata_o : '0, clk_core_i,
                    rst_core_n)
  `RBT_ASSERT_KNOWN(IrqKnown, irq_o, clk_core_i, rst_core_n)

  // Cover points
  `RBT_COVER(AxisStall, m_axis_tvalid_o && !m_axis_tready_i, clk_core_i, rst_core_n)
  `RBT_COVER(AxisEventEnds, m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o, clk_core_i,
             rst_core_n)
  `RBT_COVER(ApbError, pslverr_o, clk_core_i, rst_core_n)
  `RBT_COVER(ApbBackToBack, psel_i && penable_i && pready_o ##1 psel_i && !penable_i, clk_core_i,
             rst_core_n)
  `RBT_COVER(BusyRaised, $rose(busy_o), clk_core_i, rst_core_n)
  `RBT_COVER(IrqRaised, $rose(irq_o), clk_core_i, rst_core_n)
  `RBT_COVER(FastResetAlone, fast_in_reset && rst_core_n, clk_core_i, rst_core_n)

endmodule
