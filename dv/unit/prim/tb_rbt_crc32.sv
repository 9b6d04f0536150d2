// CRC-32 testbench

module tb_rbt_crc32;

  localparam int unsigned LATENCY_SLOW = 4;
  localparam int unsigned MESSAGES = 400;
  localparam int unsigned MAX_WORDS = 24;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;

  // Known values of zlib.crc32, words taken least significant byte first
  localparam int unsigned KNOWN = 4;
  localparam int unsigned KNOWN_WORDS = 5;
  localparam logic [63:0] KNOWN_DATA[KNOWN_WORDS] = '{
      64'h3837_3635_3433_3231,  // "12345678"
      64'h0000_0000_0000_0000,  // eight zero bytes
      64'h0706_0504_0302_0100,  // bytes 0 to 23
      64'h0F0E_0D0C_0B0A_0908,
      64'h1716_1514_1312_1110
  };
  localparam int unsigned KNOWN_FIRST[KNOWN] = '{0, 1, 2, 0};
  localparam int unsigned KNOWN_LENGTH[KNOWN] = '{1, 1, 3, 2};
  localparam logic [31:0] KNOWN_CRC[KNOWN] = '{
      32'h9AE0_DAAF,
      32'h6522_DF69,
      32'h8295_A696,
      32'h940E_5271
  };

  logic clk;
  logic rst_n;
  logic valid;
  logic first;
  logic last;
  logic [63:0] data;
  logic crc_valid;
  logic [31:0] crc;
  logic slow_valid;
  logic [31:0] slow_crc;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked;
  int unsigned slow_checked;
  logic [31:0] expected_crc[$];
  int unsigned expected_cycle[$];
  logic [31:0] slow_expected_crc[$];
  int unsigned slow_expected_cycle[$];

  rbt_crc32 u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid),
      .first_i    (first),
      .last_i     (last),
      .data_i     (data),
      .crc_valid_o(crc_valid),
      .crc_o      (crc)
  );

  rbt_crc32 #(
      .LATENCY(LATENCY_SLOW)
  ) u_dut_slow (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid),
      .first_i    (first),
      .last_i     (last),
      .data_i     (data),
      .crc_valid_o(slow_valid),
      .crc_o      (slow_crc)
  );

  // Clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    while (cycle < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  // Reference: bytewise reflected CRC-32, one bit at a time
  function automatic logic [31:0] model_crc(logic [63:0] words[$]);
    logic [31:0] state;
    logic [ 7:0] octet;
    state = 32'hFFFF_FFFF;
    foreach (words[word]) begin
      for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
        octet = words[word][byte_index*8+:8];
        state ^= {24'h0, octet};
        for (int unsigned step = 0; step < 8; step++) begin
          state = state[0] ? (state >> 1) ^ POLYNOMIAL : state >> 1;
        end
      end
    end
    return ~state;
  endfunction

  // Send one message, with idle cycles inside when gaps are asked for
  task automatic send(input logic [63:0] words[$], input logic [31:0] reference, input bit gaps);
    foreach (words[word]) begin
      if (gaps) begin
        while ($urandom_range(
            3
        ) == 0) begin
          valid = 1'b0;
          first = 1'b0;
          last  = 1'b0;
          data  = 64'($urandom());
          @(negedge clk);
        end
      end
      valid = 1'b1;
      first = word == 0;
      last  = word == words.size() - 1;
      data  = words[word];
      if (last) begin
        expected_crc.push_back(reference);
        expected_cycle.push_back(cycle + 2);
        slow_expected_crc.push_back(reference);
        slow_expected_cycle.push_back(cycle + LATENCY_SLOW);
      end
      @(negedge clk);
    end
    valid = 1'b0;
    first = 1'b0;
    last  = 1'b0;
  endtask

  // Compare every result with the reference, in order and at its cycle
  always @(negedge clk) begin
    if (rst_n === 1'b1 && crc_valid === 1'b1) begin
      if (expected_crc.size() == 0) begin
        $error("unexpected result %h", crc);
        errors++;
      end else begin
        if (crc !== expected_crc[0] || cycle != expected_cycle[0]) begin
          $error("result %h at cycle %0d, expected %h at cycle %0d", crc, cycle, expected_crc[0],
                 expected_cycle[0]);
          errors++;
        end
        void'(expected_crc.pop_front());
        void'(expected_cycle.pop_front());
        checked++;
      end
    end
    if (rst_n === 1'b1 && slow_valid === 1'b1) begin
      if (slow_expected_crc.size() == 0) begin
        $error("unexpected delayed result %h", slow_crc);
        errors++;
      end else begin
        if (slow_crc !== slow_expected_crc[0] || cycle != slow_expected_cycle[0]) begin
          $error("delayed result %h at cycle %0d, expected %h at cycle %0d", slow_crc, cycle,
                 slow_expected_crc[0], slow_expected_cycle[0]);
          errors++;
        end
        void'(slow_expected_crc.pop_front());
        void'(slow_expected_cycle.pop_front());
        slow_checked++;
      end
    end
  end

  initial begin
    logic [63:0] words[$];
    int unsigned length;

    errors = 0;
    checked = 0;
    slow_checked = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    first = 1'b0;
    last = 1'b0;
    data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Known values, back to back
    $display("known zlib values");
    for (int unsigned known = 0; known < KNOWN; known++) begin
      words.delete();
      for (int unsigned word = 0; word < KNOWN_LENGTH[known]; word++) begin
        words.push_back(KNOWN_DATA[KNOWN_FIRST[known]+word]);
      end
      if (model_crc(words) !== KNOWN_CRC[known]) begin
        $error("reference gives %h for known value %0d, zlib %h", model_crc(words), known,
               KNOWN_CRC[known]);
        errors++;
      end
      send(words, KNOWN_CRC[known], 1'b0);
    end

    // Random lengths, back to back or with gaps
    for (int unsigned message = 0; message < MESSAGES; message++) begin
      if (message % 100 == 0) $display("random message %0d of %0d", message, MESSAGES);
      length = ($urandom_range(3) == 0) ? 1 : $urandom_range(MAX_WORDS, 1);
      words.delete();
      for (int unsigned word = 0; word < length; word++) begin
        words.push_back({$urandom(), $urandom()});
      end
      send(words, model_crc(words), message >= MESSAGES / 2);
      if (message >= MESSAGES / 2) repeat ($urandom_range(2)) @(negedge clk);
    end

    // Reset in mid-message once earlier results are out, then a clean message
    $display("reset in mid-message");
    repeat (LATENCY_SLOW + 1) @(negedge clk);
    valid = 1'b1;
    first = 1'b1;
    last  = 1'b0;
    data  = 64'h0123_4567_89AB_CDEF;
    @(negedge clk);
    first = 1'b0;
    @(negedge clk);
    valid = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    words.delete();
    words.push_back(KNOWN_DATA[0]);
    send(words, KNOWN_CRC[0], 1'b0);

    repeat (LATENCY_SLOW + 2) @(negedge clk);
    if (expected_crc.size() != 0 || slow_expected_crc.size() != 0) begin
      $error("%0d and %0d results missing", expected_crc.size(), slow_expected_crc.size());
      errors++;
    end
    $display("%0d results checked, %0d delayed", checked, slow_checked);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_crc32");
    $finish;
  end

endmodule
