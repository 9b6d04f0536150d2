-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
tb_rbt_ram_1p.sv
