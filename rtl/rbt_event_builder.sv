// Event builder

`include "rbt_assert.svh"

module rbt_event_builder
  import rbt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            req_valid_i,
    input  request_t                        req_i,
    output logic                            req_pop_o,
    input  request_tag_t                    commit_tag_i,
    input  event_count_t                    commit_count_i,
    input  logic           [NUM_GROUPS-1:0] status_valid_i,
    input  status_t                         status_i            [NUM_GROUPS],
    output logic           [NUM_GROUPS-1:0] status_pop_o,
    input  logic           [NUM_GROUPS-1:0] frag_valid_i,
    input  walk_fragment_t                  frag_i              [NUM_GROUPS],
    output logic           [NUM_GROUPS-1:0] frag_pop_o,
    input  logic                            out_ready_i,
    output logic                            out_valid_o,
    output logic           [    DATA_W-1:0] out_data_o,
    output logic                            out_last_o,
    output logic                            count_event_o,
    output logic                            count_truncated_o,
    output logic                            count_status_error_o,
    output logic                            tmr_error_o
);

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StHeader0 = 3'd1,
    StHeader1 = 3'd2,
    StGroups  = 3'd3,
    StTrailer = 3'd4,
    StFill    = 3'd5
  } state_e;

  // sequencing state, triplicated
  typedef struct packed {
    state_e                state;
    logic                  first_event;
    logic                  counted;
    logic                  filling;
    logic [NUM_GROUPS-1:0] done;
    event_num_t            event_num;
    run_count_t            left;
    request_tag_t          request_tag;
    event_count_t          accounted;
  } control_t;

  // The tag steps at every pop, so the first request after the reset takes tag 0.
  localparam control_t CONTROL_RESET = '{state: StIdle, request_tag: '1, default: '0};

  // events still owed after an unreadable request, one cycle after they became known
  typedef struct packed {
    logic         ready;
    logic         stop;
    event_count_t gap;
  } fill_check_t;

  control_t                        control_d;
  control_t                        control_q;
  request_t                        current_d;
  request_t                        current_q;
  word_count_t                     words_d;
  word_count_t                     words_q;
  hit_limit_t                      budget_d;
  hit_limit_t                      budget_q;
  hit_limit_t                      taken_d;
  hit_limit_t                      taken_q;
  data_flags_t                     flags_d;
  data_flags_t                     flags_q;
  logic           [NUM_GROUPS-1:0] loss_d;
  logic           [NUM_GROUPS-1:0] loss_q;

  request_tag_t                    current_tag_d;
  request_tag_t                    current_tag_q;
  logic                            unreadable;
  logic                            renumber;
  event_num_t                      next_num;
  logic                            drained;
  event_count_t                    fill_target;
  fill_check_t                     fill_check_d;
  fill_check_t                     fill_check_q;
  logic                            fill_mismatch;
  logic                            fill_more;
  logic                            control_mismatch;
  request_tag_t                    tag_diff         [NUM_GROUPS];
  logic           [NUM_GROUPS-1:0] ours;
  logic           [NUM_GROUPS-1:0] older;
  logic           [NUM_GROUPS-1:0] garbage;
  logic           [NUM_GROUPS-1:0] done;
  logic           [NUM_GROUPS-1:0] pending;
  logic           [NUM_GROUPS-1:0] blocked;
  logic           [NUM_GROUPS-1:0] finish;
  logic           [NUM_GROUPS-1:0] serve;
  logic           [NUM_GROUPS-1:0] lowest;
  logic           [NUM_GROUPS-1:0] lower_pending;
  logic           [NUM_GROUPS-1:0] serve_ours;
  logic                            take_hit;
  logic                            keep_hit;
  logic                            lowest_finish;
  logic                            in_groups;
  walk_fragment_t                  hit;
  logic                            count_error;

  logic                            pack_start;
  logic                            pack_hit;
  logic                            pack_flush;
  logic                            pack_enable;
  logic                            pack_busy;
  logic                            pack_word_valid;
  logic           [    DATA_W-1:0] pack_word;
  logic                            pack_mismatch;

  logic                            word_valid_d;
  logic           [    DATA_W-1:0] word_d;
  logic                            word_first_d;
  logic                            word_last_d;
  logic                            word_valid_q;
  logic           [    DATA_W-1:0] word_q;
  logic                            word_first_q;
  logic                            word_last_q;

  header0_word_t                   header0;
  header1_word_t                   header1;
  walk_hit_word_t                  hit_word;
  trailer_word_t                   trailer;
  request_flags_t                  request_flags;

  // Hold the tag of the current request in a plain register, so the voter stays off the
  // compares with the fragment words. The triplicated count reloads it at every pop.
  assign current_tag_d = req_pop_o ? control_d.request_tag : current_tag_q;
  assign in_groups = (control_q.state == StGroups) && out_ready_i;

  // A request read with a double-bit error reads no hits, so its fragment words are left alone
  assign unreadable = current_q.uncorrectable;

  // Number it from the builder's own count, once an event has left since the reset
  assign next_num = control_q.event_num + 1'b1;
  assign renumber = req_i.uncorrectable && control_q.counted;

  // Count the events still owed up to the next readable request. When the builder has taken
  // every entry committed so far, the trigger unit's event count stands in for that request,
  // so the events leave without waiting for a later trigger.
  assign drained = !req_valid_i && (commit_tag_i == control_q.request_tag);
  assign fill_target = req_valid_i ? req_i.event_index : commit_count_i;

  always_comb begin
    fill_check_d.ready = (control_q.state == StFill) &&
        ((req_valid_i && !req_i.uncorrectable) || drained);
    fill_check_d.stop = (control_q.state == StFill) && req_valid_i && req_i.uncorrectable;
    fill_check_d.gap = fill_target - control_q.accounted;
  end

  assign fill_more = fill_check_q.ready && (fill_check_q.gap != '0);

  rbt_tmr_reg #(
      .WIDTH($bits(fill_check_t)),
      .RESET_VALUE('0)
  ) u_fill_check (
      .clk_i,
      .rst_ni,
      .d_i(fill_check_d),
      .q_o(fill_check_q),
      .mismatch_o(fill_mismatch)
  );

  // classify each group's next fragment word against the current request
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      tag_diff[g] = frag_i[g].request_tag - current_tag_q;
      ours[g] = frag_valid_i[g] && !unreadable && (tag_diff[g] == '0);
      older[g] = frag_valid_i[g] && !unreadable && tag_diff[g][REQUEST_TAG_W-1];
      garbage[g] = older[g] || (ours[g] && current_q.is_run);
      done[g] = status_valid_i[g] && !ours[g] && !older[g];
    end
  end

  // walk the groups in order; finished groups are passed in the same cycle
  assign pending = ~control_q.done;
  always_comb begin
    logic block;
    logic below;
    block = 1'b0;
    below = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      blocked[g] = block;
      lower_pending[g] = below;
      block = block || (pending[g] && !done[g]);
      below = below || pending[g];
    end
  end
  assign lowest = pending & ~lower_pending;
  assign finish = pending & done & ~blocked;
  assign serve = pending & ~done & ~blocked;
  assign serve_ours = serve & ours & {NUM_GROUPS{!current_q.is_run}};
  assign take_hit = in_groups && (|serve_ours);
  assign keep_hit = take_hit && (budget_q != '0);
  assign lowest_finish = |(lowest & finish);

  always_comb begin
    hit = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (serve_ours[g]) begin
        hit = hit | frag_i[g];
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      frag_pop_o[g]   = in_groups && (garbage[g] || serve_ours[g]);
      status_pop_o[g] = in_groups && finish[g];
    end
  end

  // a matching status must count exactly the words taken from its group
  always_comb begin
    count_error = 1'b0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (finish[g] && !status_i[g].uncorrectable && (status_i[g].request_tag == current_tag_q)
          && (status_i[g].hit_count != (lowest[g] ? taken_q : '0))) begin
        count_error = 1'b1;
      end
    end
  end

  // output words
  always_comb begin
    request_flags = current_q.flags;
    request_flags.number_jump = current_q.flags.number_jump && control_q.first_event;
    if (current_q.is_run) begin
      request_flags.lost = 1'b1;
    end

    header0 = '0;
    header0.tag = TAG_HEADER0;
    header0.frame = req_i.frame;
    header0.event_type = req_i.event_type;
    header0.event_num = req_i.event_num;
    header0.spill_num = req_i.spill_num;
    header0.window_len = req_i.is_run ? '0 : req_i.window_len;
    if (renumber) begin
      header0.frame      = current_q.frame;
      header0.event_type = current_q.event_type;
      header0.event_num  = next_num;
      header0.spill_num  = current_q.spill_num;
      header0.window_len = '0;
    end
    if (control_q.state == StHeader0) begin
      header0.frame      = current_q.frame;
      header0.event_type = current_q.event_type;
      header0.event_num  = control_q.event_num;
      header0.spill_num  = current_q.spill_num;
      header0.window_len = '0;
    end

    header1 = '0;
    header1.tag = TAG_HEADER1;
    header1.flags = request_flags;
    header1.spill_time = current_q.is_run ? '0 : current_q.spill_time;
    header1.packed_hits = current_q.pack.enable;
    header1.tot_bits = current_q.pack.enable ? current_q.pack.tot_bits : '0;

    hit_word = '0;
    hit_word.tag = TAG_HIT;
    hit_word.channel = hit.channel;
    hit_word.kind = hit.kind;
    hit_word.walk = hit.walk;
    hit_word.rel_coarse = hit.rel_coarse;
    hit_word.fine = hit.fine;
    hit_word.tot = hit.tot;

    trailer = '0;
    trailer.tag = TAG_TRAILER;
    trailer.word_count = words_q + 1'b1;
    trailer.loss_mask = loss_q;
    trailer.flags = flags_q;
  end

  // sequence headers, groups and trailers
  always_comb begin
    control_d = control_q;
    current_d = current_q;
    words_d = words_q;
    budget_d = budget_q;
    taken_d = taken_q;
    flags_d = flags_q;
    loss_d = loss_q;
    req_pop_o = 1'b0;
    word_valid_d = 1'b0;
    word_d = '0;
    word_first_d = 1'b0;
    word_last_d = 1'b0;
    count_event_o = 1'b0;
    count_truncated_o = 1'b0;
    count_status_error_o = 1'b0;

    unique case (control_q.state)
      StIdle: begin
        if (req_valid_i && out_ready_i) begin
          req_pop_o = 1'b1;
          current_d = req_i;
          control_d.state = StHeader1;
          control_d.first_event = 1'b1;
          control_d.done = '0;
          control_d.event_num = req_i.event_num;
          control_d.left = req_i.uncorrectable ? '0 : req_i.run_count - 1'b1;
          control_d.request_tag = control_q.request_tag + 1'b1;
          control_d.accounted = req_i.uncorrectable ? control_q.accounted + 1'b1 :
              req_i.event_index + event_count_t'(req_i.run_count);
          words_d = word_count_t'(1);
          budget_d = req_i.hit_limit;
          taken_d = '0;
          flags_d = '0;
          flags_d.expired = req_i.expired && !req_i.is_run && !req_i.uncorrectable;
          loss_d = '0;
          word_valid_d = 1'b1;
          word_d = header0;
          word_first_d = 1'b1;

          // An unreadable request keeps the previous event's frame bit, type, spill number and
          // flags and leaves as lost, and more events may follow it until the numbers meet
          // again.
          control_d.filling = renumber;
          if (renumber) begin
            control_d.event_num = next_num;
            current_d.frame = current_q.frame;
            current_d.event_type = current_q.event_type;
            current_d.spill_num = current_q.spill_num;
            current_d.pack = current_q.pack;
            current_d.flags = current_q.flags;
            current_d.flags.lost = 1'b1;
            current_d.flags.number_jump = 1'b0;
            current_d.spill_time = '0;
          end
        end
      end

      StFill: begin
        if (fill_more) begin
          control_d.state = StHeader0;
          control_d.event_num = next_num;
          control_d.accounted = control_q.accounted + 1'b1;
          flags_d = '0;
          flags_d.ecc_error = 1'b1;
          loss_d = '0;
        end else if (fill_check_q.ready || fill_check_q.stop) begin
          control_d.state   = StIdle;
          control_d.filling = 1'b0;
        end
      end

      StHeader0: begin
        if (out_ready_i) begin
          control_d.state = StHeader1;
          words_d = word_count_t'(1);
          word_valid_d = 1'b1;
          word_d = header0;
          word_first_d = 1'b1;
        end
      end

      StHeader1: begin
        if (out_ready_i) begin
          control_d.state = (&control_q.done) ? StTrailer : StGroups;
          words_d = words_q + 1'b1;
          word_valid_d = 1'b1;
          word_d = header1;
        end
      end

      StGroups: begin
        if (out_ready_i) begin
          control_d.done = control_q.done | finish;
          if (&(control_q.done | finish)) begin
            control_d.state = StTrailer;
          end

          // fold in the status of every group that finished
          for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
            if (finish[g] && !status_i[g].uncorrectable) begin
              loss_d[g] = loss_q[g] || status_i[g].loss;
              flags_d.truncated = flags_d.truncated || status_i[g].truncated;
              flags_d.incomplete = flags_d.incomplete || status_i[g].incomplete;
              flags_d.expired = flags_d.expired || status_i[g].expired;
              flags_d.ecc_error = flags_d.ecc_error || status_i[g].ecc_error;
              flags_d.status_mismatch =
                  flags_d.status_mismatch || (status_i[g].request_tag != current_tag_q);
            end
          end
          if (count_error || (|garbage)) begin
            flags_d.fragment_error = 1'b1;
          end

          // An unreadable status is dropped whole, and an unreadable request reads no hits.
          for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
            if (finish[g] && status_i[g].uncorrectable) begin
              flags_d.fragment_error = 1'b1;
            end
          end
          if (current_q.uncorrectable) begin
            flags_d.ecc_error = 1'b1;
          end

          // take the next hit of the group being served
          if (lowest_finish) begin
            taken_d = take_hit ? hit_limit_t'(1) : '0;
          end else if (take_hit) begin
            taken_d = taken_q + 1'b1;
          end
          if (keep_hit) begin
            budget_d = budget_q - 1'b1;
            if (!pack_enable) begin
              words_d = words_q + 1'b1;
              word_valid_d = 1'b1;
              word_d = hit_word;
            end
          end else if (take_hit) begin
            flags_d.truncated = 1'b1;
          end
        end
      end

      StTrailer: begin
        if (out_ready_i && !pack_busy) begin
          word_valid_d = 1'b1;
          word_d = trailer;
          word_last_d = 1'b1;
          count_event_o = 1'b1;
          count_truncated_o = flags_q.truncated;
          count_status_error_o = flags_q.status_mismatch || flags_q.fragment_error;
          control_d.first_event = 1'b0;
          control_d.counted = 1'b1;
          if (control_q.left != '0) begin
            control_d.left = control_q.left - 1'b1;
            control_d.event_num = control_q.event_num + 1'b1;
            control_d.state = StHeader0;
          end else if (control_q.filling) begin
            control_d.state = StFill;
          end else begin
            control_d.state = StIdle;
          end
        end
      end

      default: begin
        control_d.state = StIdle;
      end
    endcase

    // words of the packer take the cycle, which no other word needs while it packs
    if (pack_word_valid) begin
      words_d = words_q + 1'b1;
      word_valid_d = 1'b1;
      word_d = pack_word;
    end
  end

  // pack the kept hits of a packed event
  assign pack_start = (control_q.state == StHeader1) && out_ready_i;
  assign pack_hit   = keep_hit && pack_enable;
  assign pack_flush = control_q.state == StTrailer;

  rbt_packer u_packer (
      .clk_i,
      .rst_ni,
      .ready_i(out_ready_i),
      .start_i(pack_start),
      .cfg_i(current_q.pack),
      .window_i(current_q.window_len),
      .hit_valid_i(pack_hit),
      .channel_i(hit.channel),
      .kind_i(hit.kind),
      .walk_i(hit.walk),
      .rel_coarse_i(hit.rel_coarse),
      .fine_i(hit.fine),
      .tot_i(hit.tot),
      .flush_i(pack_flush),
      .enable_o(pack_enable),
      .busy_o(pack_busy),
      .word_valid_o(pack_word_valid),
      .word_o(pack_word),
      .tmr_error_o(pack_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .clk_i,
      .rst_ni,
      .d_i(control_d),
      .q_o(control_q),
      .mismatch_o(control_mismatch)
  );

  assign tmr_error_o = control_mismatch || fill_mismatch || pack_mismatch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      current_tag_q <= '0;
      words_q <= '0;
      budget_q <= '0;
      taken_q <= '0;
      flags_q <= '0;
      loss_q <= '0;
      word_valid_q <= 1'b0;
      word_first_q <= 1'b0;
      word_last_q <= 1'b0;
    end else begin
      current_q <= current_d;
      current_tag_q <= current_tag_d;
      words_q <= words_d;
      budget_q <= budget_d;
      taken_q <= taken_d;
      flags_q <= flags_d;
      loss_q <= loss_d;
      word_valid_q <= word_valid_d;
      word_first_q <= word_first_d;
      word_last_q <= word_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_d) begin
      word_q <= word_d;
    end
  end

  // CRC into the trailer
  rbt_builder_crc u_crc (
      .clk_i,
      .rst_ni,
      .valid_i(word_valid_q),
      .data_i (word_q),
      .first_i(word_first_q),
      .last_i (word_last_q),
      .valid_o(out_valid_o),
      .data_o (out_data_o),
      .last_o (out_last_o)
  );

  // assertions
  `RBT_ASSERT(StateLegal,
              control_q.state inside {StIdle, StHeader0, StHeader1, StGroups, StTrailer, StFill},
              clk_i, rst_ni)
  `RBT_ASSERT(TagHeld, control_q.state != StIdle |-> current_tag_q == control_q.request_tag, clk_i,
              rst_ni)
  `RBT_ASSERT(NoFragmentsUnreadable, unreadable |-> (frag_pop_o == '0), clk_i, rst_ni)
  `RBT_ASSERT(PopOnlyValid, req_pop_o |-> req_valid_i, clk_i, rst_ni)
  `RBT_ASSERT(StatusPopOnlyValid, (status_pop_o & ~status_valid_i) == '0, clk_i, rst_ni)
  `RBT_ASSERT(FragPopOnlyValid, (frag_pop_o & ~frag_valid_i) == '0, clk_i, rst_ni)
  `RBT_ASSERT(OneServedGroup, $onehot0(serve), clk_i, rst_ni)
  `RBT_ASSERT(OneStatusPerGroup, (status_pop_o & control_q.done) == '0, clk_i, rst_ni)
  `RBT_ASSERT(WordCountFits, words_q <= word_count_t'((1 << HIT_LIMIT_W) + 1), clk_i, rst_ni)
  `RBT_ASSERT(OneWordPerCycle, word_valid_d |-> out_ready_i, clk_i, rst_ni)
  `RBT_ASSERT(
      PackedWordAlone,
      pack_word_valid |-> control_q.state inside {StGroups, StTrailer} && !(keep_hit && !pack_enable),
      clk_i, rst_ni)
  `RBT_ASSERT(NoPackedWordUnpacked, pack_word_valid |-> current_q.pack.enable, clk_i, rst_ni)
  `RBT_ASSERT(FlushBeforeTrailer, word_last_d |-> !pack_busy, clk_i, rst_ni)
  `RBT_ASSERT(PackerIdleBetweenEvents,
              control_q.state inside {StIdle, StFill, StHeader0, StHeader1} |-> !pack_busy, clk_i,
              rst_ni)
  `RBT_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)
  `RBT_COVER(EmptyGroupsSkipped, in_groups && ($countones(finish) > 1), clk_i, rst_ni)
  `RBT_COVER(HitDiscarded, take_hit && !keep_hit, clk_i, rst_ni)
  `RBT_COVER(PackedHitDiscarded, take_hit && !keep_hit && pack_enable, clk_i, rst_ni)
  `RBT_COVER(PackedEventWithoutHits, word_last_d && pack_enable && words_q == word_count_t'(2),
             clk_i, rst_ni)
  `RBT_COVER(PackedUnreadableRequest, word_last_d && pack_enable && current_q.uncorrectable, clk_i,
             rst_ni)
  `RBT_COVER(UnreadableRequest, control_q.state == StTrailer && current_q.uncorrectable, clk_i,
             rst_ni)
  `RBT_ASSERT(FillOnlyAfterUnreadable, control_q.state == StFill |-> control_q.filling, clk_i,
              rst_ni)
  `RBT_COVER(UnreadableRunFilled, control_q.state == StFill && control_d.state == StHeader0, clk_i,
             rst_ni)
  `RBT_COVER(UnreadableRunDrained, control_q.state == StFill && fill_more && !req_valid_i, clk_i,
             rst_ni)

endmodule
