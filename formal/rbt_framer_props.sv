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
    // oldest frame start behind now at its mark, in ticks
    parameter int unsigned REACH = FRAME_MAX + 4,
    localparam int unsigned Engines = NUM_GROUPS,
    localparam int unsigned HeldCycles = 2,
    localparam int unsigned HeldW = 1 + COARSE_W
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input coarse_t                       now_i,
    input frame_mark_t                   frame_mark_i,
    input logic                          frame_open_i,
    input coarse_t                       frame_open_start_i,
    input logic                          request_valid_o,
    // Only the frame fields are compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t                      request_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [           Engines-1:0] fifo_oldest_valid_i,
    input coarse_t                       fifo_oldest_start_i[Engines],
    input logic [           Engines-1:0] oldest_valid_o,
    input coarse_t                       oldest_start_o     [Engines],
    // held marks of the framer behind the invariants, valid bit over start, newest lowest
    input logic [  HeldCycles*HeldW-1:0] held_i
);

  // Cycles from a mark until the trigger FIFO exports the start of its request
  localparam int unsigned EXPORT_CYCLES = HeldCycles + 1;

  frame_mark_t                     mark_q;
  logic        [EXPORT_CYCLES-1:0] held_valid;
  coarse_t                         held_start     [EXPORT_CYCLES];
  logic        [EXPORT_CYCLES-1:0] held_fresh;
  logic        [EXPORT_CYCLES-2:0] past_valid_q;
  logic        [EXPORT_CYCLES-2:0] past_fresh_q;
  coarse_t                         past_start_q   [EXPORT_CYCLES-1];
  logic                            started_q;
  coarse_t                         now_q;
  logic                            restart;

  function automatic logic not_after(coarse_t a, coarse_t b);
    return a == b || time_before(a, b);
  endfunction

  // A fast-domain reset holds and then restarts the count, which shows as a jump of now. The
  // reset ends every request taken before it, so a mark made before such a jump need not be
  // held from the jump on, and the frame open at the jump is ended by the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) now_q <= now_i;

  assign restart = started_q && now_i != now_q + coarse_t'(2);

  // Keep the starts of the marks still on their way to the FIFO's export
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= '0;
      past_fresh_q <= '0;
    end else begin
      past_valid_q <= {past_valid_q[EXPORT_CYCLES-3:0], frame_mark_i.valid};
      past_fresh_q <= held_fresh[EXPORT_CYCLES-2:0];
    end
  end

  always_ff @(posedge clk_i) begin
    mark_q          <= frame_mark_i;
    past_start_q[0] <= frame_mark_i.start;
    for (int unsigned k = 1; k < EXPORT_CYCLES - 1; k++) past_start_q[k] <= past_start_q[k-1];
  end

  always_comb begin
    held_valid    = {past_valid_q, frame_mark_i.valid};
    held_fresh    = {past_fresh_q, 1'b1} & {EXPORT_CYCLES{!restart}};
    held_start[0] = frame_mark_i.start;
    for (int unsigned k = 1; k < EXPORT_CYCLES; k++) held_start[k] = past_start_q[k-1];
  end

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
              !frame_open_i || restart || (oldest_valid_o[g] && not_after(
              oldest_start_o[g], frame_open_start_i)))
    for (genvar k = 0; k < EXPORT_CYCLES; k++) begin : gen_mark
      `RBT_PROP(MarkHeld,
                !held_valid[k] || !held_fresh[k] || (oldest_valid_o[g] && not_after(
                oldest_start_o[g], held_start[k])))
    end
  end

  // Age-out is held only at a start that stands for a request: one queued in the FIFO, one on
  // its way there, the frame that ends now or the open frame
  logic [Engines-1:0] names_request;

  always_comb begin
    for (int unsigned g = 0; g < Engines; g++) begin
      names_request[g] = (fifo_oldest_valid_i[g] && oldest_start_o[g] == fifo_oldest_start_i[g]) ||
          (frame_open_i && oldest_start_o[g] == frame_open_start_i);
      for (int unsigned k = 0; k < EXPORT_CYCLES; k++) begin
        if (held_valid[k] && oldest_start_o[g] == held_start[k]) names_request[g] = 1'b1;
      end
    end
  end

  for (genvar g = 0; g < Engines; g++) begin : gen_named
    `RBT_PROP(HoldNamesRequest,
              oldest_valid_o[g] == (fifo_oldest_valid_i[g] || frame_open_i || held_valid != '0) &&
              (!oldest_valid_o[g] || names_request[g]))
  end

  // Invariants that carry the induction: the framer keeps each mark for the export time, the
  // marks come in time order, and each is near now and not after the open frame
  for (genvar k = 1; k < EXPORT_CYCLES; k++) begin : gen_held
    `RBT_PROP(HeldFollowsMarks,
              held_i[k*HeldW-1] == held_valid[k] &&
              (!held_valid[k] || held_i[(k-1)*HeldW+:COARSE_W] == held_start[k]))
  end

  for (genvar k = 0; k < EXPORT_CYCLES; k++) begin : gen_order
    `RBT_PROP(MarkNearNow,
              !held_valid[k] || !held_fresh[k] ||
              coarse_t'(now_i - held_start[k]) <= coarse_t'(REACH + 2 * k))
    `RBT_PROP(MarkBeforeOpen,
              !held_valid[k] || !held_fresh[k] || !frame_open_i || not_after(
              held_start[k], frame_open_start_i))
    for (genvar m = k + 1; m < EXPORT_CYCLES; m++) begin : gen_older
      `RBT_PROP(MarksInOrder,
                !held_valid[k] || !held_valid[m] || !held_fresh[m] || not_after(
                held_start[m], held_start[k]))
    end
  end

endmodule

`undef RBT_PROP
