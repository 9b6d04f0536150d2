-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_trigger_sweep.sv
../../../rtl/rbt_trigger_fifo.sv
../../../rtl/rbt_l1_index.sv
../../../rtl/rbt_l1_ageout.sv
../../../rtl/rbt_l1_buffer.sv
../../../rtl/rbt_match_engine.sv
tb_rbt_reset_requests.sv
