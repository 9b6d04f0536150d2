-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_l1_index.sv
../../../rtl/rbt_l1_ageout.sv
../../../rtl/rbt_l1_buffer.sv
../../../rtl/rbt_match_engine.sv
../../top/rbt_ref_walk_pkg.sv
tb_rbt_match_engine.sv
