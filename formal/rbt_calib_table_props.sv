// Calibration table bank swap properties

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_i, rst_ni)
`endif

module rbt_calib_table_props
  import rbt_pkg::*;
#(
    localparam int unsigned Changes = 4,
    localparam int unsigned Tables = 2 * GROUP_CHANNELS,
    localparam int unsigned StateW = 2 + GROUP_CHANNELS,
    localparam int unsigned WalkW = $bits(walk_cfg_t) + 2 + GROUP_CHANNELS,
    localparam int unsigned ControlW = StateW + WalkW + COARSE_W +
                                       Changes * (COARSE_W + 1 + StateW + WalkW) + 3 + 1 +
                                       GROUP_CHANNELS
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                flush_i,
    input logic                                look_valid_i,
    input coarse_t                             look_coarse_i,
    input slice_t                              look_slice_i,
    input coarse_t                             watermark_i,
    input logic                                calib_enable_i,
    input logic                                cfg_copy_i,
    input coarse_t                             cfg_time_i,
    input logic                                bos_i,
    input coarse_t                             bos_time_i,
    input logic                                swap_now_o,
    input logic                                look_paired_i,
    input walk_cfg_t                           walk_cfg_i,
    input logic          [GROUP_CHANNELS-1:0] walk_loaded_i,
    input logic                                walk_swap_now_i,
    input walk_select_t                        walk_select_i,
    input logic          [GROUP_CHANNELS-1:0] done_o,
    input logic          [GROUP_CHANNELS-1:0] start_i,
    // lookup decision and table writes inside the table
    input logic                                used_calibrated_i,
    input logic                                used_bank_i,
    input logic          [               1:0] ram_we_i,
    // Only the entry index of each write is compared.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic          [               1:0][SLICE_W+POS_W-1:0] ram_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // control state of the table behind the invariants, in its own layout
    input logic          [      ControlW-1:0] control_i,
    input logic                                lead_reads_i,
    input logic                                lead_bank_i,
    input logic                                in_flight_i
);

  localparam pos_t LAST_BIN = '1;

  typedef struct packed {
    logic                      enable;
    logic                      bank;
    logic [GROUP_CHANNELS-1:0] valid;
  } state_t;

  typedef struct packed {
    walk_cfg_t                 cfg;
    logic                      bank;
    logic [GROUP_CHANNELS-1:0] valid;
    logic                      floor;
  } walk_t;

  typedef struct packed {
    coarse_t key_time;
    logic    spill;
    state_t  state;
    walk_t   walk;
  } change_t;

  // the table's control register, field for field
  typedef struct packed {
    state_t                    current;
    walk_t                     walk;
    coarse_t                   floor_time;
    change_t [Changes-1:0]     pending;
    logic [2:0]                count;
    logic                      fix_enable;
    logic [GROUP_CHANNELS-1:0] done;
  } control_view_t;

  control_view_t                control;
  state_t                       current_q;
  walk_t                        walk_q;
  coarse_t                      floor_time_q;
  walk_t                        expected_walk;
  coarse_t                      expected_floor_time;
  walk_select_t                 expected_select;
  walk_shift_t                  shift_in_range;
  change_t [Changes-1:0]        pending_q;
  logic    [$clog2(Changes):0]  count_q;
  logic                         fix_enable_q;
  logic    [Tables-1:0]         written_q;
  logic                         overflow_q;
  state_t                       expected;
  logic                         expected_calibrated;
  logic    [$clog2(Changes):0]  passed;
  logic                         tracked;

  // State for a key: the newest change whose time the key has reached, else the current one,
  // and the time of the last begin-of-spill among them
  always_comb begin
    expected = current_q;
    expected_walk = walk_q;
    expected_floor_time = floor_time_q;
    for (int i = 0; i < Changes; i++) begin
      if (i < int'(count_q) && !time_before(look_coarse_i, pending_q[i].key_time)) begin
        expected = pending_q[i].state;
        expected_walk = pending_q[i].walk;
        if (pending_q[i].spill) expected_floor_time = pending_q[i].key_time;
      end
    end
    expected_calibrated = expected.enable && expected.valid[look_slice_i];
    expected_select = '{
        walk: look_paired_i && expected_walk.cfg.enable[look_slice_i] &&
            expected_walk.valid[look_slice_i],
        bank: expected_walk.bank,
        shift: expected_walk.cfg.shift,
        floor: expected_walk.floor,
        floor_time: expected_floor_time
    };
  end

  always_comb begin
    shift_in_range = walk_cfg_i.shift;
    if (walk_cfg_i.shift < walk_shift_t'(WALK_SHIFT_MIN)) shift_in_range = walk_shift_t'(WALK_SHIFT_MIN);
    if (walk_cfg_i.shift > walk_shift_t'(WALK_SHIFT_MAX)) shift_in_range = walk_shift_t'(WALK_SHIFT_MAX);
  end

  // Changes the watermark has passed
  always_comb begin
    passed = '0;
    for (int i = 0; i < Changes; i++) begin
      if (i == int'(passed) && i < int'(count_q) &&
          !time_before(watermark_i, pending_q[i].key_time)) begin
        passed = passed + 1'b1;
      end
    end
  end

  // Follow the configuration copies and swaps in key order. The enable of a copy shows one
  // cycle after it; a fifth waiting copy or a flush ends the check until the next reset.
  state_t                      next_current;
  walk_t                       next_walk;
  coarse_t                     next_floor_time;
  logic                        spill_passed;
  change_t [Changes-1:0]       next_pending;
  logic    [$clog2(Changes):0] next_count;
  change_t                     change;
  logic                        full;

  always_comb begin
    next_current = current_q;
    next_walk = walk_q;
    next_floor_time = floor_time_q;
    spill_passed = 1'b0;
    next_pending = pending_q;
    next_count   = count_q - passed;
    for (int i = 0; i < Changes; i++) begin
      if (i + 1 == int'(passed)) begin
        next_current = pending_q[i].state;
        next_walk = pending_q[i].walk;
      end
      if (i < int'(passed) && pending_q[i].spill) begin
        next_floor_time = pending_q[i].key_time;
        spill_passed = 1'b1;
      end
      next_pending[i] = '0;
      for (int k = 0; k < Changes; k++) begin
        if (k == i + int'(passed)) next_pending[i] = pending_q[k];
      end
    end
    // The clamp is disarmed once the watermark is WALK_REACH past it
    if (flush_i || (!time_before(watermark_i, floor_time_q + coarse_t'(WALK_REACH)) &&
                    !spill_passed)) begin
      next_walk.floor = 1'b0;
    end
    if (fix_enable_q) begin
      if (next_count == '0) begin
        next_current.enable = calib_enable_i;
        next_walk.cfg = '{shift: shift_in_range, enable: walk_cfg_i.enable};
      end else begin
        for (int i = 0; i < Changes; i++) begin
          if (i + 1 == int'(next_count)) begin
            next_pending[i].state.enable = calib_enable_i;
            next_pending[i].walk.cfg = '{shift: shift_in_range, enable: walk_cfg_i.enable};
          end
        end
      end
    end

    change.key_time = bos_i ? bos_time_i : cfg_time_i;
    change.spill = bos_i;
    change.state = next_current;
    change.walk = next_walk;
    for (int i = 0; i < Changes; i++) begin
      if (i < int'(next_count)) begin
        change.state = next_pending[i].state;
        change.walk = next_pending[i].walk;
      end
    end
    if (swap_now_o) begin
      change.state.bank  = !change.state.bank;
      change.state.valid = done_o & ~start_i;
    end
    if (walk_swap_now_i) begin
      change.walk.bank  = !change.walk.bank;
      change.walk.valid = walk_loaded_i;
    end
    if (bos_i) change.walk.floor = 1'b1;
    full = next_count == Changes;
    if ((cfg_copy_i || bos_i) && !full) begin
      for (int i = 0; i < Changes; i++) begin
        if (i == int'(next_count)) next_pending[i] = change;
      end
      next_count = next_count + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q    <= '0;
      walk_q       <= '0;
      floor_time_q <= '0;
      pending_q    <= '0;
      count_q      <= '0;
      fix_enable_q <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      current_q    <= next_current;
      walk_q       <= next_walk;
      floor_time_q <= next_floor_time;
      pending_q    <= next_pending;
      count_q      <= next_count;
      fix_enable_q <= cfg_copy_i;
      if (flush_i || ((cfg_copy_i || bos_i) && full)) overflow_q <= 1'b1;
    end
  end

  // Tables whose last entry has been written since the reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (ram_we_i[b] && ram_addr_i[b][POS_W-1:0] == LAST_BIN) begin
          written_q[b*GROUP_CHANNELS+int'(ram_addr_i[b][SLICE_W+POS_W-1:POS_W])] <= 1'b1;
        end
      end
    end
  end

  assign tracked = !overflow_q && !flush_i;

  // Every lookup uses the state in force at its key, and never a table not yet written
  `RBT_PROP(LookupUsesStateOfKey,
            !look_valid_i || !tracked || (used_calibrated_i == expected_calibrated &&
                                          (!expected_calibrated || used_bank_i == expected.bank)))
  // Every hit carries the walk state in force at its key, which the walk unit corrects it with
  `RBT_PROP(WalkSelectionOfKey, !look_valid_i || !tracked || walk_select_i == expected_select)
  `RBT_PROP(UnwrittenTableNotUsed,
            !look_valid_i || !used_calibrated_i ||
            written_q[int'(used_bank_i)*GROUP_CHANNELS+int'(look_slice_i)])

  // Invariants that carry the induction: the model holds the table's own changes, and every
  // table a state can select or a swap can bring in has been written
  function automatic logic [GROUP_CHANNELS-1:0] written_in(logic bank);
    return bank ? written_q[Tables-1:GROUP_CHANNELS] : written_q[GROUP_CHANNELS-1:0];
  endfunction

  logic [GROUP_CHANNELS-1:0] unwritten_selectable;
  state_t                    newest_state;

  assign control = control_view_t'(control_i);

  always_comb begin
    unwritten_selectable = current_q.valid & ~written_in(current_q.bank);
    newest_state = current_q;
    for (int i = 0; i < Changes; i++) begin
      if (i < int'(count_q)) begin
        unwritten_selectable |= pending_q[i].state.valid & ~written_in(pending_q[i].state.bank);
        newest_state = pending_q[i].state;
      end
    end
  end

  `RBT_PROP(ModelFollowsTable,
            !tracked || (control.current == current_q && control.walk == walk_q &&
                         control.floor_time == floor_time_q && control.pending == pending_q &&
                         control.count == count_q && control.fix_enable == fix_enable_q))
  `RBT_PROP(CountInRange, count_q <= Changes)
  for (genvar i = 1; i < Changes; i++) begin : gen_order
    `RBT_PROP(ChangesInOrder, !tracked || i >= int'(count_q) || !time_before(
              pending_q[i].key_time, pending_q[i-1].key_time))
  end
  `RBT_PROP(OldBankReadInFlight, !tracked || !lead_reads_i || lead_bank_i == newest_state.bank ||
                                 in_flight_i)
  `RBT_PROP(SelectableTablesWritten, !tracked || unwritten_selectable == '0)
  `RBT_PROP(CompleteTablesWritten,
            !tracked || (control.done & ~written_in(!newest_state.bank)) == '0)

endmodule

`undef RBT_PROP
