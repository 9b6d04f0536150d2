-F ../../../rtl/rbt_top.f
-F ../../models/models.f
tb_rbt_walk.sv
