-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_fine_time.sv
../../../rtl/rbt_calib_hist.sv
../../../rtl/rbt_calib_engine.sv
../../../rtl/rbt_calib_table.sv
../../../rtl/rbt_calib.sv
tb_rbt_calib_smoke.sv
