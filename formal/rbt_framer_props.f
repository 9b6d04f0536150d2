-F ../dv/unit/trigger/trigger.f
rbt_framer_props.sv
rbt_framer_bind.sv
