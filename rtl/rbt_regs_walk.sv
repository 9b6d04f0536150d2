// Rabat-TDC walk correction registers

module rbt_regs_walk
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // APB4 transfer as the register block sees it
    input  logic                            psel_i,
    input  logic                            pwrite_i,
    input  apb_addr_t                       paddr_i,
    input  apb_data_t                       pwdata_i,
    input  logic         [             3:0] pstrb_i,
    input  logic                            write_i,
    input  logic                            complete_i,
    input  logic                            copy_i,
    output logic                            mapped_o,
    output logic                            read_only_o,
    output logic                            range_error_o,
    output logic                            shadow_write_o,
    output apb_data_t                       rdata_o,
    output logic                            ready_o,
    output logic                            answer_valid_o,
    output apb_data_t                       answer_rdata_o,
    output logic                            answer_error_o,
    // walk bit of the channel configuration words
    input  logic                            chan_write_i,
    input  channel_t                        chan_index_i,
    input  logic                            chan_walk_i,
    output logic         [NUM_CHANNELS-1:0] chan_walk_shadow_o,
    output logic         [NUM_CHANNELS-1:0] chan_walk_active_o,
    // channel losses on two lanes to the monitor
    input  logic         [NUM_CHANNELS-1:0] queue_loss_i,
    input  logic         [NUM_CHANNELS-1:0] ring_loss_i,
    input  logic         [NUM_CHANNELS-1:0] walk_loss_i,
    output logic         [NUM_CHANNELS-1:0] loss_first_o,
    output logic         [NUM_CHANNELS-1:0] loss_second_o,
    output logic                            walk_lost_o,
    // groups
    output walk_cfg_t    [  NUM_GROUPS-1:0] walk_cfg_o,
    output logic         [  NUM_GROUPS-1:0] walk_swap_request_o,
    output walk_access_t [  NUM_GROUPS-1:0] walk_access_o,
    input  walk_answer_t [  NUM_GROUPS-1:0] walk_answer_i,
    input  walk_state_t  [  NUM_GROUPS-1:0] walk_state_i,
    input  logic         [  NUM_GROUPS-1:0] walk_swap_requested_i,
    output logic                            tmr_error_o
);

  `include "rbt_assert.svh"

  // Groups answer within ANSWER_BOUND cycles. A missing answer ends the transfer with an
  // error after ANSWER_LIMIT cycles, so an upset cannot hang the bus.
  localparam int unsigned ANSWER_BOUND = 16;
  localparam int unsigned ANSWER_LIMIT = 32;
  localparam int unsigned WAIT_COUNT_W = $clog2(ANSWER_LIMIT + 1);
  localparam int unsigned GROUPS_PER_WORD = APB_DATA_W / GROUP_CHANNELS;
  localparam apb_addr_t ADDR_WALK_SHIFT_ACTIVE = ADDR_WALK_SHIFT + ACTIVE_OFFSET;

  // Losses of one channel that wait for a free lane
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned CARRY_MAX = (1 << CARRY_W) - 1;

  typedef logic [WAIT_COUNT_W-1:0] wait_count_t;
  typedef logic [CARRY_W-1:0] carry_t;
  typedef logic [CARRY_W:0] loss_total_t;

  // window pointer without the reserved bits of WALK_ADDR
  typedef struct packed {
    logic          bank;
    channel_t      channel;
    walk_segment_t segment;
  } pointer_t;

  typedef enum logic [1:0] {
    DATA_IDLE = 2'd0,
    DATA_WAIT = 2'd1,
    DATA_DONE = 2'd2
  } data_state_e;

  // one WALK_DATA transfer: its state, the access sent to a group and the answer held
  typedef struct packed {
    data_state_e          state;
    logic                 merge;
    wait_count_t          waited;
    walk_access_t access;
    group_t               group;
    walk_entry_t          answer_rdata;
    logic                 answer_error;
  } transfer_t;

  // shadow or active copy of the walk configuration
  typedef struct packed {
    walk_shift_t             shift;
    logic [NUM_CHANNELS-1:0] enable;
  } config_t;

  localparam config_t CONFIG_RESET = '{shift: WALK_SHIFT_RESET, enable: '0};

  function automatic apb_data_t pointer_word(pointer_t pointer);
    walk_addr_reg_t word;
    word = '{
        reserved: '0,
        bank: pointer.bank,
        channel: pointer.channel,
        segment: pointer.segment
    };
    return apb_data_t'(word);
  endfunction

  // Reserved bits of the word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pointer_t pointer_fields(apb_data_t word);
    walk_addr_reg_t value;
    value = walk_addr_reg_t'(word);
    return '{bank: value.bank, channel: value.channel, segment: value.segment};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decoded access
  logic sel_shift, sel_shift_active, sel_swap, sel_status, sel_addr, sel_data, sel_loaded;
  logic [1:0] word_index;
  apb_data_t strobe_mask, old_word, merged;
  logic [NUM_GROUPS-1:0] swap_written;
  walk_shift_t shift_written;

  // Registers
  config_t shadow_d, shadow_q, active_d, active_q;
  pointer_t pointer_d, pointer_q, pointer_next;
  logic [NUM_GROUPS-1:0] swap_d, swap_q;
  logic shadow_mismatch, active_mismatch, pointer_mismatch, swap_mismatch;

  // Window access
  transfer_t transfer_d, transfer_q;
  logic transfer_mismatch;
  walk_answer_t answer;
  logic [NUM_GROUPS-1:0] answer_done;
  logic issue, step;
  walk_entry_t entry_merged;

  // Losses
  carry_t [NUM_CHANNELS-1:0] carry_d, carry_q;
  loss_total_t [NUM_CHANNELS-1:0] loss_total;
  logic [NUM_CHANNELS-1:0] loss_saturated;
  logic walk_lost_q;

  // Decode the address
  assign sel_shift = paddr_i == ADDR_WALK_SHIFT;
  assign sel_shift_active = paddr_i == ADDR_WALK_SHIFT_ACTIVE;
  assign sel_swap = paddr_i == ADDR_WALK_SWAP;
  assign sel_status = paddr_i == ADDR_WALK_STATUS;
  assign sel_addr = paddr_i == ADDR_WALK_ADDR;
  assign sel_data = paddr_i == ADDR_WALK_DATA;
  assign sel_loaded = paddr_i[11:4] == ADDR_WALK_LOADED[11:4] && paddr_i[1:0] == 2'b00;
  assign word_index = paddr_i[3:2];

  assign mapped_o = sel_shift || sel_shift_active || sel_swap || sel_status || sel_addr ||
      sel_data || sel_loaded;
  assign read_only_o = sel_shift_active || sel_status || sel_loaded;
  assign shadow_write_o = sel_shift;

  // Merge the strobed lanes into the old value
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      strobe_mask[lane*8+:8] = {8{pstrb_i[lane]}};
    end
  end

  always_comb begin
    old_word = '0;
    if (sel_shift) old_word = apb_data_t'(shadow_q.shift);
    if (sel_addr) old_word = pointer_word(pointer_q);
  end

  assign merged = (old_word & ~strobe_mask) | (pwdata_i & strobe_mask);
  assign swap_written = pwdata_i[NUM_GROUPS-1:0] & strobe_mask[NUM_GROUPS-1:0];
  assign shift_written = walk_shift_t'(merged);
  assign range_error_o = sel_shift && (shift_written < walk_shift_t'(WALK_SHIFT_MIN) ||
      shift_written > walk_shift_t'(WALK_SHIFT_MAX));

  // Read the state words. A request whose pulse is still on its way to the group shows at once.
  always_comb begin
    rdata_o = '0;
    if (sel_shift) rdata_o = apb_data_t'(shadow_q.shift);
    if (sel_shift_active) rdata_o = apb_data_t'(active_q.shift);
    if (sel_addr) rdata_o = pointer_word(pointer_q);
    if (sel_status) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        rdata_o[g] = walk_swap_requested_i[g] || swap_q[g];
        rdata_o[NUM_GROUPS+g] = walk_state_i[g].swap_pending;
        rdata_o[2*NUM_GROUPS+g] = walk_state_i[g].active_bank;
        rdata_o[3*NUM_GROUPS+g] = walk_state_i[g].active_valid;
      end
    end
    for (int unsigned k = 0; k < CHANNEL_MASK_WORDS; k++) begin
      for (int unsigned h = 0; h < GROUPS_PER_WORD; h++) begin
        if (sel_loaded && word_index == 2'(k)) begin
          rdata_o[h*GROUP_CHANNELS+:GROUP_CHANNELS] = walk_state_i[k*GROUPS_PER_WORD+h].loaded;
        end
      end
    end
  end

  // Update shadow and active configuration; a copy takes the shadow before a same-cycle write
  always_comb begin
    shadow_d = shadow_q;
    if (write_i && sel_shift) shadow_d.shift = shift_written;
    if (chan_write_i) shadow_d.enable[chan_index_i] = chan_walk_i;
    active_d = copy_i ? shadow_q : active_q;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(config_t)),
      .RESET_VALUE(CONFIG_RESET)
  ) u_shadow (
      .clk_i,
      .rst_ni,
      .d_i       (shadow_d),
      .q_o       (shadow_q),
      .mismatch_o(shadow_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(config_t)),
      .RESET_VALUE(CONFIG_RESET)
  ) u_active (
      .clk_i,
      .rst_ni,
      .d_i       (active_d),
      .q_o       (active_q),
      .mismatch_o(active_mismatch)
  );

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_cfg
    assign walk_cfg_o[g] = '{
            shift: active_q.shift,
            enable: active_q.enable[g*GROUP_CHANNELS+:GROUP_CHANNELS]
        };
  end

  // Send swap requests one edge after the write, so a write taken at the edge of a
  // begin-of-spill misses that begin-of-spill, as a shadow write misses its copy
  assign swap_d = (write_i && sel_swap) ? swap_written : '0;

  rbt_tmr_reg #(
      .WIDTH(NUM_GROUPS),
      .RESET_VALUE('0)
  ) u_swap (
      .clk_i,
      .rst_ni,
      .d_i       (swap_d),
      .q_o       (swap_q),
      .mismatch_o(swap_mismatch)
  );

  // Step the pointer over segment and channel; the bank stays
  always_comb begin
    pointer_next = pointer_q;
    {pointer_next.channel, pointer_next.segment} = {pointer_q.channel, pointer_q.segment} + 1'b1;
  end

  // Window access: issue in the setup phase, wait for the group, answer from flops. A write
  // with a partial strobe over the entry reads it first and writes the merged value. An access
  // whose setup phase fell in a core reset issues in its first cycle after the reset.
  assign issue = psel_i && sel_data && transfer_q.state == DATA_IDLE;
  assign answer = walk_answer_i[transfer_q.group];
  assign entry_merged = {
    pstrb_i[2] ? pwdata_i[21:16] : answer.rdata[21:16],
    pstrb_i[1] ? pwdata_i[15:8] : answer.rdata[15:8],
    pstrb_i[0] ? pwdata_i[7:0] : answer.rdata[7:0]
  };

  always_comb begin
    transfer_d = transfer_q;
    transfer_d.access.valid = 1'b0;
    case (transfer_q.state)
      DATA_IDLE: begin
        if (issue) begin
          transfer_d.state = DATA_WAIT;
          transfer_d.merge = pwrite_i && pstrb_i[2:0] != 3'b111;
          transfer_d.waited = '0;
          transfer_d.group = group_t'(pointer_q.channel >> SLICE_W);
          transfer_d.access = '{
              valid: 1'b1,
              write: pwrite_i && pstrb_i[2:0] == 3'b111,
              bank: pointer_q.bank,
              slice: slice_t'(pointer_q.channel),
              segment: pointer_q.segment,
              wdata: walk_entry_t'(pwdata_i[WALK_ENTRY_W-1:0])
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
          transfer_d.access.wdata = entry_merged;
        end else if (answer.done) begin
          transfer_d.state = DATA_DONE;
          transfer_d.answer_error = answer.error;
          transfer_d.answer_rdata = answer.rdata;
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
    pointer_d = pointer_q;
    if (write_i && sel_addr) pointer_d = pointer_fields(merged);
    if (step) pointer_d = pointer_next;
  end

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
      walk_access_o[g] = transfer_q.access;
      walk_access_o[g].valid = transfer_q.access.valid && transfer_q.group == group_t'(g);
      answer_done[g] = walk_answer_i[g].done;
    end
  end

  // Put the losses of a channel on two lanes. A walk loss that meets a queue and a ring loss
  // of its channel waits for a free lane, because the monitor adds at most two a cycle. The
  // waiting losses are kept through CTRL.CLEAR_COUNTERS, as they show after it.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      loss_total[c] = loss_total_t'(carry_q[c]) + loss_total_t'(queue_loss_i[c]) +
          loss_total_t'(ring_loss_i[c]) + loss_total_t'(walk_loss_i[c]);
      loss_first_o[c] = loss_total[c] >= loss_total_t'(1);
      loss_second_o[c] = loss_total[c] >= loss_total_t'(2);
      carry_d[c] = '0;
      loss_saturated[c] = loss_total[c] > loss_total_t'(CARRY_MAX + 2);
      if (loss_saturated[c]) begin
        carry_d[c] = carry_t'(CARRY_MAX);
      end else if (loss_total[c] > loss_total_t'(2)) begin
        carry_d[c] = carry_t'(loss_total[c] - loss_total_t'(2));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q     <= '0;
      walk_lost_q <= 1'b0;
    end else begin
      carry_q     <= carry_d;
      walk_lost_q <= |walk_loss_i;
    end
  end

  assign walk_lost_o = walk_lost_q;
  assign walk_swap_request_o = swap_q;
  assign chan_walk_shadow_o = shadow_q.enable;
  assign chan_walk_active_o = active_q.enable;
  assign ready_o = transfer_q.state != DATA_WAIT;
  assign answer_valid_o = transfer_q.state == DATA_DONE;
  assign answer_rdata_o = apb_data_t'(transfer_q.answer_rdata);
  assign answer_error_o = transfer_q.answer_error;
  assign tmr_error_o = shadow_mismatch || active_mismatch || pointer_mismatch || swap_mismatch ||
      transfer_mismatch;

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
  `RBT_ASSERT(
      ShadowShiftInRange,
      shadow_q.shift >= walk_shift_t'(WALK_SHIFT_MIN) && shadow_q.shift <= walk_shift_t'(WALK_SHIFT_MAX),
      clk_i, rst_ni)
  `RBT_ASSERT(LossesNeverSaturate, loss_saturated == '0, clk_i, rst_ni)
  `RBT_COVER(PartialWrite, transfer_q.state == DATA_WAIT && transfer_q.merge && answer.done, clk_i,
             rst_ni)
  `RBT_COVER(RefusedWrite, transfer_q.state == DATA_DONE && transfer_q.answer_error && pwrite_i,
             clk_i, rst_ni)
  `RBT_COVER(LossCarried, |carry_q, clk_i, rst_ni)

endmodule
