+incdir+.
-F ../../rtl/rbt_top.f
-F ../models/models.f
rbt_ref_walk_pkg.sv
rbt_ref_capture_pkg.sv
rbt_ref_stream_pkg.sv
rbt_ref_regs_pkg.sv
rbt_ref_calib_pkg.sv
rbt_ref_model_pkg.sv
rbt_checker.sv
rbt_drv_macro.sv
rbt_drv_timing.sv
rbt_drv_axis.sv
rbt_drv_apb.sv
rbt_drv_upset_tmr.sv
rbt_drv_upset_ram.sv
rbt_drv_upset_status.sv
rbt_drv_upset_frag.sv
rbt_mon_ring_fill.sv
tb_top.sv
