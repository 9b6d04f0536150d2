// Capture for one group of channels

`include "rbt_assert.svh"

module rbt_capture_group
  import rbt_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input  logic                                 clk_fast_i,
    input  logic                                 rst_fast_ni,
    input  logic                                 core_toggle_i,
    input  logic                                 core_in_reset_i,
    input  logic                                 core_taking_i,
    input  logic       [GROUP_CHANNELS-1:0]      tap_valid_i,
    input  snapshot_t  [GROUP_CHANNELS-1:0]      tap_snapshot_i,
    input  tap_cycle_t [GROUP_CHANNELS-1:0]      tap_cycle_i,
    input  coarse_t                              now_fast_i,
    input  chan_cfg_t  [GROUP_CHANNELS-1:0]      chan_cfg_i,
    output edge_lane_t [GROUP_CHANNELS-1:0][1:0] lanes_o,
    output logic       [GROUP_CHANNELS-1:0]      glitch_o,
    output logic       [GROUP_CHANNELS-1:0]      dead_drop_o,
    output logic       [GROUP_CHANNELS-1:0]      repair_o,
    output logic                                 tmr_error_o
);

  localparam int unsigned GLITCH_SPAN_W = $clog2(GLITCH_MAX_BINS);
  localparam int unsigned QUEUE_FILL_W = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned CARRY_W = 3;

  // Snapshots keyed before the first advanced cycle reach the slices well within this many
  // ticks of it
  localparam int unsigned FRESH_TICKS = 128;

  // A lane loaded at a core edge is sampled at the next one, where core now is three periods
  // ahead of the fast now seen before the loading edge.
  localparam int unsigned DELIVERY_AHEAD = 3;

  // Channels that share one voted copy of the fresh-count flag
  localparam int unsigned FRESH_SET_CHANNELS = 4;
  localparam int unsigned FRESH_SETS = (GROUP_CHANNELS + FRESH_SET_CHANNELS - 1) / FRESH_SET_CHANNELS;

  typedef struct packed {
    logic                     enable;
    logic                     glitch_on;
    logic [GLITCH_SPAN_W-1:0] glitch_span;
    dead_time_t               dead_time;
  } slice_cfg_t;

  // Configuration, disabled and otherwise held while the core is blocked, so that no field
  // loads the boundary copies while the core reset clears them
  slice_cfg_t [GROUP_CHANNELS-1:0] cfg_q;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      cfg_q <= '0;
    end else if (core_in_reset_i) begin
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        cfg_q[c].enable <= 1'b0;
      end
    end else begin
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        cfg_q[c].enable    <= chan_cfg_i[c].enable && chan_cfg_i[c].mode != MODE_OFF;
        cfg_q[c].glitch_on <= chan_cfg_i[c].glitch != '0;

        // Bound the glitch width and dead time to their specified ranges
        if (chan_cfg_i[c].glitch > glitch_t'(GLITCH_MAX_BINS)) begin
          cfg_q[c].glitch_span <= GLITCH_SPAN_W'(GLITCH_MAX_BINS - 1);
        end else begin
          cfg_q[c].glitch_span <= GLITCH_SPAN_W'(chan_cfg_i[c].glitch - glitch_t'(1));
        end
        if (chan_cfg_i[c].dead_time < dead_time_t'(DEAD_TIME_MIN)) begin
          cfg_q[c].dead_time <= dead_time_t'(DEAD_TIME_MIN);
        end else begin
          cfg_q[c].dead_time <= chan_cfg_i[c].dead_time;
        end
      end
    end
  end

  // Register now two periods ahead for the group, then once more in each channel, so that the
  // slices see the C of the current period off a flop of their own. Each copy is kept apart,
  // because synthesis would otherwise merge the equal registers of all groups into one. The
  // group copy leaves reset at 1, the C of the first advanced period, because the channel
  // copies load it in the period before the advance.
  (* keep = "true", dont_touch = "true" *) coarse_t now_ahead_q;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      now_ahead_q <= coarse_t'(1);
    end else begin
      now_ahead_q <= now_fast_i + coarse_t'(2);
    end
  end

  // Sample the core toggle once for the group, so that only these flops load the wire from the
  // time base. The phase trackers add a second flop and see the toggle one core cycle late.
  // The sample holds while the registered block is up, which covers the core reset's clear
  // of the toggle. The registered block falls at a core edge, so the first new sample is
  // taken mid-cycle, where a change is a true core edge. It leaves a fast reset at 0, as the
  // phase trackers must see a sample loaded after the reset.
  logic toggle_hold_q;
  logic toggle_q;
  logic toggle_tmr_error;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      toggle_hold_q <= 1'b0;
    end else begin
      toggle_hold_q <= core_in_reset_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH(1)
  ) u_toggle (
      .clk_i     (clk_fast_i),
      .rst_ni    (rst_fast_ni),
      .d_i       (toggle_hold_q ? toggle_q : core_toggle_i),
      .q_o       (toggle_q),
      .mismatch_o(toggle_tmr_error)
  );

  // Fresh-count flag for the slices' stale test, high from a fast reset until now passes
  // FRESH_TICKS, so that the test stays off once the count wraps
  logic fresh_q;
  logic fresh_d;
  logic fresh_tmr_error;

  assign fresh_d = fresh_q && now_fast_i < coarse_t'(FRESH_TICKS);

  rbt_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_fresh (
      .clk_i     (clk_fast_i),
      .rst_ni    (rst_fast_ni),
      .d_i       (fresh_d),
      .q_o       (fresh_q),
      .mismatch_o(fresh_tmr_error)
  );

  // Vote the flag again for each set of channels, so that the group's voter loads only these
  // copies and each set's voter drives only the stale tests in the slices of its own channels.
  // A set holds no state of its own and is reloaded from the next state every cycle. Its
  // copies are triplicated, because a lone copy upset to 1 would drop the edges of its
  // channels unflagged. A single upset is outvoted and flagged, as in any triplicated register.
  logic [FRESH_SETS-1:0] fresh_set;
  logic [FRESH_SETS-1:0] fresh_set_tmr_error;

  for (genvar s = 0; s < FRESH_SETS; s++) begin : gen_fresh_set
    rbt_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b1)
    ) u_fresh (
        .clk_i     (clk_fast_i),
        .rst_ni    (rst_fast_ni),
        .d_i       (fresh_d),
        .q_o       (fresh_set[s]),
        .mismatch_o(fresh_set_tmr_error[s])
    );
  end

  // Channels, each with its own phase tracker and flush flop to keep fan-out low
  edge_lane_t [GROUP_CHANNELS-1:0][1:0] heads;
  logic       [GROUP_CHANNELS-1:0]      core_edge;
  logic       [GROUP_CHANNELS-1:0]      flush;
  logic       [GROUP_CHANNELS-1:0]      waiting;
  logic       [GROUP_CHANNELS-1:0]      pop;
  logic       [GROUP_CHANNELS-1:0]      slice_glitch;
  logic       [GROUP_CHANNELS-1:0]      slice_dead_drop;
  logic       [GROUP_CHANNELS-1:0]      slice_repair;
  logic       [GROUP_CHANNELS-1:0]      slice_tmr_error;
  logic       [GROUP_CHANNELS-1:0]      queue_tmr_error;
  logic       [GROUP_CHANNELS-1:0]      phase_tmr_error;

  for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : gen_channel
    logic    [             1:0] edge_valid;
    edge_t   [             1:0] edges;
    logic    [QUEUE_FILL_W-1:0] fill;

    // Copy now, flush and wait per channel, as synthesis would merge equal flops
    (* keep = "true", dont_touch = "true" *)coarse_t                    now_q;
    (* keep = "true", dont_touch = "true" *)logic                       flush_q;
    (* keep = "true", dont_touch = "true" *)logic                       wait_q;

    always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
      if (!rst_fast_ni) begin
        now_q <= '0;
      end else begin
        now_q <= now_ahead_q;
      end
    end

    rbt_time_phase u_phase (
        .clk_i        (clk_fast_i),
        .rst_ni       (rst_fast_ni),
        .core_toggle_i(toggle_q),
        .core_edge_o  (core_edge[c]),
        .tmr_error_o  (phase_tmr_error[c])
    );

    always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
      if (!rst_fast_ni) begin
        flush_q <= 1'b1;
      end else begin
        flush_q <= core_in_reset_i;
      end
    end

    // Keep the edges queued while the core still drops the lanes after a fast reset, so the
    // hits keyed from the first advanced cycle on cross. The core decides a cycle ahead, and
    // the mid-cycle fast edge samples it for the core edge that follows. A channel whose edges
    // outgrow the queue in that time loses the rest, and the lane of the edge before them
    // carries the loss to the core. The flush masks the flag, which a core reset clears.
    always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
      if (!rst_fast_ni) begin
        wait_q <= 1'b1;
      end else begin
        wait_q <= flush_q || !core_taking_i;
      end
    end

    assign flush[c]   = flush_q;
    assign waiting[c] = wait_q;
    assign pop[c]     = core_edge[c] && !flush_q && !wait_q;

    rbt_capture_slice u_slice (
        .clk_i         (clk_fast_i),
        .rst_ni        (rst_fast_ni),
        .tap_valid_i   (tap_valid_i[c]),
        .tap_snapshot_i(tap_snapshot_i[c]),
        .tap_cycle_i   (tap_cycle_i[c]),
        .now_i         (now_q),
        .enable_i      (cfg_q[c].enable),
        .glitch_on_i   (cfg_q[c].glitch_on),
        .glitch_span_i (cfg_q[c].glitch_span),
        .dead_time_i   (cfg_q[c].dead_time),
        .flush_i       (flush_q),
        .fresh_i       (fresh_set[c/FRESH_SET_CHANNELS]),
        .edge_valid_o  (edge_valid),
        .edge_o        (edges),
        .glitch_o      (slice_glitch[c]),
        .dead_drop_o   (slice_dead_drop[c]),
        .repair_o      (slice_repair[c]),
        .tmr_error_o   (slice_tmr_error[c])
    );

    rbt_capture_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk_i      (clk_fast_i),
        .rst_ni     (rst_fast_ni),
        .clear_i    (flush_q),
        .push_i     (edge_valid),
        .push_edge_i(edges),
        .pop_i      (pop[c]),
        .head_o     (heads[c]),
        .fill_o     (fill),
        .tmr_error_o(queue_tmr_error[c])
    );

    // The lanes keep the hand-off under the capture bound
    for (genvar l = 0; l < 2; l++) begin : gen_bound
      `RBT_ASSERT(DeliveryBound,
                  pop[c] && heads[c][l].valid
                  |-> coarse_t'(now_fast_i + coarse_t'(DELIVERY_AHEAD)
                                - heads[c][l].edge_data.coarse) <= coarse_t'(CAPTURE_BOUND),
                  clk_fast_i, rst_fast_ni)
    end
    `RBT_ASSERT(LanesInOrder,
                pop[c] && heads[c][1].valid
                |-> heads[c][0].edge_data.rising != heads[c][1].edge_data.rising,
                clk_fast_i, rst_fast_ni)
    `RBT_COVER(QueueHoldsThird, fill > QUEUE_FILL_W'(2), clk_fast_i, rst_fast_ni)
    `RBT_COVER(LossCarried, pop[c] && heads[c][0].valid && heads[c][0].loss_after, clk_fast_i,
               rst_fast_ni)
    `RBT_ASSERT(PhaseCopiesAgree, core_edge[c] == core_edge[0], clk_fast_i, rst_fast_ni)
  end

  // Lanes change only at a core edge, are cleared while the core is in reset and stay empty
  // while the core drops them
  edge_lane_t [GROUP_CHANNELS-1:0][1:0] lanes_q;

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      lanes_q <= '0;
    end else begin
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        if (flush[c]) begin
          lanes_q[c] <= '0;
        end else if (core_edge[c]) begin
          lanes_q[c] <= waiting[c] ? '0 : heads[c];
        end
      end
    end
  end

  assign lanes_o = lanes_q;

  // Drop and repair counts: one pulse per core cycle, the excess carried to later core cycles
  logic [GROUP_CHANNELS-1:0][CARRY_W-1:0] glitch_carry_q;
  logic [GROUP_CHANNELS-1:0][CARRY_W-1:0] dead_carry_q;
  logic [GROUP_CHANNELS-1:0][CARRY_W-1:0] repair_carry_q;
  logic [GROUP_CHANNELS-1:0]              glitch_q;
  logic [GROUP_CHANNELS-1:0]              dead_drop_q;
  logic [GROUP_CHANNELS-1:0]              repair_q;

  function automatic logic [CARRY_W-1:0] carry_next(logic [CARRY_W-1:0] carry, logic add,
                                                    logic take);
    logic [CARRY_W-1:0] kept;
    kept = carry - CARRY_W'(take && carry != '0);
    if (add && kept != '1) begin
      kept = kept + CARRY_W'(1);
    end
    return kept;
  endfunction

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      glitch_carry_q <= '0;
      dead_carry_q   <= '0;
      repair_carry_q <= '0;
      glitch_q       <= '0;
      dead_drop_q    <= '0;
      repair_q       <= '0;
    end else begin
      for (int c = 0; c < GROUP_CHANNELS; c++) begin
        if (flush[c]) begin
          glitch_carry_q[c] <= '0;
          dead_carry_q[c]   <= '0;
          repair_carry_q[c] <= '0;
          glitch_q[c]       <= 1'b0;
          dead_drop_q[c]    <= 1'b0;
          repair_q[c]       <= 1'b0;
        end else begin
          glitch_carry_q[c] <= carry_next(glitch_carry_q[c], slice_glitch[c], core_edge[c]);
          dead_carry_q[c]   <= carry_next(dead_carry_q[c], slice_dead_drop[c], core_edge[c]);
          repair_carry_q[c] <= carry_next(repair_carry_q[c], slice_repair[c], core_edge[c]);
          if (core_edge[c]) begin
            glitch_q[c]    <= glitch_carry_q[c] != '0;
            dead_drop_q[c] <= dead_carry_q[c] != '0;
            repair_q[c]    <= repair_carry_q[c] != '0;
          end
        end
      end
    end
  end

  assign glitch_o    = glitch_q;
  assign dead_drop_o = dead_drop_q;
  assign repair_o    = repair_q;

  // Disagreements, collected over a core cycle
  logic tmr_any;
  logic tmr_seen_q;
  logic tmr_error_q;

  assign tmr_any = toggle_tmr_error || fresh_tmr_error || (|fresh_set_tmr_error)
                 || (|phase_tmr_error) || (|slice_tmr_error) || (|queue_tmr_error);

  always_ff @(posedge clk_fast_i or negedge rst_fast_ni) begin
    if (!rst_fast_ni) begin
      tmr_seen_q  <= 1'b0;
      tmr_error_q <= 1'b0;
    end else if (core_edge[0]) begin
      tmr_seen_q  <= 1'b0;
      tmr_error_q <= tmr_seen_q || tmr_any;
    end else begin
      tmr_seen_q <= tmr_seen_q || tmr_any;
    end
  end

  assign tmr_error_o = tmr_error_q;

  // Outputs to the core hold for a whole core cycle
  `RBT_ASSERT(LanesHeld, !core_edge[0] && flush == '0 |=> $stable(lanes_o), clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(PulsesHeld, !core_edge[0] && flush == '0 |=> $stable
                          ({glitch_o, dead_drop_o, repair_o}), clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(NoLanesInReset, flush[0] |=> lanes_o == '0, clk_fast_i, rst_fast_ni)
  `RBT_ASSERT(NoLanesWhileWaiting, core_edge[0] && waiting[0] |=> lanes_o[0] == '0, clk_fast_i,
              rst_fast_ni)
  `RBT_COVER(EdgesHeldForCore, core_edge[0] && waiting[0] && heads[0][0].valid, clk_fast_i,
             rst_fast_ni)
  `RBT_ASSERT(FreshSetsAgree, fresh_set == {FRESH_SETS{fresh_q}}, clk_fast_i, rst_fast_ni)
  `RBT_COVER(CountCarried, glitch_carry_q[0] > CARRY_W'(1), clk_fast_i, rst_fast_ni)
  `RBT_COVER(LevelRepaired, |slice_repair, clk_fast_i, rst_fast_ni)

endmodule
