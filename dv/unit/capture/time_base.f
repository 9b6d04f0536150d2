+incdir+../../../rtl
../../../rtl/rbt_pkg.sv
../../../rtl/rbt_reg_pkg.sv
../../../rtl/rbt_tmr_reg.sv
../../../rtl/rbt_time_phase.sv
../../../rtl/rbt_time_base.sv
rbt_time_base_tb.sv
