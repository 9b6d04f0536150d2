-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_l1_index.sv
../../../rtl/rbt_l1_ageout.sv
../../../rtl/rbt_l1_buffer.sv
tb_rbt_l1_buffer.sv
