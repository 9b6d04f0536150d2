// SECDED decoder

`include "rbt_assert.svh"

module rbt_secded_dec #(
    parameter int unsigned DATA_W = 55
) (
    input  logic [DATA_W+rbt_pkg::secded_check_w(DATA_W)-1:0] code_i,
    output logic [                                DATA_W-1:0] data_o,
    output logic                                              corrected_o,
    output logic                                              uncorrectable_o
);

  localparam int unsigned CHECK_W = rbt_pkg::secded_check_w(DATA_W);
  localparam int unsigned PARITY_W = CHECK_W - 1;
  localparam int unsigned LAST_POSITION = DATA_W + PARITY_W;

  typedef logic [PARITY_W-1:0] syndrome_t;
  typedef syndrome_t [DATA_W-1:0] position_t;
  typedef logic [PARITY_W-1:0][DATA_W-1:0] mask_t;

  // Hamming position of each data bit, skipping the powers of two
  function automatic position_t data_positions();
    position_t   positions;
    int unsigned position;
    position = 3;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      positions[index] = syndrome_t'(position);
      position++;
    end
    return positions;
  endfunction

  // Data bits covered by each check
  function automatic mask_t check_masks();
    mask_t masks;
    position_t positions;
    positions = data_positions();
    for (int unsigned check = 0; check < PARITY_W; check++) begin
      for (int unsigned index = 0; index < DATA_W; index++) begin
        masks[check][index] = positions[index][check];
      end
    end
    return masks;
  endfunction

  localparam position_t DATA_POSITIONS = data_positions();
  localparam mask_t CHECK_MASKS = check_masks();

  logic [DATA_W-1:0] data;
  syndrome_t syndrome;
  logic parity_error;
  logic syndrome_in_range;

  assign data = code_i[DATA_W-1:0];

  // Syndrome and overall parity
  always_comb begin
    for (int unsigned check = 0; check < PARITY_W; check++) begin
      syndrome[check] = ^(data & CHECK_MASKS[check]) ^ code_i[DATA_W+check];
    end
  end

  assign parity_error = ^code_i;
  assign syndrome_in_range = syndrome <= syndrome_t'(LAST_POSITION);

  // Flip the data bit that the syndrome names
  always_comb begin
    for (int unsigned index = 0; index < DATA_W; index++) begin
      data_o[index] = data[index] ^ (parity_error && syndrome == DATA_POSITIONS[index]);
    end
  end

  // An odd error count with a syndrome past the code is not a single error.
  assign corrected_o = parity_error && syndrome_in_range;
  assign uncorrectable_o = parity_error ? !syndrome_in_range : (syndrome != '0);

  `RBT_ASSERT_INIT(DataWidthCheck, DATA_W >= 2)

endmodule
