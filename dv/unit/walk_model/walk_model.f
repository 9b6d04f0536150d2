../../top/rbt_ref_walk_pkg.sv
tb_rbt_walk_model.sv
