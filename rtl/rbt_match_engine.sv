// Per-group matching engine

`include "rbt_assert.svh"

module rbt_match_engine
  import rbt_pkg::*;
#(
    parameter group_t      GROUP = '0,
    parameter int unsigned REACH = WALK_REACH
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    // requests from the trigger FIFO
    input  logic                           req_valid_i,
    // Fields the event builder needs (spill, type, flags) pass the engine by.
    /* verilator lint_off UNUSEDSIGNAL */
    input  request_t                       req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           req_pop_o,
    // request queued before the last fast-domain reset
    input  logic                           req_stale_i,
    // age-out hold to the level-1 buffer
    output logic                           hold_valid_o,
    output coarse_t                        hold_start_o,
    // ring read port
    output logic                           ring_rd_req_o,
    output logic           [RING_ADDR_W:0] ring_rd_ptr_o,
    input  logic                           ring_rd_gnt_i,
    input  logic                           ring_rd_valid_i,
    input  walk_hit_t                      ring_rd_hit_i,
    input  logic                           ring_rd_error_i,
    // index read port
    output logic                           index_rd_req_o,
    output bucket_t                        index_rd_bucket_o,
    input  logic                           index_rd_gnt_i,
    input  logic                           index_rd_valid_i,
    input  logic           [RING_ADDR_W:0] index_rd_ptr_i,
    input  logic                           index_rd_error_i,
    // loss bits
    output bucket_t                        loss_bucket_o,
    input  logic                           loss_bit_i,
    // ring state
    input  logic                           started_i,
    input  coarse_t                        ring_wm_i,
    input  bucket_t                        fill_bucket_i,
    input  coarse_t                        freed_key_i,
    input  logic           [RING_ADDR_W:0] head_i,
    input  logic           [RING_ADDR_W:0] tail_i,
    // status FIFO read side
    output logic                           status_valid_o,
    output status_t                        status_o,
    input  logic                           status_pop_i,
    output logic                           status_corrected_o,
    output logic                           status_uncorrectable_o,
    // fragment FIFO read side
    output logic                           frag_valid_o,
    output walk_fragment_t                 frag_o,
    input  logic                           frag_pop_i,
    output fill_t                          frag_fill_o,
    output logic                           tmr_error_o
);

  localparam int unsigned PTR_W = RING_ADDR_W + 1;

  // Reads issued after the one that stops a request; the result takes four cycles.
  localparam int unsigned PIPE_READS = 4;
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned FRAG_FILL_W = $clog2(FRAG_FIFO_DEPTH + 1);
  localparam int unsigned STATUS_FILL_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int unsigned STATUS_DATA_W = $bits(status_t) - 1;
  localparam int unsigned STATUS_CODE_W = STATUS_DATA_W + secded_check_w(STATUS_DATA_W);
  localparam int unsigned LINGER_CYCLES = 3;
  localparam int unsigned BACKLOG_W = 6;

  typedef logic [PTR_W-1:0] ptr_t;

  // fragment word as stored, without the group bits of the channel
  typedef struct packed {
    request_tag_t request_tag;
    slice_t       slice;
    hit_kind_e    kind;
    logic         walk;
    window_t      rel_coarse;
    fine_t        fine;
    tot_t         tot;
  } frag_word_t;

  localparam int unsigned FRAG_DATA_W = $bits(frag_word_t);
  localparam int unsigned FRAG_CODE_W = FRAG_DATA_W + secded_check_w(FRAG_DATA_W);

  // decoded fragment head; dropped marks the cycle after an unreadable word was thrown away
  typedef struct packed {
    logic       valid;
    logic       dropped;
    frag_word_t data;
  } frag_head_t;

  typedef enum logic [2:0] {
    ENG_IDLE   = 3'd0,
    ENG_WAIT   = 3'd1,
    ENG_LOCATE = 3'd2,
    ENG_INDEX  = 3'd3,
    ENG_READ   = 3'd4,
    ENG_STATUS = 3'd5
  } eng_state_e;

  typedef struct packed {
    eng_state_e            state;
    logic                  stale;
    logic                  normal;
    logic                  armed;
    logic [1:0]            linger;
    coarse_t               hold_start;
    coarse_t               start;
    coarse_t               window_end;
    coarse_t               reach_end;
    bucket_t               last_bucket;
    window_t               len;
    hit_limit_t            limit;
    request_tag_t          request_tag;
    ptr_t                  rd_ptr;
    logic [INFLIGHT_W-1:0] inflight;
    hit_limit_t            count;
    bucket_t               scan;
    logic                  scan_done;
    logic                  stop;
    logic                  loss;
    logic                  truncated;
    logic                  incomplete;
    logic                  expired;
    logic                  ecc_error;
  } eng_ctrl_t;

  function automatic bucket_t bucket_of(coarse_t t);
    return bucket_t'(t >> BUCKET_SHIFT);
  endfunction

  function automatic logic bucket_before(bucket_t a, bucket_t b);
    return time_before({a, BUCKET_SHIFT'(0)}, {b, BUCKET_SHIFT'(0)});
  endfunction

  eng_ctrl_t                          ctrl_d;
  eng_ctrl_t                          ctrl_q;
  logic                               ctrl_mismatch;

  logic                               wm_ok_q;
  logic                               indexed_q;
  logic                               behind_q;

  logic                               s1_valid_q;
  logic                               s1_error_q;
  walk_hit_t                          s1_hit_q;
  coarse_t                            s1_coarse_q;
  fine_t                              s1_fine_q;
  coarse_t                            raw_offset;
  coarse_t                            raw_rest;
  coarse_t                            corrected_offset;
  coarse_t                            corrected_rest;
  logic                               s2_valid_q;
  logic                               s2_error_q;
  // The fine time and the correction leave the hit after the first stage, and the tap
  // position of the key is not sent.
  /* verilator lint_off UNUSEDSIGNAL */
  walk_hit_t                          s2_hit_q;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t                            s2_rel_q;
  fine_t                              s2_fine_q;
  logic                               s2_past_q;
  logic                               s2_inside_q;

  logic                               busy;
  logic                               abort;
  logic                               at_head;
  logic                               in_ring;
  logic                               credit;
  logic                               issue;
  logic                               consume;
  logic                               emit;
  logic                               last_scan;

  // The group bits of the channel are constant and are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  walk_fragment_t                     frag_in;
  /* verilator lint_on UNUSEDSIGNAL */
  frag_word_t                         frag_word_in;
  logic           [  FRAG_CODE_W-1:0] frag_code_in;
  logic           [  FRAG_CODE_W-1:0] frag_code;
  frag_word_t                         frag_data;
  logic                               frag_corrected;
  logic                               frag_uncorrectable;
  logic                               frag_fifo_pop;
  frag_head_t                         frag_head_d;
  frag_head_t                         frag_head_q;
  logic                               frag_head_mismatch;
  logic                               frag_full;
  logic                               frag_empty;
  logic           [  FRAG_FILL_W-1:0] frag_fill;
  logic           [  FRAG_FILL_W-1:0] frag_held;
  logic                               frag_tmr_error;

  // The uncorrectable bit of a new entry is not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  status_t                            status_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [STATUS_CODE_W-1:0] status_code_in;
  logic           [STATUS_CODE_W-1:0] status_code;
  logic           [STATUS_DATA_W-1:0] status_data;
  logic                               status_corrected;
  logic                               status_uncorrectable;
  logic                               status_corrected_q;
  logic                               status_uncorrectable_q;
  logic                               status_fifo_pop;
  logic                               status_head_d;
  logic                               status_head_q;
  logic                               status_head_mismatch;
  status_t                            status_d;
  status_t                            status_q;
  logic                               status_data_mismatch;
  logic           [    BACKLOG_W-1:0] corrected_backlog_d;
  logic           [    BACKLOG_W-1:0] corrected_backlog_q;
  logic           [    BACKLOG_W-1:0] uncorrectable_backlog_d;
  logic           [    BACKLOG_W-1:0] uncorrectable_backlog_q;
  logic                               status_push;
  logic                               status_full;
  logic                               status_empty;
  // The status FIFO is as deep as the trigger FIFO, so its level is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [STATUS_FILL_W-1:0] status_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               status_tmr_error;

  // Request in progress
  assign busy = ctrl_q.state inside {ENG_WAIT, ENG_LOCATE, ENG_INDEX, ENG_READ};
  assign abort = busy && (flush_i || req_i.expired);

  // Read window
  assign at_head = ctrl_q.rd_ptr == head_i;
  assign in_ring = (ctrl_q.rd_ptr - tail_i) < (head_i - tail_i);
  assign credit  = (FRAG_FILL_W + 1)'(frag_held) + (FRAG_FILL_W + 1)'(ctrl_q.inflight) <
                   (FRAG_FILL_W + 1)'(FRAG_FIFO_DEPTH);
  assign issue   = (ctrl_q.state == ENG_READ) && !ctrl_q.stop && !abort && in_ring && credit &&
                   ring_rd_gnt_i;

  assign ring_rd_req_o = (ctrl_q.state == ENG_READ) && !ctrl_q.stop && !abort && in_ring && credit;
  assign ring_rd_ptr_o = ctrl_q.rd_ptr;

  // Result at the end of the compare pipeline
  assign consume = s2_valid_q && !ctrl_q.stop;
  assign emit = consume && !s2_error_q && s2_inside_q && (ctrl_q.count != ctrl_q.limit);
  assign last_scan = ctrl_q.scan == ctrl_q.last_bucket;

  always_comb begin
    ctrl_d = ctrl_q;
    if (ctrl_q.linger != '0) ctrl_d.linger = ctrl_q.linger - 2'd1;
    if (flush_i) ctrl_d.stale = 1'b1;

    // track reads in flight, whatever the state
    ctrl_d.inflight = ctrl_q.inflight + INFLIGHT_W'(issue) - INFLIGHT_W'(s2_valid_q);
    if (issue) ctrl_d.rd_ptr = ctrl_q.rd_ptr + ptr_t'(1);

    case (ctrl_q.state)
      ENG_IDLE: begin
        if (!req_valid_i) begin
          if (!flush_i) ctrl_d.stale = 1'b0;
          if (ctrl_q.linger == '0) ctrl_d.armed = 1'b0;
        end else begin
          ctrl_d.start      = req_i.window_start;
          ctrl_d.len        = req_i.window_len;
          ctrl_d.window_end = req_i.window_start + coarse_t'(req_i.window_len);
          ctrl_d.reach_end  = req_i.window_start + coarse_t'(req_i.window_len) + coarse_t'(REACH);
          ctrl_d.limit      = req_i.hit_limit;
          ctrl_d.count      = '0;
          ctrl_d.scan       = bucket_of(req_i.window_start);
          ctrl_d.scan_done  = 1'b0;
          ctrl_d.stop       = 1'b0;
          ctrl_d.loss       = 1'b0;
          ctrl_d.truncated  = 1'b0;
          ctrl_d.incomplete = 1'b0;
          ctrl_d.expired    = 1'b0;
          ctrl_d.ecc_error  = req_i.uncorrectable;
          ctrl_d.normal     = 1'b0;
          ctrl_d.state      = ENG_STATUS;
          // Run entries, requests taken without time and unreadable requests read nothing. A
          // request queued before a fast-domain reset reads nothing either, because its window
          // names the old time base.
          if (req_i.flags.time_invalid && !req_i.uncorrectable) ctrl_d.stale = flush_i;
          if (!req_i.is_run && !req_i.flags.time_invalid && !req_i.uncorrectable) begin
            if (ctrl_q.stale || req_stale_i) begin
              ctrl_d.incomplete = 1'b1;
            end else if (req_i.expired) begin
              ctrl_d.expired = 1'b1;
            end else begin
              ctrl_d.normal     = 1'b1;
              ctrl_d.armed      = 1'b1;
              ctrl_d.hold_start = req_i.window_start;
              ctrl_d.state      = ENG_WAIT;
            end
          end
        end
      end

      ENG_WAIT: begin
        ctrl_d.last_bucket = bucket_of(ctrl_q.reach_end - coarse_t'(1));
        if (wm_ok_q && indexed_q) ctrl_d.state = ENG_LOCATE;
      end

      ENG_LOCATE: begin
        if (behind_q) begin
          ctrl_d.incomplete = 1'b1;
          ctrl_d.rd_ptr     = tail_i;
          ctrl_d.state      = ENG_READ;
        end else if (index_rd_gnt_i) begin
          ctrl_d.state = ENG_INDEX;
        end
      end

      ENG_INDEX: begin
        if (index_rd_valid_i) begin
          ctrl_d.rd_ptr = index_rd_ptr_i;
          if (index_rd_error_i) begin
            ctrl_d.ecc_error = 1'b1;
            ctrl_d.state     = ENG_STATUS;
          end else begin
            ctrl_d.state = ENG_READ;
          end
        end
      end

      ENG_READ: begin
        // scan the loss bits of the buckets up to the reach end
        if (!ctrl_q.scan_done) begin
          ctrl_d.loss = ctrl_q.loss || loss_bit_i;
          if (last_scan) ctrl_d.scan_done = 1'b1;
          else ctrl_d.scan = ctrl_q.scan + bucket_t'(1);
        end

        // act on the hit leaving the compare pipeline
        if (consume) begin
          if (s2_error_q) begin
            ctrl_d.ecc_error = 1'b1;
          end else if (s2_inside_q) begin
            if (emit) begin
              ctrl_d.count = ctrl_q.count + hit_limit_t'(1);
            end else begin
              ctrl_d.truncated = 1'b1;
              ctrl_d.stop      = 1'b1;
            end
          end else if (s2_past_q) begin
            ctrl_d.stop = 1'b1;
          end
        end

        // a read pointer that left the ring has lost its hits to age-out
        if (!ctrl_q.stop && !in_ring && !at_head) begin
          ctrl_d.incomplete = 1'b1;
          ctrl_d.stop       = 1'b1;
        end

        if (ctrl_q.inflight == '0 && (ctrl_q.scan_done || ctrl_q.expired || ctrl_q.stale) &&
            (ctrl_q.stop || at_head)) begin
          ctrl_d.state = ENG_STATUS;
        end
      end

      ENG_STATUS: begin
        if (!status_full) begin
          ctrl_d.state       = ENG_IDLE;
          ctrl_d.linger      = 2'(LINGER_CYCLES);
          ctrl_d.request_tag = ctrl_q.request_tag + 1'b1;
        end
      end

      default: ctrl_d.state = ENG_IDLE;
    endcase

    // drop the hold, whose start is from the old time base
    if (flush_i) ctrl_d.armed = 1'b0;

    // expiry or flush ends a request at once
    if (abort) begin
      ctrl_d.stop = 1'b1;
      if (flush_i) ctrl_d.incomplete = 1'b1;
      else ctrl_d.expired = 1'b1;
      if (ctrl_q.state inside {ENG_WAIT, ENG_LOCATE}) ctrl_d.state = ENG_STATUS;
    end
    if (ctrl_q.state == ENG_INDEX && index_rd_valid_i && (abort || ctrl_q.stop)) begin
      ctrl_d.state = ENG_STATUS;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(eng_ctrl_t)),
      .RESET_VALUE('0)
  ) u_ctrl_q (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctrl_d),
      .q_o       (ctrl_q),
      .mismatch_o(ctrl_mismatch)
  );

  // Start conditions, one modular compare per stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wm_ok_q   <= 1'b0;
      indexed_q <= 1'b0;
      behind_q  <= 1'b0;
    end else begin
      wm_ok_q <= (ctrl_q.state == ENG_WAIT) && started_i && !flush_i && !time_before(
          ring_wm_i, ctrl_q.reach_end
      );
      indexed_q <= (ctrl_q.state == ENG_WAIT) && started_i && !flush_i && bucket_before(
          bucket_of(ctrl_q.start), fill_bucket_i
      );
      behind_q <= time_before(ctrl_q.start, freed_key_i);
    end
  end

  assign index_rd_req_o    = (ctrl_q.state == ENG_LOCATE) && !behind_q && !abort;
  assign index_rd_bucket_o = bucket_of(ctrl_q.start);
  assign loss_bucket_o     = ctrl_q.scan;

  // Compare pipeline: corrected time, then the classes of the raw and the corrected time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= ring_rd_valid_i;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Subtract the correction from the raw key time
  always_ff @(posedge clk_i) begin
    s1_error_q <= ring_rd_error_i;
    s1_hit_q <= ring_rd_hit_i;
    {s1_coarse_q, s1_fine_q} <= {ring_rd_hit_i.hit.key.coarse, ring_rd_hit_i.hit.fine} -
        (COARSE_W + FINE_W)'(ring_rd_hit_i.correction);
  end

  // Place both times against the window start, the window end and the reach end
  assign raw_offset = s1_hit_q.hit.key.coarse - ctrl_q.start;
  assign raw_rest = s1_hit_q.hit.key.coarse - ctrl_q.reach_end;
  assign corrected_offset = s1_coarse_q - ctrl_q.start;
  assign corrected_rest = s1_coarse_q - ctrl_q.window_end;

  always_ff @(posedge clk_i) begin
    s2_error_q  <= s1_error_q;
    s2_hit_q    <= s1_hit_q;
    s2_rel_q    <= corrected_offset[WINDOW_W-1:0];
    s2_fine_q   <= s1_fine_q;
    s2_past_q   <= !raw_offset[COARSE_W-1] && !raw_rest[COARSE_W-1];
    s2_inside_q <= !corrected_offset[COARSE_W-1] && corrected_rest[COARSE_W-1];
  end

  // Fragment FIFO
  assign frag_in = '{
          request_tag: ctrl_q.request_tag,
          channel: {GROUP, s2_hit_q.hit.slice},
          kind: s2_hit_q.hit.kind,
          walk: s2_hit_q.walk,
          rel_coarse: s2_rel_q,
          fine: s2_fine_q,
          tot: s2_hit_q.hit.tot
      };

  assign frag_word_in = '{
          request_tag: frag_in.request_tag,
          slice: frag_in.channel[SLICE_W-1:0],
          kind: frag_in.kind,
          walk: frag_in.walk,
          rel_coarse: frag_in.rel_coarse,
          fine: frag_in.fine,
          tot: frag_in.tot
      };

  // Store fragment words with SECDED
  rbt_secded_enc #(
      .DATA_W(FRAG_DATA_W)
  ) u_frag_encode (
      .data_i(frag_word_in),
      .code_o(frag_code_in)
  );

  rbt_fifo #(
      .WIDTH(FRAG_CODE_W),
      .DEPTH(FRAG_FIFO_DEPTH)
  ) u_frag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .push_i     (emit),
      .wdata_i    (frag_code_in),
      .full_o     (frag_full),
      .pop_i      (frag_fifo_pop),
      .rdata_o    (frag_code),
      .empty_o    (frag_empty),
      .fill_o     (frag_fill),
      .tmr_error_o(frag_tmr_error)
  );

  rbt_secded_dec #(
      .DATA_W(FRAG_DATA_W)
  ) u_frag_decode (
      .code_i         (frag_code),
      .data_o         (frag_data),
      .corrected_o    (frag_corrected),
      .uncorrectable_o(frag_uncorrectable)
  );

  // Decoded head register, refilled in the cycle the builder pops it like the status head. A
  // word with a double-bit error is dropped here, so the builder finds its group one word
  // short of the status count and flags the event.
  assign frag_fifo_pop = !frag_empty && (!frag_head_q.valid || frag_pop_i);

  always_comb begin
    frag_head_d         = frag_head_q;
    frag_head_d.dropped = frag_fifo_pop && frag_uncorrectable;
    if (frag_fifo_pop) begin
      frag_head_d.valid = !frag_uncorrectable;
      frag_head_d.data  = frag_data;
    end else if (frag_pop_i) begin
      frag_head_d.valid = 1'b0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(frag_head_t)),
      .RESET_VALUE('0)
  ) u_frag_head (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (frag_head_d),
      .q_o       (frag_head_q),
      .mismatch_o(frag_head_mismatch)
  );

  assign frag_held = frag_fill + FRAG_FILL_W'(frag_head_q.valid);
  assign frag_valid_o = frag_head_q.valid;
  assign frag_o = '{
          request_tag: frag_head_q.data.request_tag,
          channel: {GROUP, frag_head_q.data.slice},
          kind: frag_head_q.data.kind,
          walk: frag_head_q.data.walk,
          rel_coarse: frag_head_q.data.rel_coarse,
          fine: frag_head_q.data.fine,
          tot: frag_head_q.data.tot
      };
  assign frag_fill_o = fill_t'(frag_held);

  // Status FIFO, one entry per request after its last fragment word
  assign status_push = (ctrl_q.state == ENG_STATUS) && !status_full;
  assign status_in = '{
          uncorrectable: 1'b0,
          request_tag: ctrl_q.request_tag,
          hit_count: ctrl_q.count,
          loss: ctrl_q.loss,
          truncated: ctrl_q.truncated,
          incomplete: ctrl_q.incomplete,
          expired: ctrl_q.expired,
          ecc_error: ctrl_q.ecc_error
      };

  // Store status entries with SECDED
  rbt_secded_enc #(
      .DATA_W(STATUS_DATA_W)
  ) u_status_encode (
      .data_i(status_in[STATUS_DATA_W-1:0]),
      .code_o(status_code_in)
  );

  rbt_fifo #(
      .WIDTH(STATUS_CODE_W),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .push_i     (status_push),
      .wdata_i    (status_code_in),
      .full_o     (status_full),
      .pop_i      (status_fifo_pop),
      .rdata_o    (status_code),
      .empty_o    (status_empty),
      .fill_o     (status_fill),
      .tmr_error_o(status_tmr_error)
  );

  rbt_secded_dec #(
      .DATA_W(STATUS_DATA_W)
  ) u_status_decode (
      .code_i         (status_code),
      .data_o         (status_data),
      .corrected_o    (status_corrected),
      .uncorrectable_o(status_uncorrectable)
  );

  // Decoded head register. It refills in the cycle the builder pops it, so the builder still
  // takes one status per cycle, and the decoder stays off the builder's paths.
  assign status_fifo_pop = !status_empty && (!status_head_q || status_pop_i);
  assign status_head_d   = status_fifo_pop || (status_head_q && !status_pop_i);

  rbt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_status_head (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (status_head_d),
      .q_o       (status_head_q),
      .mismatch_o(status_head_mismatch)
  );

  // The decoded head is triplicated, so that no decoder sits on the builder's paths
  assign status_d = status_fifo_pop ? status_t'({status_uncorrectable, status_data}) : status_q;

  rbt_tmr_reg #(
      .WIDTH($bits(status_t)),
      .RESET_VALUE('0)
  ) u_status_data (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (status_d),
      .q_o       (status_q),
      .mismatch_o(status_data_mismatch)
  );

  // Count errors when an entry leaves a FIFO. Status and fragment errors share each count
  // output, so one met in the same cycle as another waits in a backlog.
  always_comb begin
    corrected_backlog_d = corrected_backlog_q + BACKLOG_W'(status_fifo_pop && status_corrected)
                        + BACKLOG_W'(frag_fifo_pop && frag_corrected);
    uncorrectable_backlog_d = uncorrectable_backlog_q
                            + BACKLOG_W'(status_fifo_pop && status_uncorrectable)
                            + BACKLOG_W'(frag_fifo_pop && frag_uncorrectable);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_corrected_q      <= 1'b0;
      status_uncorrectable_q  <= 1'b0;
      corrected_backlog_q     <= '0;
      uncorrectable_backlog_q <= '0;
    end else begin
      status_corrected_q <= corrected_backlog_d != '0;
      status_uncorrectable_q <= uncorrectable_backlog_d != '0;
      corrected_backlog_q <= corrected_backlog_d - BACKLOG_W'(corrected_backlog_d != '0);
      uncorrectable_backlog_q <= uncorrectable_backlog_d
                               - BACKLOG_W'(uncorrectable_backlog_d != '0);
    end
  end

  // A status waits while a fragment word is being refilled after a drop, so that its group is
  // not passed with words of the request still in the FIFO
  assign status_valid_o         = status_head_q && !frag_head_q.dropped;
  assign status_o               = status_q;
  assign status_corrected_o     = status_corrected_q;
  assign status_uncorrectable_o = status_uncorrectable_q;
  assign req_pop_o              = status_push;

  // Hold age-out at the request at the head, else at the last one read. Requests queued
  // behind a run or expired entry can be as old as that last one, so the hold stays until
  // the trigger FIFO is seen empty.
  logic head_reads;

  assign head_reads = (ctrl_q.state == ENG_IDLE) && req_valid_i && !req_i.is_run &&
                      !req_i.expired && !req_i.flags.time_invalid && !req_i.uncorrectable &&
                      !req_stale_i && !ctrl_q.stale;
  assign hold_valid_o = head_reads || ctrl_q.armed;
  assign hold_start_o = head_reads ? req_i.window_start : ctrl_q.hold_start;

  assign tmr_error_o = ctrl_mismatch || frag_tmr_error || status_tmr_error ||
                       status_head_mismatch || status_data_mismatch || frag_head_mismatch;

  // Assertions
  `RBT_ASSERT(RequestHeld, busy || ctrl_q.state == ENG_STATUS |-> req_valid_i, clk_i, rst_ni)
  `RBT_ASSERT(RequestStable, busy && $past(busy) |-> $stable(req_i.window_start) && $stable
                             (req_i.window_len) && $stable(req_i.event_num), clk_i, rst_ni)
  `RBT_ASSERT(ExpiredSticky, busy && $past(busy) && $past(req_i.expired) |-> req_i.expired, clk_i,
              rst_ni)
  `RBT_ASSERT(PopOnlyWhenValid, req_pop_o |-> req_valid_i, clk_i, rst_ni)
  `RBT_ASSERT(StatusNeverFull, ctrl_q.state == ENG_STATUS |-> !status_full, clk_i, rst_ni)
  `RBT_ASSERT(StatusPopOnlyValid, status_pop_i |-> status_valid_o, clk_i, rst_ni)
  `RBT_ASSERT(StatusHeadStable, status_valid_o && !status_pop_i |=> $stable(status_o), clk_i,
              rst_ni)
  `RBT_ASSERT(FragmentHasRoom, emit |-> !frag_full, clk_i, rst_ni)
  `RBT_ASSERT(FragPopOnlyValid, frag_pop_i |-> frag_valid_o, clk_i, rst_ni)
  `RBT_ASSERT(FragHeadStable, frag_valid_o && !frag_pop_i |=> $stable(frag_o), clk_i, rst_ni)
  `RBT_ASSERT(ErrorBacklogBounded, !(&corrected_backlog_q) && !(&uncorrectable_backlog_q), clk_i,
              rst_ni)
  `RBT_ASSERT(InflightBound, ctrl_q.inflight <= INFLIGHT_W'(PIPE_READS + 1), clk_i, rst_ni)
  `RBT_ASSERT(InflightSettled,
              ctrl_q.state inside {ENG_IDLE, ENG_STATUS, ENG_WAIT} |-> ctrl_q.inflight == '0,
              clk_i, rst_ni)
  `RBT_ASSERT(GrantOnlyWhenAsked, ring_rd_gnt_i |-> ring_rd_req_o, clk_i, rst_ni)
  `RBT_ASSERT(StateLegal,
              ctrl_q.state inside {ENG_IDLE, ENG_WAIT, ENG_LOCATE, ENG_INDEX, ENG_READ, ENG_STATUS},
              clk_i, rst_ni)
  `RBT_ASSERT(CountWithinLimit, ctrl_q.count <= ctrl_q.limit || ctrl_q.state == ENG_IDLE, clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // Read bound: at most PIPE_READS reads follow the read that stopped the request
  int unsigned discarded_q;
  int unsigned reads_q;
  int unsigned consumed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discarded_q <= 0;
      reads_q     <= 0;
      consumed_q  <= 0;
    end else if (ctrl_q.state == ENG_IDLE) begin
      discarded_q <= 0;
      reads_q     <= 0;
      consumed_q  <= 0;
    end else begin
      if (issue) reads_q <= reads_q + 1;
      if (consume) consumed_q <= consumed_q + 1;
      if (s2_valid_q && ctrl_q.stop) discarded_q <= discarded_q + 1;
    end
  end

  // Skipped hits keyed before the start lie in the start bucket. A hit corrected from the
  // reach end or later into the window would be lost at the stop, which a REACH above the
  // largest correction rules out.
  coarse_t s2_raw_offset;
  logic    s2_skipped;

  assign s2_raw_offset = s2_hit_q.hit.key.coarse - ctrl_q.start;
  assign s2_skipped = consume && !s2_error_q && !s2_inside_q && !s2_past_q;

  `RBT_ASSERT(SkipWithinStartBucket,
              s2_skipped && s2_raw_offset[COARSE_W-1] && !ctrl_q.incomplete |-> bucket_of(
              s2_hit_q.hit.key.coarse) == bucket_of(ctrl_q.start), clk_i, rst_ni)
  `RBT_ASSERT(StopNeverInside, consume && !s2_error_q && s2_past_q |-> !s2_inside_q, clk_i, rst_ni)
  `RBT_COVER(SkipCorrectedOut, s2_skipped && !s2_raw_offset[COARSE_W-1], clk_i, rst_ni)
  `RBT_COVER(SentFromPastEnd, emit && s2_raw_offset >= coarse_t'(ctrl_q.len), clk_i, rst_ni)
  `RBT_ASSERT(
      ReadsBounded,
      ctrl_q.state == ENG_STATUS && !ctrl_q.expired && !flush_i && !ctrl_q.incomplete |-> discarded_q <= PIPE_READS && reads_q == consumed_q + discarded_q,
      clk_i, rst_ni)
  `RBT_COVER(ReadsAtBound, ctrl_q.state == ENG_STATUS && discarded_q == PIPE_READS, clk_i, rst_ni)
`endif

endmodule
