+incdir+../../../rtl
../../../rtl/rbt_pkg.sv
../../../rtl/rbt_tmr_reg.sv
../../../rtl/rbt_fifo.sv
../../../rtl/rbt_pair_slice.sv
../../../rtl/rbt_merge.sv
../../../rtl/rbt_derandomizer.sv
../../../rtl/rbt_fine_time.sv
tb_rbt_derandomizer.sv
