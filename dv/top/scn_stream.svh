// Streaming scenarios

  task automatic dispatch_stream(input string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
