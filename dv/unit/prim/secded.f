-F ../../../rtl/rbt_prim.f
tb_rbt_secded.sv
