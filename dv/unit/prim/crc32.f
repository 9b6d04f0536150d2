-F ../../../rtl/rbt_prim.f
tb_rbt_crc32.sv
