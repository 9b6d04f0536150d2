../../rtl/rbt_tmr_reg.sv
rbt_gate_tmr.sv
