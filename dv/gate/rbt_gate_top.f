+define+RBT_GATE_NETLIST
+incdir+../top
+incdir+../../rtl
../../rtl/rbt_pkg.sv
../../rtl/rbt_reg_pkg.sv
-F ../models/models.f
../top/rbt_ref_walk_pkg.sv
../top/rbt_ref_capture_pkg.sv
../top/rbt_ref_stream_pkg.sv
../top/rbt_ref_regs_pkg.sv
../top/rbt_ref_calib_pkg.sv
../top/rbt_ref_model_pkg.sv
../top/rbt_checker.sv
../top/rbt_drv_macro.sv
../top/rbt_drv_timing.sv
../top/rbt_drv_axis.sv
../top/rbt_drv_apb.sv
../top/rbt_drv_upset_tmr.sv
../top/rbt_drv_upset_ram.sv
../top/rbt_drv_upset_status.sv
../top/rbt_drv_upset_frag.sv
../top/tb_top.sv
rbt_gate_stand_ins.sv
rbt_gate_reset_check.sv
rbt_gate_top.sv
