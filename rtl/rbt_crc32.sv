// CRC-32 over 64-bit words

`include "rbt_assert.svh"

module rbt_crc32 #(
    // Cycles from the last word on the inputs to crc_valid_o, at least 2
    parameter int unsigned LATENCY = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        first_i,
    input  logic        last_i,
    input  logic [63:0] data_i,
    output logic        crc_valid_o,
    output logic [31:0] crc_o
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] POLYNOMIAL = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;
  localparam logic [CRC_W-1:0] FINAL_XOR = 32'hFFFF_FFFF;
  localparam int unsigned OUTPUT_STAGES = LATENCY - 2;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [CRC_W-1:0][WORD_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;

  // Reflected CRC of one word, bit 0 first
  function automatic crc_t advance(crc_t state, logic [WORD_W-1:0] word);
    logic feedback;
    for (int unsigned index = 0; index < WORD_W; index++) begin
      feedback = state[0] ^ word[index];
      state = state >> 1;
      if (feedback) state = state ^ POLYNOMIAL;
    end
    return state;
  endfunction

  // Row per result bit of the data contribution
  function automatic data_matrix_t data_matrix();
    data_matrix_t matrix;
    crc_t column;
    for (int unsigned index = 0; index < WORD_W; index++) begin
      column = advance('0, WORD_W'(1) << index);
      for (int unsigned row = 0; row < CRC_W; row++) matrix[row][index] = column[row];
    end
    return matrix;
  endfunction

  // Row per result bit of the state contribution
  function automatic state_matrix_t state_matrix();
    state_matrix_t matrix;
    crc_t column;
    for (int unsigned index = 0; index < CRC_W; index++) begin
      column = advance(CRC_W'(1) << index, '0);
      for (int unsigned row = 0; row < CRC_W; row++) matrix[row][index] = column[row];
    end
    return matrix;
  endfunction

  localparam data_matrix_t DATA_MATRIX = data_matrix();
  localparam state_matrix_t STATE_MATRIX = state_matrix();
  localparam crc_t INIT_TERM = advance(INIT, '0);

  crc_t data_term;
  crc_t data_term_q;
  logic valid_q;
  logic first_q;
  logic last_q;
  crc_t state_term;
  crc_t state_d;
  crc_t state_q;
  logic done_q;

  // Stage 1: data contribution of the word
  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      data_term[row] = ^(data_i & DATA_MATRIX[row]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_term_q <= data_term;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      valid_q <= valid_i;
      first_q <= valid_i && first_i;
      last_q  <= valid_i && last_i;
    end
  end

  // Stage 2: fold in the running state, or the initial value on a first word
  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      state_term[row] = ^(state_q & STATE_MATRIX[row]);
    end
    state_d = (first_q ? INIT_TERM : state_term) ^ data_term_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
      done_q  <= 1'b0;
    end else begin
      if (valid_q) begin
        state_q <= state_d;
      end
      done_q <= valid_q && last_q;
    end
  end

  // Optional output stages
  if (OUTPUT_STAGES == 0) begin : gen_direct
    assign crc_valid_o = done_q;
    assign crc_o = state_q ^ FINAL_XOR;
  end else begin : gen_delayed
    logic [OUTPUT_STAGES-1:0] valid_pipe_q;
    crc_t crc_pipe_q[OUTPUT_STAGES];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_pipe_q <= '0;
      end else begin
        valid_pipe_q <= OUTPUT_STAGES'({valid_pipe_q, done_q});
      end
    end

    always_ff @(posedge clk_i) begin
      crc_pipe_q[0] <= state_q ^ FINAL_XOR;
      for (int unsigned stage = 1; stage < OUTPUT_STAGES; stage++) begin
        crc_pipe_q[stage] <= crc_pipe_q[stage-1];
      end
    end

    assign crc_valid_o = valid_pipe_q[OUTPUT_STAGES-1];
    assign crc_o = crc_pipe_q[OUTPUT_STAGES-1];
  end

  if (LATENCY < 2) begin : gen_latency_check
    $error("rbt_crc32: LATENCY must be at least 2, got %0d", LATENCY);
  end

`ifndef SYNTHESIS
  // Track an open message for the framing check
  logic open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (valid_i) begin
      open_q <= !last_i;
    end
  end

  `RBT_ASSERT(FirstOpensMessage, valid_i && !open_q |-> first_i, clk_i, rst_ni)
`endif

  `RBT_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(DataKnown, valid_i ? {first_i, last_i, data_i} : '0, clk_i, rst_ni)
  `RBT_ASSERT(ResultLatency, crc_valid_o |-> $past(valid_i && last_i, LATENCY), clk_i, rst_ni)

endmodule
