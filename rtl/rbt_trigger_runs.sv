// Lost-trigger runs

`include "rbt_assert.svh"

module rbt_trigger_runs
  import rbt_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         trigger_valid_i,
    input  request_t     trigger_i,
    input  logic         seal_i,
    input  logic         fifo_full_i,
    output logic         push_o,
    output request_t     push_entry_o,
    output request_tag_t commit_tag_o,
    output event_count_t commit_count_o,
    output logic         count_lost_o,
    output logic         count_dropped_o,
    output logic         tmr_error_o
);

  // newest run, still taking triggers until sealed
  typedef struct packed {
    logic       valid;
    logic       sealed;
    event_num_t next_num;
    request_t   entry;
  } open_run_t;

  localparam open_run_t OPEN_RESET = '0;

  // Count the entries and events committed, pushed into the FIFO or queued as a run. The tag
  // starts one behind, like the builder's, so the two are equal once the builder has taken
  // every entry committed.
  typedef struct packed {
    request_tag_t tag;
    event_count_t events;
  } committed_t;

  localparam committed_t COMMITTED_RESET = '{tag: '1, events: '0};

  open_run_t  open_d;
  open_run_t  open_q;
  logic       open_tmr_error;
  committed_t committed_d;
  committed_t committed_q;
  logic       committed_tmr_error;
  logic       commit;
  run_count_t commit_events;
  request_t   run_entry;
  logic       queue_push;
  logic       queue_pop;
  logic       queue_full;
  logic       queue_empty;
  request_t   queue_head;
  logic       queue_tmr_error;
  logic       push_queued;
  logic       push_open;
  logic       push_trigger;
  logic       lost;
  logic       open_stays;
  logic       follows;
  logic       new_run;
  logic       drop;
  request_t   run_start;
  logic       same_flags;

  // pick the one FIFO write of this cycle, oldest source first
  assign push_queued = !fifo_full_i && !queue_empty;
  assign push_open = !fifo_full_i && queue_empty && open_q.valid;
  assign push_trigger = !fifo_full_i && queue_empty && !open_q.valid && trigger_valid_i;

  assign push_o = push_queued || push_open || push_trigger;
  always_comb begin
    if (push_queued) begin
      push_entry_o = queue_head;
    end else if (push_open) begin
      push_entry_o = run_entry;
    end else begin
      push_entry_o = trigger_i;
      push_entry_o.event_index = committed_q.events;
    end
  end
  assign queue_pop = push_queued;

  // Number each entry's first event in commit order, which is FIFO order, as a run is queued
  // only behind the runs already queued and is pushed only after them. The count comes from
  // the open run and never from the queue's storage, so each copy of the counter can keep
  // logic of its own.
  always_comb begin
    run_entry = open_q.entry;
    run_entry.event_index = committed_q.events;
  end

  assign commit = queue_push || push_open || push_trigger;
  assign commit_events = push_trigger ? trigger_i.run_count : open_q.entry.run_count;

  always_comb begin
    committed_d = committed_q;
    if (commit) begin
      committed_d.tag = committed_q.tag + 1'b1;
      committed_d.events = committed_q.events + event_count_t'(commit_events);
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(committed_t)),
      .RESET_VALUE(COMMITTED_RESET)
  ) u_committed (
      .clk_i,
      .rst_ni,
      .d_i(committed_d),
      .q_o(committed_q),
      .mismatch_o(committed_tmr_error)
  );

  assign commit_tag_o = committed_q.tag;
  assign commit_count_o = committed_q.events;

  // a trigger that cannot enter joins or opens a run
  assign lost = trigger_valid_i && !push_trigger;
  assign open_stays = open_q.valid && !push_open;

  // Flags must agree so that every event of a run carries its own trigger's flags. A short
  // frame never joins a run, and whole frames never join the run it opens. The type may
  // differ, and every event of a run carries its first trigger's, because mixed trigger
  // types would otherwise open a run at almost every trigger and fill the queue.
  assign same_flags = (trigger_i.flags.time_invalid == open_q.entry.flags.time_invalid)
      && (trigger_i.flags.resync_error == open_q.entry.flags.resync_error)
      && (trigger_i.flags.no_spill == open_q.entry.flags.no_spill)
      && (trigger_i.flags.short_frame == open_q.entry.flags.short_frame);

  assign follows = open_stays && !open_q.sealed && !trigger_i.flags.number_jump
      && !trigger_i.flags.short_frame
      && (trigger_i.event_num == open_q.next_num)
      && (trigger_i.spill_num == open_q.entry.spill_num)
      && same_flags
      && (open_q.entry.run_count != '1);

  assign new_run = lost && !follows;
  assign drop = new_run && open_stays && queue_full;
  assign queue_push = new_run && open_stays && !queue_full;

  // run entry for a trigger that opens a run
  always_comb begin
    run_start = trigger_i;
    run_start.is_run = 1'b1;
    run_start.run_count = run_count_t'(1);
    run_start.spill_time = '0;
    run_start.window_len = '0;
    run_start.flags.lost = 1'b1;
  end

  always_comb begin
    open_d = open_q;
    if (push_open) begin
      open_d.valid = 1'b0;
    end
    if (seal_i) begin
      open_d.sealed = 1'b1;
    end
    if (lost && follows) begin
      open_d.entry.run_count = open_q.entry.run_count + 1'b1;
      open_d.next_num = open_q.next_num + 1'b1;
    end
    if (new_run && !drop) begin
      open_d.valid = 1'b1;
      open_d.sealed = 1'b0;
      open_d.entry = run_start;
      open_d.next_num = trigger_i.event_num + 1'b1;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(open_run_t)),
      .RESET_VALUE(OPEN_RESET)
  ) u_open (
      .clk_i,
      .rst_ni,
      .d_i(open_d),
      .q_o(open_q),
      .mismatch_o(open_tmr_error)
  );

  // closed runs waiting for room
  rbt_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(RUN_QUEUE_DEPTH)
  ) u_queue (
      .clk_i,
      .rst_ni,
      .clear_i(1'b0),
      .push_i(queue_push),
      .wdata_i(run_entry),
      .full_o(queue_full),
      .pop_i(queue_pop),
      .rdata_o(queue_head),
      .empty_o(queue_empty),
      // The run queue's fill is not needed, only full and empty.
      /* verilator lint_off PINCONNECTEMPTY */
      .fill_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .tmr_error_o(queue_tmr_error)
  );

  assign count_lost_o = lost && !drop;
  assign count_dropped_o = drop;
  assign tmr_error_o = open_tmr_error || queue_tmr_error || committed_tmr_error;

  // assertions
  `RBT_ASSERT(PushNotFull, push_o |-> !fifo_full_i, clk_i, rst_ni)
  `RBT_ASSERT(QueuePushNotFull, queue_push |-> !queue_full, clk_i, rst_ni)
  `RBT_ASSERT(QueueHoldsRuns, !queue_empty |-> queue_head.is_run, clk_i, rst_ni)
  `RBT_ASSERT(OpenIsRun, open_q.valid |-> open_q.entry.is_run && open_q.entry.run_count != 0,
              clk_i, rst_ni)
  `RBT_ASSERT(DirectOnlyWithoutRuns, push_trigger |-> queue_empty && !open_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(QueueDrainsWithRoom, !queue_empty |-> push_queued || fifo_full_i, clk_i, rst_ni)
  `RBT_ASSERT(OneCommitSource, $onehot0({queue_push, push_open, push_trigger}), clk_i, rst_ni)
  `RBT_ASSERT(
      ShortFrameAlone,
      open_q.valid && open_q.entry.flags.short_frame |-> open_q.entry.run_count == run_count_t'(1),
      clk_i, rst_ni)
  `RBT_ASSERT(QueuePopNotEmpty, queue_pop |-> !queue_empty, clk_i, rst_ni)
  `RBT_ASSERT(QueueBehindOpen, !queue_empty |-> open_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(QueuePushOpensRun,
              queue_push |=> open_q.valid && open_q.entry.run_count == run_count_t'(1), clk_i,
              rst_ni)
  `RBT_ASSERT(
      OpenNumbersMeet,
      open_q.valid |-> open_q.next_num == open_q.entry.event_num + event_num_t'(open_q.entry.run_count),
      clk_i, rst_ni)
  `RBT_ASSERT(RunKeepsFrameKind, lost && follows |-> trigger_i.frame == open_q.entry.frame, clk_i,
              rst_ni)
  `RBT_ASSERT(RequestAccounted, $onehot0({push_trigger, count_lost_o, count_dropped_o})
              && (trigger_valid_i == (push_trigger || count_lost_o || count_dropped_o)), clk_i,
              rst_ni)
  `RBT_COVER(RunJoined, lost && follows, clk_i, rst_ni)
  `RBT_COVER(RunJoinedAcrossType,
             lost && follows && trigger_i.event_type != open_q.entry.event_type, clk_i, rst_ni)
  `RBT_COVER(ShortFrameOpensRun, new_run && !drop && trigger_i.flags.short_frame && open_stays,
             clk_i, rst_ni)
  `RBT_COVER(RunDropped, drop, clk_i, rst_ni)

endmodule
