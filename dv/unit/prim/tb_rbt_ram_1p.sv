// RAM wrapper testbench

module tb_rbt_ram_1p;

  localparam int unsigned CONFIGS = 5;
  localparam int unsigned CONFIG_DEPTH[CONFIGS] = '{2048, 256, 512, 64, 1024};
  localparam int unsigned CONFIG_WIDTH[CONFIGS] = '{64, 73, 14, 16, 20};
  // Expected storage: macro depth and width, 0 for flops
  localparam int unsigned CONFIG_TILE_DEPTH[CONFIGS] = '{2048, 256, 512, 0, 512};
  localparam int unsigned CONFIG_TILE_WIDTH[CONFIGS] = '{39, 32, 8, 0, 8};
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SAMPLE_WRITES = 400;

  logic clk;
  int unsigned cycle;
  int unsigned errors;
  logic [CONFIGS-1:0] done;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle  = 0;
    errors = 0;
    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  for (genvar g = 0; g < CONFIGS; g++) begin : gen_config
    localparam int unsigned DEPTH = CONFIG_DEPTH[g];
    localparam int unsigned WIDTH = CONFIG_WIDTH[g];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    typedef logic [WIDTH-1:0] word_t;
    typedef logic [ADDR_W-1:0] addr_t;

    logic req;
    logic we;
    addr_t addr;
    word_t wdata;
    word_t rdata;
    word_t model[int unsigned];
    int unsigned written[$];

    rbt_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i  (clk),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    function automatic word_t random_word();
      word_t word;
      for (int unsigned base = 0; base < WIDTH; base += 32) begin
        word = (word << 32) | word_t'($urandom());
      end
      return word;
    endfunction

    // Drive one access for a cycle
    task automatic access (input logic write, input int unsigned address, input word_t data);
      @(negedge clk);
      req   = 1'b1;
      we    = write;
      addr  = addr_t'(address);
      wdata = data;
      @(negedge clk);
      req = 1'b0;
      we  = 1'b0;
    endtask

    task automatic write_word(input int unsigned address, input word_t data);
      access (1'b1, address, data);
      model[address] = data;
    endtask

    // Read and compare, then check that the word holds while idle
    task automatic check_read(input int unsigned address, input word_t expected, input string what);
      access (1'b0, address, '0);
      if (rdata !== expected) begin
        $error("%0dx%0d %s: address %0d read %h, expected %h", DEPTH, WIDTH, what, address, rdata,
               expected);
        errors++;
      end
      repeat (2) @(negedge clk);
      if (rdata !== expected) begin
        $error("%0dx%0d %s: address %0d read data did not hold", DEPTH, WIDTH, what, address);
        errors++;
      end
    endtask

    initial begin
      int unsigned address;
      int unsigned bit_a;
      int unsigned bit_b;
      word_t expected;
      word_t pending;
      int unsigned pending_address;
      logic pending_valid;

      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      done[g] = 1'b0;
      repeat (3) @(negedge clk);

      // Check the storage that the wrapper chose
      if (CONFIG_TILE_DEPTH[g] == 0) begin
        if (!u_dut.USE_FLOPS) begin
          $error("%0dx%0d: expected flops", DEPTH, WIDTH);
          errors++;
        end
      end else if (u_dut.USE_FLOPS || u_dut.TILE_DEPTH != CONFIG_TILE_DEPTH[g] ||
                   u_dut.TILE_WIDTH != CONFIG_TILE_WIDTH[g]) begin
        $error("%0dx%0d: expected %0dx%0d macros", DEPTH, WIDTH, CONFIG_TILE_DEPTH[g],
               CONFIG_TILE_WIDTH[g]);
        errors++;
      end
      $display("%0dx%0d: %0d x %0d tiles of %0dx%0d, flops %0d", DEPTH, WIDTH, u_dut.ROWS,
               u_dut.COLUMNS, u_dut.TILE_DEPTH, u_dut.TILE_WIDTH, u_dut.USE_FLOPS);

      // Fill every address of a small RAM, a sample of a large one
      $display("%0dx%0d: writing", DEPTH, WIDTH);
      for (int unsigned index = 0; index < DEPTH && index < SAMPLE_WRITES; index++) begin
        address = (DEPTH <= SAMPLE_WRITES) ? index : $urandom_range(DEPTH - 1);
        if (!model.exists(address)) written.push_back(address);
        write_word(address, random_word());
      end
      write_word(0, random_word());
      write_word(DEPTH - 1, random_word());
      if (!model.exists(0)) written.push_back(0);
      if (!model.exists(DEPTH - 1)) written.push_back(DEPTH - 1);
      written = written.unique();

      // Read back at one read per cycle
      $display("%0dx%0d: reading %0d words back to back", DEPTH, WIDTH, written.size());
      written.shuffle();
      pending_valid = 1'b0;
      foreach (written[index]) begin
        @(negedge clk);
        if (pending_valid && rdata !== pending) begin
          $error("%0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, pending_address, rdata,
                 pending);
          errors++;
        end
        req = 1'b1;
        we = 1'b0;
        addr = addr_t'(written[index]);
        pending = model[written[index]];
        pending_address = written[index];
        pending_valid = 1'b1;
      end
      @(negedge clk);
      req = 1'b0;
      if (rdata !== pending) begin
        $error("%0dx%0d: address %0d read %h, expected %h", DEPTH, WIDTH, pending_address, rdata,
               pending);
        errors++;
      end

      // Single-bit errors at the first and last bit and at random places
      $display("%0dx%0d: single-bit errors", DEPTH, WIDTH);
      for (int unsigned trial = 0; trial < 8; trial++) begin
        address = (trial == 0) ?
            0 : (trial == 1) ? DEPTH - 1 : written[$urandom_range(written.size()-1)];
        bit_a = (trial == 0) ? 0 : (trial == 1) ? WIDTH - 1 : $urandom_range(WIDTH - 1);
        @(negedge clk);
        u_dut.flip_bit(address, bit_a);
        expected = model[address];
        expected[bit_a] = ~expected[bit_a];
        check_read(address, expected, "single flip");
        write_word(address, model[address]);
        check_read(address, model[address], "rewrite after flip");
      end

      // Double-bit errors in one word, across columns where there are several
      $display("%0dx%0d: double-bit errors", DEPTH, WIDTH);
      for (int unsigned trial = 0; trial < 8; trial++) begin
        address = written[$urandom_range(written.size()-1)];
        bit_a   = (trial == 0) ? 0 : $urandom_range(WIDTH - 1);
        do bit_b = (trial == 0) ? WIDTH - 1 : $urandom_range(WIDTH - 1); while (bit_b == bit_a);
        @(negedge clk);
        u_dut.flip_bit(address, bit_a);
        u_dut.flip_bit(address, bit_b);
        expected = model[address];
        expected[bit_a] = ~expected[bit_a];
        expected[bit_b] = ~expected[bit_b];
        check_read(address, expected, "double flip");
        write_word(address, model[address]);
      end

      // A flip elsewhere leaves this word alone
      address = written[0];
      @(negedge clk);
      u_dut.flip_bit((address + 1) % DEPTH, 0);
      check_read(address, model[address], "neighbour flip");

      // A write leaves the last read data in place until the next read
      check_read(written[1], model[written[1]], "before write");
      write_word(written[2], random_word());
      if (rdata !== model[written[1]]) begin
        $error("%0dx%0d: read data changed on a write", DEPTH, WIDTH);
        errors++;
      end

      $display("%0dx%0d: done", DEPTH, WIDTH);
      done[g] = 1'b1;
    end
  end

  // Finish when every configuration is done
  initial begin
    wait (&done === 1'b1);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_ram_1p");
    $finish;
  end

endmodule
