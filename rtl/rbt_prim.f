+incdir+.
rbt_pkg.sv
rbt_tmr_reg.sv
rbt_reset_sync.sv
rbt_secded_enc.sv
rbt_secded_dec.sv
rbt_crc32.sv
rbt_fifo.sv
rbt_ram_macro.sv
rbt_ram_1p.sv
