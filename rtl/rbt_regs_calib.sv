// Rabat-TDC calibration registers

module rbt_regs_calib
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // APB4 transfer as the register block sees it
    input  logic                             psel_i,
    input  logic                             pwrite_i,
    input  apb_addr_t                        paddr_i,
    input  apb_data_t                        pwdata_i,
    input  logic          [             3:0] pstrb_i,
    input  logic                             write_i,
    input  logic                             command_i,
    input  logic                             complete_i,
    input  coarse_t                          now_i,
    output logic                             mapped_o,
    output logic                             read_only_o,
    output logic                             range_error_o,
    output apb_data_t                        rdata_o,
    output logic                             ready_o,
    output logic                             answer_valid_o,
    output apb_data_t                        answer_rdata_o,
    output logic                             answer_error_o,
    // groups
    output calib_log2_t                      calib_log2_o,
    output logic          [NUM_CHANNELS-1:0] calib_start_o,
    output logic          [NUM_CHANNELS-1:0] calib_abort_o,
    output coarse_t                          calib_start_time_o,
    output calib_access_t [  NUM_GROUPS-1:0] calib_access_o,
    input  calib_answer_t [  NUM_GROUPS-1:0] calib_answer_i,
    input  calib_state_t  [  NUM_GROUPS-1:0] calib_state_i,
    output logic                             tmr_error_o
);

  `include "rbt_assert.svh"

  // During a core cycle now_i holds C of the fast period that began at its first edge, so the
  // period that begins at the next edge, where the write is taken, is two ticks on.
  localparam coarse_t CORE_TICKS = coarse_t'(2);

  // Groups answer within ANSWER_BOUND cycles. A missing answer ends the transfer with an
  // error after ANSWER_LIMIT cycles, so an upset cannot hang the bus.
  localparam int unsigned ANSWER_BOUND = 16;
  localparam int unsigned ANSWER_LIMIT = 32;
  localparam int unsigned WAIT_COUNT_W = $clog2(ANSWER_LIMIT + 1);
  localparam int unsigned GROUPS_PER_WORD = APB_DATA_W / GROUP_CHANNELS;
  localparam int unsigned TABLE_W = FINE_W;

  typedef logic [WAIT_COUNT_W-1:0] wait_count_t;

  // window pointer without the reserved bits of CALIB_ADDR
  typedef struct packed {
    logic     histogram;
    logic     bank;
    channel_t channel;
    pos_t     bin;
  } pointer_t;

  typedef enum logic [1:0] {
    DATA_IDLE = 2'd0,
    DATA_WAIT = 2'd1,
    DATA_DONE = 2'd2
  } data_state_e;

  // one CALIB_DATA transfer: its state, the access sent to a group and the answer held
  typedef struct packed {
    data_state_e           state;
    logic                  merge;
    wait_count_t           waited;
    calib_access_t access;
    group_t                group;
    apb_data_t             answer_rdata;
    logic                  answer_error;
  } transfer_t;

  function automatic apb_data_t pointer_word(pointer_t pointer);
    calib_addr_reg_t word;
    word = '{
        reserved: '0,
        histogram: pointer.histogram,
        bank: pointer.bank,
        channel: pointer.channel,
        bin: pointer.bin
    };
    return apb_data_t'(word);
  endfunction

  // Reserved bits of the word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pointer_t pointer_fields(apb_data_t word);
    calib_addr_reg_t value;
    value = calib_addr_reg_t'(word);
    return
    '{histogram: value.histogram, bank: value.bank, channel: value.channel, bin: value.bin}
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decoded access
  logic sel_hits, sel_start, sel_abort, sel_running, sel_done, sel_skipped;
  logic sel_bank, sel_addr, sel_data;
  logic [1:0] word_index;
  apb_data_t strobe_mask, old_word, merged, written;
  calib_log2_t hits_written;

  // Registers
  calib_log2_t hits_d, hits_q;
  pointer_t pointer_d, pointer_q, pointer_next;
  logic hits_mismatch, pointer_mismatch;

  // Window access
  transfer_t transfer_d, transfer_q;
  logic transfer_mismatch;
  calib_answer_t answer;
  logic [NUM_GROUPS-1:0] answer_done;
  logic issue, refused, step;
  fine_t table_merged;

  // Decode the address
  assign sel_hits = paddr_i == ADDR_CALIB_HITS;
  assign sel_start = paddr_i[11:4] == ADDR_CALIB_START[11:4] && paddr_i[1:0] == 2'b00;
  assign sel_abort = paddr_i[11:4] == ADDR_CALIB_ABORT[11:4] && paddr_i[1:0] == 2'b00;
  assign sel_running = paddr_i[11:4] == ADDR_CALIB_RUNNING[11:4] && paddr_i[1:0] == 2'b00;
  assign sel_done = paddr_i[11:4] == ADDR_CALIB_DONE[11:4] && paddr_i[1:0] == 2'b00;
  assign sel_skipped = paddr_i[11:4] == ADDR_CALIB_SKIPPED[11:4] && paddr_i[1:0] == 2'b00;
  assign sel_bank = paddr_i == ADDR_CALIB_BANK;
  assign sel_addr = paddr_i == ADDR_CALIB_ADDR;
  assign sel_data = paddr_i == ADDR_CALIB_DATA;
  assign word_index = paddr_i[3:2];

  assign mapped_o = sel_hits || sel_start || sel_abort || sel_running || sel_done ||
      sel_skipped || sel_bank || sel_addr || sel_data;
  assign read_only_o = sel_running || sel_done || sel_skipped || sel_bank;

  // Merge the strobed lanes into the old value
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      strobe_mask[lane*8+:8] = {8{pstrb_i[lane]}};
    end
  end

  always_comb begin
    old_word = '0;
    if (sel_hits) old_word = apb_data_t'(hits_q);
    if (sel_addr) old_word = pointer_word(pointer_q);
  end

  assign merged = (old_word & ~strobe_mask) | (pwdata_i & strobe_mask);
  assign written = pwdata_i & strobe_mask;
  assign hits_written = calib_log2_t'(merged);
  assign range_error_o = sel_hits && (hits_written < calib_log2_t'(CALIB_LOG2_MIN) ||
      hits_written > calib_log2_t'(CALIB_LOG2_MAX));

  // Start and abort pulses, one per written bit
  always_comb begin
    calib_start_o = '0;
    calib_abort_o = '0;
    for (int unsigned k = 0; k < CHANNEL_MASK_WORDS; k++) begin
      if (command_i && sel_start && word_index == 2'(k)) begin
        calib_start_o[k*APB_DATA_W+:APB_DATA_W] = written;
      end
      if (command_i && sel_abort && word_index == 2'(k)) begin
        calib_abort_o[k*APB_DATA_W+:APB_DATA_W] = written;
      end
    end
  end

  assign calib_start_time_o = now_i + CORE_TICKS;

  // Read the state words
  always_comb begin
    rdata_o = '0;
    if (sel_hits) rdata_o = apb_data_t'(hits_q);
    if (sel_addr) rdata_o = pointer_word(pointer_q);
    for (int unsigned k = 0; k < CHANNEL_MASK_WORDS; k++) begin
      for (int unsigned h = 0; h < GROUPS_PER_WORD; h++) begin
        if (word_index == 2'(k)) begin
          if (sel_running) begin
            rdata_o[h*GROUP_CHANNELS+:GROUP_CHANNELS] = calib_state_i[k*GROUPS_PER_WORD+h].running;
          end
          if (sel_done) begin
            rdata_o[h*GROUP_CHANNELS+:GROUP_CHANNELS] = calib_state_i[k*GROUPS_PER_WORD+h].done;
          end
          if (sel_skipped) begin
            rdata_o[h*GROUP_CHANNELS+:GROUP_CHANNELS] = calib_state_i[k*GROUPS_PER_WORD+h].skipped;
          end
        end
      end
    end
    if (sel_bank) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        rdata_o[g] = calib_state_i[g].active_bank;
        rdata_o[NUM_GROUPS+g] = calib_state_i[g].swap_pending;
        rdata_o[2*NUM_GROUPS+g] = calib_state_i[g].active_valid;
      end
    end
  end

  // Step the pointer over bin and channel; bank and histogram stay
  always_comb begin
    pointer_next = pointer_q;
    {pointer_next.channel, pointer_next.bin} = {pointer_q.channel, pointer_q.bin} + 1'b1;
  end

  // Window access: issue in the setup phase, wait for the group, answer from flops. A write
  // with a partial strobe over the entry reads it first and writes the merged value. An access
  // whose setup phase fell in a core reset issues in its first cycle after the reset.
  assign issue = psel_i && sel_data && transfer_q.state == DATA_IDLE;
  assign refused = pwrite_i && pointer_q.histogram;
  assign answer = calib_answer_i[transfer_q.group];
  assign table_merged = {
    pstrb_i[1] ? pwdata_i[8] : answer.rdata[8], pstrb_i[0] ? pwdata_i[7:0] : answer.rdata[7:0]
  };

  always_comb begin
    transfer_d = transfer_q;
    transfer_d.access.valid = 1'b0;
    case (transfer_q.state)
      DATA_IDLE: begin
        if (issue && refused) begin
          transfer_d.state = DATA_DONE;
          transfer_d.answer_rdata = '0;
          transfer_d.answer_error = 1'b1;
        end else if (issue) begin
          transfer_d.state = DATA_WAIT;
          transfer_d.merge = pwrite_i && pstrb_i[1:0] != 2'b11;
          transfer_d.waited = '0;
          transfer_d.group = group_t'(pointer_q.channel >> SLICE_W);
          transfer_d.access = '{
              valid: 1'b1,
              write: pwrite_i && pstrb_i[1:0] == 2'b11,
              histogram: pointer_q.histogram,
              bank: pointer_q.bank,
              slice: slice_t'(pointer_q.channel),
              bin: pointer_q.bin,
              wdata: calib_count_t'(pwdata_i[TABLE_W-1:0])
          };
        end
      end
      DATA_WAIT: begin
        transfer_d.waited = transfer_q.waited + 1'b1;
        if (answer.done && transfer_q.merge && !answer.error) begin
          transfer_d.merge = 1'b0;
          transfer_d.waited = '0;
          transfer_d.access.valid = 1'b1;
          transfer_d.access.write = 1'b1;
          transfer_d.access.wdata = calib_count_t'(table_merged);
        end else if (answer.done) begin
          transfer_d.state = DATA_DONE;
          transfer_d.answer_error = answer.error;
          transfer_d.answer_rdata = transfer_q.access.histogram ? apb_data_t'(answer.rdata) :
              apb_data_t'(answer.rdata[TABLE_W-1:0]);
        end else if (transfer_q.waited == wait_count_t'(ANSWER_LIMIT)) begin
          transfer_d.state = DATA_DONE;
          transfer_d.answer_error = 1'b1;
          transfer_d.answer_rdata = '0;
        end
      end
      default: begin
        if (complete_i || !psel_i) transfer_d.state = DATA_IDLE;
      end
    endcase
  end

  // A refused write leaves the pointer where it was
  assign step = transfer_q.state == DATA_DONE && complete_i &&
      !(pwrite_i && transfer_q.answer_error);

  always_comb begin
    hits_d = (write_i && sel_hits) ? hits_written : hits_q;
    pointer_d = pointer_q;
    if (write_i && sel_addr) pointer_d = pointer_fields(merged);
    if (step) pointer_d = pointer_next;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(calib_log2_t)),
      .RESET_VALUE(CALIB_HITS_RESET)
  ) u_hits (
      .clk_i,
      .rst_ni,
      .d_i       (hits_d),
      .q_o       (hits_q),
      .mismatch_o(hits_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(pointer_t)),
      .RESET_VALUE('0)
  ) u_pointer (
      .clk_i,
      .rst_ni,
      .d_i       (pointer_d),
      .q_o       (pointer_q),
      .mismatch_o(pointer_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(transfer_t)),
      .RESET_VALUE('0)
  ) u_window (
      .clk_i,
      .rst_ni,
      .d_i       (transfer_d),
      .q_o       (transfer_q),
      .mismatch_o(transfer_mismatch)
  );

  // Route the access to its group only
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      calib_access_o[g] = transfer_q.access;
      calib_access_o[g].valid = transfer_q.access.valid && transfer_q.group == group_t'(g);
      answer_done[g] = calib_answer_i[g].done;
    end
  end

  assign ready_o = transfer_q.state != DATA_WAIT;
  assign answer_valid_o = transfer_q.state == DATA_DONE;
  assign answer_rdata_o = transfer_q.answer_rdata;
  assign answer_error_o = transfer_q.answer_error;
  assign calib_log2_o = hits_q;
  assign tmr_error_o = hits_mismatch || pointer_mismatch || transfer_mismatch;

  // Window protocol
  `RBT_ASSERT(StateKnown, transfer_q.state inside {DATA_IDLE, DATA_WAIT, DATA_DONE}, clk_i, rst_ni)
  `RBT_ASSERT(AccessOnePulse, transfer_q.access.valid |=> !transfer_q.access.valid || $past
                              (answer.done), clk_i, rst_ni)
  `RBT_ASSERT(
      AnswerOnlyWhenAsked,
      |answer_done |-> transfer_q.state == DATA_WAIT && answer_done == NUM_GROUPS'(1) << transfer_q.group,
      clk_i, rst_ni)
  `RBT_ASSERT(AnswerInTime,
              transfer_q.state == DATA_WAIT |-> transfer_q.waited <= wait_count_t'(ANSWER_BOUND),
              clk_i, rst_ni)
  `RBT_ASSERT(HeldWhileWaiting, transfer_q.state == DATA_WAIT |-> psel_i && sel_data, clk_i, rst_ni)
  `RBT_ASSERT(HistogramNeverWritten,
              transfer_q.access.valid |-> !(transfer_q.access.write && transfer_q.access.histogram),
              clk_i, rst_ni)
  `RBT_ASSERT(CommandAgrees, command_i && (sel_start || sel_abort) |-> write_i, clk_i, rst_ni)
  `RBT_COVER(PartialWrite, transfer_q.state == DATA_WAIT && transfer_q.merge && answer.done, clk_i,
             rst_ni)
  `RBT_COVER(RefusedWrite, transfer_q.state == DATA_DONE && transfer_q.answer_error && pwrite_i,
             clk_i, rst_ni)

endmodule
