// Rabat-TDC channel group

module rbt_group
  import rbt_pkg::*;
#(
    parameter group_t GROUP = '0
) (
    // fast domain
    input  logic                                clk_fast_i,
    input  logic                                rst_fast_ni,
    input  logic                                core_in_reset_i,
    input  logic                                core_toggle_i,
    input  coarse_t                             now_fast_i,
    input  logic           [GROUP_CHANNELS-1:0] tap_valid_i,
    input  snapshot_t      [GROUP_CHANNELS-1:0] tap_snapshot_i,
    input  tap_cycle_t     [GROUP_CHANNELS-1:0] tap_cycle_i,
    // core domain
    input  logic                                clk_core_i,
    input  logic                                rst_core_ni,
    input  logic                                fast_in_reset_i,
    input  logic                                fast_in_reset_next_i,
    input  coarse_t                             now_next_i,
    input  chan_cfg_t      [GROUP_CHANNELS-1:0] chan_cfg_i,
    input  orphan_t                             orphan_timeout_i,
    input  latency_t                            latency_next_i,
    // calibration
    input  logic                                calib_enable_i,
    input  logic                                cfg_copy_i,
    input  coarse_t                             cfg_time_i,
    input  logic                                bos_i,
    input  coarse_t                             bos_time_i,
    input  calib_log2_t                         calib_log2_i,
    input  logic           [GROUP_CHANNELS-1:0] calib_start_i,
    input  logic           [GROUP_CHANNELS-1:0] calib_abort_i,
    input  coarse_t                             calib_start_time_i,
    input  calib_access_t                       calib_access_i,
    output calib_answer_t                       calib_answer_o,
    output calib_state_t                        calib_state_o,
    output logic                                calib_done_o,
    output logic           [               1:0] calib_skip_o,
    output logic                                calib_swap_o,
    output logic                                calib_fold_o,
    output logic                                calib_ecc_corrected_o,
    output logic                                calib_ecc_uncorrectable_o,
    // walk correction
    input  walk_cfg_t                           walk_cfg_i,
    input  logic                                walk_swap_request_i,
    input  walk_access_t                        walk_access_i,
    output walk_answer_t                        walk_answer_o,
    output walk_state_t                         walk_state_o,
    output logic                                walk_swap_requested_o,
    output logic                                walk_swap_o,
    output logic                                walk_ecc_corrected_o,
    output logic                                walk_ecc_uncorrectable_o,
    output logic           [GROUP_CHANNELS-1:0] walk_loss_o,
    // requests
    input  logic                                req_valid_i,
    input  request_t                            req_i,
    output logic                                req_pop_o,
    input  logic                                req_stale_i,
    input  logic                                oldest_valid_i,
    input  coarse_t                             oldest_start_i,
    // status and fragments to the event builder
    output logic                                status_valid_o,
    output status_t                             status_o,
    input  logic                                status_pop_i,
    output logic                                frag_valid_o,
    output walk_fragment_t                      frag_o,
    input  logic                                frag_pop_i,
    output fill_t                               frag_fill_o,
    // monitor pulses, one bit per slice
    output logic           [GROUP_CHANNELS-1:0] chan_hit_o,
    output logic           [GROUP_CHANNELS-1:0] glitch_o,
    output logic           [GROUP_CHANNELS-1:0] dead_drop_o,
    output logic           [GROUP_CHANNELS-1:0] repair_o,
    output logic           [GROUP_CHANNELS-1:0] orphan_o,
    output logic           [GROUP_CHANNELS-1:0] unpaired_trailing_o,
    output logic           [GROUP_CHANNELS-1:0] queue_loss_o,
    output logic           [GROUP_CHANNELS-1:0] ring_loss_o,
    output logic           [               2:0] ecc_corrected_o,
    output logic           [               2:0] ecc_uncorrectable_o,
    output logic                                tmr_error_o
);

  `include "rbt_assert.svh"

  // Register the inputs from the shared units
  coarse_t now_q;
  logic fast_in_reset_q, fast_in_reset_state_q, capture_mask;
  chan_cfg_t [GROUP_CHANNELS-1:0] chan_cfg_q;
  orphan_t orphan_timeout_q;
  latency_t latency_q;
  logic calib_enable_q, cfg_copy_q, bos_q, walk_swap_request_q;
  coarse_t cfg_time_q, bos_time_q, calib_start_time_q;
  calib_log2_t calib_log2_q;
  logic [GROUP_CHANNELS-1:0] calib_start_q, calib_abort_q;
  walk_cfg_t walk_cfg_q;
  calib_access_t calib_access_q;
  walk_access_t walk_access_q;
  logic req_valid_q, req_stale_q, oldest_valid_q;
  request_t req_q;
  coarse_t oldest_start_q;
  logic inputs_tmr_error;

  // Flush, hand-off and hit count, also kept at the boundary
  logic flush_derandomizer, flush_calib, flush_walk, flush_l1_buffer, flush_match_engine;
  logic core_taking;
  walk_stream_t stream;

  rbt_group_inputs u_inputs (
      .clk_core_i           (clk_core_i),
      .rst_core_ni          (rst_core_ni),
      .now_next_i           (now_next_i),
      .fast_in_reset_i      (fast_in_reset_i),
      .fast_in_reset_next_i (fast_in_reset_next_i),
      .chan_cfg_i           (chan_cfg_i),
      .orphan_timeout_i     (orphan_timeout_i),
      .latency_next_i       (latency_next_i),
      .calib_enable_i       (calib_enable_i),
      .cfg_copy_i           (cfg_copy_i),
      .cfg_time_i           (cfg_time_i),
      .bos_i                (bos_i),
      .bos_time_i           (bos_time_i),
      .calib_log2_i         (calib_log2_i),
      .calib_start_i        (calib_start_i),
      .calib_abort_i        (calib_abort_i),
      .calib_start_time_i   (calib_start_time_i),
      .walk_cfg_i           (walk_cfg_i),
      .walk_swap_request_i  (walk_swap_request_i),
      .calib_access_i       (calib_access_i),
      .walk_access_i        (walk_access_i),
      .req_valid_i          (req_valid_i),
      .req_i                (req_i),
      .req_stale_i          (req_stale_i),
      .oldest_valid_i       (oldest_valid_i),
      .oldest_start_i       (oldest_start_i),
      .req_pop_i            (req_pop_o),
      .hit_valid_i          (stream.hit_valid),
      .hit_slice_i          (stream.hit.hit.slice),
      .now_o                (now_q),
      .fast_in_reset_o      (fast_in_reset_q),
      .fast_in_reset_state_o(fast_in_reset_state_q),
      .capture_mask_o       (capture_mask),
      .chan_cfg_o           (chan_cfg_q),
      .orphan_timeout_o     (orphan_timeout_q),
      .latency_o            (latency_q),
      .calib_enable_o       (calib_enable_q),
      .cfg_copy_o           (cfg_copy_q),
      .cfg_time_o           (cfg_time_q),
      .bos_o                (bos_q),
      .bos_time_o           (bos_time_q),
      .calib_log2_o         (calib_log2_q),
      .calib_start_o        (calib_start_q),
      .calib_abort_o        (calib_abort_q),
      .calib_start_time_o   (calib_start_time_q),
      .walk_cfg_o           (walk_cfg_q),
      .walk_swap_request_o  (walk_swap_request_q),
      .calib_access_o       (calib_access_q),
      .walk_access_o        (walk_access_q),
      .req_valid_o          (req_valid_q),
      .req_o                (req_q),
      .req_stale_o          (req_stale_q),
      .oldest_valid_o       (oldest_valid_q),
      .oldest_start_o       (oldest_start_q),
      .flush_derandomizer_o (flush_derandomizer),
      .flush_calib_o        (flush_calib),
      .flush_walk_o         (flush_walk),
      .flush_l1_buffer_o    (flush_l1_buffer),
      .flush_match_engine_o (flush_match_engine),
      .core_taking_o        (core_taking),
      .chan_hit_o           (chan_hit_o),
      .tmr_error_o          (inputs_tmr_error)
  );

  // Capture, fast domain
  edge_lane_t [GROUP_CHANNELS-1:0][1:0] lanes_fast;
  logic [GROUP_CHANNELS-1:0] glitch_fast, dead_drop_fast, repair_fast;
  logic capture_tmr_error;

  rbt_capture_group u_capture (
      .clk_fast_i     (clk_fast_i),
      .rst_fast_ni    (rst_fast_ni),
      .core_toggle_i  (core_toggle_i),
      .core_in_reset_i(core_in_reset_i),
      .core_taking_i  (core_taking),
      .tap_valid_i    (tap_valid_i),
      .tap_snapshot_i (tap_snapshot_i),
      .tap_cycle_i    (tap_cycle_i),
      .now_fast_i     (now_fast_i),
      .chan_cfg_i     (chan_cfg_q),
      .lanes_o        (lanes_fast),
      .glitch_o       (glitch_fast),
      .dead_drop_o    (dead_drop_fast),
      .repair_o       (repair_fast),
      .tmr_error_o    (capture_tmr_error)
  );

  // Block the fast outputs on the core side while the fast domain is in reset
  edge_lane_t [GROUP_CHANNELS-1:0][1:0] lanes;
  logic capture_tmr_seen;

  assign lanes = capture_mask ? '0 : lanes_fast;
  assign glitch_o = capture_mask ? '0 : glitch_fast;
  assign dead_drop_o = capture_mask ? '0 : dead_drop_fast;
  assign repair_o = capture_mask ? '0 : repair_fast;
  assign capture_tmr_seen = !capture_mask && capture_tmr_error;

  // Pairing and merge
  logic raw_hit_valid, raw_loss_valid;
  raw_hit_t raw_hit;
  coarse_t raw_watermark;
  logic calib_ready;
  logic derandomizer_tmr_error;

  rbt_derandomizer u_derandomizer (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .flush_i            (flush_derandomizer),
      .restart_i          (fast_in_reset_q),
      .lanes_i            (lanes),
      .cfg_i              (chan_cfg_q),
      .orphan_timeout_i   (orphan_timeout_q),
      .now_i              (now_q),
      .ready_i            (calib_ready),
      .hit_valid_o        (raw_hit_valid),
      .loss_valid_o       (raw_loss_valid),
      .hit_o              (raw_hit),
      .watermark_o        (raw_watermark),
      .orphan_o           (orphan_o),
      .unpaired_trailing_o(unpaired_trailing_o),
      .queue_loss_o       (queue_loss_o),
      .tmr_error_o        (derandomizer_tmr_error)
  );

  // Calibration: histograms, bin centers, correction tables and the fine-time lookup
  logic [GROUP_CHANNELS-1:0] chan_enable;
  group_stream_t calib_stream;
  calib_state_t calib_state;
  logic walk_ready;
  logic calib_tmr_error;
  logic walk_swap_ready;
  logic [GROUP_CHANNELS-1:0] walk_loaded;
  logic walk_bank;
  logic [GROUP_CHANNELS-1:0] walk_valid;
  logic walk_swap;

  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_chan_enable
    assign chan_enable[c] = chan_cfg_q[c].enable;
  end

  rbt_calib u_calib (
      .clk_i                    (clk_core_i),
      .rst_ni                   (rst_core_ni),
      .flush_i                  (flush_calib),
      .fast_in_reset_i          (fast_in_reset_q),
      .chan_enable_i            (chan_enable),
      .hit_valid_i              (raw_hit_valid),
      .loss_valid_i             (raw_loss_valid),
      .hit_i                    (raw_hit),
      .watermark_i              (raw_watermark),
      .hold_i                   (!walk_ready),
      .ready_o                  (calib_ready),
      .stream_o                 (calib_stream),
      .calib_enable_i           (calib_enable_q),
      .cfg_copy_i               (cfg_copy_q),
      .cfg_time_i               (cfg_time_q),
      .bos_i                    (bos_q),
      .bos_time_i               (bos_time_q),
      .calib_log2_i             (calib_log2_q),
      .calib_start_i            (calib_start_q),
      .calib_abort_i            (calib_abort_q),
      .calib_start_time_i       (calib_start_time_q),
      .calib_access_i           (calib_access_q),
      .calib_answer_o           (calib_answer_o),
      .calib_state_o            (calib_state),
      .calib_done_o             (calib_done_o),
      .calib_skip_o             (calib_skip_o),
      .calib_swap_o             (calib_swap_o),
      .calib_fold_o             (calib_fold_o),
      .calib_ecc_corrected_o    (calib_ecc_corrected_o),
      .calib_ecc_uncorrectable_o(calib_ecc_uncorrectable_o),
      .walk_cfg_i               (walk_cfg_q),
      .walk_swap_ready_i        (walk_swap_ready),
      .walk_loaded_i            (walk_loaded),
      .walk_bank_o              (walk_bank),
      .walk_valid_o             (walk_valid),
      .walk_swap_o              (walk_swap),
      .tmr_error_o              (calib_tmr_error)
  );

  // Show a start or abort from the register block's write on, also while it crosses the
  // boundary, as the histogram takes it at the coming edge. A start in a fast reset is not
  // shown, because the reset stops the run at that edge.
  always_comb begin
    calib_state_o = calib_state;
    calib_state_o.running = (calib_start_q & ~{GROUP_CHANNELS{fast_in_reset_state_q}}) |
        (calib_state.running & ~calib_abort_q);
    calib_state_o.done = calib_state.done & ~calib_start_q;
    calib_state_o.skipped = calib_state.skipped & ~calib_start_q;
  end

  // Walk correction. Calibration stops taking hits while the walk unit's queue has no room
  // for more than the hits calibration has already taken.
  logic walk_swap_requested;
  logic walk_tmr_error;

  rbt_walk u_walk (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .flush_i            (flush_walk),
      .stream_i           (calib_stream),
      .ready_o            (walk_ready),
      .stream_o           (stream),
      .bank_i             (walk_bank),
      .valid_i            (walk_valid),
      .swap_request_i     (walk_swap_request_q),
      .swap_ready_o       (walk_swap_ready),
      .swap_i             (walk_swap),
      .loaded_o           (walk_loaded),
      .access_i           (walk_access_q),
      .answer_o           (walk_answer_o),
      .state_o            (walk_state_o),
      .swap_requested_o   (walk_swap_requested),
      .swap_o             (walk_swap_o),
      .ecc_corrected_o    (walk_ecc_corrected_o),
      .ecc_uncorrectable_o(walk_ecc_uncorrectable_o),
      .loss_o             (walk_loss_o),
      .tmr_error_o        (walk_tmr_error)
  );

  // Show a swap request from the register block's write on, also while it crosses the boundary
  assign walk_swap_requested_o = walk_swap_requested || walk_swap_request_q;

  // Level-1 buffer and matching engine
  logic hold_valid;
  coarse_t hold_start;
  logic ring_rd_req, ring_rd_gnt, ring_rd_valid, ring_rd_error;
  logic [RING_ADDR_W:0] ring_rd_ptr;
  walk_hit_t ring_rd_hit;
  logic index_rd_req, index_rd_gnt, index_rd_valid, index_rd_error;
  bucket_t index_rd_bucket;
  logic [RING_ADDR_W:0] index_rd_ptr;
  bucket_t loss_bucket;
  logic loss_bit;
  logic started;
  coarse_t ring_wm;
  bucket_t fill_bucket;
  coarse_t freed_key;
  logic [RING_ADDR_W:0] head, tail;
  logic l1_tmr_error, engine_tmr_error;

  rbt_l1_buffer u_l1_buffer (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .flush_i            (flush_l1_buffer),
      .now_i              (now_q),
      .latency_i          (latency_q),
      .stream_i           (stream),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid_q),
      .oldest_start_i     (oldest_start_q),
      .ring_rd_req_i      (ring_rd_req),
      .ring_rd_ptr_i      (ring_rd_ptr),
      .ring_rd_gnt_o      (ring_rd_gnt),
      .ring_rd_valid_o    (ring_rd_valid),
      .ring_rd_hit_o      (ring_rd_hit),
      .ring_rd_error_o    (ring_rd_error),
      .index_rd_req_i     (index_rd_req),
      .index_rd_bucket_i  (index_rd_bucket),
      .index_rd_gnt_o     (index_rd_gnt),
      .index_rd_valid_o   (index_rd_valid),
      .index_rd_ptr_o     (index_rd_ptr),
      .index_rd_error_o   (index_rd_error),
      .loss_bucket_i      (loss_bucket),
      .loss_bit_o         (loss_bit),
      .started_o          (started),
      .ring_wm_o          (ring_wm),
      .fill_bucket_o      (fill_bucket),
      .freed_key_o        (freed_key),
      .head_o             (head),
      .tail_o             (tail),
      .ecc_corrected_o    (ecc_corrected_o[1:0]),
      .ecc_uncorrectable_o(ecc_uncorrectable_o[1:0]),
      .ring_loss_o        (ring_loss_o),
      .tmr_error_o        (l1_tmr_error)
  );

  rbt_match_engine #(
      .GROUP(GROUP)
  ) u_match_engine (
      .clk_i                 (clk_core_i),
      .rst_ni                (rst_core_ni),
      .flush_i               (flush_match_engine),
      .req_valid_i           (req_valid_q),
      .req_i                 (req_q),
      .req_pop_o             (req_pop_o),
      .req_stale_i           (req_stale_q),
      .hold_valid_o          (hold_valid),
      .hold_start_o          (hold_start),
      .ring_rd_req_o         (ring_rd_req),
      .ring_rd_ptr_o         (ring_rd_ptr),
      .ring_rd_gnt_i         (ring_rd_gnt),
      .ring_rd_valid_i       (ring_rd_valid),
      .ring_rd_hit_i         (ring_rd_hit),
      .ring_rd_error_i       (ring_rd_error),
      .index_rd_req_o        (index_rd_req),
      .index_rd_bucket_o     (index_rd_bucket),
      .index_rd_gnt_i        (index_rd_gnt),
      .index_rd_valid_i      (index_rd_valid),
      .index_rd_ptr_i        (index_rd_ptr),
      .index_rd_error_i      (index_rd_error),
      .loss_bucket_o         (loss_bucket),
      .loss_bit_i            (loss_bit),
      .started_i             (started),
      .ring_wm_i             (ring_wm),
      .fill_bucket_i         (fill_bucket),
      .freed_key_i           (freed_key),
      .head_i                (head),
      .tail_i                (tail),
      .status_valid_o        (status_valid_o),
      .status_o              (status_o),
      .status_pop_i          (status_pop_i),
      .status_corrected_o    (ecc_corrected_o[2]),
      .status_uncorrectable_o(ecc_uncorrectable_o[2]),
      .frag_valid_o          (frag_valid_o),
      .frag_o                (frag_o),
      .frag_pop_i            (frag_pop_i),
      .frag_fill_o           (frag_fill_o),
      .tmr_error_o           (engine_tmr_error)
  );

  assign tmr_error_o = inputs_tmr_error || capture_tmr_seen || derandomizer_tmr_error ||
      calib_tmr_error || walk_tmr_error || l1_tmr_error || engine_tmr_error;

  `RBT_ASSERT(NoLanesWhileFastReset, !rst_fast_ni |-> lanes == '0, clk_core_i, rst_core_ni)
  `RBT_ASSERT(NoLanesInFlush, flush_derandomizer |-> lanes == '0, clk_core_i, rst_core_ni)

  // The fast reset clears capture only inside a core cycle that the mask already covers,
  // also when it asserts at a fast edge that is a core edge
  `RBT_ASSERT(MaskedBeforeFastReset, $fell(rst_fast_ni) |-> capture_mask && $past(capture_mask),
              clk_fast_i, rst_core_ni)

endmodule
