// Group boundary unit against a changed copy of itself
module group_inputs_equiv
  import rbt_pkg::*;
(
    input logic clk_i,
    input coarse_t now_next_i,
    input logic fast_in_reset_i,
    input logic fast_in_reset_next_i,
    input chan_cfg_t [GROUP_CHANNELS-1:0] chan_cfg_i,
    input orphan_t orphan_timeout_i,
    input latency_t latency_next_i,
    input logic calib_enable_i,
    input logic cfg_copy_i,
    input coarse_t cfg_time_i,
    input logic bos_i,
    input coarse_t bos_time_i,
    input calib_log2_t calib_log2_i,
    input logic [GROUP_CHANNELS-1:0] calib_start_i,
    input logic [GROUP_CHANNELS-1:0] calib_abort_i,
    input coarse_t calib_start_time_i,
    input walk_cfg_t walk_cfg_i,
    input logic walk_swap_request_i,
    input calib_access_t calib_access_i,
    input walk_access_t walk_access_i,
    input logic req_valid_i,
    input request_t req_i,
    input logic req_stale_i,
    input logic oldest_valid_i,
    input coarse_t oldest_start_i,
    input logic req_pop_i,
    input logic hit_valid_i,
    input slice_t hit_slice_i
);
  logic boot_q = 1'b0;
  logic rst_ni;
  coarse_t gold_now_o;
  logic gold_fast_in_reset_o;
  logic gold_fast_in_reset_state_o;
  logic gold_capture_mask_o;
  chan_cfg_t [GROUP_CHANNELS-1:0] gold_chan_cfg_o;
  orphan_t gold_orphan_timeout_o;
  latency_t gold_latency_o;
  logic gold_calib_enable_o;
  logic gold_cfg_copy_o;
  coarse_t gold_cfg_time_o;
  logic gold_bos_o;
  coarse_t gold_bos_time_o;
  calib_log2_t gold_calib_log2_o;
  logic [GROUP_CHANNELS-1:0] gold_calib_start_o;
  logic [GROUP_CHANNELS-1:0] gold_calib_abort_o;
  coarse_t gold_calib_start_time_o;
  walk_cfg_t gold_walk_cfg_o;
  logic gold_walk_swap_request_o;
  calib_access_t gold_calib_access_o;
  walk_access_t gold_walk_access_o;
  logic gold_req_valid_o;
  request_t gold_req_o;
  logic gold_req_stale_o;
  logic gold_oldest_valid_o;
  coarse_t gold_oldest_start_o;
  logic gold_flush_derandomizer_o;
  logic gold_flush_calib_o;
  logic gold_flush_walk_o;
  logic gold_flush_l1_buffer_o;
  logic gold_flush_match_engine_o;
  logic gold_core_taking_o;
  logic [GROUP_CHANNELS-1:0] gold_chan_hit_o;
  logic gold_tmr_error_o;
  coarse_t gate_now_o;
  logic gate_fast_in_reset_o;
  logic gate_fast_in_reset_state_o;
  logic gate_capture_mask_o;
  chan_cfg_t [GROUP_CHANNELS-1:0] gate_chan_cfg_o;
  orphan_t gate_orphan_timeout_o;
  latency_t gate_latency_o;
  logic gate_calib_enable_o;
  logic gate_cfg_copy_o;
  coarse_t gate_cfg_time_o;
  logic gate_bos_o;
  coarse_t gate_bos_time_o;
  calib_log2_t gate_calib_log2_o;
  logic [GROUP_CHANNELS-1:0] gate_calib_start_o;
  logic [GROUP_CHANNELS-1:0] gate_calib_abort_o;
  coarse_t gate_calib_start_time_o;
  walk_cfg_t gate_walk_cfg_o;
  logic gate_walk_swap_request_o;
  calib_access_t gate_calib_access_o;
  walk_access_t gate_walk_access_o;
  logic gate_req_valid_o;
  request_t gate_req_o;
  logic gate_req_stale_o;
  logic gate_oldest_valid_o;
  coarse_t gate_oldest_start_o;
  logic gate_flush_derandomizer_o;
  logic gate_flush_calib_o;
  logic gate_flush_walk_o;
  logic gate_flush_l1_buffer_o;
  logic gate_flush_match_engine_o;
  logic gate_core_taking_o;
  logic [GROUP_CHANNELS-1:0] gate_chan_hit_o;
  logic gate_tmr_error_o;

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  rbt_group_inputs u_gold (
      .clk_core_i(clk_i),
      .rst_core_ni(rst_ni),
      .now_next_i(now_next_i),
      .fast_in_reset_i(fast_in_reset_i),
      .fast_in_reset_next_i(fast_in_reset_next_i),
      .chan_cfg_i(chan_cfg_i),
      .orphan_timeout_i(orphan_timeout_i),
      .latency_next_i(latency_next_i),
      .calib_enable_i(calib_enable_i),
      .cfg_copy_i(cfg_copy_i),
      .cfg_time_i(cfg_time_i),
      .bos_i(bos_i),
      .bos_time_i(bos_time_i),
      .calib_log2_i(calib_log2_i),
      .calib_start_i(calib_start_i),
      .calib_abort_i(calib_abort_i),
      .calib_start_time_i(calib_start_time_i),
      .walk_cfg_i(walk_cfg_i),
      .walk_swap_request_i(walk_swap_request_i),
      .calib_access_i(calib_access_i),
      .walk_access_i(walk_access_i),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_stale_i(req_stale_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_start_i(oldest_start_i),
      .req_pop_i(req_pop_i),
      .hit_valid_i(hit_valid_i),
      .hit_slice_i(hit_slice_i),
      .now_o(gold_now_o),
      .fast_in_reset_o(gold_fast_in_reset_o),
      .fast_in_reset_state_o(gold_fast_in_reset_state_o),
      .capture_mask_o(gold_capture_mask_o),
      .chan_cfg_o(gold_chan_cfg_o),
      .orphan_timeout_o(gold_orphan_timeout_o),
      .latency_o(gold_latency_o),
      .calib_enable_o(gold_calib_enable_o),
      .cfg_copy_o(gold_cfg_copy_o),
      .cfg_time_o(gold_cfg_time_o),
      .bos_o(gold_bos_o),
      .bos_time_o(gold_bos_time_o),
      .calib_log2_o(gold_calib_log2_o),
      .calib_start_o(gold_calib_start_o),
      .calib_abort_o(gold_calib_abort_o),
      .calib_start_time_o(gold_calib_start_time_o),
      .walk_cfg_o(gold_walk_cfg_o),
      .walk_swap_request_o(gold_walk_swap_request_o),
      .calib_access_o(gold_calib_access_o),
      .walk_access_o(gold_walk_access_o),
      .req_valid_o(gold_req_valid_o),
      .req_o(gold_req_o),
      .req_stale_o(gold_req_stale_o),
      .oldest_valid_o(gold_oldest_valid_o),
      .oldest_start_o(gold_oldest_start_o),
      .flush_derandomizer_o(gold_flush_derandomizer_o),
      .flush_calib_o(gold_flush_calib_o),
      .flush_walk_o(gold_flush_walk_o),
      .flush_l1_buffer_o(gold_flush_l1_buffer_o),
      .flush_match_engine_o(gold_flush_match_engine_o),
      .core_taking_o(gold_core_taking_o),
      .chan_hit_o(gold_chan_hit_o),
      .tmr_error_o(gold_tmr_error_o)
  );

  rbt_group_inputs_gate u_gate (
      .clk_core_i(clk_i),
      .rst_core_ni(rst_ni),
      .now_next_i(now_next_i),
      .fast_in_reset_i(fast_in_reset_i),
      .fast_in_reset_next_i(fast_in_reset_next_i),
      .chan_cfg_i(chan_cfg_i),
      .orphan_timeout_i(orphan_timeout_i),
      .latency_next_i(latency_next_i),
      .calib_enable_i(calib_enable_i),
      .cfg_copy_i(cfg_copy_i),
      .cfg_time_i(cfg_time_i),
      .bos_i(bos_i),
      .bos_time_i(bos_time_i),
      .calib_log2_i(calib_log2_i),
      .calib_start_i(calib_start_i),
      .calib_abort_i(calib_abort_i),
      .calib_start_time_i(calib_start_time_i),
      .walk_cfg_i(walk_cfg_i),
      .walk_swap_request_i(walk_swap_request_i),
      .calib_access_i(calib_access_i),
      .walk_access_i(walk_access_i),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_stale_i(req_stale_i),
      .oldest_valid_i(oldest_valid_i),
      .oldest_start_i(oldest_start_i),
      .req_pop_i(req_pop_i),
      .hit_valid_i(hit_valid_i),
      .hit_slice_i(hit_slice_i),
      .now_o(gate_now_o),
      .fast_in_reset_o(gate_fast_in_reset_o),
      .fast_in_reset_state_o(gate_fast_in_reset_state_o),
      .capture_mask_o(gate_capture_mask_o),
      .chan_cfg_o(gate_chan_cfg_o),
      .orphan_timeout_o(gate_orphan_timeout_o),
      .latency_o(gate_latency_o),
      .calib_enable_o(gate_calib_enable_o),
      .cfg_copy_o(gate_cfg_copy_o),
      .cfg_time_o(gate_cfg_time_o),
      .bos_o(gate_bos_o),
      .bos_time_o(gate_bos_time_o),
      .calib_log2_o(gate_calib_log2_o),
      .calib_start_o(gate_calib_start_o),
      .calib_abort_o(gate_calib_abort_o),
      .calib_start_time_o(gate_calib_start_time_o),
      .walk_cfg_o(gate_walk_cfg_o),
      .walk_swap_request_o(gate_walk_swap_request_o),
      .calib_access_o(gate_calib_access_o),
      .walk_access_o(gate_walk_access_o),
      .req_valid_o(gate_req_valid_o),
      .req_o(gate_req_o),
      .req_stale_o(gate_req_stale_o),
      .oldest_valid_o(gate_oldest_valid_o),
      .oldest_start_o(gate_oldest_start_o),
      .flush_derandomizer_o(gate_flush_derandomizer_o),
      .flush_calib_o(gate_flush_calib_o),
      .flush_walk_o(gate_flush_walk_o),
      .flush_l1_buffer_o(gate_flush_l1_buffer_o),
      .flush_match_engine_o(gate_flush_match_engine_o),
      .core_taking_o(gate_core_taking_o),
      .chan_hit_o(gate_chan_hit_o),
      .tmr_error_o(gate_tmr_error_o)
  );

  // Every output equal after reset
  always_comb begin
    if (rst_ni) begin
      assert (gold_now_o == gate_now_o);
      assert (gold_fast_in_reset_o == gate_fast_in_reset_o);
      assert (gold_fast_in_reset_state_o == gate_fast_in_reset_state_o);
      assert (gold_capture_mask_o == gate_capture_mask_o);
      assert (gold_chan_cfg_o == gate_chan_cfg_o);
      assert (gold_orphan_timeout_o == gate_orphan_timeout_o);
      assert (gold_latency_o == gate_latency_o);
      assert (gold_calib_enable_o == gate_calib_enable_o);
      assert (gold_cfg_copy_o == gate_cfg_copy_o);
      assert (gold_cfg_time_o == gate_cfg_time_o);
      assert (gold_bos_o == gate_bos_o);
      assert (gold_bos_time_o == gate_bos_time_o);
      assert (gold_calib_log2_o == gate_calib_log2_o);
      assert (gold_calib_start_o == gate_calib_start_o);
      assert (gold_calib_abort_o == gate_calib_abort_o);
      assert (gold_calib_start_time_o == gate_calib_start_time_o);
      assert (gold_walk_cfg_o == gate_walk_cfg_o);
      assert (gold_walk_swap_request_o == gate_walk_swap_request_o);
      assert (gold_calib_access_o == gate_calib_access_o);
      assert (gold_walk_access_o == gate_walk_access_o);
      assert (gold_req_valid_o == gate_req_valid_o);
      assert (gold_req_o == gate_req_o);
      assert (gold_req_stale_o == gate_req_stale_o);
      assert (gold_oldest_valid_o == gate_oldest_valid_o);
      assert (gold_oldest_start_o == gate_oldest_start_o);
      assert (gold_flush_derandomizer_o == gate_flush_derandomizer_o);
      assert (gold_flush_calib_o == gate_flush_calib_o);
      assert (gold_flush_walk_o == gate_flush_walk_o);
      assert (gold_flush_l1_buffer_o == gate_flush_l1_buffer_o);
      assert (gold_flush_match_engine_o == gate_flush_match_engine_o);
      assert (gold_core_taking_o == gate_core_taking_o);
      assert (gold_chan_hit_o == gate_chan_hit_o);
      assert (gold_tmr_error_o == gate_tmr_error_o);
    end
  end

endmodule
