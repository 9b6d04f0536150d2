// Trigger FIFO properties bound into every trigger FIFO

bind rbt_trigger_fifo rbt_trigger_fifo_props #(
    .DEPTH    (DEPTH),
    .CONSUMERS(CONSUMERS)
) u_props (.*);
