// Stand-ins for the RTL hierarchy that the testbench reaches

`timescale 1ps / 1fs

// The testbench reaches into the RTL hierarchy only from the upset scenarios. Stand-ins keep
// those paths, and the netlist test never runs these scenarios.
module rbt_gate_status_stand_in;
  task automatic upset(input int unsigned copy, input int unsigned bit_index);
    $fatal(1, "%m: no RTL register to upset (copy %0d bit %0d) in the netlist test", copy,
           bit_index);
  endtask
endmodule

module rbt_gate_engine_stand_in;
  rbt_gate_status_stand_in u_status_data ();
endmodule

module rbt_gate_group_stand_in;
  rbt_gate_engine_stand_in u_match_engine ();
endmodule

module rbt_gate_trigger_fifo_stand_in;
  import rbt_pkg::*;

  typedef logic [$clog2(TRIG_FIFO_DEPTH):0] pointer_t;

  typedef struct packed {
    pointer_t                write;
    pointer_t                tail;
    pointer_t [NUM_GROUPS:0] read;
  } pointers_t;

  pointers_t                  pointers_q = '0;
  logic [TRIG_FIFO_DEPTH-1:0] is_run_q = '0;
endmodule

module rbt_gate_trigger_stand_in;
  rbt_gate_trigger_fifo_stand_in u_fifo ();
endmodule
