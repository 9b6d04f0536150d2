+incdir+../../../rtl
../../../rtl/rbt_pkg.sv
../../../rtl/rbt_tmr_reg.sv
../../../rtl/rbt_fine_time.sv
tb_rbt_fine_time.sv
