-F ../dv/unit/trigger/trigger.f
rbt_trigger_fifo_props.sv
rbt_trigger_fifo_bind.sv
