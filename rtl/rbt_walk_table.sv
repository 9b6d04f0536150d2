// Walk correction tables

`include "rbt_assert.svh"

module rbt_walk_table
  import rbt_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    // state of the hit keyed at select_coarse_i
    input  coarse_t                                   select_coarse_i,
    output logic         [        GROUP_CHANNELS-1:0] select_enable_o,
    output logic         [        GROUP_CHANNELS-1:0] select_valid_o,
    output logic                                      select_bank_o,
    output walk_shift_t                               select_shift_o,
    output logic                                      select_floor_o,
    output coarse_t                                   select_floor_time_o,
    input  coarse_t                                   watermark_i,
    // lookup port, entry in the cycle after the grant
    input  logic                                      lookup_valid_i,
    input  logic                                      lookup_bank_i,
    input  logic         [SLICE_W+WALK_SEGMENT_W-1:0] lookup_addr_i,
    output logic                                      lookup_gnt_o,
    output walk_entry_t                               entry_o,
    output logic                                      entry_uncorrectable_o,
    // configuration copies, begin-of-spill and swap request
    input  walk_cfg_t                                 walk_cfg_i,
    input  logic                                      cfg_copy_i,
    input  coarse_t                                   cfg_time_i,
    input  logic                                      bos_i,
    input  coarse_t                                   bos_time_i,
    input  logic                                      fold_i,
    input  logic                                      swap_request_i,
    // window accesses
    input  walk_access_t                              access_i,
    output walk_answer_t                              answer_o,
    // state and counter pulses
    output walk_state_t                               state_o,
    output logic                                      swap_requested_o,
    output logic                                      swap_o,
    output logic                                      fold_o,
    output logic         [                       1:0] ecc_corrected_o,
    output logic         [                       1:0] ecc_uncorrectable_o,
    output logic                                      tmr_error_o
);

  localparam int unsigned DEPTH = GROUP_CHANNELS * WALK_SEGMENTS;
  localparam int unsigned ADDR_W = SLICE_W + WALK_SEGMENT_W;
  localparam int unsigned CODE_W = WALK_ENTRY_W + secded_check_w(WALK_ENTRY_W);
  // The unit selects some cycles after calibration, so its changes lag calibration's by the
  // copies of those cycles. Calibration holds four.
  localparam int unsigned CHANGES = 8;
  localparam int unsigned CHANGE_COUNT_W = $clog2(CHANGES + 1);
  localparam walk_segment_t LAST_SEGMENT = walk_segment_t'(WALK_SEGMENTS - 1);
  localparam int unsigned WINDOW_WAIT = 4;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [CHANGE_COUNT_W-1:0] change_count_t;

  // configuration, bank and valid tables as the lookup uses them, and the armed floor
  typedef struct packed {
    walk_cfg_t                 cfg;
    logic                      bank;
    logic [GROUP_CHANNELS-1:0] valid;
    logic                      floor;
  } look_state_t;

  // a state that takes over for hits keyed at or after its time, and whether it is a
  // begin-of-spill, which also moves the floor to that time
  typedef struct packed {
    coarse_t     key_time;
    logic        spill;
    logic        passed;
    look_state_t state;
  } change_t;

  typedef struct packed {
    look_state_t               current;
    coarse_t                   floor_time;
    change_t [CHANGES-1:0]     pending;
    change_count_t             count;
    logic                      fix_cfg;
    logic                      merged;
    logic                      requested;
    logic [GROUP_CHANNELS-1:0] loaded;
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

  control_t                          control_d;
  control_t                          control_q;
  logic                              control_mismatch;
  apb_pending_t                      apb_d;
  apb_pending_t                      apb_q;
  logic                              apb_mismatch;
  writeback_t   [    WALK_BANKS-1:0] writeback_d;
  writeback_t   [    WALK_BANKS-1:0] writeback_q;
  writeback_t   [    WALK_BANKS-1:0] candidate;
  logic                              writeback_waits;
  logic                              writeback_mismatch;
  window_t                           window_d;
  window_t                           window_q;
  logic                              window_mismatch;
  look_t                             look_q;

  change_t      [       CHANGES-1:0] aged;
  logic                              floor_expired;
  logic                              newest_bank;
  logic         [GROUP_CHANNELS-1:0] newest_valid;
  logic                              in_flight;
  logic                              swap_now;
  logic                              fold;
  walk_shift_t                       shift_in_range;

  logic                              apb_refused;
  logic                              apb_go;
  logic                              apb_checked;
  logic         [    WALK_BANKS-1:0] lookup_read;
  logic         [    WALK_BANKS-1:0] apb_port;
  logic         [    WALK_BANKS-1:0] writeback_port;
  logic         [    WALK_BANKS-1:0] ram_req;
  logic         [    WALK_BANKS-1:0] ram_we;
  addr_t        [    WALK_BANKS-1:0] ram_addr;
  walk_entry_t  [    WALK_BANKS-1:0] ram_data;
  code_t        [    WALK_BANKS-1:0] ram_wdata;
  code_t        [    WALK_BANKS-1:0] ram_rdata;
  walk_entry_t  [    WALK_BANKS-1:0] decoded;
  logic         [    WALK_BANKS-1:0] decoded_corrected;
  logic         [    WALK_BANKS-1:0] decoded_uncorrectable;

  logic                              look_corrected;
  logic                              look_uncorrectable;
  logic                              window_corrected;
  logic                              window_uncorrectable;

  // Find the state the newest change leaves, and whether a swap still waits for the stream
  always_comb begin
    newest_bank  = control_q.current.bank;
    newest_valid = control_q.current.valid;
    in_flight    = 1'b0;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < control_q.count) begin
        newest_bank  = control_q.pending[i].state.bank;
        newest_valid = control_q.pending[i].state.valid;
        if (control_q.pending[i].state.bank != control_q.current.bank) in_flight = 1'b1;
      end
    end
  end

  // Swap at a begin-of-spill once requested, unless the last swap is still in flight
  assign swap_now = bos_i && control_q.requested && !in_flight;

  // Hold the shift of a copy in its range
  always_comb begin
    shift_in_range = walk_cfg_i.shift;
    if (walk_cfg_i.shift < walk_shift_t'(WALK_SHIFT_MIN)) begin
      shift_in_range = walk_shift_t'(WALK_SHIFT_MIN);
    end else if (walk_cfg_i.shift > walk_shift_t'(WALK_SHIFT_MAX)) begin
      shift_in_range = walk_shift_t'(WALK_SHIFT_MAX);
    end
  end

  // Mark the changes and the floor that the watermark has passed
  always_comb begin
    for (int i = 0; i < CHANGES; i++) begin
      aged[i] = control_q.pending[i];
      if (!time_before(watermark_i, control_q.pending[i].key_time)) aged[i].passed = 1'b1;
    end
  end

  assign floor_expired = !time_before(watermark_i, control_q.floor_time + coarse_t'(WALK_REACH));

  // Advance the changes, the configuration of the last copy, the floor and the loaded tables
  always_comb begin
    change_count_t retire;
    change_count_t newest_index;
    change_t       change;
    change_t       kept;
    logic          merge;
    logic          spill_retired;

    control_d = control_q;
    kept = '0;
    newest_index = '0;

    // Retire the changes that the watermark passed in an earlier cycle, or every change in a
    // flush. The watermark compare is kept apart from the retirement to split the path.
    retire = '0;
    spill_retired = 1'b0;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) == retire && change_count_t'(i) < control_q.count &&
          (flush_i || control_q.pending[i].passed)) begin
        retire = retire + change_count_t'(1);
      end
    end
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < retire) begin
        control_d.current = control_q.pending[i].state;
        if (control_q.pending[i].spill) begin
          control_d.floor_time = control_q.pending[i].key_time;
          spill_retired = 1'b1;
        end
      end
    end
    for (int i = 0; i < CHANGES; i++) begin
      control_d.pending[i] = '0;
      for (int k = 0; k < CHANGES; k++) begin
        if (change_count_t'(k) == change_count_t'(i) + retire) begin
          control_d.pending[i] = aged[k];
        end
      end
    end
    control_d.count = control_q.count - retire;

    // Disarm the floor once no later hit can reach back past it, and in a flush. A floor that
    // moves in this cycle is checked in the next.
    if (flush_i || (floor_expired && !spill_retired)) begin
      control_d.current.floor = 1'b0;
    end

    // Drop the change that calibration folded into the one after it. Calibration told of the
    // fold one cycle after the copy, so it is the change before the newest. A folded
    // begin-of-spill sets no floor, so the kept change arms the floor only as the state before
    // the folded one did, unless it is a begin-of-spill itself. A copy that found this queue
    // full has already been merged in the same way.
    if (fold_i && !control_q.merged && control_d.count >= change_count_t'(2)) begin
      for (int i = 0; i < CHANGES - 1; i++) begin
        if (change_count_t'(i) + change_count_t'(2) == control_d.count) begin
          kept = control_d.pending[i+1];
          if (!kept.spill) begin
            kept.state.floor = control_d.current.floor;
            for (int k = 0; k < CHANGES; k++) begin
              if (k < i) kept.state.floor = control_d.pending[k].state.floor;
            end
          end
          control_d.pending[i]   = kept;
          control_d.pending[i+1] = '0;
        end
      end
      control_d.count = control_d.count - change_count_t'(1);
    end

    // Take the copy's configuration one cycle after the copy, when the active registers show it
    if (control_q.fix_cfg) begin
      if (control_d.count == '0) begin
        control_d.current.cfg.enable = walk_cfg_i.enable;
        control_d.current.cfg.shift  = shift_in_range;
      end else begin
        newest_index = control_d.count - change_count_t'(1);
        for (int i = 0; i < CHANGES; i++) begin
          if (change_count_t'(i) == newest_index) begin
            control_d.pending[i].state.cfg.enable = walk_cfg_i.enable;
            control_d.pending[i].state.cfg.shift  = shift_in_range;
          end
        end
      end
    end
    control_d.fix_cfg = cfg_copy_i;

    // Queue a change at every copy. A full queue merges it into its last entry as calibration's
    // fold does. Calibration is then full at the same copy as long as this unit's stream lags
    // calibration's by less than the 32 ticks a copy waits at least; MergeMatchesFold checks it.
    change.key_time = bos_i ? bos_time_i : cfg_time_i;
    change.spill = bos_i;
    change.passed = 1'b0;
    change.state = control_d.current;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < control_d.count) change.state = control_d.pending[i].state;
    end
    if (bos_i) change.state.floor = 1'b1;
    if (swap_now) begin
      change.state.bank  = !change.state.bank;
      change.state.valid = control_q.loaded;
    end
    merge = control_d.count == change_count_t'(CHANGES);
    fold = (cfg_copy_i || bos_i) && merge;
    control_d.merged = fold;
    if (merge && !change.spill) change.state.floor = control_d.pending[CHANGES-2].state.floor;
    if (cfg_copy_i || bos_i) begin
      for (int i = 0; i < CHANGES; i++) begin
        if ((merge && i == CHANGES - 1) || (!merge && change_count_t'(i) == control_d.count)) begin
          control_d.pending[i] = change;
        end
      end
      if (!merge) control_d.count = control_d.count + change_count_t'(1);
    end

    // Record swap requests and loaded tables
    if (swap_request_i) control_d.requested = 1'b1;
    if (apb_port[apb_q.bank] && apb_q.write && apb_q.segment == LAST_SEGMENT) begin
      control_d.loaded[apb_q.slice] = 1'b1;
    end
    if (swap_now) begin
      control_d.requested = 1'b0;
      control_d.loaded    = '0;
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

  // Pick the state of the hit by its key, and the floor of the last begin-of-spill before it
  always_comb begin
    look_state_t selected;
    coarse_t     floor_time;
    selected   = control_q.current;
    floor_time = control_q.floor_time;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < control_q.count && !time_before(
              select_coarse_i, control_q.pending[i].key_time
          )) begin
        selected = control_q.pending[i].state;
        if (control_q.pending[i].spill) floor_time = control_q.pending[i].key_time;
      end
    end
    select_enable_o     = selected.cfg.enable;
    select_valid_o      = selected.valid;
    select_bank_o       = selected.bank;
    select_shift_o      = selected.cfg.shift;
    select_floor_o      = selected.floor;
    select_floor_time_o = floor_time;
  end

  // Grant the bank ports to write-backs, then the window, then lookups. A window write waits
  // for a lookup of its bank, because that hit was keyed before the swap.
  assign apb_refused = apb_q.valid && apb_q.write &&
      (apb_q.bank == newest_bank || in_flight || control_q.requested || swap_now ||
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
    `RBT_ASSERT(WritesToIdleBank, apb_port[b] && apb_q.write |-> newest_bank != 1'(b) && !in_flight,
                clk_i, rst_ni)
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
  assign apb_checked = (apb_q.bank == control_q.current.bank &&
                        control_q.current.valid[apb_q.slice]) ||
      (apb_q.bank == newest_bank && newest_valid[apb_q.slice]) ||
      (apb_q.bank != newest_bank && control_q.loaded[apb_q.slice]);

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
          active_bank: newest_bank,
          active_valid: |newest_valid,
          swap_pending: in_flight
      };
  assign swap_requested_o = control_q.requested;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_o              <= 1'b0;
      fold_o              <= 1'b0;
      ecc_corrected_o     <= '0;
      ecc_uncorrectable_o <= '0;
      tmr_error_o         <= 1'b0;
    end else begin
      swap_o <= swap_now;
      fold_o <= control_q.merged && !fold_i;
      ecc_corrected_o <= 2'(look_corrected) + 2'(window_corrected);
      ecc_uncorrectable_o <= 2'(look_uncorrectable) + 2'(window_uncorrectable);
      tmr_error_o <= control_mismatch || apb_mismatch || writeback_mismatch || window_mismatch;
    end
  end

  `RBT_ASSERT(ChangesInOrder, control_q.count > change_count_t'(1) |-> !time_before(
                              control_q.pending[1].key_time, control_q.pending[0].key_time), clk_i,
              rst_ni)
  `RBT_ASSERT(ChangeCountInRange, control_q.count <= change_count_t'(CHANGES), clk_i, rst_ni)
  `RBT_ASSERT(
      ShiftInRange,
      control_q.fix_cfg |-> walk_cfg_i.shift >= walk_shift_t'(WALK_SHIFT_MIN) && walk_cfg_i.shift <= walk_shift_t'(WALK_SHIFT_MAX),
      clk_i, rst_ni)
  `RBT_ASSERT(
      FoldHasChanges,
      fold_i |-> control_q.count >= change_count_t'(2) || (control_q.count == change_count_t'(1) && (cfg_copy_i || bos_i)),
      clk_i, rst_ni)
  `RBT_ASSERT(MergeMatchesFold, control_q.merged |-> fold_i, clk_i, rst_ni)
  `RBT_ASSERT(WindowAnsweredSoon, apb_q.valid |-> ##[0:WINDOW_WAIT] !apb_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(LookupNotDuringWriteBack,
              lookup_read[lookup_bank_i] |-> !writeback_port[lookup_bank_i], clk_i, rst_ni)
  `RBT_COVER(SwapTaken, swap_now, clk_i, rst_ni)
  `RBT_COVER(SwapPending, in_flight, clk_i, rst_ni)
  `RBT_COVER(WindowWriteRefused, apb_refused, clk_i, rst_ni)
  `RBT_COVER(SwapWaitsForStream, in_flight && bos_i && control_q.requested, clk_i, rst_ni)
  `RBT_COVER(CalibrationFolded, fold_i, clk_i, rst_ni)
  `RBT_COVER(FullQueueMerged, fold, clk_i, rst_ni)
  `RBT_COVER(WriteBackDone, |writeback_port, clk_i, rst_ni)
  `RBT_COVER(LookupWaits, lookup_valid_i && !lookup_gnt_o, clk_i, rst_ni)
  `RBT_COVER(FloorUsed,
             select_floor_o && select_coarse_i - select_floor_time_o < coarse_t'(WALK_REACH),
             clk_i, rst_ni)

endmodule
