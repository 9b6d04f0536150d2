// Streaming framer properties

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_i, rst_ni)
`endif

module rbt_framer_props
  import rbt_pkg::*;
#(
    // longest run of marks checked, in cycles
    parameter int unsigned RUN_MAX = 8,
    // oldest frame start behind now at its mark, in ticks
    parameter int unsigned REACH = FRAME_MAX + 4,
    localparam int unsigned Engines = NUM_GROUPS
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input coarse_t                   now_i,
    input frame_mark_t               frame_mark_i,
    input logic                      frame_open_i,
    input coarse_t                   frame_open_start_i,
    input logic                      request_valid_o,
    // Only the frame fields are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t                  request_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [Engines-1:0] oldest_valid_o,
    input coarse_t                   oldest_start_o [Engines],
    // held start of the framer behind the invariants
    input logic        [         1:0] hold_count_i,
    input coarse_t                   hold_start_i
);

  // Cycles from a mark until the trigger FIFO exports the start of its request
  localparam int unsigned EXPORT_CYCLES = 3;

  frame_mark_t                     mark_q;
  logic        [EXPORT_CYCLES-1:0] held_valid;
  coarse_t                         held_start     [EXPORT_CYCLES];
  logic        [EXPORT_CYCLES-2:0] past_valid_q;
  logic                            stale;
  logic                            stale_q;
  logic                            started_q;
  coarse_t                         now_q;
  logic                            restart;
  logic        [              3:0] run_q;
  logic                            long_run;
  coarse_t                         past_start_q   [EXPORT_CYCLES-1];

  function automatic logic not_after(coarse_t a, coarse_t b);
    return a == b || time_before(a, b);
  endfunction

  // Keep the starts of the marks still on their way to the FIFO's export
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= '0;
    end else begin
      past_valid_q <= {past_valid_q[EXPORT_CYCLES-3:0], frame_mark_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    mark_q          <= frame_mark_i;
    past_start_q[0] <= frame_mark_i.start;
    for (int unsigned k = 1; k < EXPORT_CYCLES - 1; k++) past_start_q[k] <= past_start_q[k-1];
  end

  always_comb begin
    held_valid    = {past_valid_q, frame_mark_i.valid};
    held_start[0] = frame_mark_i.start;
    for (int unsigned k = 1; k < EXPORT_CYCLES; k++) held_start[k] = past_start_q[k-1];
  end

  // A fast-domain reset holds and then restarts time, and the framer keeps the first start of
  // marks that come within the hold of each other. Such a start cannot be compared with later
  // ones after a restart, nor after a run of marks long enough for the counter to wrap, so the
  // hold is not checked from a restart, a mark in invalid time or a long run until the marks
  // pause for the whole hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      stale_q   <= 1'b0;
      run_q     <= '0;
    end else begin
      started_q <= 1'b1;
      if (stale) stale_q <= 1'b1;
      else if (held_valid == '0) stale_q <= 1'b0;
      if (held_valid == '0) run_q <= '0;
      else if (!long_run) run_q <= run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) now_q <= now_i;

  assign restart = started_q && now_i != now_q + coarse_t'(2);
  assign long_run = run_q >= 4'(RUN_MAX);
  assign stale = restart || long_run || (frame_mark_i.valid && frame_mark_i.time_invalid) ||
                 (stale_q && held_valid != '0);

  // Each mark becomes one frame request in the next cycle
  `RBT_PROP(RequestPerMark, request_valid_o == mark_q.valid)
  `RBT_PROP(RequestIsFrame,
            !request_valid_o || (request_o.frame && request_o.window_start == mark_q.start &&
                                 request_o.window_len == mark_q.length &&
                                 request_o.event_num == mark_q.number &&
                                 request_o.flags.short_frame == mark_q.short_frame &&
                                 request_o.flags.time_invalid == mark_q.time_invalid))

  // Age-out is held at or before the open frame and every frame not yet exported
  for (genvar g = 0; g < Engines; g++) begin : gen_engine
    `RBT_PROP(OpenFrameHeld,
              stale || !frame_open_i || (oldest_valid_o[g] && not_after(
              oldest_start_o[g], frame_open_start_i)))
    for (genvar k = 0; k < EXPORT_CYCLES; k++) begin : gen_mark
      `RBT_PROP(MarkHeld,
                stale || !held_valid[k] || (oldest_valid_o[g] && not_after(
                oldest_start_o[g], held_start[k])))
    end
  end

  // Invariants that carry the induction: the framer holds from a mark for the export time, at
  // the start of the first mark of a run
  logic [1:0] expected_count;

  assign expected_count = past_valid_q[0] ? 2'd2 : past_valid_q[1] ? 2'd1 : 2'd0;

  `RBT_PROP(HoldFollowsMarks, hold_count_i == expected_count)
  `RBT_PROP(HoldNearNow,
            stale || hold_count_i == '0 ||
            coarse_t'(now_i - hold_start_i) <= coarse_t'(REACH) + coarse_t'({run_q, 1'b0}))
  `RBT_PROP(MarkNearNow,
            stale || !frame_mark_i.valid ||
            coarse_t'(now_i - frame_mark_i.start) <= coarse_t'(REACH))
  `RBT_PROP(HoldBeforeOpen,
            stale || hold_count_i == '0 || !frame_open_i || not_after(
            hold_start_i, frame_open_start_i))
  for (genvar k = 1; k < EXPORT_CYCLES; k++) begin : gen_run
    `RBT_PROP(HoldAtFirstMark, stale || !held_valid[k] || not_after(hold_start_i, held_start[k]))
  end

endmodule

`undef RBT_PROP
