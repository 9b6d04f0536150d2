-F ../dv/unit/calib/calib.f
rbt_calib_table_props.sv
rbt_calib_table_bind.sv
