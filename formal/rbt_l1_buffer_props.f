-F ../dv/unit/l1/rbt_l1_buffer_tb.f
rbt_l1_buffer_props.sv
rbt_l1_buffer_bind.sv
