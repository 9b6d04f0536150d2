// Group boundary registers

module rbt_group_inputs
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // from the shared units
    input  coarse_t                            now_next_i,
    input  logic                               fast_in_reset_i,
    input  chan_cfg_t     [GROUP_CHANNELS-1:0] chan_cfg_i,
    input  orphan_t                            orphan_timeout_i,
    input  latency_t                           latency_i,
    input  logic                               calib_enable_i,
    input  logic                               cfg_copy_i,
    input  coarse_t                            cfg_time_i,
    input  logic                               bos_i,
    input  coarse_t                            bos_time_i,
    input  calib_log2_t                        calib_log2_i,
    input  logic          [GROUP_CHANNELS-1:0] calib_start_i,
    input  logic          [GROUP_CHANNELS-1:0] calib_abort_i,
    input  coarse_t                            calib_start_time_i,
    input  walk_cfg_t                          walk_cfg_i,
    input  logic                               walk_swap_request_i,
    input  calib_access_t                      calib_access_i,
    input  walk_access_t                       walk_access_i,
    input  logic                               req_valid_i,
    input  request_t                           req_i,
    input  logic                               req_stale_i,
    input  logic                               oldest_valid_i,
    input  coarse_t                            oldest_start_i,
    // from the group
    input  logic                               req_pop_i,
    // into the group
    output coarse_t                            now_o,
    output logic                               fast_in_reset_o,
    output logic                               fast_in_reset_state_o,
    output chan_cfg_t     [GROUP_CHANNELS-1:0] chan_cfg_o,
    output orphan_t                            orphan_timeout_o,
    output latency_t                           latency_o,
    output logic                               calib_enable_o,
    output logic                               cfg_copy_o,
    output coarse_t                            cfg_time_o,
    output logic                               bos_o,
    output coarse_t                            bos_time_o,
    output calib_log2_t                        calib_log2_o,
    output logic          [GROUP_CHANNELS-1:0] calib_start_o,
    output logic          [GROUP_CHANNELS-1:0] calib_abort_o,
    output coarse_t                            calib_start_time_o,
    output walk_cfg_t                          walk_cfg_o,
    output logic                               walk_swap_request_o,
    output calib_access_t                      calib_access_o,
    output walk_access_t                       walk_access_o,
    output logic                               req_valid_o,
    output request_t                           req_o,
    output logic                               req_stale_o,
    output logic                               oldest_valid_o,
    output coarse_t                            oldest_start_o,
    output logic                               tmr_error_o
);

  `include "rbt_assert.svh"

  localparam chan_cfg_t ChanCfgReset = '{
      enable: 1'b0,
      mode: MODE_PAIRED,
      dead_time: dead_time_t'(2),
      glitch: '0
  };
  localparam walk_cfg_t WalkCfgReset = '{shift: WALK_SHIFT_RESET, enable: '0};

  localparam int unsigned NUM_REGS = 22;

  logic [NUM_REGS-1:0] mismatch;

  // Configuration buses
  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_chan_cfg
    logic chan_mismatch;

    rbt_tmr_reg #(
        .WIDTH      ($bits(chan_cfg_t)),
        .RESET_VALUE(ChanCfgReset)
    ) u_chan_cfg (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .d_i       (chan_cfg_i[c]),
        .q_o       (chan_cfg_o[c]),
        .mismatch_o(chan_mismatch)
    );
  end

  logic [GROUP_CHANNELS-1:0] chan_mismatch;

  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_chan_mismatch
    assign chan_mismatch[c] = g_chan_cfg[c].chan_mismatch;
  end

  assign mismatch[0] = |chan_mismatch;

  rbt_tmr_reg #(
      .WIDTH      ($bits(orphan_t)),
      .RESET_VALUE(ORPHAN_TIMEOUT_RESET)
  ) u_orphan_timeout (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (orphan_timeout_i),
      .q_o       (orphan_timeout_o),
      .mismatch_o(mismatch[1])
  );

  rbt_tmr_reg #(
      .WIDTH      ($bits(latency_t)),
      .RESET_VALUE(LATENCY_RESET)
  ) u_latency (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (latency_i),
      .q_o       (latency_o),
      .mismatch_o(mismatch[2])
  );

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_calib_enable (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_enable_i),
      .q_o       (calib_enable_o),
      .mismatch_o(mismatch[3])
  );

  rbt_tmr_reg #(
      .WIDTH      ($bits(calib_log2_t)),
      .RESET_VALUE(CALIB_HITS_RESET)
  ) u_calib_log2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_log2_i),
      .q_o       (calib_log2_o),
      .mismatch_o(mismatch[4])
  );

  rbt_tmr_reg #(
      .WIDTH      ($bits(walk_cfg_t)),
      .RESET_VALUE(WalkCfgReset)
  ) u_walk_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (walk_cfg_i),
      .q_o       (walk_cfg_o),
      .mismatch_o(mismatch[5])
  );

  // Configuration copy and begin-of-spill
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_cfg_copy (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (cfg_copy_i),
      .q_o       (cfg_copy_o),
      .mismatch_o(mismatch[6])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_cfg_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (cfg_time_i),
      .q_o       (cfg_time_o),
      .mismatch_o(mismatch[7])
  );

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_bos (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bos_i),
      .q_o       (bos_o),
      .mismatch_o(mismatch[8])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_bos_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bos_time_i),
      .q_o       (bos_time_o),
      .mismatch_o(mismatch[9])
  );

  // Calibration commands
  rbt_tmr_reg #(
      .WIDTH(GROUP_CHANNELS)
  ) u_calib_start (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_start_i),
      .q_o       (calib_start_o),
      .mismatch_o(mismatch[10])
  );

  rbt_tmr_reg #(
      .WIDTH(GROUP_CHANNELS)
  ) u_calib_abort (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_abort_i),
      .q_o       (calib_abort_o),
      .mismatch_o(mismatch[11])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_calib_start_time (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_start_time_i),
      .q_o       (calib_start_time_o),
      .mismatch_o(mismatch[12])
  );

  // Walk swap request
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_walk_swap_request (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (walk_swap_request_i),
      .q_o       (walk_swap_request_o),
      .mismatch_o(mismatch[13])
  );

  // Time
  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_now (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (now_next_i),
      .q_o       (now_o),
      .mismatch_o(mismatch[14])
  );

  // The fast domain's block, as blocked in a core reset as the flush tail is. The copy for the
  // hit path drives wide masks, so the state shown to the register block takes its own.
  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_fast_in_reset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fast_in_reset_i),
      .q_o       (fast_in_reset_o),
      .mismatch_o(mismatch[20])
  );

  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_fast_in_reset_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fast_in_reset_i),
      .q_o       (fast_in_reset_state_o),
      .mismatch_o(mismatch[21])
  );

  // Window accesses
  rbt_tmr_reg #(
      .WIDTH($bits(calib_access_t))
  ) u_calib_access (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (calib_access_i),
      .q_o       (calib_access_o),
      .mismatch_o(mismatch[15])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(walk_access_t))
  ) u_walk_access (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (walk_access_i),
      .q_o       (walk_access_o),
      .mismatch_o(mismatch[16])
  );

  // Request at the head of the trigger FIFO. The engine's pop takes the FIFO's head at the
  // coming edge, so the copy drops it at that same edge and the next entry shows a cycle
  // after the FIFO shows it. The head is stable until its pop, apart from the expired mark.
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_req_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (req_valid_i && !req_pop_i),
      .q_o       (req_valid_o),
      .mismatch_o(mismatch[17])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else begin
      req_o <= req_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_req_stale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (req_stale_i),
      .q_o       (req_stale_o),
      .mismatch_o(mismatch[18])
  );

  // Oldest start queued for the group
  rbt_tmr_reg #(
      .WIDTH(1 + $bits(coarse_t))
  ) u_oldest (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({oldest_valid_i, oldest_start_i}),
      .q_o       ({oldest_valid_o, oldest_start_o}),
      .mismatch_o(mismatch[19])
  );

  assign tmr_error_o = |mismatch;

  `RBT_ASSERT(BosFollows, bos_o == $past(bos_i), clk_i, rst_ni)
  `RBT_ASSERT(CopyFollows, cfg_copy_o == $past(cfg_copy_i), clk_i, rst_ni)
  `RBT_ASSERT(PoppedHeadLeaves, req_pop_i |=> !req_valid_o, clk_i, rst_ni)
  `RBT_ASSERT(StartFollows, calib_start_o == $past(calib_start_i), clk_i, rst_ni)

endmodule
