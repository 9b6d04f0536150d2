// SECDED encoder

`include "rbt_assert.svh"

module rbt_secded_enc #(
    parameter int unsigned DATA_W = 55
) (
    input  logic [                                DATA_W-1:0] data_i,
    output logic [DATA_W+rbt_pkg::secded_check_w(DATA_W)-1:0] code_o
);

  localparam int unsigned CHECK_W = rbt_pkg::secded_check_w(DATA_W);
  localparam int unsigned PARITY_W = CHECK_W - 1;

  typedef logic [PARITY_W-1:0][DATA_W-1:0] mask_t;

  // Hamming position of each data bit, skipping the powers of two
  function automatic mask_t check_masks();
    mask_t masks;
    int unsigned position;
    masks = '0;
    position = 3;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned check = 0; check < PARITY_W; check++) begin
        masks[check][index] = position[check];
      end
      position++;
    end
    return masks;
  endfunction

  localparam mask_t CHECK_MASKS = check_masks();

  logic [CHECK_W-1:0] check;

  // Hamming checks, then parity over data and checks
  always_comb begin
    for (int unsigned index = 0; index < PARITY_W; index++) begin
      check[index] = ^(data_i & CHECK_MASKS[index]);
    end
    check[PARITY_W] = ^{data_i, check[PARITY_W-1:0]};
  end

  assign code_o = {check, data_i};

  `RBT_ASSERT_INIT(DataWidthCheck, DATA_W >= 2)

endmodule
