+incdir+../../../rtl
../../../rtl/rbt_pkg.sv
../../../rtl/rbt_tmr_reg.sv
../../../rtl/rbt_time_phase.sv
../../../rtl/rbt_capture_slice.sv
../../../rtl/rbt_capture_queue.sv
../../../rtl/rbt_capture_group.sv
rbt_capture_tb.sv
