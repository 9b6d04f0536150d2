// Time-ordered merge of the group's channel queues

`include "rbt_assert.svh"

module rbt_merge
  import rbt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          flush_i,
    input  coarse_t                       restart_bound_i,
    input  logic                          ready_i,
    input  logic     [GROUP_CHANNELS-1:0] leaf_valid_i,
    input  logic     [GROUP_CHANNELS-1:0] leaf_mark_i,
    input  raw_hit_t [GROUP_CHANNELS-1:0] leaf_hit_i,
    input  key_t     [GROUP_CHANNELS-1:0] leaf_bound_i,
    output logic     [GROUP_CHANNELS-1:0] leaf_pop_o,
    output logic                          hit_valid_o,
    output logic                          loss_valid_o,
    output raw_hit_t                      hit_o,
    output coarse_t                       watermark_o,
    output logic                          tmr_error_o
);

  // Streams are numbered as a heap: the root is 1, node n merges 2n and 2n+1, and
  // the channel queues are the leaves from GROUP_CHANNELS up. Each stream shows
  // its oldest item or, when it has none, a key that nothing it sends later is
  // before. A node takes the smaller of its two views, so every level costs one
  // key compare and one register.
  localparam int unsigned LEAVES = GROUP_CHANNELS;
  localparam int unsigned STREAMS = 2 * LEAVES;
  localparam int unsigned NODE_DEPTH = 2;

  typedef struct packed {
    logic     mark;
    raw_hit_t hit;
  } item_t;

  localparam int unsigned ITEM_W = $bits(item_t);

  logic  [STREAMS-1:2] stream_valid;
  item_t [STREAMS-1:2] stream_item;
  key_t  [STREAMS-1:2] stream_bound;
  logic  [STREAMS-1:2] stream_pop;
  key_t  [STREAMS-1:2] view;
  logic  [ LEAVES-1:1] take_left;
  logic  [ LEAVES-1:1] win_valid;
  item_t [ LEAVES-1:1] win_item;
  key_t  [ LEAVES-1:1] win_key;
  logic  [ LEAVES-1:2] node_tmr_error;

  // Present the queues as leaf streams
  for (genvar c = 0; c < LEAVES; c++) begin : g_leaf
    assign stream_valid[LEAVES+c] = leaf_valid_i[c];
    assign stream_item[LEAVES+c]  = '{mark: leaf_mark_i[c], hit: leaf_hit_i[c]};
    assign stream_bound[LEAVES+c] = leaf_bound_i[c];
    assign leaf_pop_o[c]          = stream_pop[LEAVES+c];
  end

  // Show each stream by its oldest item, or by its bound when empty
  for (genvar s = 2; s < STREAMS; s++) begin : g_view
    assign view[s] = stream_valid[s] ? stream_item[s].hit.key : stream_bound[s];
  end

  // Pick one side per node, the lower channels on a tie
  for (genvar n = 2; n < LEAVES; n++) begin : g_pick
    assign take_left[n] = key_not_after(view[2*n], view[2*n+1]);
    assign win_valid[n] = take_left[n] ? stream_valid[2*n] : stream_valid[2*n+1];
    assign win_item[n]  = take_left[n] ? stream_item[2*n] : stream_item[2*n+1];
    assign win_key[n]   = take_left[n] ? view[2*n] : view[2*n+1];
  end
  // Inner nodes: a two-entry buffer and a bound register each
  for (genvar n = 2; n < LEAVES; n++) begin : g_node
    logic push;
    logic full;
    logic empty;
    item_t head;
    key_t bound_q;
    logic [$clog2(NODE_DEPTH+1)-1:0] unused_fill;

    assign push              = win_valid[n] && !full;
    assign stream_pop[2*n]   = push && take_left[n];
    assign stream_pop[2*n+1] = push && !take_left[n];

    rbt_fifo #(
        .WIDTH(ITEM_W),
        .DEPTH(NODE_DEPTH)
    ) u_buffer (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (flush_i),
        .push_i     (push),
        .wdata_i    (win_item[n]),
        .full_o     (full),
        .pop_i      (stream_pop[n]),
        .rdata_o    (head),
        .empty_o    (empty),
        .fill_o     (unused_fill),
        .tmr_error_o(node_tmr_error[n])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q <= '0;
      end else if (flush_i) begin
        bound_q <= '{coarse: restart_bound_i, pos: '0};
      end else begin
        bound_q <= win_key[n];
      end
    end

    assign stream_valid[n] = !empty;
    assign stream_item[n]  = head;
    assign stream_bound[n] = bound_q;

    // A bound is never passed by what the node sends after it
    `RBT_ASSERT(NodeBoundHolds, push && !$past(flush_i) |-> key_not_after(bound_q, win_key[n]),
                clk_i, rst_ni)
  end

  // Root: loads whenever the output stage can pass its item on
  logic    root_valid_q;
  item_t   root_item_q;
  coarse_t root_bound_q;
  logic    out_hit_q;
  logic    out_loss_q;
  raw_hit_t out_hit_data_q;
  coarse_t watermark_q;
  logic    tmr_error_q;
  logic    out_load;
  logic    root_load;

  // The output holds a hit or a mark until calibration takes it. An empty beat can be replaced,
  // because its watermark is still a valid bound for everything behind it.
  assign out_load = ready_i || !(out_hit_q || out_loss_q);
  assign root_load = !root_valid_q || out_load;

  // The root picks only while its register can load
  assign take_left[1] = key_not_after(view[2], view[3]);
  assign win_valid[1] = root_load && (take_left[1] ? stream_valid[2] : stream_valid[3]);
  assign win_item[1] = take_left[1] ? stream_item[2] : stream_item[3];
  assign win_key[1] = take_left[1] ? view[2] : view[3];

  assign stream_pop[2] = win_valid[1] && take_left[1];
  assign stream_pop[3] = win_valid[1] && !take_left[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= 1'b0;
      root_item_q  <= '0;
      root_bound_q <= '0;
    end else if (flush_i) begin
      root_valid_q <= 1'b0;
      root_item_q  <= '0;
      root_bound_q <= restart_bound_i;
    end else if (root_load) begin
      root_valid_q <= win_valid[1];
      root_item_q  <= win_item[1];
      root_bound_q <= win_key[1].coarse;
    end
  end

  // Hold the watermark where it is when the root bound dips, which it can when
  // a channel empties and falls back to now - CAPTURE_BOUND. The held value is
  // still a valid bound, and the stream contract needs it monotonic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_hit_q      <= 1'b0;
      out_loss_q     <= 1'b0;
      out_hit_data_q <= '0;
      watermark_q    <= '0;
    end else if (flush_i) begin
      out_hit_q      <= 1'b0;
      out_loss_q     <= 1'b0;
      out_hit_data_q <= '0;
      watermark_q    <= restart_bound_i;
    end else if (out_load) begin
      out_hit_q      <= root_valid_q && !root_item_q.mark;
      out_loss_q     <= root_valid_q && root_item_q.mark;
      out_hit_data_q <= root_item_q.hit;
      if (time_before(watermark_q, root_bound_q)) begin
        watermark_q <= root_bound_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_error_q <= 1'b0;
    end else begin
      tmr_error_q <= |node_tmr_error;
    end
  end

  assign hit_valid_o  = out_hit_q;
  assign loss_valid_o = out_loss_q;
  assign hit_o        = out_hit_data_q;
  assign watermark_o  = watermark_q;
  assign tmr_error_o  = tmr_error_q;

  // The root never sends an item behind the watermark already out
  `RBT_ASSERT(RootNotBehindWatermark, root_valid_q && !$past(flush_i) |-> !time_before(
                                      root_item_q.hit.key.coarse, watermark_q), clk_i, rst_ni)
  `RBT_ASSERT(RootBoundHolds, win_valid[1] && !$past(flush_i) |-> !time_before(win_key[1].coarse,
                                                                               root_bound_q),
              clk_i, rst_ni)
  `RBT_ASSERT(WatermarkMonotonic,
              !$past(flush_i) |-> !time_before(watermark_q, $past(watermark_q)), clk_i, rst_ni)
  `RBT_ASSERT(HoldWhileNotReady, (hit_valid_o || loss_valid_o) && !ready_i && !flush_i |=> $stable
                                 ({hit_valid_o, loss_valid_o, hit_o, watermark_o}), clk_i, rst_ni)
  `RBT_ASSERT(RootHeldWithItem, root_valid_q && !out_load && !flush_i |=> root_valid_q && $stable
                                (root_item_q), clk_i, rst_ni)
  `RBT_ASSERT(PopOnlyValid, (stream_pop & ~stream_valid) == '0, clk_i, rst_ni)
  `RBT_ASSERT(OutputsKnown, !$isunknown({hit_valid_o, loss_valid_o, watermark_o}), clk_i, rst_ni)
  `RBT_COVER(OutputHeld, (hit_valid_o || loss_valid_o) && !ready_i, clk_i, rst_ni)
  `RBT_COVER(MergeAtFullRate, root_valid_q && $past(root_valid_q) && $past(root_valid_q, 2), clk_i,
             rst_ni)

endmodule
