// Configuration changes between a pulse's edges and at latency changes

  task automatic dispatch_config_edges(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
