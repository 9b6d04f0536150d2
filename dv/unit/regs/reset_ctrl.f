-F ../../../rtl/rbt_prim.f
../../../rtl/rbt_reset_ctrl.sv
tb_rbt_reset_ctrl.sv
