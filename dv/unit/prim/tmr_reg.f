-F ../../../rtl/rbt_prim.f
tb_rbt_tmr_reg.sv
