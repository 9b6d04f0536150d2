-F ../../../rtl/rbt_prim.f
../../../rtl/rbt_reg_pkg.sv
../../../rtl/rbt_regs_counters.sv
../../../rtl/rbt_monitor.sv
../../../rtl/rbt_regs_calib.sv
../../../rtl/rbt_regs_walk.sv
../../../rtl/rbt_regs.sv
tb_rbt_regs.sv
