// Walk correction tables

`include "rbt_assert.svh"

module rbt_walk_table
  import rbt_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    // walk bank that the hit being looked up and every later one use, unless a swap is newer
    input  logic                                      settled_bank_i,
    // lookup port, entry in the cycle after the grant
    input  logic                                      lookup_valid_i,
    input  logic                                      lookup_bank_i,
    input  logic         [SLICE_W+WALK_SEGMENT_W-1:0] lookup_addr_i,
    output logic                                      lookup_gnt_o,
    output walk_entry_t                               entry_o,
    output logic                                      entry_uncorrectable_o,
    // newest bank and valid tables of calibration's copies, swap request and swap
    input  logic         [        GROUP_CHANNELS-1:0] newest_valid_i,
    input  logic                                      newest_bank_i,
    input  logic                                      swap_request_i,
    output logic                                      swap_ready_o,
    input  logic                                      swap_i,
    output logic         [        GROUP_CHANNELS-1:0] loaded_o,
    // window accesses
    input  walk_access_t                              access_i,
    output walk_answer_t                              answer_o,
    // state and counter pulses
    output walk_state_t                               state_o,
    output logic                                      swap_requested_o,
    output logic                                      swap_o,
    output logic         [                       1:0] ecc_corrected_o,
    output logic         [                       1:0] ecc_uncorrectable_o,
    output logic                                      tmr_error_o
);

  localparam int unsigned DEPTH = GROUP_CHANNELS * WALK_SEGMENTS;
  localparam int unsigned ADDR_W = SLICE_W + WALK_SEGMENT_W;
  localparam int unsigned CODE_W = WALK_ENTRY_W + secded_check_w(WALK_ENTRY_W);
  localparam walk_segment_t LAST_SEGMENT = walk_segment_t'(WALK_SEGMENTS - 1);
  localparam int unsigned WINDOW_WAIT = 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CODE_W-1:0] code_t;

  // swap request, tables loaded since the last swap, and the valid tables of the bank that
  // the last swap retired
  typedef struct packed {
    logic                      requested;
    logic [GROUP_CHANNELS-1:0] loaded;
    logic [GROUP_CHANNELS-1:0] retired_valid;
  } control_t;

  typedef struct packed {
    logic          valid;
    logic          write;
    logic          bank;
    slice_t        slice;
    walk_segment_t segment;
    walk_entry_t   wdata;
  } apb_pending_t;

  typedef struct packed {
    logic        valid;
    addr_t       addr;
    walk_entry_t data;
  } writeback_t;

  // window read in flight and the answer to the access
  typedef struct packed {
    logic        read;
    logic        bank;
    addr_t       addr;
    logic        checked;
    logic        done;
    logic        error;
    walk_entry_t rdata;
  } window_t;

  // lookup read in flight
  typedef struct packed {
    logic  valid;
    logic  bank;
    addr_t addr;
  } look_t;

  control_t                      control_d;
  control_t                      control_q;
  logic                          control_mismatch;
  apb_pending_t                  apb_d;
  apb_pending_t                  apb_q;
  logic                          apb_mismatch;
  writeback_t   [WALK_BANKS-1:0] writeback_d;
  writeback_t   [WALK_BANKS-1:0] writeback_q;
  writeback_t   [WALK_BANKS-1:0] candidate;
  logic                          writeback_waits;
  logic                          writeback_mismatch;
  window_t                       window_d;
  window_t                       window_q;
  logic                          window_mismatch;
  look_t                         look_q;

  logic                          in_flight;

  logic                          apb_refused;
  logic                          apb_go;
  logic                          apb_checked;
  logic         [WALK_BANKS-1:0] lookup_read;
  logic         [WALK_BANKS-1:0] apb_port;
  logic         [WALK_BANKS-1:0] writeback_port;
  logic         [WALK_BANKS-1:0] ram_req;
  logic         [WALK_BANKS-1:0] ram_we;
  addr_t        [WALK_BANKS-1:0] ram_addr;
  walk_entry_t  [WALK_BANKS-1:0] ram_data;
  code_t        [WALK_BANKS-1:0] ram_wdata;
  code_t        [WALK_BANKS-1:0] ram_rdata;
  walk_entry_t  [WALK_BANKS-1:0] decoded;
  logic         [WALK_BANKS-1:0] decoded_corrected;
  logic         [WALK_BANKS-1:0] decoded_uncorrectable;

  logic                          look_corrected;
  logic                          look_uncorrectable;
  logic                          window_corrected;
  logic                          window_uncorrectable;

  // A swap is in flight until the hits keyed before it have been looked up
  assign in_flight = newest_bank_i != settled_bank_i;
  assign swap_ready_o = control_q.requested && !in_flight;

  // Record swap requests and loaded tables
  always_comb begin
    control_d = control_q;
    if (swap_request_i) control_d.requested = 1'b1;
    if (apb_port[apb_q.bank] && apb_q.write && apb_q.segment == LAST_SEGMENT) begin
      control_d.loaded[apb_q.slice] = 1'b1;
    end
    if (swap_i) begin
      control_d.requested     = 1'b0;
      control_d.loaded        = '0;
      control_d.retired_valid = newest_valid_i;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (control_d),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Grant the bank ports to write-backs, then the window, then lookups. A window write waits
  // for a lookup of its bank, because that hit was keyed before the swap.
  assign apb_refused = apb_q.valid && apb_q.write &&
      (apb_q.bank == newest_bank_i || in_flight || control_q.requested || swap_i ||
       writeback_waits);
  assign apb_go = apb_q.valid && !apb_refused && !writeback_q[apb_q.bank].valid &&
      !(apb_q.write && lookup_valid_i && lookup_bank_i == apb_q.bank);
  assign lookup_gnt_o = !writeback_q[lookup_bank_i].valid && !(apb_go && apb_q.bank == lookup_bank_i);

  for (genvar b = 0; b < WALK_BANKS; b++) begin : g_bank
    assign writeback_port[b] = writeback_q[b].valid;
    assign apb_port[b] = apb_go && apb_q.bank == 1'(b);
    assign lookup_read[b] = lookup_valid_i && lookup_gnt_o && lookup_bank_i == 1'(b);

    assign ram_req[b] = lookup_read[b] || apb_port[b] || writeback_port[b];
    assign ram_we[b] = (apb_port[b] && apb_q.write) || writeback_port[b];

    always_comb begin
      if (writeback_port[b]) begin
        ram_addr[b] = writeback_q[b].addr;
        ram_data[b] = writeback_q[b].data;
      end else if (apb_port[b]) begin
        ram_addr[b] = {apb_q.slice, apb_q.segment};
        ram_data[b] = apb_q.wdata;
      end else begin
        ram_addr[b] = lookup_addr_i;
        ram_data[b] = apb_q.wdata;
      end
    end

    rbt_secded_enc #(
        .DATA_W(WALK_ENTRY_W)
    ) u_enc (
        .data_i(ram_data[b]),
        .code_o(ram_wdata[b])
    );

    rbt_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[b]),
        .we_i   (ram_we[b]),
        .addr_i (ram_addr[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );

    rbt_secded_dec #(
        .DATA_W(WALK_ENTRY_W)
    ) u_dec (
        .code_i         (ram_rdata[b]),
        .data_o         (decoded[b]),
        .corrected_o    (decoded_corrected[b]),
        .uncorrectable_o(decoded_uncorrectable[b])
    );

    `RBT_ASSERT(OnePortUser, $onehot0({lookup_read[b], apb_port[b], writeback_port[b]}), clk_i,
                rst_ni)
    `RBT_ASSERT(WritesToIdleBank,
                apb_port[b] && apb_q.write |-> newest_bank_i != 1'(b) && !in_flight, clk_i, rst_ni)
  end

  // Register the lookup read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= '0;
    end else begin
      look_q <= '{
          valid: lookup_valid_i && lookup_gnt_o && !flush_i,
          bank: lookup_bank_i,
          addr: lookup_addr_i
      };
    end
  end

  assign entry_o = decoded[look_q.bank];
  assign look_corrected = look_q.valid && decoded_corrected[look_q.bank];
  assign look_uncorrectable = look_q.valid && decoded_uncorrectable[look_q.bank];
  assign entry_uncorrectable_o = look_uncorrectable;

  // Hold one window access until its bank is free
  always_comb begin
    apb_d = apb_q;
    if (access_i.valid) begin
      apb_d = '{
          valid: 1'b1,
          write: access_i.write,
          bank: access_i.bank,
          slice: access_i.slice,
          segment: access_i.segment,
          wdata: access_i.wdata
      };
    end else if (apb_refused || apb_go) begin
      apb_d.valid = 1'b0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(apb_pending_t))
  ) u_apb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (apb_d),
      .q_o       (apb_q),
      .mismatch_o(apb_mismatch)
  );

  // Count errors of a window read only where the table has been written
  assign apb_checked = (apb_q.bank == newest_bank_i && newest_valid_i[apb_q.slice]) ||
      (apb_q.bank != newest_bank_i && (control_q.loaded[apb_q.slice] ||
                                       (in_flight && control_q.retired_valid[apb_q.slice])));

  // Read the entry, then answer
  assign window_d = '{
          read: apb_go && !apb_q.write,
          bank: apb_q.bank,
          addr: {apb_q.slice, apb_q.segment},
          checked: apb_checked,
          done: apb_refused || (apb_go && apb_q.write) || window_q.read,
          error: apb_refused,
          rdata: window_q.read ? decoded[window_q.bank] : '0
      };

  rbt_tmr_reg #(
      .WIDTH($bits(window_t))
  ) u_window (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (window_d),
      .q_o       (window_q),
      .mismatch_o(window_mismatch)
  );

  assign window_corrected = window_q.read && window_q.checked && decoded_corrected[window_q.bank];
  assign window_uncorrectable = window_q.read && window_q.checked &&
      decoded_uncorrectable[window_q.bank];

  // Hold the corrected entry of a read for the bank it came from. A held entry is written in
  // the next cycle, so one place per bank is enough, and an entry being written now is not
  // held again.
  always_comb begin
    for (int b = 0; b < WALK_BANKS; b++) begin
      candidate[b] = '0;
      if (look_corrected && look_q.bank == 1'(b)) begin
        candidate[b] = '{valid: 1'b1, addr: look_q.addr, data: decoded[b]};
      end else if (window_corrected && window_q.bank == 1'(b)) begin
        candidate[b] = '{valid: 1'b1, addr: window_q.addr, data: decoded[b]};
      end
      writeback_d[b] = candidate[b];
      if (writeback_q[b].valid && writeback_q[b].addr == candidate[b].addr) begin
        writeback_d[b].valid = 1'b0;
      end
    end
  end

  // Refuse a window write to an entry with a write-back under way, so the two never meet
  assign writeback_waits =
      (writeback_q[apb_q.bank].valid &&
       writeback_q[apb_q.bank].addr == {apb_q.slice, apb_q.segment}) ||
      (candidate[apb_q.bank].valid && candidate[apb_q.bank].addr == {apb_q.slice, apb_q.segment});

  rbt_tmr_reg #(
      .WIDTH($bits(writeback_d))
  ) u_writeback (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (writeback_d),
      .q_o       (writeback_q),
      .mismatch_o(writeback_mismatch)
  );

  // Drive answers, state and counter pulses
  assign answer_o = '{done: window_q.done, error: window_q.error, rdata: window_q.rdata};
  assign state_o = '{
          loaded: control_q.loaded,
          active_bank: newest_bank_i,
          active_valid: |newest_valid_i,
          swap_pending: in_flight
      };
  assign swap_requested_o = control_q.requested;
  assign loaded_o = control_q.loaded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_o              <= 1'b0;
      ecc_corrected_o     <= '0;
      ecc_uncorrectable_o <= '0;
      tmr_error_o         <= 1'b0;
    end else begin
      swap_o <= swap_i;
      ecc_corrected_o <= 2'(look_corrected) + 2'(window_corrected);
      ecc_uncorrectable_o <= 2'(look_uncorrectable) + 2'(window_uncorrectable);
      tmr_error_o <= control_mismatch || apb_mismatch || writeback_mismatch || window_mismatch;
    end
  end

  `RBT_ASSERT(SwapOnlyWhenReady, swap_i |-> swap_ready_o, clk_i, rst_ni)
  `RBT_ASSERT(WindowAnsweredSoon, apb_q.valid |-> ##[0:WINDOW_WAIT] !apb_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(LookupNotDuringWriteBack,
              lookup_read[lookup_bank_i] |-> !writeback_port[lookup_bank_i], clk_i, rst_ni)
  `RBT_COVER(SwapTaken, swap_i, clk_i, rst_ni)
  `RBT_COVER(SwapPending, in_flight, clk_i, rst_ni)
  `RBT_COVER(WindowWriteRefused, apb_refused, clk_i, rst_ni)
  `RBT_COVER(SwapWaitsForStream, in_flight && control_q.requested, clk_i, rst_ni)
  `RBT_COVER(WriteBackDone, |writeback_port, clk_i, rst_ni)
  `RBT_COVER(LookupWaits, lookup_valid_i && !lookup_gnt_o, clk_i, rst_ni)

endmodule
