-F ../dv/unit/capture/time_base.f
rbt_frame_props.sv
rbt_frame_bind.sv
