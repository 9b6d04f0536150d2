// Streaming framer

`include "rbt_assert.svh"

module rbt_stream_framer
  import rbt_pkg::*;
#(
    localparam int unsigned Engines = NUM_GROUPS
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      timing_valid_i,
    // Only the kind and the spill number are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_msg_t               timing_msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  coarse_t                   now_i,
    input  hit_limit_t                hit_limit_i,
    input  pack_cfg_t                 pack_i,
    input  logic                      resync_bad_i,
    input  frame_mark_t               frame_mark_i,
    input  logic                      frame_open_i,
    input  coarse_t                   frame_open_start_i,
    output logic                      request_valid_o,
    output request_t                  request_o,
    input  logic        [Engines-1:0] fifo_oldest_valid_i,
    input  coarse_t                   fifo_oldest_start_i[Engines],
    output logic        [Engines-1:0] oldest_valid_o,
    output coarse_t                   oldest_start_o     [Engines],
    output logic                      count_frame_o,
    output logic                      count_short_frame_o,
    output logic                      tmr_error_o
);

  // A frame request reaches the trigger FIFO one cycle after its mark, and the FIFO exports
  // its window start two cycles after the push. The mark's start is held over those cycles.
  // Each mark keeps its own start, because marks come every cycle or two for as long as
  // spill messages do, and the first start of such a run soon stands for no request.
  localparam int unsigned HOLD_CYCLES = 2;

  typedef struct packed {
    logic    valid;
    coarse_t start;
  } held_mark_t;

  // held[0] is the mark of the last cycle, held[HOLD_CYCLES-1] the oldest
  typedef struct packed {
    spill_num_t                   spill;
    hit_limit_t                   hit_limit;
    pack_cfg_t                    pack;
    held_mark_t [HOLD_CYCLES-1:0] held;
  } framer_state_t;

  // begin-of-spill in the two cycles after its sampling edge
  typedef struct packed {
    logic       valid;
    spill_num_t spill;
  } bos_stage_t;

  framer_state_t               state_d;
  framer_state_t               state_q;
  bos_stage_t                  bos_d;
  bos_stage_t                  bos_q;
  bos_stage_t                  bos_2q;
  request_t                    request_d;
  logic                        request_valid_q;
  request_t                    request_q;
  logic                        late_end;
  logic                        late_end_q;
  logic                        held_any;
  coarse_t                     held_oldest;
  logic                        hold_valid;
  coarse_t                     hold_start;
  logic          [Engines-1:0] fifo_older;

  // Delay the new spill number past the mark of the frame that the begin-of-spill cut. That
  // mark arrives one cycle after the begin-of-spill and still belongs to the old spill.
  assign bos_d.valid = timing_valid_i && timing_msg_i.kind == MSG_BOS;
  assign bos_d.spill = timing_msg_i.spill_num;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bos_q  <= '0;
      bos_2q <= '0;
    end else begin
      bos_q  <= bos_d;
      bos_2q <= bos_q;
    end
  end

  // Take the spill number, hit limit and packing of the new spill, then hold each mark's start
  always_comb begin
    state_d = state_q;
    if (bos_2q.valid) begin
      state_d.spill = bos_2q.spill;
      state_d.hit_limit = hit_limit_i;
      state_d.pack = pack_i;
    end
    for (int unsigned k = HOLD_CYCLES - 1; k > 0; k--) state_d.held[k] = state_q.held[k-1];
    state_d.held[0].valid = frame_mark_i.valid;
    state_d.held[0].start = frame_mark_i.start;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(framer_state_t))
  ) u_state (
      .clk_i,
      .rst_ni,
      .d_i(state_d),
      .q_o(state_q),
      .mismatch_o(tmr_error_o)
  );

  // Build the frame request
  always_comb begin
    request_d = '0;
    request_d.frame = 1'b1;
    request_d.event_num = frame_mark_i.number;
    request_d.run_count = run_count_t'(1);
    request_d.spill_num = state_q.spill;
    request_d.spill_time = frame_mark_i.start_spill_time;
    request_d.window_start = frame_mark_i.start;
    request_d.window_len = frame_mark_i.length;
    request_d.hit_limit = state_q.hit_limit;
    request_d.pack = state_q.pack;
    request_d.arrival = now_i;
    request_d.flags.short_frame = frame_mark_i.short_frame;
    request_d.flags.time_invalid = frame_mark_i.time_invalid;
    request_d.flags.resync_error = resync_bad_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= frame_mark_i.valid;
    end
  end

  // A whole frame can end one tick after the core edge at which its mark was made, which shows
  // as an end of the other parity than now. A message taken at that edge is then before the
  // frame end, and its check shows a cycle after the mark, so such a frame takes the resync
  // state a cycle later. A frame ended by a fast-domain reset has length 0 and ends at its mark.
  assign late_end = (frame_mark_i.start[0] ^ frame_mark_i.length[0]) != now_i[0] &&
      !(frame_mark_i.short_frame && frame_mark_i.time_invalid);

  always_ff @(posedge clk_i) begin
    if (frame_mark_i.valid) begin
      request_q  <= request_d;
      late_end_q <= late_end;
    end
  end

  assign request_valid_o = request_valid_q;

  always_comb begin
    request_o = request_q;
    if (late_end_q) begin
      request_o.flags.resync_error = resync_bad_i;
    end
  end

  // Oldest frame start not yet exported by the FIFO: the requests on their way there, then
  // the frame that ends now, then the open frame. Each is older than the next. The held
  // starts are chosen from registers alone, which keeps the mark and the open frame one
  // select away from the merge.
  always_comb begin
    held_any = 1'b0;
    held_oldest = state_q.held[0].start;
    for (int unsigned k = 0; k < HOLD_CYCLES; k++) begin
      held_any |= state_q.held[k].valid;
      if (state_q.held[k].valid) held_oldest = state_q.held[k].start;
    end
  end

  assign hold_valid = held_any || frame_mark_i.valid || frame_open_i;

  always_comb begin
    if (held_any) begin
      hold_start = held_oldest;
    end else if (frame_mark_i.valid) begin
      hold_start = frame_mark_i.start;
    end else begin
      hold_start = frame_open_start_i;
    end
  end

  // Merge into each engine's export, keeping the older start
  always_comb begin
    for (int unsigned g = 0; g < Engines; g++) begin
      fifo_older[g] = fifo_oldest_valid_i[g] &&
          (!hold_valid || time_before(fifo_oldest_start_i[g], hold_start));
      oldest_valid_o[g] = fifo_oldest_valid_i[g] || hold_valid;
      oldest_start_o[g] = fifo_older[g] ? fifo_oldest_start_i[g] : hold_start;
    end
  end

  assign count_frame_o = frame_mark_i.valid;
  assign count_short_frame_o = frame_mark_i.valid && frame_mark_i.short_frame;

  // A request is held from its mark until the FIFO can export it
  `RBT_ASSERT(RequestHeld, request_valid_q |-> state_q.held[0].valid, clk_i, rst_ni)
  `RBT_ASSERT(HeldStartNotNewer, held_any && frame_open_i |-> !time_before(frame_open_start_i,
                                                                           hold_start), clk_i,
              rst_ni)
  `RBT_ASSERT(MarkBeforeOpen,
              frame_mark_i.valid && frame_open_i && !frame_mark_i.time_invalid |-> time_before(
              frame_mark_i.start, frame_open_start_i), clk_i, rst_ni)
  `RBT_ASSERT(HoldCoversMerge, hold_valid |-> oldest_valid_o == '1, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(MarkKnown, frame_mark_i.valid, clk_i, rst_ni)
  `RBT_COVER(MarksBackToBack, frame_mark_i.valid && request_valid_q, clk_i, rst_ni)
  `RBT_COVER(FifoOlderThanFrame, hold_valid && fifo_older[0], clk_i, rst_ni)

endmodule
