// Triggers against a full trigger FIFO and at the end of a fast-domain reset

  task automatic dispatch_trigger_stall(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
