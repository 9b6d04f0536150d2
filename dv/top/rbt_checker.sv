// Top-level checker

`timescale 1ps / 1fs

// The mid-period sample of the core clock is a blocking assignment read in the same process,
// and pprot_i is ignored by the specification.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_checker
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
  import rbt_ref_model_pkg::*;
(
    input logic                          clk_fast_i,
    input logic                          rst_fast_ni,
    input logic                          clk_core_i,
    input logic                          rst_core_ni,
    input logic       [NUM_CHANNELS-1:0] tap_valid_i,
    input snapshot_t  [NUM_CHANNELS-1:0] tap_snapshot_i,
    input tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle_i,
    input tap_cycle_t                    coarse_tag_o,
    input logic                          timing_valid_i,
    input logic       [      DATA_W-1:0] timing_msg_i,
    input logic                          busy_o,
    input logic       [      DATA_W-1:0] m_axis_tdata_o,
    input logic                          m_axis_tvalid_o,
    input logic                          m_axis_tready_i,
    input logic                          m_axis_tlast_o,
    input logic                          psel_i,
    input logic                          penable_i,
    input logic                          pwrite_i,
    input apb_addr_t                     paddr_i,
    input apb_data_t                     pwdata_i,
    input logic       [             3:0] pstrb_i,
    input logic       [             2:0] pprot_i,
    input apb_data_t                     prdata_o,
    input logic                          pready_o,
    input logic                          pslverr_o,
    input logic                          irq_o
);

  // Core cycles after reset assertion by which the ports must be quiet
  localparam int ResetQuietCycles = 4;

  // Wait states of a direct access, and the most a window access may have with and without
  // an error
  localparam int DirectWaits = 1;
  localparam int WindowWaitLimit = 16 + DirectWaits;
  localparam int WindowErrorLimit = 32 + DirectWaits;

  rbt_ref_model      model;
  logic [DATA_W-1:0] release_messages [$];
  bit                release_valid    [$];
  int                apb_edges;
  bit                apb_late;
  logic              core_level_q;
  int                core_reset_cycles;
  bit                reported;

  initial model = new();

  // Sample the core clock mid-period; a fast edge after a low sample is a core edge too
  always @(negedge clk_fast_i) core_level_q = clk_core_i;

  always @(posedge clk_fast_i) begin
    model.fast_edge(rst_fast_ni, coarse_tag_o);
    if (core_level_q === 1'b0) core_cycle();

    // snapshots
    if (rst_fast_ni === 1'b1 && model.fast_started) begin
      if ($isunknown(tap_valid_i)) model.fail("tap_valid_i unknown");
      else if (tap_valid_i != '0) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (tap_valid_i[c]) model.snapshot(c, tap_snapshot_i[c], tap_cycle_i[c]);
        end
      end
    end
    model.settle();
  end

  task automatic core_cycle();
    bit access;
    bit completes;
    bit releasing;
    int lag;
    releasing = model.core_in_reset && rst_core_ni === 1'b1;
    if (!model.core_edge(rst_core_ni, pready_o,
                         psel_i === 1'b1 && (paddr_i == ADDR_CALIB_DATA || paddr_i == ADDR_WALK_DATA),
                         busy_o)) begin
      if (rst_core_ni !== 1'b1) begin
        core_reset_cycles++;
        if (core_reset_cycles > ResetQuietCycles && (m_axis_tvalid_o !== 1'b0 || pready_o !== 1'b0))
          model.fail("m_axis_tvalid_o or pready_o high during core reset");
      end else if (model.core_in_reset && m_axis_tvalid_o !== 1'b0) begin
        model.fail("m_axis_tvalid_o high before the end of a core reset showed");
      end

      // busy_o throttles the trigger system while the core is in reset
      if (model.core_in_reset && core_reset_cycles > ResetQuietCycles && busy_o !== 1'b1)
        model.fail("busy_o low during core reset");
      model.track_levels(busy_o, irq_o);
      apb_edges = 0;
      apb_late  = 1'b0;

      // keep the messages of the last two edges, which the core may have taken already
      if (rst_core_ni === 1'b1 && model.core_in_reset) begin
        release_valid.push_back(timing_valid_i === 1'b1);
        release_messages.push_back(timing_msg_i);
        if (release_valid.size() > 2) begin
          void'(release_valid.pop_front());
          void'(release_messages.pop_front());
        end
      end else begin
        release_valid.delete();
        release_messages.delete();
      end
      return;
    end
    core_reset_cycles = 0;

    // messages taken since the end of a core reset that showed only now
    if (releasing) begin
      lag = int'(model.cycle - model.core_release_cycle);
      for (int back = lag; back >= 1; back--) begin
        if (release_valid.size() >= back && release_valid[release_valid.size()-back])
          model.release_message(release_messages[release_messages.size()-back], back);
      end
      release_valid.delete();
      release_messages.delete();
    end

    access = 1'b0;
    completes = 1'b0;
    if ($isunknown({psel_i, penable_i})) model.fail("psel_i or penable_i unknown");
    else access = psel_i && penable_i;
    if (access) begin
      apb_edges++;
      completes = pready_o === 1'b1;
      check_response();
    end else begin
      if (pready_o !== 1'b0) model.fail($sformatf("pready_o %b outside the access phase", pready_o));
      apb_edges = 0;
      apb_late  = 1'b0;
    end

    // an access completing now was taken at an earlier edge and goes first
    if (completes && apb_edges > 1)
      model.apb_complete(pwrite_i, paddr_i, pwdata_i, pstrb_i, prdata_o, pslverr_o);

    // frames that end at this edge go ahead of a begin-of-spill taken at it
    model.frames_due();

    // Stream first, then a copy due from the last edge's begin-of-spill, then a CTRL write
    // taken at this edge, then the message, so a shadow write taken at the copy's edge
    // follows the copy and a trigger taken at the edge of an APPLY gets the new settings
    model.stream(m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o, m_axis_tlast_o);
    model.copy_if_due();
    if (access && apb_edges == 1) model.apb_take(pwrite_i, paddr_i, pwdata_i, pstrb_i);
    if ($isunknown(timing_valid_i)) model.fail("timing_valid_i unknown");
    else if (timing_valid_i) model.timing(timing_msg_i);
    if (completes && apb_edges == 1)
      model.apb_complete(pwrite_i, paddr_i, pwdata_i, pstrb_i, prdata_o, pslverr_o);
    if (completes) apb_edges = 0;
    model.apb_mark();
    model.levels(busy_o, irq_o);
  endtask

  // Registered response: one wait state for a direct access, the group's own and one more for
  // a CALIB_DATA or WALK_DATA access, and pslverr_o only together with pready_o
  function automatic void check_response();
    bit window;
    int waits;
    window = paddr_i == ADDR_CALIB_DATA || paddr_i == ADDR_WALK_DATA;
    waits  = apb_edges - 1;
    if (pready_o !== 1'b1) begin
      if (pslverr_o === 1'b1)
        model.fail($sformatf("pslverr_o high without pready_o at 0x%03h", paddr_i));
      if (!apb_late && (window ? waits >= WindowErrorLimit : waits >= DirectWaits)) begin
        apb_late = 1'b1;
        model.fail($sformatf("APB access at 0x%03h without pready_o after %0d wait states",
                             paddr_i, waits + 1));
      end
    end else if ((waits < DirectWaits && model.cycle - model.core_release_cycle > 2) ||
                 (window && pslverr_o !== 1'b1 && waits > WindowWaitLimit)) begin
      model.fail($sformatf("APB access at 0x%03h completed after %0d wait states", paddr_i,
                           waits));
    end
  endfunction

  // Results for the harness
  function automatic int errors();
    return model.errors;
  endfunction

  function automatic int outstanding();
    return model.pending_required();
  endfunction

  // Streaming state for the scenarios' timing
  function automatic longint tick_now();
    return model.tick;
  endfunction

  function automatic bit frame_open();
    return model.framer.open;
  endfunction

  function automatic longint frame_start();
    return model.framer.start;
  endfunction

  function automatic longint frame_end();
    return model.framer.open ? model.framer.start + model.framer.length : -1;
  endfunction

  function automatic bit fast_reset_active();
    return model.fast_in_reset;
  endfunction

  function automatic longint frame_meets();
    return model.framer.meets;
  endfunction

  function automatic longint short_frames_expected();
    return model.framer.short_issued;
  endfunction

  function automatic longint frames_expected();
    return model.framer.frames_issued;
  endfunction

  function automatic real frame_latency_worst_ns();
    return model.frame_latency_worst;
  endfunction

  function automatic longint hits_lost();
    return model.hits_missing;
  endfunction

  function automatic longint hits_duplicated();
    return model.hits_duplicated + model.hits_extra;
  endfunction

  // Capture hand-off losses the model predicts per channel
  function automatic longint handoff_count_low(int channel);
    return model.handoff_count_low[channel];
  endfunction

  function automatic longint handoff_count_high(int channel);
    return model.handoff_count_high[channel];
  endfunction

  function automatic longint handoff_lost_most(int channel);
    return model.handoff_lost_most[channel];
  endfunction

  function automatic int handoff_sure_spans(int channel);
    return model.handoff_required[channel].size();
  endfunction

  // Key at a given C after the last fast reset lies in a span the channel may have lost
  function automatic bit handoff_in_span(int channel, longint coarse);
    return model.handoff_reach(channel, model.handoff_origin + coarse);
  endfunction

  // Key at a given C after the last fast reset lies where the channel runs near the highest edge
  // rate, so the hit may have been lost at its derandomizer queue
  function automatic bit overrun_in_reach(int channel, longint coarse);
    return model.overrun_reach(channel, model.handoff_origin + coarse);
  endfunction

  function automatic int handoff_possible_spans(int channel);
    return model.handoff_possible[channel].size();
  endfunction

  function automatic real latency_worst_ns();
    return model.latency_worst;
  endfunction

  function automatic real latency_mean_ns();
    return model.latency_count == 0 ? 0.0 : model.latency_sum / model.latency_count;
  endfunction

  // Walk correction as the model predicts it; keys are raw keys in tick_now()'s scale
  function automatic void walk_tell_drop(int channel, longint key);
    model.walk_tell_drop(channel, key);
  endfunction

  function automatic void walk_break_entry(int channel, int bank, int segment);
    model.walk_break_entry(channel, bank, segment);
  endfunction

  function automatic bit walk_predict(int channel, longint key, output ref_walk_hit_t hit);
    return model.walk_predict(channel, key, hit);
  endfunction

  function automatic void walk_hits(int channel, longint from_key, longint to_key,
                                    ref ref_walk_hit_t hits[$]);
    model.walk_hits(channel, from_key, to_key, hits);
  endfunction

  function automatic int walk_inactive_bank(int group);
    return 1 - model.walk.bank[group];
  endfunction

  function automatic int walk_active_bank(int group);
    return model.walk.bank[group];
  endfunction

  function automatic bit walk_valid(int channel);
    return model.walk.valid[channel/GROUP_CHANNELS][channel%GROUP_CHANNELS];
  endfunction

  function automatic int walk_shift_active();
    return model.regs.walk_shift_active;
  endfunction

  function automatic bit walk_enabled(int channel);
    return rbt_ref_regs_pkg::rbt_ref_regs::walk_bit(model.regs.chan_active[channel]);
  endfunction

  function automatic bit walk_settled();
    return model.walk_settled();
  endfunction

  function automatic longint walk_marked_hits();
    return model.walk.marked_checked;
  endfunction

  function automatic longint walk_drops(int channel);
    return model.walk.drops_total[channel];
  endfunction

  // Delivered events that the model has not compared yet
  function automatic int events_undecided();
    return model.deferred.size();
  endfunction

  // Packed hit format counts since the start or the last pack_clear()
  function automatic longint pack_events();
    return model.pack_event_count;
  endfunction

  function automatic longint pack_words_sent();
    return model.pack_sent_count;
  endfunction

  function automatic longint pack_words_unpacked();
    return model.pack_unpacked_count;
  endfunction

  function automatic longint pack_records(pack_shape_e shape);
    return model.pack_shape_count[shape];
  endfunction

  function automatic longint pack_failures();
    return model.pack_failure_count;
  endfunction

  function automatic void pack_clear();
    model.pack_clear();
  endfunction

  // Compare what is still waiting and print the summary
  task automatic report();
    model.finish();
    model.report();
    model.stream_report();
    reported = 1'b1;
  endtask

  final begin
    if (!reported) begin
      model.finish();
      model.report();
      model.stream_report();
    end
  end

endmodule
