// Calibration unit of a group

`include "rbt_assert.svh"

module rbt_calib
  import rbt_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  logic                               fast_in_reset_i,
    input  logic          [GROUP_CHANNELS-1:0] chan_enable_i,
    input  logic                               hit_valid_i,
    input  logic                               loss_valid_i,
    input  raw_hit_t                           hit_i,
    input  coarse_t                            watermark_i,
    input  logic                               hold_i,
    output logic                               ready_o,
    output group_stream_t                      stream_o,
    input  logic                               calib_enable_i,
    input  logic                               cfg_copy_i,
    input  coarse_t                            cfg_time_i,
    input  logic                               bos_i,
    input  coarse_t                            bos_time_i,
    input  calib_log2_t                        calib_log2_i,
    input  logic          [GROUP_CHANNELS-1:0] calib_start_i,
    input  logic          [GROUP_CHANNELS-1:0] calib_abort_i,
    input  coarse_t                            calib_start_time_i,
    input  calib_access_t                      calib_access_i,
    output calib_answer_t                      calib_answer_o,
    output calib_state_t                       calib_state_o,
    output logic                               calib_done_o,
    output logic          [               1:0] calib_skip_o,
    output logic                               calib_swap_o,
    output logic                               calib_fold_o,
    output logic                               calib_ecc_corrected_o,
    output logic                               calib_ecc_uncorrectable_o,
    // walk table copies for the walk unit
    input  walk_cfg_t                          walk_cfg_i,
    input  logic                               walk_swap_ready_i,
    input  logic          [GROUP_CHANNELS-1:0] walk_loaded_i,
    output logic                               walk_bank_o,
    output logic          [GROUP_CHANNELS-1:0] walk_valid_o,
    output logic                               walk_swap_o,
    output logic                               tmr_error_o
);

  localparam int unsigned ECC_CARRY_W = 3;
  localparam int unsigned ECC_CARRY_MAX = (1 << ECC_CARRY_W) - 1;

  typedef logic [ECC_CARRY_W-1:0] ecc_carry_t;
  typedef logic [ECC_CARRY_W:0] ecc_total_t;

  // refused histogram write and the answer to the register block
  typedef struct packed {
    logic          refuse;
    calib_answer_t answer;
  } window_t;

  logic                              table_busy;
  logic                              take;
  logic                              hit_take;
  coarse_t                           beat_watermark;
  coarse_t                           watermark_q;
  fine_t                             lead_fine;
  fine_t                             trail_fine;

  logic                              edge_valid_q;
  slice_t                            edge_slice_q;
  coarse_t                           edge_coarse_q;
  pos_t                              edge_lead_pos_q;
  pos_t                              edge_trail_pos_q;
  logic                              edge_paired_q;

  logic         [GROUP_CHANNELS-1:0] kill;
  logic         [GROUP_CHANNELS-1:0] hist_ready;
  logic         [GROUP_CHANNELS-1:0] hist_engine_phase;
  logic         [GROUP_CHANNELS-1:0] hist_running;
  logic         [GROUP_CHANNELS-1:0] hist_skipped;
  calib_log2_t  [GROUP_CHANNELS-1:0] hist_log2;
  logic                              hist_apb_done;
  calib_count_t                      hist_apb_rdata;
  logic                              hist_corrected;
  logic                              hist_uncorrectable;
  logic                              hist_tmr_error;
  calib_count_t                      hist_rd_count;
  logic                              hist_rd_uncorrectable;

  logic         [GROUP_CHANNELS-1:0] engine_take;
  logic                              engine_rd_req;
  slice_t                            engine_slice;
  pos_t                              engine_rd_bin;
  logic                              engine_rd_gnt;
  logic                              engine_wr_valid;
  pos_t                              engine_wr_bin;
  fine_t                             engine_wr_center;
  logic                              engine_done;
  logic                              engine_tmr_error;

  logic                              table_hold;
  logic                              table_swap_now;
  logic                              table_apb_done;
  logic                              table_apb_error;
  fine_t                             table_apb_rdata;
  logic         [GROUP_CHANNELS-1:0] table_done;
  logic                              active_bank;
  logic                              active_valid;
  logic                              swap_pending;
  logic         [               1:0] table_corrected;
  logic         [               1:0] table_uncorrectable;
  logic                              table_tmr_error;
  walk_select_t                      walk_select;
  logic                              walk_settled;
  logic                              fine_tmr_error;

  window_t                           window_d;
  window_t                           window_q;
  logic                              window_mismatch;
  ecc_carry_t                        corrected_carry_q;
  ecc_carry_t                        uncorrectable_carry_q;
  ecc_total_t                        corrected_total;
  ecc_total_t                        uncorrectable_total;

  // Take a beat unless the tables need the cycle or the next unit holds the stream. Beats
  // already taken still leave, so the next unit must have room for them.
  assign ready_o = !table_busy && !hold_i;
  assign take = ready_o && !flush_i;
  assign hit_take = take && hit_valid_i;

  // A beat that waits upstream holds the watermark the last taken beat brought
  assign beat_watermark = (take || flush_i) ? watermark_i : watermark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else begin
      watermark_q <= beat_watermark;
    end
  end

  // Fine values and ToT, with the tables on the lookup port
  pos_t   unused_lead_pos;
  pos_t   unused_trail_pos;
  slice_t unused_slice;
  logic   unused_lookup_valid;

  rbt_fine_time #(
      .LOOKUP_LATENCY(CALIB_LOOKUP_LATENCY),
      .CONSTANT_TABLE(1'b0)
  ) u_fine_time (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .hit_valid_i        (hit_take),
      .loss_valid_i       (take && loss_valid_i),
      .hit_i              (hit_i),
      .watermark_i        (beat_watermark),
      .lookup_valid_o     (unused_lookup_valid),
      .lookup_slice_o     (unused_slice),
      .lookup_lead_pos_o  (unused_lead_pos),
      .lookup_trail_pos_o (unused_trail_pos),
      .lookup_lead_fine_i (lead_fine),
      .lookup_trail_fine_i(trail_fine),
      .walk_i             (walk_select),
      .walk_settled_i     (walk_settled),
      .stream_o           (stream_o),
      .tmr_error_o        (fine_tmr_error)
  );

  logic unused_lookup;
  assign unused_lookup = ^{unused_lookup_valid, unused_slice, unused_lead_pos, unused_trail_pos};

  // Correction tables and lookup
  rbt_calib_table u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .look_valid_i       (hit_take),
      .look_coarse_i      (hit_i.key.coarse),
      .look_slice_i       (hit_i.slice),
      .look_lead_pos_i    (hit_i.key.pos),
      .look_trail_pos_i   (hit_i.tot_pos),
      .look_paired_i      (hit_i.kind == KIND_PAIRED),
      .watermark_i        (watermark_i),
      .busy_o             (table_busy),
      .lead_fine_o        (lead_fine),
      .trail_fine_o       (trail_fine),
      .calib_enable_i     (calib_enable_i),
      .cfg_copy_i         (cfg_copy_i),
      .cfg_time_i         (cfg_time_i),
      .bos_i              (bos_i),
      .bos_time_i         (bos_time_i),
      .chan_enable_i      (chan_enable_i),
      .start_i            (calib_start_i),
      .walk_cfg_i         (walk_cfg_i),
      .walk_swap_ready_i  (walk_swap_ready_i),
      .walk_loaded_i      (walk_loaded_i),
      .walk_select_o      (walk_select),
      .walk_settled_o     (walk_settled),
      .walk_bank_o        (walk_bank_o),
      .walk_valid_o       (walk_valid_o),
      .walk_swap_now_o    (walk_swap_o),
      .engine_wr_valid_i  (engine_wr_valid),
      .engine_slice_i     (engine_slice),
      .engine_wr_bin_i    (engine_wr_bin),
      .engine_wr_center_i (engine_wr_center),
      .engine_done_i      (engine_done),
      .hold_o             (table_hold),
      .swap_now_o         (table_swap_now),
      .apb_valid_i        (calib_access_i.valid && !calib_access_i.histogram),
      .apb_write_i        (calib_access_i.write),
      .apb_bank_i         (calib_access_i.bank),
      .apb_slice_i        (calib_access_i.slice),
      .apb_bin_i          (calib_access_i.bin),
      .apb_wdata_i        (calib_access_i.wdata[FINE_W-1:0]),
      .apb_done_o         (table_apb_done),
      .apb_error_o        (table_apb_error),
      .apb_rdata_o        (table_apb_rdata),
      .done_o             (table_done),
      .active_bank_o      (active_bank),
      .active_valid_o     (active_valid),
      .swap_pending_o     (swap_pending),
      .swap_o             (calib_swap_o),
      .fold_o             (calib_fold_o),
      .ecc_corrected_o    (table_corrected),
      .ecc_uncorrectable_o(table_uncorrectable),
      .tmr_error_o        (table_tmr_error)
  );

  // Register the taken hit's edges for the histograms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
    end else begin
      edge_valid_q <= hit_take;
    end
  end

  always_ff @(posedge clk_i) begin
    edge_slice_q     <= hit_i.slice;
    edge_coarse_q    <= hit_i.key.coarse;
    edge_lead_pos_q  <= hit_i.key.pos;
    edge_trail_pos_q <= hit_i.tot_pos;
    edge_paired_q    <= hit_i.kind == KIND_PAIRED;
  end

  assign kill = calib_start_i | calib_abort_i | {GROUP_CHANNELS{fast_in_reset_i}};

  rbt_calib_hist u_hist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fast_in_reset_i(fast_in_reset_i),
      .start_i(calib_start_i),
      .abort_i(calib_abort_i),
      .start_time_i(calib_start_time_i),
      .log2_i(calib_log2_i),
      .edge_valid_i(edge_valid_q),
      .edge_slice_i(edge_slice_q),
      .edge_coarse_i(edge_coarse_q),
      .edge_lead_pos_i(edge_lead_pos_q),
      .edge_trail_pos_i(edge_trail_pos_q),
      .edge_paired_i(edge_paired_q),
      .watermark_i(watermark_q),
      .engine_take_i(engine_take),
      .engine_done_i(engine_done),
      .engine_slice_i(engine_slice),
      .engine_rd_req_i(engine_rd_req),
      .engine_rd_bin_i(engine_rd_bin),
      .engine_rd_gnt_o(engine_rd_gnt),
      .rd_count_o(hist_rd_count),
      .rd_uncorrectable_o(hist_rd_uncorrectable),
      .apb_valid_i(calib_access_i.valid && calib_access_i.histogram && !calib_access_i.write),
      .apb_slice_i(calib_access_i.slice),
      .apb_bin_i(calib_access_i.bin),
      .apb_done_o(hist_apb_done),
      .apb_rdata_o(hist_apb_rdata),
      .ready_o(hist_ready),
      .engine_phase_o(hist_engine_phase),
      .running_o(hist_running),
      .skipped_o(hist_skipped),
      .log2_o(hist_log2),
      .skip_o(calib_skip_o),
      .ecc_corrected_o(hist_corrected),
      .ecc_uncorrectable_o(hist_uncorrectable),
      .tmr_error_o(hist_tmr_error)
  );

  rbt_calib_engine u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (hist_ready),
      .engine_phase_i    (hist_engine_phase),
      .kill_i            (kill),
      .log2_i            (hist_log2),
      .hold_i            (table_hold),
      .restart_i         (table_swap_now),
      .take_o            (engine_take),
      .rd_req_o          (engine_rd_req),
      .slice_o           (engine_slice),
      .rd_bin_o          (engine_rd_bin),
      .rd_gnt_i          (engine_rd_gnt),
      .rd_count_i        (hist_rd_count),
      .rd_uncorrectable_i(hist_rd_uncorrectable),
      .wr_valid_o        (engine_wr_valid),
      .wr_bin_o          (engine_wr_bin),
      .wr_center_o       (engine_wr_center),
      .done_o            (engine_done),
      .tmr_error_o       (engine_tmr_error)
  );

  // Refuse histogram writes at once, and pass the other answers on
  assign window_d = '{
          refuse: calib_access_i.valid && calib_access_i.histogram && calib_access_i.write,
          answer: '{
              done: window_q.refuse || hist_apb_done || table_apb_done,
              error: window_q.refuse || table_apb_error,
              rdata: hist_apb_rdata | calib_count_t'(table_apb_rdata)
          }
      };

  rbt_tmr_reg #(
      .WIDTH($bits(window_t))
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(window_mismatch)
  );

  assign calib_answer_o = window_q.answer;

  // Count up to three ECC events a cycle, one per cycle out, and carry the rest
  assign corrected_total = ecc_total_t'(corrected_carry_q) + ecc_total_t'(hist_corrected) +
      ecc_total_t'(table_corrected);
  assign uncorrectable_total = ecc_total_t'(uncorrectable_carry_q) +
      ecc_total_t'(hist_uncorrectable) + ecc_total_t'(table_uncorrectable);

  function automatic ecc_carry_t carry_of(ecc_total_t total);
    ecc_carry_t carry;
    carry = '0;
    if (total > ecc_total_t'(ECC_CARRY_MAX) + ecc_total_t'(1)) begin
      carry = ecc_carry_t'(ECC_CARRY_MAX);
    end else if (total != '0) begin
      carry = ecc_carry_t'(total - ecc_total_t'(1));
    end
    return carry;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_carry_q         <= '0;
      uncorrectable_carry_q     <= '0;
      calib_ecc_corrected_o     <= 1'b0;
      calib_ecc_uncorrectable_o <= 1'b0;
    end else begin
      corrected_carry_q         <= carry_of(corrected_total);
      uncorrectable_carry_q     <= carry_of(uncorrectable_total);
      calib_ecc_corrected_o     <= corrected_total != '0;
      calib_ecc_uncorrectable_o <= uncorrectable_total != '0;
    end
  end

  // State, done pulse and voter mismatches
  assign calib_state_o = '{
          running: hist_running,
          done: table_done,
          skipped: hist_skipped,
          active_bank: active_bank,
          active_valid: active_valid,
          swap_pending: swap_pending
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_done_o <= 1'b0;
      tmr_error_o  <= 1'b0;
    end else begin
      calib_done_o <= engine_done;
      tmr_error_o  <= hist_tmr_error || engine_tmr_error || table_tmr_error || fine_tmr_error ||
          window_mismatch;
    end
  end

  `RBT_ASSERT(HeldWhileWaiting, hit_valid_i && !ready_o && !flush_i |=> hit_valid_i && $stable
                                (hit_i), clk_i, rst_ni)
  `RBT_ASSERT(OneAccessAtATime, calib_access_i.valid |=> !calib_access_i.valid, clk_i, rst_ni)
  `RBT_COVER(EccCarried, corrected_carry_q != '0 || uncorrectable_carry_q != '0, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ReadyKnown, ready_o, clk_i, rst_ni)
  `RBT_COVER(LookupWaits, hit_valid_i && !ready_o, clk_i, rst_ni)

endmodule
