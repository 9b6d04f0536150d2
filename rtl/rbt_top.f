+incdir+.
rbt_pkg.sv
rbt_reg_pkg.sv
rbt_builder_crc.sv
rbt_calib.sv
rbt_calib_engine.sv
rbt_calib_hist.sv
rbt_calib_table.sv
rbt_capture_group.sv
rbt_capture_queue.sv
rbt_capture_slice.sv
rbt_crc32.sv
rbt_derandomizer.sv
rbt_event_builder.sv
rbt_packer.sv
rbt_fifo.sv
rbt_fine_time.sv
rbt_group_inputs.sv
rbt_group.sv
rbt_l1_ageout.sv
rbt_l1_buffer.sv
rbt_l1_index.sv
rbt_match_engine.sv
rbt_merge.sv
rbt_monitor.sv
rbt_pair_slice.sv
rbt_ram_1p.sv
rbt_ram_macro.sv
rbt_readout.sv
rbt_regs_walk.sv
rbt_regs.sv
rbt_regs_calib.sv
rbt_regs_counters.sv
rbt_reset_ctrl.sv
rbt_reset_sync.sv
rbt_secded_dec.sv
rbt_secded_enc.sv
rbt_throttle.sv
rbt_time_base.sv
rbt_stream_framer.sv
rbt_time_phase.sv
rbt_tmr_reg.sv
rbt_top.sv
rbt_trigger_decode.sv
rbt_trigger_fifo.sv
rbt_trigger_runs.sv
rbt_trigger_sweep.sv
rbt_trigger_unit.sv
rbt_walk_table.sv
rbt_walk.sv
