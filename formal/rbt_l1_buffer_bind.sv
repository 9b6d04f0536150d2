// Level-1 buffer properties bound into every buffer

bind rbt_l1_buffer rbt_l1_buffer_props u_props (.*);
