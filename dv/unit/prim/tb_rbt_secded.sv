// SECDED encoder and decoder testbench

module tb_rbt_secded;

  localparam int unsigned WIDTHS = 4;
  localparam int unsigned DATA_WIDTH[WIDTHS] = '{55, 65, 13, 24};
  localparam int unsigned MAX_CODE_W = 128;
  localparam int unsigned WORDS = 12;
  localparam int unsigned DOUBLES = 300;
  localparam int unsigned WATCHDOG_STEPS = 1000000;

  typedef logic [MAX_CODE_W-1:0] wide_t;

  int unsigned errors;
  int unsigned steps;
  logic [WIDTHS-1:0] done;

  // Check bits of an extended Hamming code, counted independently of the package
  function automatic int unsigned model_check_w(int unsigned data_w);
    int unsigned parity_w;
    parity_w = 0;
    while ((2 ** parity_w) < data_w + parity_w + 1) parity_w++;
    return parity_w + 1;
  endfunction

  // Reference code: data in positions that are no power of two, parity where the syndrome is zero
  function automatic wide_t model_encode(int unsigned data_w, wide_t data);
    logic [MAX_CODE_W:0] word;
    int unsigned parity_w;
    int unsigned position;
    int unsigned syndrome;
    wide_t code;
    parity_w = model_check_w(data_w) - 1;
    word = '0;
    position = 1;
    for (int unsigned index = 0; index < data_w; index++) begin
      while ($countones(position) == 1) position++;
      word[position] = data[index];
      position++;
    end
    syndrome = 0;
    for (int unsigned place = 1; place <= data_w + parity_w; place++) begin
      if (word[place]) syndrome ^= place;
    end
    code = data & ((wide_t'(1) << data_w) - 1);
    for (int unsigned check = 0; check < parity_w; check++) begin
      code[data_w+check] = syndrome[check];
    end
    code[data_w+parity_w] = ^code;
    return code;
  endfunction

  // Count of progress steps for the watchdog
  initial begin
    steps  = 0;
    errors = 0;
    done   = '0;
    wait (steps >= WATCHDOG_STEPS);
    $fatal(1, "watchdog: no finish after %0d steps", WATCHDOG_STEPS);
  end

  for (genvar g = 0; g < WIDTHS; g++) begin : gen_width
    localparam int unsigned DATA_W = DATA_WIDTH[g];
    localparam int unsigned CHECK_W = rbt_pkg::secded_check_w(DATA_W);
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] received;
    logic [DATA_W-1:0] decoded;
    logic corrected;
    logic uncorrectable;

    rbt_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(data),
        .code_o(code)
    );

    rbt_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i         (received),
        .data_o         (decoded),
        .corrected_o    (corrected),
        .uncorrectable_o(uncorrectable)
    );

    function automatic logic [DATA_W-1:0] random_data();
      logic [DATA_W-1:0] value;
      value = '0;
      for (int unsigned base = 0; base < DATA_W; base += 32) begin
        value = (value << 32) | DATA_W'($urandom());
      end
      return value;
    endfunction

    // Apply a pattern of flipped bits and compare the decoder's verdict
    task automatic check_decode(input logic [CODE_W-1:0] flips, input logic expect_corrected,
                                input logic expect_uncorrectable, input string what);
      received = code ^ flips;
      #1;
      steps++;
      if (corrected !== expect_corrected || uncorrectable !== expect_uncorrectable ||
          (!expect_uncorrectable && decoded !== data)) begin
        $error("width %0d %s: data %h flips %h gave %h corrected %b uncorrectable %b", DATA_W,
               what, data, flips, decoded, corrected, uncorrectable);
        errors++;
      end
    endtask

    initial begin
      wide_t expected_code;
      int unsigned first;
      int unsigned second;

      if (CHECK_W != model_check_w(DATA_W)) begin
        $error("width %0d: package gives %0d check bits, expected %0d", DATA_W, CHECK_W,
               model_check_w(DATA_W));
        errors++;
      end

      for (int unsigned word = 0; word < WORDS; word++) begin
        data = (word == 0) ? '0 : (word == 1) ? '1 : random_data();
        #1;
        if (word % 4 == 0) $display("width %0d: word %0d of %0d", DATA_W, word, WORDS);

        // Encoder against the reference
        expected_code = model_encode(DATA_W, wide_t'(data));
        if (code !== expected_code[CODE_W-1:0]) begin
          $error("width %0d: data %h encoded %h, expected %h", DATA_W, data, code,
                 expected_code[CODE_W-1:0]);
          errors++;
        end

        // No error, every single error, random double errors
        check_decode('0, 1'b0, 1'b0, "clean");
        for (int unsigned position = 0; position < CODE_W; position++) begin
          check_decode(CODE_W'(1) << position, 1'b1, 1'b0, $sformatf("single flip %0d", position));
        end
        for (int unsigned trial = 0; trial < DOUBLES; trial++) begin
          first = $urandom_range(CODE_W - 1);
          do second = $urandom_range(CODE_W - 1); while (second == first);
          check_decode((CODE_W'(1) << first) | (CODE_W'(1) << second), 1'b0, 1'b1, $sformatf(
                       "double flip %0d %0d", first, second));
        end
      end

      // Every double error of one word
      $display("width %0d: all double errors of one word", DATA_W);
      data = random_data();
      #1;
      for (int unsigned position = 0; position < CODE_W; position++) begin
        for (int unsigned other = position + 1; other < CODE_W; other++) begin
          check_decode((CODE_W'(1) << position) | (CODE_W'(1) << other), 1'b0, 1'b1, $sformatf(
                       "double flip %0d %0d", position, other));
        end
      end

      $display("width %0d: done", DATA_W);
      done[g] = 1'b1;
    end
  end

  // Finish when every width is done
  initial begin
    wait (&done === 1'b1);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS: tb_rbt_secded");
    $finish;
  end

endmodule
