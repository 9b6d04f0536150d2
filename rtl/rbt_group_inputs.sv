// Group boundary registers

module rbt_group_inputs
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                               clk_core_i,
    input  logic                               rst_core_ni,
    // from the shared units
    input  coarse_t                            now_next_i,
    input  logic                               fast_in_reset_i,
    input  logic                               fast_in_reset_next_i,
    input  chan_cfg_t     [GROUP_CHANNELS-1:0] chan_cfg_i,
    input  orphan_t                            orphan_timeout_i,
    input  latency_t                           latency_next_i,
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
    input  logic                               hit_valid_i,
    input  slice_t                             hit_slice_i,
    // into the group
    output coarse_t                            now_o,
    output logic                               fast_in_reset_o,
    output logic                               fast_in_reset_state_o,
    output logic                               capture_mask_o,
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
    // flush and hand-off state of the group
    output logic                               flush_derandomizer_o,
    output logic                               flush_calib_o,
    output logic                               flush_walk_o,
    output logic                               flush_l1_buffer_o,
    output logic                               flush_match_engine_o,
    output logic                               core_taking_o,
    output logic          [GROUP_CHANNELS-1:0] chan_hit_o,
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

  localparam int unsigned NUM_REGS = 25;

  logic [NUM_REGS-1:0] mismatch;

  // The count and the latency load the next value of their source, and the capture mask
  // loads the next block as well, since the group uses them with the shared units' count of
  // the same edge. Every other input reaches the group a core cycle late together with the
  // inputs it is used with, and copies, starts and begin-of-spill carry their own time.

  // Configuration buses
  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_chan_cfg
    logic chan_mismatch;

    rbt_tmr_reg #(
        .WIDTH      ($bits(chan_cfg_t)),
        .RESET_VALUE(ChanCfgReset)
    ) u_chan_cfg (
        .clk_i     (clk_core_i),
        .rst_ni    (rst_core_ni),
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
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (orphan_timeout_i),
      .q_o       (orphan_timeout_o),
      .mismatch_o(mismatch[1])
  );

  // Load the latency from its next value, as the count is, so the age-out bound pairs the
  // count and the latency of one core edge
  rbt_tmr_reg #(
      .WIDTH      ($bits(latency_t)),
      .RESET_VALUE(LATENCY_RESET)
  ) u_latency (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (latency_next_i),
      .q_o       (latency_o),
      .mismatch_o(mismatch[2])
  );

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_calib_enable (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_enable_i),
      .q_o       (calib_enable_o),
      .mismatch_o(mismatch[3])
  );

  rbt_tmr_reg #(
      .WIDTH      ($bits(calib_log2_t)),
      .RESET_VALUE(CALIB_HITS_RESET)
  ) u_calib_log2 (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_log2_i),
      .q_o       (calib_log2_o),
      .mismatch_o(mismatch[4])
  );

  rbt_tmr_reg #(
      .WIDTH      ($bits(walk_cfg_t)),
      .RESET_VALUE(WalkCfgReset)
  ) u_walk_cfg (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (walk_cfg_i),
      .q_o       (walk_cfg_o),
      .mismatch_o(mismatch[5])
  );

  // Configuration copy and begin-of-spill
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_cfg_copy (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (cfg_copy_i),
      .q_o       (cfg_copy_o),
      .mismatch_o(mismatch[6])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_cfg_time (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (cfg_time_i),
      .q_o       (cfg_time_o),
      .mismatch_o(mismatch[7])
  );

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_bos (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (bos_i),
      .q_o       (bos_o),
      .mismatch_o(mismatch[8])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_bos_time (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (bos_time_i),
      .q_o       (bos_time_o),
      .mismatch_o(mismatch[9])
  );

  // Calibration commands
  rbt_tmr_reg #(
      .WIDTH(GROUP_CHANNELS)
  ) u_calib_start (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_start_i),
      .q_o       (calib_start_o),
      .mismatch_o(mismatch[10])
  );

  rbt_tmr_reg #(
      .WIDTH(GROUP_CHANNELS)
  ) u_calib_abort (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_abort_i),
      .q_o       (calib_abort_o),
      .mismatch_o(mismatch[11])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_calib_start_time (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_start_time_i),
      .q_o       (calib_start_time_o),
      .mismatch_o(mismatch[12])
  );

  // Walk swap request
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_walk_swap_request (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (walk_swap_request_i),
      .q_o       (walk_swap_request_o),
      .mismatch_o(mismatch[13])
  );

  // Time
  rbt_tmr_reg #(
      .WIDTH($bits(coarse_t))
  ) u_now (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (now_next_i),
      .q_o       (now_o),
      .mismatch_o(mismatch[14])
  );

  // The fast domain's block, held up in a core reset as the flush tail is. The copy for the
  // hit path drives the flush and calibration, so the state shown to the register block takes
  // its own.
  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_fast_in_reset (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (fast_in_reset_i),
      .q_o       (fast_in_reset_o),
      .mismatch_o(mismatch[20])
  );

  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_fast_in_reset_state (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (fast_in_reset_i),
      .q_o       (fast_in_reset_state_o),
      .mismatch_o(mismatch[21])
  );

  // Mask the capture outputs from the core edge at which the block rises until the copy above
  // falls. The fast reset clears capture at the next fast edge, so a mask loaded from the
  // block itself would rise half a core cycle too late.
  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_capture_mask (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (fast_in_reset_next_i || fast_in_reset_i),
      .q_o       (capture_mask_o),
      .mismatch_o(mismatch[24])
  );

  // Window accesses
  rbt_tmr_reg #(
      .WIDTH($bits(calib_access_t))
  ) u_calib_access (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (calib_access_i),
      .q_o       (calib_access_o),
      .mismatch_o(mismatch[15])
  );

  rbt_tmr_reg #(
      .WIDTH($bits(walk_access_t))
  ) u_walk_access (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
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
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (req_valid_i && !req_pop_i),
      .q_o       (req_valid_o),
      .mismatch_o(mismatch[17])
  );

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      req_o <= '0;
    end else begin
      req_o <= req_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_req_stale (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (req_stale_i),
      .q_o       (req_stale_o),
      .mismatch_o(mismatch[18])
  );

  // Oldest start queued for the group
  rbt_tmr_reg #(
      .WIDTH(1 + $bits(coarse_t))
  ) u_oldest (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       ({oldest_valid_i, oldest_start_i}),
      .q_o       ({oldest_valid_o, oldest_start_o}),
      .mismatch_o(mismatch[19])
  );

  // Flush the hit path while the fast domain is blocked and for FLUSH_TAIL core cycles after
  // the block or a core reset ends. Core now is stale until the cycle after the block falls.
  // The restart bound then takes a cycle each in the derandomizer and the merge,
  // CALIB_LOOKUP_LATENCY + 1 in calibration and one in walk correction, which loads its whole
  // pipeline with the newest watermark while flushed, before the level-1 buffer can start from
  // it, and one cycle is kept spare. The tail must stay short, because capture holds its edges
  // until the flush ends and must still deliver them within CAPTURE_BOUND. The block is seen
  // a cycle late through the boundary register, so the tail after it is loaded a cycle
  // shorter and ends where it did.
  localparam int unsigned FLUSH_TAIL = 3 + CALIB_LOOKUP_LATENCY + 1 + 1 + 1;
  localparam int unsigned TAIL_W = $clog2(FLUSH_TAIL + 1);

  typedef logic [TAIL_W-1:0] tail_t;

  tail_t tail_d;
  tail_t tail_q;
  logic  flush;

  always_comb begin
    if (fast_in_reset_o) begin
      tail_d = tail_t'(FLUSH_TAIL - 1);
    end else if (tail_q != '0) begin
      tail_d = tail_q - tail_t'(1);
    end else begin
      tail_d = '0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH      (TAIL_W),
      .RESET_VALUE(tail_t'(FLUSH_TAIL - 1))
  ) u_flush_tail (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (tail_d),
      .q_o       (tail_q),
      .mismatch_o(mismatch[22])
  );

  assign flush = fast_in_reset_o || (tail_q != '0);

  // Give each unit that flushes its own copy of the flush, loaded from the next block and
  // tail. A shared flush voted from the block and tail fans out across the whole group and
  // misses the clock in layout.
  localparam int unsigned FLUSH_DERANDOMIZER = 0;
  localparam int unsigned FLUSH_CALIB = 1;
  localparam int unsigned FLUSH_WALK = 2;
  localparam int unsigned FLUSH_HIT_COUNT = 3;
  localparam int unsigned FLUSH_L1_BUFFER = 4;
  localparam int unsigned FLUSH_MATCH_ENGINE = 5;
  localparam int unsigned FLUSH_COPIES = 6;

  logic                    flush_next;
  logic [FLUSH_COPIES-1:0] flush_copy;
  logic [FLUSH_COPIES-1:0] flush_mismatch;

  assign flush_next = fast_in_reset_i || (tail_d != '0);

  for (genvar u = 0; u < FLUSH_COPIES; u++) begin : g_flush
    rbt_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b1)
    ) u_flush (
        .clk_i     (clk_core_i),
        .rst_ni    (rst_core_ni),
        .d_i       (flush_next),
        .q_o       (flush_copy[u]),
        .mismatch_o(flush_mismatch[u])
    );

    `RBT_ASSERT(FlushCopyEqual, flush_copy[u] == flush, clk_core_i, rst_core_ni)
  end

  assign flush_derandomizer_o = flush_copy[FLUSH_DERANDOMIZER];
  assign flush_calib_o = flush_copy[FLUSH_CALIB];
  assign flush_walk_o = flush_copy[FLUSH_WALK];
  assign flush_l1_buffer_o = flush_copy[FLUSH_L1_BUFFER];
  assign flush_match_engine_o = flush_copy[FLUSH_MATCH_ENGINE];

  // Tell capture whether lanes loaded at the coming core edge will be taken, that is whether
  // the flush is over by then. Capture keeps its edges queued until it is. The flag is
  // registered from the next block and tail, because it crosses to the fast edge in the
  // middle of the cycle.
  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_core_taking (
      .clk_i     (clk_core_i),
      .rst_ni    (rst_core_ni),
      .d_i       (!fast_in_reset_i && (tail_d <= tail_t'(1))),
      .q_o       (core_taking_o),
      .mismatch_o(mismatch[23])
  );

  // Count the hits that enter the level-1 buffer. A hit dropped for a walk table error is
  // not one of them.
  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      chan_hit_o <= '0;
    end else begin
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        chan_hit_o[s] <= hit_valid_i && !flush_copy[FLUSH_HIT_COUNT] && hit_slice_i == slice_t'(s);
      end
    end
  end

  assign tmr_error_o = (|mismatch) || (|flush_mismatch);

  `RBT_ASSERT(BosFollows, bos_o == $past(bos_i), clk_core_i, rst_core_ni)
  `RBT_ASSERT(CopyFollows, cfg_copy_o == $past(cfg_copy_i), clk_core_i, rst_core_ni)
  `RBT_ASSERT(PoppedHeadLeaves, req_pop_i |=> !req_valid_o, clk_core_i, rst_core_ni)
  `RBT_ASSERT(StartFollows, calib_start_o == $past(calib_start_i), clk_core_i, rst_core_ni)
  `RBT_ASSERT(MaskCoversBlock, fast_in_reset_o |-> capture_mask_o, clk_core_i, rst_core_ni)
  `RBT_ASSERT(TakingAfterFlush, core_taking_o == (!fast_in_reset_o && tail_q <= tail_t'(1)),
              clk_core_i, rst_core_ni)
  `RBT_ASSERT(OneHitPerBeat, $onehot0(chan_hit_o), clk_core_i, rst_core_ni)
  `RBT_COVER(HitEntersRing, |chan_hit_o, clk_core_i, rst_core_ni)

endmodule
