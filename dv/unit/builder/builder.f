-F ../../../rtl/rbt_prim.f
-F ../../models/models.f
../../../rtl/rbt_reg_pkg.sv
../../../rtl/rbt_builder_crc.sv
../../../rtl/rbt_event_builder.sv
../../../rtl/rbt_packer.sv
../../../rtl/rbt_readout.sv
../../../rtl/rbt_throttle.sv
tb_event_builder.sv
