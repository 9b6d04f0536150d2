-F ../dv/unit/match/rbt_match_engine_tb.f
rbt_match_props.sv
rbt_match_bind.sv
