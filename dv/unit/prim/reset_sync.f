-F ../../../rtl/rbt_prim.f
tb_rbt_reset_sync.sv
