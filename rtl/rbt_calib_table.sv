// Calibration correction tables

`include "rbt_assert.svh"

module rbt_calib_table
  import rbt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    // lookup of the hit taken this cycle
    input  logic                              look_valid_i,
    input  coarse_t                           look_coarse_i,
    input  slice_t                            look_slice_i,
    input  pos_t                              look_lead_pos_i,
    input  pos_t                              look_trail_pos_i,
    input  logic                              look_paired_i,
    input  coarse_t                           watermark_i,
    output logic                              busy_o,
    output fine_t                             lead_fine_o,
    output fine_t                             trail_fine_o,
    // configuration copies and begin-of-spill
    input  logic                              calib_enable_i,
    input  logic                              cfg_copy_i,
    input  coarse_t                           cfg_time_i,
    input  logic                              bos_i,
    input  coarse_t                           bos_time_i,
    input  logic         [GROUP_CHANNELS-1:0] chan_enable_i,
    input  logic         [GROUP_CHANNELS-1:0] start_i,
    // walk table copies: selection of the looked-up hit, settled and newest state, swaps
    input  walk_cfg_t                         walk_cfg_i,
    input  logic                              walk_swap_ready_i,
    input  logic         [GROUP_CHANNELS-1:0] walk_loaded_i,
    output walk_select_t                      walk_select_o,
    output logic                              walk_settled_o,
    output logic                              walk_bank_o,
    output logic         [GROUP_CHANNELS-1:0] walk_valid_o,
    output logic                              walk_swap_now_o,
    // bin-center engine
    input  logic                              engine_wr_valid_i,
    input  slice_t                            engine_slice_i,
    input  pos_t                              engine_wr_bin_i,
    input  fine_t                             engine_wr_center_i,
    input  logic                              engine_done_i,
    output logic                              hold_o,
    output logic                              swap_now_o,
    // window accesses
    input  logic                              apb_valid_i,
    input  logic                              apb_write_i,
    input  logic                              apb_bank_i,
    input  slice_t                            apb_slice_i,
    input  pos_t                              apb_bin_i,
    input  fine_t                             apb_wdata_i,
    output logic                              apb_done_o,
    output logic                              apb_error_o,
    output fine_t                             apb_rdata_o,
    // state and counter pulses
    output logic         [GROUP_CHANNELS-1:0] done_o,
    output logic                              active_bank_o,
    output logic                              active_valid_o,
    output logic                              swap_pending_o,
    output logic                              swap_o,
    output logic                              fold_o,
    output logic         [               1:0] ecc_corrected_o,
    output logic         [               1:0] ecc_uncorrectable_o,
    output logic                              tmr_error_o
);

  localparam int unsigned BINS = 1 << POS_W;
  localparam int unsigned DEPTH = GROUP_CHANNELS * BINS;
  localparam int unsigned ADDR_W = SLICE_W + POS_W;
  localparam int unsigned CODE_W = FINE_W + secded_check_w(FINE_W);
  localparam int unsigned CHANGES = 4;
  localparam int unsigned CHANGE_COUNT_W = $clog2(CHANGES + 1);
  localparam pos_t LAST_BIN = pos_t'(BINS - 1);
  // Pending write-backs stop new lookups. One paired hit and the trail of the hit before it
  // can find two errors before the first is written, so two are held. A write-back can still
  // wait behind the trail read of the last hit taken and the other write-back, or, in the
  // inactive bank, behind two engine writes.
  localparam int unsigned WRITEBACKS = 2;
  localparam int unsigned WRITEBACK_WAIT = 4;
  localparam int unsigned WINDOW_WAIT = 6;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [CHANGE_COUNT_W-1:0] change_count_t;

  // enable, active bank and the valid tables in it, as the lookup uses them
  typedef struct packed {
    logic                      enable;
    logic                      bank;
    logic [GROUP_CHANNELS-1:0] valid;
  } look_state_t;

  // walk configuration, bank and valid tables, and the armed begin-of-spill clamp
  typedef struct packed {
    walk_cfg_t                 cfg;
    logic                      bank;
    logic [GROUP_CHANNELS-1:0] valid;
    logic                      floor;
  } walk_look_t;

  // a state that takes over for hits keyed at or after its time, and whether it is a
  // begin-of-spill, which also moves the clamp to that time
  typedef struct packed {
    coarse_t     key_time;
    logic        spill;
    look_state_t state;
    walk_look_t  walk;
  } change_t;

  typedef struct packed {
    look_state_t               current;
    walk_look_t                walk;
    coarse_t                   floor_time;
    change_t [CHANGES-1:0]     pending;
    change_count_t             count;
    logic                      fix_enable;
    logic [GROUP_CHANNELS-1:0] done;
  } control_t;

  // The next control state after one number of retired changes, and whether a change folded
  typedef struct packed {
    control_t control;
    logic     fold;
  } control_next_t;

  typedef struct packed {
    logic   valid;
    logic   write;
    logic   bank;
    slice_t slice;
    pos_t   bin;
    fine_t  wdata;
  } apb_pending_t;

  typedef struct packed {
    logic  valid;
    logic  bank;
    addr_t addr;
    fine_t data;
  } writeback_t;

  // The write-back queue after one pattern of grants, and whether a lookup's candidate found no
  // place
  typedef struct packed {
    writeback_t [WRITEBACKS-1:0] entries;
    logic                        dropped;
  } writeback_next_t;

  // window read in flight and the answer to the access
  typedef struct packed {
    logic  read;
    logic  bank;
    addr_t addr;
    logic  checked;
    logic  done;
    logic  error;
    fine_t rdata;
  } window_t;

  typedef struct packed {
    logic   valid;
    logic   calibrated;
    logic   bank;
    slice_t slice;
    pos_t   lead_pos;
    pos_t   trail_pos;
    logic   paired;
  } lead_stage_t;

  typedef struct packed {
    logic   valid;
    logic   calibrated;
    logic   bank;
    slice_t slice;
    pos_t   trail_pos;
    fine_t  lead_fine;
  } trail_stage_t;

  control_t                             control_d;
  control_t                             control_q;
  logic                                 control_mismatch;
  apb_pending_t                         apb_d;
  apb_pending_t                         apb_q;
  logic                                 apb_mismatch;
  writeback_t      [    WRITEBACKS-1:0] writeback_d;
  writeback_next_t [ 2**WRITEBACKS-1:0] writeback_option;
  writeback_t      [    WRITEBACKS-1:0] writeback_q;
  logic                                 writeback_mismatch;
  window_t                              window_d;
  window_t                              window_q;
  logic                                 window_mismatch;

  // The newest enable only matters to the lookup, through the changes
  /* verilator lint_off UNUSEDSIGNAL */
  look_state_t                          newest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 in_flight;
  logic            [GROUP_CHANNELS-1:0] done_left;
  logic                                 swap_now;
  look_state_t                          selected;
  logic                                 calibrated;
  logic                                 newest_walk_bank;
  logic            [GROUP_CHANNELS-1:0] newest_walk_valid;
  logic                                 walk_swap_now;
  walk_shift_t                          shift_in_range;
  logic                                 floor_expired;
  walk_look_t                           selected_walk;
  coarse_t                              selected_floor_time;

  lead_stage_t                          lead_q;
  trail_stage_t                         trail_q;
  fine_t                                out_lead_q;
  fine_t                                out_trail_q;
  logic                                 trail_read_due;

  logic            [               1:0] lead_read;
  logic            [               1:0] trail_read;
  logic            [               1:0] lookup_read;
  logic            [               1:0] engine_write;
  logic            [               1:0] apb_port;
  logic            [               1:0] writeback_port;
  logic            [    WRITEBACKS-1:0] writeback_go;
  logic            [    WRITEBACKS-1:0] writeback_pending;
  logic                                 apb_refused;
  logic                                 apb_go;
  logic            [               1:0] ram_req;
  logic            [               1:0] ram_we;
  addr_t           [               1:0] ram_addr;
  fine_t           [               1:0] ram_data;
  code_t                                engine_code;
  code_t           [               1:0] ram_code;
  code_t           [               1:0] ram_wdata;
  code_t           [               1:0] ram_rdata;
  fine_t           [               1:0] decoded;
  logic            [               1:0] decoded_corrected;
  logic            [               1:0] decoded_uncorrectable;

  logic                                 apb_checked;

  fine_t                                lead_fine;
  fine_t                                trail_fine;
  logic                                 lead_corrected;
  logic                                 lead_uncorrectable;
  logic                                 trail_corrected;
  logic                                 trail_uncorrectable;
  logic                                 apb_corrected;
  logic                                 apb_uncorrectable;
  writeback_t                           lookup_candidate;
  writeback_t                           window_candidate;
  logic                                 lookup_dropped;
  logic                                 fold;
  change_count_t                        retire;
  control_next_t                        control_option        [CHANGES+1];

  // State the newest change leaves, and whether a swap still waits for the hit stream
  always_comb begin
    newest            = control_q.current;
    newest_walk_bank  = control_q.walk.bank;
    newest_walk_valid = control_q.walk.valid;
    in_flight         = 1'b0;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < control_q.count) begin
        newest            = control_q.pending[i].state;
        newest_walk_bank  = control_q.pending[i].walk.bank;
        newest_walk_valid = control_q.pending[i].walk.valid;
        if (control_q.pending[i].state.bank != control_q.current.bank) in_flight = 1'b1;
      end
    end
  end

  // Swap when some channel is complete and every enabled one is, a start this cycle first
  assign done_left = control_q.done & ~start_i;
  assign swap_now = bos_i && (|done_left) && ((done_left | ~chan_enable_i) == '1) && !in_flight;

  // Swap the walk banks when the walk unit asks, which it does only with no walk swap in flight
  assign walk_swap_now = bos_i && walk_swap_ready_i;

  // Hold the walk shift of a copy in its range
  always_comb begin
    shift_in_range = walk_cfg_i.shift;
    if (walk_cfg_i.shift < walk_shift_t'(WALK_SHIFT_MIN)) begin
      shift_in_range = walk_shift_t'(WALK_SHIFT_MIN);
    end else if (walk_cfg_i.shift > walk_shift_t'(WALK_SHIFT_MAX)) begin
      shift_in_range = walk_shift_t'(WALK_SHIFT_MAX);
    end
  end

  assign floor_expired = !time_before(watermark_i, control_q.floor_time + coarse_t'(WALK_REACH));

  // Retire the leading changes that the watermark has passed, or every change in a flush
  always_comb begin
    logic ahead;
    ahead  = 1'b1;
    retire = '0;
    for (int i = 0; i < CHANGES; i++) begin
      ahead = ahead && change_count_t'(i) < control_q.count &&
          (flush_i || !time_before(watermark_i, control_q.pending[i].key_time));
      if (ahead) retire = change_count_t'(i + 1);
    end
  end

  // Advance the changes, the configuration of the last copy, the clamp and the complete
  // channels. The watermark compares come last, so the next state is made for every number
  // of retired changes and the count only picks one.
  function automatic control_next_t control_next(change_count_t retired);
    control_next_t next;
    change_t       change;
    logic          merge;
    logic          spill_retired;
    control_t      state;

    state = control_q;

    spill_retired = 1'b0;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) + change_count_t'(1) == retired) begin
        state.current = control_q.pending[i].state;
        state.walk    = control_q.pending[i].walk;
      end
      if (change_count_t'(i) < retired && control_q.pending[i].spill) begin
        state.floor_time = control_q.pending[i].key_time;
        spill_retired = 1'b1;
      end
    end
    for (int i = 0; i < CHANGES; i++) begin
      state.pending[i] = '0;
      for (int k = 0; k < CHANGES; k++) begin
        if (change_count_t'(k) == change_count_t'(i) + retired) begin
          state.pending[i] = control_q.pending[k];
        end
      end
    end
    state.count = control_q.count - retired;

    // Disarm the clamp once no later hit can reach back past it, and in a flush. A clamp that
    // moves in this cycle is checked in the next, to keep one compare in the path.
    if (flush_i || (floor_expired && !spill_retired)) state.walk.floor = 1'b0;

    // The active configuration shows the copy's values one cycle after the copy
    if (control_q.fix_enable) begin
      if (state.count == '0) begin
        state.current.enable  = calib_enable_i;
        state.walk.cfg.enable = walk_cfg_i.enable;
        state.walk.cfg.shift  = shift_in_range;
      end else begin
        for (int i = 0; i < CHANGES; i++) begin
          if (change_count_t'(i) + change_count_t'(1) == state.count) begin
            state.pending[i].state.enable = calib_enable_i;
            state.pending[i].walk.cfg.enable = walk_cfg_i.enable;
            state.pending[i].walk.cfg.shift = shift_in_range;
          end
        end
      end
    end
    state.fix_enable = cfg_copy_i;

    // Queue a change at every copy. A full queue folds it into its last entry, which then
    // takes effect at the new change's time, and the fold is counted. A folded begin-of-spill
    // sets no clamp, so the clamp stays as the state before it had it, unless the new copy is
    // a begin-of-spill itself.
    change.key_time = bos_i ? bos_time_i : cfg_time_i;
    change.spill = bos_i;
    change.state = state.current;
    change.walk = state.walk;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < state.count) begin
        change.state = state.pending[i].state;
        change.walk  = state.pending[i].walk;
      end
    end
    if (swap_now) begin
      change.state.bank  = !change.state.bank;
      change.state.valid = done_left;
    end
    if (walk_swap_now) begin
      change.walk.bank  = !change.walk.bank;
      change.walk.valid = walk_loaded_i;
    end
    merge = state.count == change_count_t'(CHANGES);
    next.fold = (cfg_copy_i || bos_i) && merge;
    if (merge) change.walk.floor = state.pending[CHANGES-2].walk.floor;
    if (bos_i) change.walk.floor = 1'b1;
    if (cfg_copy_i || bos_i) begin
      for (int i = 0; i < CHANGES; i++) begin
        if ((merge && i == CHANGES - 1) || (!merge && change_count_t'(i) == state.count)) begin
          state.pending[i] = change;
        end
      end
      if (!merge) state.count = state.count + change_count_t'(1);
    end

    // Complete channels
    if (engine_done_i && !swap_now) begin
      state.done[engine_slice_i] = 1'b1;
    end
    if (apb_port[apb_q.bank] && apb_q.write && apb_q.bin == LAST_BIN) begin
      state.done[apb_q.slice] = 1'b1;
    end
    state.done = state.done & ~start_i;
    if (swap_now) begin
      state.done = '0;
    end
    next.control = state;
    return next;
  endfunction

  always_comb begin
    for (int r = 0; r <= CHANGES; r++) begin
      control_option[r] = control_next(change_count_t'(r));
    end
    control_d = control_option[0].control;
    fold = control_option[0].fold;
    for (int r = 1; r <= CHANGES; r++) begin
      if (retire == change_count_t'(r)) begin
        control_d = control_option[r].control;
        fold = control_option[r].fold;
      end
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

  // Pick the state of the hit by its key, and the clamp of the last begin-of-spill before it
  always_comb begin
    selected            = control_q.current;
    selected_walk       = control_q.walk;
    selected_floor_time = control_q.floor_time;
    for (int i = 0; i < CHANGES; i++) begin
      if (change_count_t'(i) < control_q.count && !time_before(
              look_coarse_i, control_q.pending[i].key_time
          )) begin
        selected      = control_q.pending[i].state;
        selected_walk = control_q.pending[i].walk;
        if (control_q.pending[i].spill) selected_floor_time = control_q.pending[i].key_time;
      end
    end
  end

  assign calibrated = selected.enable && selected.valid[look_slice_i];

  // The walk unit corrects the hit with the walk state of the same key
  assign walk_select_o = '{
          walk:
          look_valid_i
          &&
          look_paired_i
          &&
          selected_walk.cfg.enable[look_slice_i]
          &&
          selected_walk.valid[look_slice_i],
          bank: selected_walk.bank,
          shift: selected_walk.cfg.shift,
          floor: selected_walk.floor,
          floor_time: selected_floor_time
      };

  // Hits taken from now on use the settled walk bank or a newer one. A flush retires every
  // change at once.
  assign walk_settled_o = flush_i ? newest_walk_bank : control_q.walk.bank;
  assign walk_bank_o = newest_walk_bank;
  assign walk_valid_o = newest_walk_valid;
  assign walk_swap_now_o = walk_swap_now;

  // Encode the engine's write data on entry
  rbt_secded_enc #(
      .DATA_W(FINE_W)
  ) u_engine_enc (
      .data_i(engine_wr_center_i),
      .code_o(engine_code)
  );

  // Grant the bank ports to lookups, the engine, write-backs and the window, in that order
  assign trail_read_due = lead_q.valid && lead_q.calibrated && lead_q.paired;
  assign apb_refused = apb_q.valid && apb_q.write &&
      (apb_q.bank == newest.bank || in_flight || swap_now);
  assign apb_go = apb_q.valid && !apb_refused && !lookup_read[apb_q.bank] &&
      !engine_write[apb_q.bank] && !writeback_port[apb_q.bank];

  for (genvar b = 0; b < CALIB_BANKS; b++) begin : g_bank
    assign lead_read[b] = look_valid_i && calibrated && selected.bank == 1'(b);
    assign trail_read[b] = trail_read_due && lead_q.bank == 1'(b);
    assign lookup_read[b] = lead_read[b] || trail_read[b];
    assign engine_write[b] = engine_wr_valid_i && !swap_now && !in_flight && newest.bank != 1'(b);
    assign apb_port[b] = apb_go && apb_q.bank == 1'(b);

    assign ram_req[b] = lookup_read[b] || engine_write[b] || apb_port[b] || writeback_port[b];
    assign ram_we[b] = engine_write[b] || (apb_port[b] && apb_q.write) || writeback_port[b];

    always_comb begin
      if (lead_read[b]) begin
        ram_addr[b] = {look_slice_i, look_lead_pos_i};
      end else if (trail_read[b]) begin
        ram_addr[b] = {lead_q.slice, lead_q.trail_pos};
      end else if (engine_write[b]) begin
        ram_addr[b] = {engine_slice_i, engine_wr_bin_i};
      end else if (apb_port[b]) begin
        ram_addr[b] = {apb_q.slice, apb_q.bin};
      end else begin
        ram_addr[b] = writeback_q[0].addr;
        for (int i = WRITEBACKS - 1; i >= 0; i--) begin
          if (writeback_go[i] && writeback_q[i].bank == 1'(b)) ram_addr[b] = writeback_q[i].addr;
        end
      end
    end

    // Pick the write data by the writer the port takes when no lookup reads the bank. A write
    // in a lookup's cycle can only be the engine's, and the data is not used without a write,
    // so the lookup and the grants need not reach the data. The window's and the held entries'
    // data are encoded after their registers, away from the lookup.
    always_comb begin
      ram_data[b] = apb_q.wdata;
      for (int i = WRITEBACKS - 1; i >= 0; i--) begin
        if (writeback_q[i].valid && writeback_q[i].bank == 1'(b)) ram_data[b] = writeback_q[i].data;
      end
    end

    rbt_secded_enc #(
        .DATA_W(FINE_W)
    ) u_enc (
        .data_i(ram_data[b]),
        .code_o(ram_code[b])
    );

    assign ram_wdata[b] = engine_write[b] ? engine_code : ram_code[b];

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
        .DATA_W(FINE_W)
    ) u_dec (
        .code_i         (ram_rdata[b]),
        .data_o         (decoded[b]),
        .corrected_o    (decoded_corrected[b]),
        .uncorrectable_o(decoded_uncorrectable[b])
    );

    `RBT_ASSERT(WriteDataOfGrant,
                ram_we[b] && !engine_write[b] |-> ram_data[b] == (apb_port[b] ?
                apb_q.wdata : writeback_q[writeback_go[1] && writeback_q[1].bank == 1'(b)].data),
                clk_i, rst_ni)
    `RBT_ASSERT(OnePortUser, $onehot0(
                {lookup_read[b], engine_write[b], apb_port[b], writeback_port[b]}), clk_i, rst_ni)
    `RBT_ASSERT(LeadOrTrail, !(lead_read[b] && trail_read[b]), clk_i, rst_ni)
    `RBT_ASSERT(
        InactiveWritesOnly,
        engine_write[b] || (apb_port[b] && apb_q.write) |-> newest.bank != 1'(b) && !in_flight,
        clk_i, rst_ni)
  end

  // Decode both edges. An edge without a valid, readable entry gets the middle of its bin.
  assign lead_corrected = lead_q.valid && lead_q.calibrated && decoded_corrected[lead_q.bank];
  assign lead_uncorrectable = lead_q.valid && lead_q.calibrated &&
      decoded_uncorrectable[lead_q.bank];
  assign lead_fine = (lead_q.calibrated && !decoded_uncorrectable[lead_q.bank]) ?
      decoded[lead_q.bank] : {lead_q.lead_pos, 4'd8};

  assign trail_corrected = trail_q.valid && trail_q.calibrated && decoded_corrected[trail_q.bank];
  assign trail_uncorrectable = trail_q.valid && trail_q.calibrated &&
      decoded_uncorrectable[trail_q.bank];
  assign trail_fine = (trail_q.calibrated && !decoded_uncorrectable[trail_q.bank]) ?
      decoded[trail_q.bank] : {trail_q.trail_pos, 4'd8};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q  <= '0;
      trail_q <= '0;
    end else if (flush_i) begin
      lead_q  <= '0;
      trail_q <= '0;
    end else begin
      lead_q <= '{
          valid: look_valid_i,
          calibrated: look_valid_i && calibrated,
          bank: selected.bank,
          slice: look_slice_i,
          lead_pos: look_lead_pos_i,
          trail_pos: look_trail_pos_i,
          paired: look_paired_i
      };
      trail_q <= '{
          valid: lead_q.valid,
          calibrated: trail_read_due,
          bank: lead_q.bank,
          slice: lead_q.slice,
          trail_pos: lead_q.trail_pos,
          lead_fine: lead_fine
      };
    end
  end

  always_ff @(posedge clk_i) begin
    out_lead_q  <= trail_q.lead_fine;
    out_trail_q <= trail_fine;
  end

  assign lead_fine_o  = out_lead_q;
  assign trail_fine_o = out_trail_q;
  // A pending write-back holds the next hit, so continuous lookups cannot starve it
  assign busy_o       = trail_read_due || apb_q.valid || (|writeback_pending);

  // Hold one window access until its bank is free
  always_comb begin
    apb_d = apb_q;
    if (apb_valid_i) begin
      apb_d = '{
          valid: 1'b1,
          write: apb_write_i,
          bank: apb_bank_i,
          slice: apb_slice_i,
          bin: apb_bin_i,
          wdata: apb_wdata_i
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

  // Errors of a window read count only where the table has been written
  assign apb_checked = (apb_q.bank == control_q.current.bank &&
                        control_q.current.valid[apb_q.slice]) ||
      (apb_q.bank == newest.bank && newest.valid[apb_q.slice]) ||
      (apb_q.bank != newest.bank && control_q.done[apb_q.slice]);

  // Read the entry, then answer
  assign window_d = '{
          read: apb_go && !apb_q.write,
          bank: apb_q.bank,
          addr: {apb_q.slice, apb_q.bin},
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

  assign apb_corrected = window_q.read && window_q.checked && decoded_corrected[window_q.bank];
  assign apb_uncorrectable = window_q.read && window_q.checked &&
      decoded_uncorrectable[window_q.bank];

  // Corrected entries to write back, a lookup's ahead of a window read's
  always_comb begin
    lookup_candidate = '0;
    window_candidate = '0;
    if (lead_corrected) begin
      lookup_candidate = '{
          valid: 1'b1,
          bank: lead_q.bank,
          addr: {lead_q.slice, lead_q.lead_pos},
          data: decoded[lead_q.bank]
      };
    end else if (trail_corrected) begin
      lookup_candidate = '{
          valid: 1'b1,
          bank: trail_q.bank,
          addr: {trail_q.slice, trail_q.trail_pos},
          data: decoded[trail_q.bank]
      };
    end
    if (apb_corrected) begin
      window_candidate = '{
          valid: 1'b1,
          bank: window_q.bank,
          addr: window_q.addr,
          data: decoded[window_q.bank]
      };
    end
  end

  // Write each held entry when its bank port is free, one per bank
  always_comb begin
    for (int i = 0; i < WRITEBACKS; i++) begin
      writeback_pending[i] = writeback_q[i].valid;
      writeback_go[i] = writeback_q[i].valid && !lookup_read[writeback_q[i].bank] &&
          !engine_write[writeback_q[i].bank];
      for (int k = 0; k < i; k++) begin
        if (writeback_go[k] && writeback_q[k].bank == writeback_q[i].bank) writeback_go[i] = 1'b0;
      end
    end
    for (int b = 0; b < CALIB_BANKS; b++) begin
      writeback_port[b] = 1'b0;
      for (int i = 0; i < WRITEBACKS; i++) begin
        if (writeback_go[i] && writeback_q[i].bank == 1'(b)) writeback_port[b] = 1'b1;
      end
    end
  end

  // Drop an entry that the engine or the window writes this cycle, so the newer value stays
  function automatic logic overwritten(logic bank, addr_t addr);
    return (engine_write[bank] && {engine_slice_i, engine_wr_bin_i} == addr) ||
        (apb_port[bank] && apb_q.write && {apb_q.slice, apb_q.bin} == addr);
  endfunction

  // An entry already held has the same corrected value
  function automatic logic held(logic bank, addr_t addr);
    logic found;
    found = 1'b0;
    for (int i = 0; i < WRITEBACKS; i++) begin
      if (writeback_q[i].valid && writeback_q[i].bank == bank && writeback_q[i].addr == addr) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Free the written entries, then hold a lookup's candidate in the first free place. A window
  // read's candidate is held only in an otherwise empty queue, to keep a place for the lookups
  // still under way, and is dropped otherwise. The grants wait for the lookup's bank choice,
  // which waits for the hit's key, so the next queue is made for every pattern of grants and
  // the grants only pick one of them.
  function automatic writeback_next_t writeback_next(logic [WRITEBACKS-1:0] go);
    logic placed;
    logic empty;
    writeback_next_t next;
    next.entries = writeback_q;
    for (int i = 0; i < WRITEBACKS; i++) begin
      if (go[i] || overwritten(writeback_q[i].bank, writeback_q[i].addr)) begin
        next.entries[i].valid = 1'b0;
      end
    end

    placed = !lookup_candidate.valid || overwritten(lookup_candidate.bank, lookup_candidate.addr) ||
        held(lookup_candidate.bank, lookup_candidate.addr);
    for (int i = 0; i < WRITEBACKS; i++) begin
      if (!placed && !next.entries[i].valid) begin
        next.entries[i] = lookup_candidate;
        placed = 1'b1;
      end
    end
    next.dropped = !placed;

    empty = 1'b1;
    for (int i = 0; i < WRITEBACKS; i++) begin
      if (next.entries[i].valid) empty = 1'b0;
    end
    if (empty && window_candidate.valid && !overwritten(
            window_candidate.bank, window_candidate.addr
        ) && !held(
            window_candidate.bank, window_candidate.addr
        )) begin
      next.entries[0] = window_candidate;
    end
    return next;
  endfunction

  always_comb begin
    for (int g = 0; g < 2 ** WRITEBACKS; g++) begin
      writeback_option[g] = writeback_next(WRITEBACKS'(g));
    end
    writeback_d = writeback_option[writeback_go].entries;
    lookup_dropped = writeback_option[writeback_go].dropped;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(writeback_d))
  ) u_writeback (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (writeback_d),
      .q_o       (writeback_q),
      .mismatch_o(writeback_mismatch)
  );

  // Answers, state and counter pulses
  assign hold_o         = in_flight;
  assign swap_now_o     = swap_now;
  assign done_o         = control_q.done;
  assign active_bank_o  = newest.bank;
  assign active_valid_o = |newest.valid;
  assign swap_pending_o = in_flight;
  assign apb_done_o     = window_q.done;
  assign apb_error_o    = window_q.error;
  assign apb_rdata_o    = window_q.rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_o              <= 1'b0;
      fold_o              <= 1'b0;
      ecc_corrected_o     <= '0;
      ecc_uncorrectable_o <= '0;
      tmr_error_o         <= 1'b0;
    end else begin
      swap_o <= swap_now;
      fold_o <= fold;
      ecc_corrected_o <= 2'(lead_corrected || trail_corrected) + 2'(apb_corrected);
      ecc_uncorrectable_o <= 2'(lead_uncorrectable || trail_uncorrectable) + 2'(apb_uncorrectable);
      tmr_error_o <= control_mismatch || apb_mismatch || writeback_mismatch || window_mismatch;
    end
  end

  `RBT_ASSERT(ChangesInOrder, control_q.count > change_count_t'(1) |-> !time_before(
                              control_q.pending[1].key_time, control_q.pending[0].key_time), clk_i,
              rst_ni)
  `RBT_ASSERT(ChangeCountInRange, control_q.count <= change_count_t'(CHANGES), clk_i, rst_ni)
  `RBT_ASSERT(NoEngineInFlight, engine_wr_valid_i |-> !in_flight, clk_i, rst_ni)
  `RBT_ASSERT(OneWalkSwapInFlight, walk_swap_now |-> newest_walk_bank == control_q.walk.bank,
              clk_i, rst_ni)
  `RBT_ASSERT(OneLookupEdge, !(lead_corrected && trail_corrected), clk_i, rst_ni)
  `RBT_ASSERT(WindowAnsweredSoon, apb_q.valid |-> ##[0:WINDOW_WAIT] !apb_q.valid, clk_i, rst_ni)
  `RBT_ASSERT(WriteBackSoon, writeback_q[0].valid |-> ##[0:WRITEBACK_WAIT] !writeback_q[0].valid,
              clk_i, rst_ni)
  `RBT_ASSERT(SecondWriteBackSoon,
              writeback_q[1].valid |-> ##[0:WRITEBACK_WAIT] !writeback_q[1].valid, clk_i, rst_ni)
  `RBT_ASSERT(LookupErrorHeld, !lookup_dropped, clk_i, rst_ni)
  `RBT_COVER(SwapTaken, swap_now, clk_i, rst_ni)
  `RBT_COVER(ChangesFolded, fold, clk_i, rst_ni)
  `RBT_COVER(WriteBackWaits, (|writeback_pending) && !(|writeback_port), clk_i, rst_ni)
  `RBT_COVER(TwoWriteBacksHeld, &writeback_pending, clk_i, rst_ni)
  `RBT_COVER(HitUsesPendingState,
             look_valid_i && control_q.count != '0 && selected != control_q.current, clk_i, rst_ni)
  `RBT_COVER(WriteBackDone, |writeback_port, clk_i, rst_ni)

endmodule
