../../rtl/rbt_tmr_reg.sv
../../rtl/rbt_fifo.sv
