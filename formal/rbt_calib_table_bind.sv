// Calibration table properties bound into every table

bind rbt_calib_table rbt_calib_table_props u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .flush_i          (flush_i),
    .look_valid_i     (look_valid_i),
    .look_coarse_i    (look_coarse_i),
    .look_slice_i     (look_slice_i),
    .watermark_i      (watermark_i),
    .calib_enable_i   (calib_enable_i),
    .cfg_copy_i       (cfg_copy_i),
    .cfg_time_i       (cfg_time_i),
    .bos_i            (bos_i),
    .bos_time_i       (bos_time_i),
    .swap_now_o       (swap_now_o),
    .done_o           (done_o),
    .start_i          (start_i),
    .used_calibrated_i(calibrated),
    .used_bank_i      (selected.bank),
    .ram_we_i         (ram_we),
    .ram_addr_i       (ram_addr),
    .control_i        (control_q),
    .lead_reads_i     (lead_q.valid && lead_q.calibrated),
    .lead_bank_i      (lead_q.bank),
    .in_flight_i      (in_flight)
);
