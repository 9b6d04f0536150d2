// Capture hand-off queue for one channel

`include "rbt_assert.svh"

module rbt_capture_queue
  import rbt_pkg::*;
#(
    parameter  int unsigned DEPTH = 16,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic       [    1:0] push_i,
    input  edge_t      [    1:0] push_edge_i,
    input  logic                 pop_i,
    output edge_lane_t [    1:0] head_o,
    output logic       [PTR_W:0] fill_o,
    output logic                 tmr_error_o
);

  typedef struct packed {
    logic [PTR_W:0] write;
    logic [PTR_W:0] read;
  } ptr_t;

  ptr_t              ptr_d;
  ptr_t              ptr_q;
  logic  [  PTR_W:0] fill;
  logic  [      1:0] push_count;
  logic  [      1:0] pop_count;
  logic              push_fits;
  logic  [PTR_W-1:0] write_next;
  logic  [PTR_W-1:0] read_next;
  edge_t             mem_q      [DEPTH];

  assign fill       = ptr_q.write - ptr_q.read;
  assign push_count = 2'(push_i[0]) + 2'(push_i[1]);

  // Room for two is known a cycle ahead so the write enables come from a flop: with at most
  // two pushes a cycle, a fill of DEPTH - 4 leaves room for two in the next cycle. A push that
  // finds less is refused whole and marked on the newest entry (below).
  logic room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b1;
    end else begin
      room_q <= clear_i || fill <= (PTR_W + 1)'(DEPTH - 4);
    end
  end

  assign push_fits  = room_q;
  assign write_next = ptr_q.write[PTR_W-1:0] + PTR_W'(1);
  assign read_next  = ptr_q.read[PTR_W-1:0] + PTR_W'(1);

  // Take up to two entries per pop
  always_comb begin
    if (!pop_i || fill == '0) begin
      pop_count = 2'd0;
    end else if (fill == (PTR_W + 1)'(1)) begin
      pop_count = 2'd1;
    end else begin
      pop_count = 2'd2;
    end
  end

  // Clear empties the queue; a push that does not fit is refused whole
  always_comb begin
    if (clear_i) begin
      ptr_d = '0;
    end else begin
      ptr_d.write = ptr_q.write + (push_fits ? (PTR_W + 1)'(push_count) : '0);
      ptr_d.read  = ptr_q.read + (PTR_W + 1)'(pop_count);
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(ptr_t))
  ) u_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ptr_d),
      .q_o       (ptr_q),
      .mismatch_o(tmr_error_o)
  );

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_fits && !clear_i) begin
      if (push_i[0]) begin
        mem_q[ptr_q.write[PTR_W-1:0]] <= push_edge_i[0];
      end
      if (push_i[1]) begin
        mem_q[write_next] <= push_edge_i[1];
      end
    end
  end

  // Mark the newest entry when a push is refused, so that the core learns that edges after it
  // were lost. A refusal comes with a fill of at least DEPTH - 5, so that entry is still
  // queued and far from the head.
  logic             refused;
  logic [PTR_W-1:0] newest;
  logic [DEPTH-1:0] loss_after_q;

  assign refused = !clear_i && push_i != '0 && !push_fits;
  assign newest  = ptr_q.write[PTR_W-1:0] - PTR_W'(1);

  logic [DEPTH-1:0] loss_after_d;

  always_comb begin
    loss_after_d = loss_after_q;
    for (int i = 0; i < DEPTH; i++) begin
      if (push_fits && !clear_i && ((push_i[0] && ptr_q.write[PTR_W-1:0] == PTR_W'(i))
          || (push_i[1] && write_next == PTR_W'(i)))) begin
        loss_after_d[i] = 1'b0;
      end
      if (refused && newest == PTR_W'(i)) begin
        loss_after_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_after_q <= '0;
    end else begin
      loss_after_q <= loss_after_d;
    end
  end

  assign head_o[0] = '{
          valid: fill != '0,
          edge_data: mem_q[ptr_q.read[PTR_W-1:0]],
          loss_after: loss_after_q[ptr_q.read[PTR_W-1:0]]
      };
  assign head_o[1] = '{
          valid: fill > (PTR_W + 1)'(1),
          edge_data: mem_q[read_next],
          loss_after: loss_after_q[read_next]
      };
  assign fill_o = fill;

  `RBT_ASSERT_INIT(DepthPowerOfTwo, DEPTH == (1 << PTR_W) && DEPTH >= 8)
  `RBT_ASSERT(PushCompact, push_i[1] |-> push_i[0], clk_i, rst_ni)
  `RBT_ASSERT(RefusedBehindHead, refused |-> fill > (PTR_W + 1)'(2), clk_i, rst_ni)
  `RBT_COVER(PushRefused, refused, clk_i, rst_ni)
  `RBT_ASSERT(FillInRange, fill <= (PTR_W + 1)'(DEPTH), clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(HeadValidKnown, {head_o[1].valid, head_o[0].valid}, clk_i, rst_ni)

endmodule
