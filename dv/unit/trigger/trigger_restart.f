-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_reg_pkg.sv
../../../rtl/rbt_trigger_decode.sv
../../../rtl/rbt_trigger_runs.sv
../../../rtl/rbt_trigger_sweep.sv
../../../rtl/rbt_trigger_fifo.sv
../../../rtl/rbt_stream_framer.sv
../../../rtl/rbt_trigger_unit.sv
tb_trigger_restart.sv
