// Calibration table proof harness

module rbt_calib_table_fv
  import rbt_pkg::*;
#(
    // watermark and keys behind now, in ticks
    parameter int unsigned LAG_MAX = 64
) (
    input logic                         clk_i,
    input coarse_t                      now_i,
    input logic                         look_valid_i,
    input coarse_t                      look_coarse_i,
    input slice_t                       look_slice_i,
    input pos_t                         look_lead_pos_i,
    input pos_t                         look_trail_pos_i,
    input logic                         look_paired_i,
    input coarse_t                      watermark_i,
    input logic                         calib_enable_i,
    input logic                         cfg_copy_i,
    input logic                         bos_i,
    input logic    [GROUP_CHANNELS-1:0] chan_enable_i,
    input logic    [GROUP_CHANNELS-1:0] start_i,
    input logic                         engine_wr_valid_i,
    input slice_t                       engine_slice_i,
    input pos_t                         engine_wr_bin_i,
    input fine_t                        engine_wr_center_i,
    input logic                         engine_done_i,
    input logic                         apb_valid_i,
    input logic                         apb_write_i,
    input logic                         apb_bank_i,
    input slice_t                       apb_slice_i,
    input pos_t                         apb_bin_i,
    input fine_t                        apb_wdata_i,
    input walk_cfg_t                    walk_cfg_i,
    input logic                         walk_swap_ready_i,
    input logic    [GROUP_CHANNELS-1:0] walk_loaded_i
);

  logic                         rst_ni;
  logic                         boot_q = 1'b0;
  logic                         prior_q = 1'b0;
  coarse_t                      now_q;
  coarse_t                      watermark_q;
  coarse_t                      key_q;
  logic                         key_valid_q;
  logic                         busy;
  fine_t                        lead_fine;
  fine_t                        trail_fine;
  logic                         hold;
  logic                         swap_now;
  logic                         apb_done;
  logic                         apb_error;
  fine_t                        apb_rdata;
  logic    [GROUP_CHANNELS-1:0] done;
  logic                         active_bank;
  logic                         active_valid;
  logic                         swap_pending;
  logic                         swap;
  logic    [               1:0] ecc_corrected;
  logic    [               1:0] ecc_uncorrectable;
  logic                         tmr_error;
  walk_select_t                 walk_select;
  logic                         walk_swap_now;
  // The walk unit's side of the copies is not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         walk_settled;
  logic                         walk_bank;
  logic    [GROUP_CHANNELS-1:0] walk_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  always_ff @(posedge clk_i) begin
    prior_q     <= 1'b1;
    now_q       <= now_i;
    watermark_q <= watermark_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
    end else if (look_valid_i) begin
      key_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_i) key_q <= look_coarse_i;
  end

  // Time advances two ticks a cycle. The watermark and the keys follow it in order, and a copy
  // takes effect at now, which the hit stream has not passed. The engine writes only while no
  // swap waits, as the table's hold asks, and finishes a channel with its last entry.
  always_comb begin
    if (prior_q) begin
      assume (now_i == now_q + coarse_t'(2));
      assume (!time_before(watermark_i, watermark_q));
    end
    assume (!time_before(now_i, watermark_i));
    assume (coarse_t'(now_i - watermark_i) <= coarse_t'(LAG_MAX));
    if (look_valid_i) begin
      assume (!time_before(look_coarse_i, watermark_i));
      assume (!time_before(now_i, look_coarse_i));
      assume (coarse_t'(now_i - look_coarse_i) <= coarse_t'(LAG_MAX));
      if (key_valid_q) assume (!time_before(look_coarse_i, key_q));
    end
    if (engine_wr_valid_i) assume (!hold);
    assume (engine_done_i == (engine_wr_valid_i && engine_wr_bin_i == '1));

    // At most four copies wait, so none is folded into another
    if (cfg_copy_i || bos_i) assume (!u_props.full);
  end

  rbt_calib_table u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (1'b0),
      .look_valid_i       (look_valid_i),
      .look_coarse_i      (look_coarse_i),
      .look_slice_i       (look_slice_i),
      .look_lead_pos_i    (look_lead_pos_i),
      .look_trail_pos_i   (look_trail_pos_i),
      .look_paired_i      (look_paired_i),
      .watermark_i        (watermark_i),
      .busy_o             (busy),
      .lead_fine_o        (lead_fine),
      .trail_fine_o       (trail_fine),
      .calib_enable_i     (calib_enable_i),
      .cfg_copy_i         (cfg_copy_i),
      .cfg_time_i         (now_i),
      .bos_i              (bos_i),
      .bos_time_i         (now_i),
      .chan_enable_i      (chan_enable_i),
      .start_i            (start_i),
      .walk_cfg_i         (walk_cfg_i),
      .walk_swap_ready_i  (walk_swap_ready_i),
      .walk_loaded_i      (walk_loaded_i),
      .walk_select_o      (walk_select),
      .walk_settled_o     (walk_settled),
      .walk_bank_o        (walk_bank),
      .walk_valid_o       (walk_valid),
      .walk_swap_now_o    (walk_swap_now),
      .engine_wr_valid_i  (engine_wr_valid_i),
      .engine_slice_i     (engine_slice_i),
      .engine_wr_bin_i    (engine_wr_bin_i),
      .engine_wr_center_i (engine_wr_center_i),
      .engine_done_i      (engine_done_i),
      .hold_o             (hold),
      .swap_now_o         (swap_now),
      .apb_valid_i        (apb_valid_i),
      .apb_write_i        (apb_write_i),
      .apb_bank_i         (apb_bank_i),
      .apb_slice_i        (apb_slice_i),
      .apb_bin_i          (apb_bin_i),
      .apb_wdata_i        (apb_wdata_i),
      .apb_done_o         (apb_done),
      .apb_error_o        (apb_error),
      .apb_rdata_o        (apb_rdata),
      .done_o             (done),
      .active_bank_o      (active_bank),
      .active_valid_o     (active_valid),
      .swap_pending_o     (swap_pending),
      .swap_o             (swap),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .tmr_error_o        (tmr_error)
  );

  rbt_calib_table_props u_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (1'b0),
      .look_valid_i     (look_valid_i),
      .look_coarse_i    (look_coarse_i),
      .look_slice_i     (look_slice_i),
      .watermark_i      (watermark_i),
      .calib_enable_i   (calib_enable_i),
      .cfg_copy_i       (cfg_copy_i),
      .cfg_time_i       (now_i),
      .bos_i            (bos_i),
      .bos_time_i       (now_i),
      .swap_now_o       (swap_now),
      .look_paired_i    (look_paired_i),
      .walk_cfg_i       (walk_cfg_i),
      .walk_loaded_i    (walk_loaded_i),
      .walk_swap_now_i  (walk_swap_now),
      .walk_select_i    (walk_select),
      .done_o           (done),
      .start_i          (start_i),
      .used_calibrated_i(u_table.calibrated),
      .used_bank_i      (u_table.selected.bank),
      .ram_we_i         (u_table.ram_we),
      .ram_addr_i       (u_table.ram_addr),
      .control_i        (u_table.control_q),
      .lead_reads_i     (u_table.lead_q.valid && u_table.lead_q.calibrated),
      .lead_bank_i      (u_table.lead_q.bank),
      .in_flight_i      (u_table.in_flight)
  );

  // At most one user per bank port in a cycle
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        OnePortUser :
        assert (3'(u_table.lookup_read[b]) + 3'(u_table.engine_write[b]) +
                3'(u_table.apb_port[b]) + 3'(u_table.writeback_port[b]) <= 3'd1);
      end
    end
  end

  // Waiting copies were taken at now, within the reach of the watermark
  for (genvar i = 0; i < 4; i++) begin : gen_change
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        ChangeNearNow :
        assert (i >= int'(u_props.count_q) ||
                (!time_before(now_i, u_props.pending_q[i].key_time) &&
                 coarse_t'(now_i - u_props.pending_q[i].key_time) <= coarse_t'(LAG_MAX + 2)));
      end
    end
  end

  // The model never stops following the table
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoFold : assert (!u_props.overflow_q);
    end
  end

  // Reach a walk-corrected lookup in a swapped walk bank
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WalkAfterSwap : cover (look_valid_i && walk_select.walk && walk_select.bank);
    end
  end

  // Reach a calibrated lookup after a swap, keyed at the begin-of-spill or later
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CalibratedAfterSwap : cover (look_valid_i && u_table.calibrated && u_props.count_q == '0 &&
                                   u_props.current_q.bank);
    end
  end

endmodule
