// Rabat-TDC register block

module rbt_regs
  import rbt_pkg::*;
  import rbt_reg_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // APB4 slave
    input  logic                                               psel_i,
    input  logic                                               penable_i,
    input  logic                                               pwrite_i,
    input  apb_addr_t                                          paddr_i,
    input  apb_data_t                                          pwdata_i,
    input  logic          [             3:0]                   pstrb_i,
    input  logic          [             2:0]                   pprot_i,
    output apb_data_t                                          prdata_o,
    output logic                                               pready_o,
    output logic                                               pslverr_o,
    output logic                                               core_ready_o,
    // spill and time state
    input  logic                                               bos_i,
    input  logic                                               spill_open_i,
    input  logic                                               time_valid_i,
    input  logic                                               fast_in_reset_i,
    input  logic                                               busy_i,
    input  coarse_t                                            now_i,
    input  coarse_t                                            bos_time_i,
    // counter pulses, one row per counter_e
    input  logic          [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] cnt_pulse_i,
    input  logic          [NUM_CHANNELS-1:0]                   chan_hit_i,
    input  logic          [NUM_CHANNELS-1:0]                   chan_queue_loss_i,
    input  logic          [NUM_CHANNELS-1:0]                   chan_ring_loss_i,
    input  logic          [NUM_CHANNELS-1:0]                   chan_walk_loss_i,
    // active configuration
    output global_cfg_t                                        global_cfg_o,
    output latency_t                                           latency_next_o,
    output chan_cfg_t     [NUM_CHANNELS-1:0]                   chan_cfg_o,
    output run_cfg_t                                           run_cfg_o,
    output pack_cfg_t                                          pack_cfg_o,
    output logic                                               cfg_copy_o,
    output coarse_t                                            cfg_time_o,
    // calibration
    output calib_log2_t                                        calib_log2_o,
    output logic          [NUM_CHANNELS-1:0]                   calib_start_o,
    output logic          [NUM_CHANNELS-1:0]                   calib_abort_o,
    output coarse_t                                            calib_start_time_o,
    output calib_access_t [  NUM_GROUPS-1:0]                   calib_access_o,
    input  calib_answer_t [  NUM_GROUPS-1:0]                   calib_answer_i,
    input  calib_state_t  [  NUM_GROUPS-1:0]                   calib_state_i,
    input  logic          [  NUM_GROUPS-1:0]                   calib_done_i,
    // walk correction
    output walk_cfg_t     [  NUM_GROUPS-1:0]                   walk_cfg_o,
    output logic          [  NUM_GROUPS-1:0]                   walk_swap_request_o,
    output walk_access_t  [  NUM_GROUPS-1:0]                   walk_access_o,
    input  walk_answer_t  [  NUM_GROUPS-1:0]                   walk_answer_i,
    input  walk_state_t   [  NUM_GROUPS-1:0]                   walk_state_i,
    input  logic          [  NUM_GROUPS-1:0]                   walk_swap_requested_i,
    output logic                                               irq_o
);

  `include "rbt_assert.svh"


  localparam apb_addr_t ADDR_ACTIVE_BASE = ADDR_LATENCY + ACTIVE_OFFSET;
  localparam int unsigned STICKY_BITS = 16;

  // The copy by APPLY takes effect at the next core edge, two ticks after now
  localparam coarse_t CORE_TICKS = coarse_t'(2);

  localparam global_cfg_t GLOBAL_CFG_RESET = '{
      latency: LATENCY_RESET,
      window: WINDOW_RESET,
      hit_limit: HIT_LIMIT_RESET,
      orphan_timeout: ORPHAN_TIMEOUT_RESET,
      resync_offset: RESYNC_OFFSET_RESET,
      busy_trigger: '{
          reserved_high: '0,
          high: BUSY_TRIGGER_HIGH_RESET,
          reserved_low: '0,
          low: BUSY_TRIGGER_LOW_RESET
      },
      busy_fragment: '{
          reserved_high: '0,
          high: BUSY_FRAGMENT_HIGH_RESET,
          reserved_low: '0,
          low: BUSY_FRAGMENT_LOW_RESET
      },
      busy_readout: '{
          reserved_high: '0,
          high: BUSY_READOUT_HIGH_RESET,
          reserved_low: '0,
          low: BUSY_READOUT_LOW_RESET
      }
  };

  localparam chan_cfg_t CHAN_RESET = '{
      enable: CHAN_CFG_RESET.enable,
      mode: CHAN_CFG_RESET.mode,
      dead_time: CHAN_CFG_RESET.dead_time,
      glitch: CHAN_CFG_RESET.glitch
  };

  // Register word of a global configuration field
  function automatic apb_data_t global_word(global_cfg_t cfg, logic [2:0] index);
    apb_data_t word;
    case (index)
      3'd0: word = apb_data_t'(cfg.latency);
      3'd1: word = apb_data_t'(cfg.window);
      3'd2: word = apb_data_t'(cfg.hit_limit);
      3'd3: word = apb_data_t'(cfg.orphan_timeout);
      3'd4: word = apb_data_t'(cfg.resync_offset);
      3'd5: word = apb_data_t'(cfg.busy_trigger);
      3'd6: word = apb_data_t'(cfg.busy_fragment);
      default: word = apb_data_t'(cfg.busy_readout);
    endcase
    return word;
  endfunction

  // Register word of a run configuration field: MODE, FRAME_LENGTH, CALIB_ENABLE
  function automatic apb_data_t run_word(run_cfg_t cfg, logic [1:0] index);
    apb_data_t word;
    case (index)
      2'd0: word = apb_data_t'(cfg.mode);
      2'd1: word = apb_data_t'(cfg.frame_length);
      default: word = apb_data_t'(cfg.calib_enable);
    endcase
    return word;
  endfunction

  // Register word of a packing field: PACK, PACK_TOT_BITS
  function automatic apb_data_t pack_word(pack_cfg_t cfg, logic index);
    return index ? apb_data_t'(cfg.tot_bits) : apb_data_t'(cfg.enable);
  endfunction

  // Busy thresholds without their reserved bits
  function automatic busy_reg_t busy_fields(apb_data_t word);
    busy_reg_t value;
    value = busy_reg_t'(word);
    value.reserved_high = '0;
    value.reserved_low = '0;
    return value;
  endfunction

  function automatic logic busy_ok(fill_t low, fill_t high, fill_t depth);
    return low <= high && high <= depth;
  endfunction

  function automatic apb_data_t chan_word(chan_cfg_t cfg, logic walk);
    chan_cfg_reg_t word;
    word = '{
        reserved: '0,
        glitch: cfg.glitch,
        dead_time: cfg.dead_time,
        mode: cfg.mode,
        enable: cfg.enable
    };
    return apb_data_t'(word) | (apb_data_t'(walk) << CHAN_CFG_WALK_BIT);
  endfunction

  // Reserved bits of the word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_cfg_t chan_fields(apb_data_t word);
    chan_cfg_reg_t value;
    value = chan_cfg_reg_t'(word);
    return
    '{enable: value.enable, mode: value.mode, dead_time: value.dead_time, glitch: value.glitch}
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration and command state
  global_cfg_t shadow_d, shadow_q, active_d, active_q;
  chan_cfg_t [NUM_CHANNELS-1:0] chan_shadow_d, chan_shadow_q, chan_active_d, chan_active_q;
  logic [STICKY_BITS-1:0] irq_mask_d, irq_mask_q;
  apb_data_t rate_gate_d, rate_gate_q;
  logic [NUM_CHANNELS-1:0] chan_shadow_mismatch, chan_active_mismatch;
  logic shadow_mismatch, active_mismatch, irq_mask_mismatch, rate_gate_mismatch;
  run_cfg_t run_shadow_d, run_shadow_q, run_active_d, run_active_q;
  logic run_shadow_mismatch, run_active_mismatch;
  pack_cfg_t pack_shadow_d, pack_shadow_q, pack_active_d, pack_active_q;
  logic pack_shadow_mismatch, pack_active_mismatch;
  logic tmr_mismatch;
  logic monitor_tmr_error;

  // Status and APB state
  logic ready_q, pready_d, pready_q, pslverr_q;
  logic gate_restart_q;
  apb_data_t rdata_d, rdata_q, prdata_q;
  logic [STICKY_BITS-1:0] sticky_d, sticky_q, sticky_set;
  logic shadow_pending_q;
  logic irq_q;
  logic calib_done_q;

  // The access check, sticky bits and status flags are triplicated. An upset there could
  // let a refused write through, or clear or raise a flag that software relies on.
  typedef struct packed {
    logic                   early_error;
    logic [STICKY_BITS-1:0] sticky;
    logic                   shadow_pending;
    logic                   calib_done;
  } status_state_t;

  status_state_t status_d, status_q;
  logic status_mismatch;

  // Decoded access
  logic taken, complete, write_ok, sel_window, command_write;
  logic aligned;
  logic sel_id, sel_version, sel_ctrl, sel_status, sel_sticky, sel_irq_mask, sel_rate_gate;
  logic sel_shadow, sel_active, sel_counter, sel_chan_cfg, sel_chan_active;
  logic sel_chan_hits, sel_chan_losses;
  logic sel_run, sel_run_active;
  logic sel_pack, sel_pack_active;
  logic mapped, read_only, range_error, apply_refused, error;
  logic early_error, early_error_q;
  logic [2:0] global_index;
  logic [6:0] chan_index;
  logic [5:0] counter_index;
  logic [1:0] run_index;
  logic pack_index;
  apb_data_t strobe_mask, old_word, merged;
  logic apply, clear_counters, cleared, copy;
  logic clear_mismatch;
  global_cfg_t shadow_written;
  chan_cfg_t chan_written;
  run_cfg_t run_written;
  logic run_range_error;
  pack_cfg_t pack_written;
  logic pack_range_error;

  // Calibration registers
  logic calib_mapped, calib_read_only, calib_range_error;
  apb_data_t calib_rdata;
  logic calib_ready, calib_answer_valid, calib_answer_error;
  apb_data_t calib_answer_rdata;
  logic calib_tmr_error;

  // Walk correction registers
  logic walk_mapped, walk_read_only, walk_range_error, walk_shadow_write;
  apb_data_t walk_rdata;
  logic walk_ready, walk_answer_valid, walk_answer_error;
  apb_data_t walk_answer_rdata;
  logic [NUM_CHANNELS-1:0] chan_walk_shadow, chan_walk_active;
  logic [NUM_CHANNELS-1:0] loss_first, loss_second;
  logic walk_lost;
  logic walk_tmr_error;

  // Counters and monitors
  logic [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] pulse;
  apb_data_t [NUM_COUNTERS-1:0] count;
  apb_data_t [63:0] count_table;
  // Counters without a sticky bit leave their events unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_COUNTERS-1:0] count_event;
  /* verilator lint_on UNUSEDSIGNAL */
  apb_data_t [NUM_CHANNELS-1:0] chan_hits, chan_losses;

  // pprot_i carries no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // Decode the address
  assign aligned = paddr_i[1:0] == 2'b00;
  assign sel_id = paddr_i == ADDR_ID;
  assign sel_version = paddr_i == ADDR_VERSION;
  assign sel_ctrl = paddr_i == ADDR_CTRL;
  assign sel_status = paddr_i == ADDR_STATUS;
  assign sel_sticky = paddr_i == ADDR_STICKY;
  assign sel_irq_mask = paddr_i == ADDR_IRQ_MASK;
  assign sel_rate_gate = paddr_i == ADDR_RATE_GATE;
  assign sel_shadow = aligned && paddr_i[11:5] == ADDR_LATENCY[11:5];
  assign sel_active = aligned && paddr_i[11:5] == ADDR_ACTIVE_BASE[11:5];
  assign sel_counter = aligned && paddr_i[11:8] == ADDR_COUNTERS[11:8] &&
      paddr_i[7:2] < 6'(NUM_COUNTERS);
  assign sel_chan_cfg = aligned && paddr_i[11:9] == ADDR_CHAN_CFG[11:9];
  assign sel_chan_active = aligned && paddr_i[11:9] == ADDR_CHAN_CFG_ACTIVE[11:9];
  assign sel_chan_hits = aligned && paddr_i[11:9] == ADDR_CHAN_HITS[11:9];
  assign sel_chan_losses = aligned && paddr_i[11:9] == ADDR_CHAN_LOSSES[11:9];
  assign global_index = paddr_i[4:2];
  assign chan_index = paddr_i[8:2];
  assign counter_index = paddr_i[7:2];
  assign sel_run = aligned && paddr_i >= ADDR_MODE && paddr_i <= ADDR_CALIB_ENABLE;
  assign sel_run_active = aligned && paddr_i >= ADDR_MODE + ACTIVE_OFFSET &&
      paddr_i <= ADDR_CALIB_ENABLE + ACTIVE_OFFSET;
  assign run_index = paddr_i[3:2];
  assign sel_pack = paddr_i == ADDR_PACK || paddr_i == ADDR_PACK_TOT_BITS;
  assign sel_pack_active = paddr_i == ADDR_PACK + ACTIVE_OFFSET ||
      paddr_i == ADDR_PACK_TOT_BITS + ACTIVE_OFFSET;
  assign pack_index = paddr_i[2];

  assign mapped = sel_id || sel_version || sel_ctrl || sel_status || sel_sticky ||
      sel_irq_mask || sel_rate_gate || sel_shadow || sel_active || sel_counter ||
      sel_chan_cfg || sel_chan_active || sel_chan_hits || sel_chan_losses || sel_run ||
      sel_run_active || sel_pack || sel_pack_active || calib_mapped || walk_mapped;
  assign read_only = sel_id || sel_version || sel_status || sel_active || sel_counter ||
      sel_chan_active || sel_chan_hits || sel_chan_losses || sel_run_active || sel_pack_active ||
      calib_read_only || walk_read_only;

  // Merge the strobed lanes into the old value
  always_comb begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      strobe_mask[lane*8+:8] = {8{pstrb_i[lane]}};
    end
  end

  always_comb begin
    old_word = '0;
    if (sel_shadow) old_word = global_word(shadow_q, global_index);
    if (sel_chan_cfg) old_word = chan_word(chan_shadow_q[chan_index], chan_walk_shadow[chan_index]);
    if (sel_irq_mask) old_word = apb_data_t'(irq_mask_q);
    if (sel_rate_gate) old_word = rate_gate_q;
    if (sel_run) old_word = run_word(run_shadow_q, run_index);
    if (sel_pack) old_word = pack_word(pack_shadow_q, pack_index);
  end

  assign merged = (old_word & ~strobe_mask) | (pwdata_i & strobe_mask);

  // Build the new shadow value and check its range
  always_comb begin
    shadow_written = shadow_q;
    chan_written = chan_fields(merged);
    range_error = 1'b0;
    case (global_index)
      3'd0: begin
        shadow_written.latency = latency_t'(merged);
        range_error = shadow_written.latency < latency_t'(LATENCY_MIN) ||
            shadow_written.latency > latency_t'(LATENCY_MAX);
      end
      3'd1: begin
        shadow_written.window = window_t'(merged);
        range_error = shadow_written.window < window_t'(WINDOW_MIN) ||
            shadow_written.window > window_t'(WINDOW_MAX);
      end
      3'd2: shadow_written.hit_limit = hit_limit_t'(merged);
      3'd3: begin
        shadow_written.orphan_timeout = orphan_t'(merged);
        range_error = shadow_written.orphan_timeout < orphan_t'(ORPHAN_MIN);
      end
      3'd4: shadow_written.resync_offset = ref_tick_t'(merged);
      3'd5: begin
        shadow_written.busy_trigger = busy_fields(merged);
        range_error = !busy_ok(
          shadow_written.busy_trigger.low,
          shadow_written.busy_trigger.high,
          fill_t'(TRIG_FIFO_DEPTH)
        );
      end
      3'd6: begin
        shadow_written.busy_fragment = busy_fields(merged);
        range_error = !busy_ok(
          shadow_written.busy_fragment.low,
          shadow_written.busy_fragment.high,
          fill_t'(FRAG_FIFO_DEPTH)
        );
      end
      default: begin
        shadow_written.busy_readout = busy_fields(merged);
        range_error = !busy_ok(
          shadow_written.busy_readout.low,
          shadow_written.busy_readout.high,
          fill_t'(READOUT_FIFO_DEPTH)
        );
      end
    endcase
    if (!sel_shadow) range_error = 1'b0;
    if (sel_chan_cfg) begin
      range_error = chan_written.dead_time < dead_time_t'(DEAD_TIME_MIN) ||
          chan_written.glitch > glitch_t'(GLITCH_MAX_BINS);
    end
    if (sel_rate_gate) range_error = merged == '0;
    if (sel_run) range_error = run_range_error;
    if (sel_pack) range_error = pack_range_error;
    if (calib_mapped) range_error = calib_range_error;
    if (walk_mapped) range_error = walk_range_error;
  end

  // Build the new run configuration and check the frame length
  always_comb begin
    run_written = run_shadow_q;
    run_range_error = 1'b0;
    case (run_index)
      2'd0: run_written.mode = run_mode_e'(merged[0]);
      2'd1: begin
        run_written.frame_length = window_t'(merged);
        run_range_error = run_written.frame_length < window_t'(FRAME_MIN) ||
            run_written.frame_length > window_t'(FRAME_MAX);
      end
      default: run_written.calib_enable = merged[0];
    endcase
  end

  // Build the new packing configuration and check the short ToT width
  always_comb begin
    pack_written = pack_shadow_q;
    pack_range_error = 1'b0;
    if (pack_index) begin
      pack_written.tot_bits = pack_tot_t'(merged);
      pack_range_error = pack_written.tot_bits < pack_tot_t'(PACK_TOT_MIN) ||
          pack_written.tot_bits > pack_tot_t'(PACK_TOT_MAX);
    end else begin
      pack_written.enable = merged[0];
    end
  end

  // Refuse the access or carry it out
  // The spill state comes from flops of its own, because its vote drives a net across the
  // chip and write_ok fans out to every group
  typedef struct packed {
    logic       spill_open;
    logic [1:0] opening;
  } apply_guard_t;

  apply_guard_t apply_guard_d, apply_guard_q;
  logic apply_guard_mismatch;

  // Follow a begin-of-spill until the spill state shows it. The decode sets the spill state
  // two edges after its copy, and an APPLY in between would change the active set mid-spill.
  assign apply_guard_d = '{spill_open: spill_open_i, opening: {apply_guard_q.opening[0], bos_i}};

  rbt_tmr_reg #(
      .WIDTH($bits(apply_guard_t)),
      .RESET_VALUE('0)
  ) u_apply_guard (
      .clk_i,
      .rst_ni,
      .d_i       (apply_guard_d),
      .q_o       (apply_guard_q),
      .mismatch_o(apply_guard_mismatch)
  );

  assign apply_refused = sel_ctrl && pstrb_i[0] && pwdata_i[CTRL_APPLY] &&
      (apply_guard_q.spill_open || apply_guard_q.opening != '0);
  assign early_error = !mapped || (pwrite_i && (read_only || range_error));
  assign error = early_error_q || (pwrite_i && apply_refused) ||
      (calib_answer_valid && calib_answer_error) || (walk_answer_valid && walk_answer_error);

  // Take the access in its first access-phase cycle and complete it in the next, so the
  // response leaves from flops
  assign taken = psel_i && penable_i && ready_q && !pready_q;
  assign complete = psel_i && penable_i && pready_q;

  // Qualify register writes without the window terms. Away from a window address both windows
  // are ready and hold no answer, so the write is the same, and the windows' state and the
  // groups' answers stay off the nets that fan out to every group. write_ok also rises in the
  // wait states of a window write, where no register decodes it.
  assign sel_window = paddr_i == ADDR_CALIB_DATA || paddr_i == ADDR_WALK_DATA;
  assign write_ok = taken && pwrite_i && !early_error_q && !apply_refused;

  // Commands to the groups skip the early error as well. CTRL, CALIB_START and CALIB_ABORT are
  // writable and have no range check, so the early error is 0 for them, and its vote stays
  // inside the block.
  assign command_write = taken && pwrite_i;
  assign apply = command_write && sel_ctrl && pstrb_i[0] && pwdata_i[CTRL_APPLY] &&
      !apply_guard_q.spill_open && apply_guard_q.opening == '0;
  assign clear_counters = write_ok && sel_ctrl && pstrb_i[0] && pwdata_i[CTRL_CLEAR_COUNTERS];
  assign copy = bos_i || apply;

  // Update shadow and active configuration; a copy takes the shadow before a same-cycle write
  always_comb begin
    shadow_d = (write_ok && sel_shadow) ? shadow_written : shadow_q;
    active_d = copy ? shadow_q : active_q;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      chan_shadow_d[c] = (write_ok && sel_chan_cfg && chan_index == 7'(c)) ? chan_written :
          chan_shadow_q[c];
      chan_active_d[c] = copy ? chan_shadow_q[c] : chan_active_q[c];
    end
    irq_mask_d = (write_ok && sel_irq_mask) ? merged[STICKY_BITS-1:0] : irq_mask_q;
    rate_gate_d = (write_ok && sel_rate_gate) ? merged : rate_gate_q;
    run_shadow_d = (write_ok && sel_run) ? run_written : run_shadow_q;
    run_active_d = copy ? run_shadow_q : run_active_q;
    pack_shadow_d = (write_ok && sel_pack) ? pack_written : pack_shadow_q;
    pack_active_d = copy ? pack_shadow_q : pack_active_q;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(global_cfg_t)),
      .RESET_VALUE(GLOBAL_CFG_RESET)
  ) u_shadow (
      .clk_i,
      .rst_ni,
      .d_i       (shadow_d),
      .q_o       (shadow_q),
      .mismatch_o(shadow_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(global_cfg_t)),
      .RESET_VALUE(GLOBAL_CFG_RESET)
  ) u_active (
      .clk_i,
      .rst_ni,
      .d_i       (active_d),
      .q_o       (active_q),
      .mismatch_o(active_mismatch)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_chan
    rbt_tmr_reg #(
        .WIDTH($bits(chan_cfg_t)),
        .RESET_VALUE(CHAN_RESET)
    ) u_shadow (
        .clk_i,
        .rst_ni,
        .d_i       (chan_shadow_d[c]),
        .q_o       (chan_shadow_q[c]),
        .mismatch_o(chan_shadow_mismatch[c])
    );

    rbt_tmr_reg #(
        .WIDTH($bits(chan_cfg_t)),
        .RESET_VALUE(CHAN_RESET)
    ) u_active (
        .clk_i,
        .rst_ni,
        .d_i       (chan_active_d[c]),
        .q_o       (chan_active_q[c]),
        .mismatch_o(chan_active_mismatch[c])
    );
  end

  rbt_tmr_reg #(
      .WIDTH($bits(run_cfg_t)),
      .RESET_VALUE(RUN_CFG_RESET)
  ) u_run_shadow (
      .clk_i,
      .rst_ni,
      .d_i       (run_shadow_d),
      .q_o       (run_shadow_q),
      .mismatch_o(run_shadow_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(run_cfg_t)),
      .RESET_VALUE(RUN_CFG_RESET)
  ) u_run_active (
      .clk_i,
      .rst_ni,
      .d_i       (run_active_d),
      .q_o       (run_active_q),
      .mismatch_o(run_active_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(pack_cfg_t)),
      .RESET_VALUE(PACK_CFG_RESET)
  ) u_pack_shadow (
      .clk_i,
      .rst_ni,
      .d_i       (pack_shadow_d),
      .q_o       (pack_shadow_q),
      .mismatch_o(pack_shadow_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH($bits(pack_cfg_t)),
      .RESET_VALUE(PACK_CFG_RESET)
  ) u_pack_active (
      .clk_i,
      .rst_ni,
      .d_i       (pack_active_d),
      .q_o       (pack_active_q),
      .mismatch_o(pack_active_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH(STICKY_BITS),
      .RESET_VALUE('0)
  ) u_irq_mask (
      .clk_i,
      .rst_ni,
      .d_i       (irq_mask_d),
      .q_o       (irq_mask_q),
      .mismatch_o(irq_mask_mismatch)
  );

  rbt_tmr_reg #(
      .WIDTH(APB_DATA_W),
      .RESET_VALUE(RATE_GATE_RESET)
  ) u_rate_gate (
      .clk_i,
      .rst_ni,
      .d_i       (rate_gate_d),
      .q_o       (rate_gate_q),
      .mismatch_o(rate_gate_mismatch)
  );

  assign tmr_mismatch = shadow_mismatch || active_mismatch || irq_mask_mismatch ||
      rate_gate_mismatch || (|chan_shadow_mismatch) || (|chan_active_mismatch) ||
      run_shadow_mismatch || run_active_mismatch || pack_shadow_mismatch || pack_active_mismatch ||
      apply_guard_mismatch || clear_mismatch || status_mismatch || calib_tmr_error ||
      walk_tmr_error || monitor_tmr_error;

  // Calibration controls and the window onto the groups' tables and histograms
  rbt_regs_calib u_calib (
      .clk_i,
      .rst_ni,
      .psel_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .write_i       (write_ok),
      .command_i     (command_write),
      .complete_i    (complete),
      .now_i,
      .mapped_o      (calib_mapped),
      .read_only_o   (calib_read_only),
      .range_error_o (calib_range_error),
      .rdata_o       (calib_rdata),
      .ready_o       (calib_ready),
      .answer_valid_o(calib_answer_valid),
      .answer_rdata_o(calib_answer_rdata),
      .answer_error_o(calib_answer_error),
      .calib_log2_o,
      .calib_start_o,
      .calib_abort_o,
      .calib_start_time_o,
      .calib_access_o,
      .calib_answer_i,
      .calib_state_i,
      .tmr_error_o   (calib_tmr_error)
  );

  // Walk correction configuration, swap requests, state and the window onto the walk tables
  rbt_regs_walk u_walk (
      .clk_i,
      .rst_ni,
      .psel_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .write_i           (write_ok),
      .complete_i        (complete),
      .copy_i            (copy),
      .mapped_o          (walk_mapped),
      .read_only_o       (walk_read_only),
      .range_error_o     (walk_range_error),
      .shadow_write_o    (walk_shadow_write),
      .rdata_o           (walk_rdata),
      .ready_o           (walk_ready),
      .answer_valid_o    (walk_answer_valid),
      .answer_rdata_o    (walk_answer_rdata),
      .answer_error_o    (walk_answer_error),
      .chan_write_i      (write_ok && sel_chan_cfg),
      .chan_index_i      (chan_index),
      .chan_walk_i       (merged[CHAN_CFG_WALK_BIT]),
      .chan_walk_shadow_o(chan_walk_shadow),
      .chan_walk_active_o(chan_walk_active),
      .queue_loss_i      (chan_queue_loss_i),
      .ring_loss_i       (chan_ring_loss_i),
      .walk_loss_i       (chan_walk_loss_i),
      .loss_first_o      (loss_first),
      .loss_second_o     (loss_second),
      .walk_lost_o       (walk_lost),
      .walk_cfg_o,
      .walk_swap_request_o,
      .walk_access_o,
      .walk_answer_i,
      .walk_state_i,
      .walk_swap_requested_i,
      .tmr_error_o       (walk_tmr_error)
  );

  // The counters and monitors take a clear from flops of their own, as its net reaches every
  // counter bit. A clear taken at edge n is carried out at n + 1 with the state that a clear
  // at n leaves there, so each count drops the same increments. No read sees a count between
  // the two edges, because the clearing write's response takes that cycle.
  rbt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_clear (
      .clk_i,
      .rst_ni,
      .d_i       (clear_counters),
      .q_o       (cleared),
      .mismatch_o(clear_mismatch)
  );

  // Count; a disagreement anywhere counts once per cycle
  always_comb begin
    pulse = cnt_pulse_i;
    pulse[CNT_TMR_DISAGREE] = {
      {(NUM_CHANNELS - 1) {1'b0}}, |cnt_pulse_i[CNT_TMR_DISAGREE] || tmr_mismatch
    };
  end

  rbt_regs_counters u_counters (
      .clk_i,
      .rst_ni,
      .pulse_i(pulse),
      .clear_i(cleared),
      .count_o(count),
      .event_o(count_event)
  );

  // The monitor adds two losses a cycle, so queue, ring and walk losses come on the two lanes
  // that the walk registers fill
  rbt_monitor u_monitor (
      .clk_i,
      .rst_ni,
      .rate_gate_i      (rate_gate_q),
      .restart_i        (gate_restart_q),
      .chan_hit_i,
      .chan_queue_loss_i(loss_first),
      .chan_ring_loss_i (loss_second),
      .clear_i          (cleared),
      .hits_o           (chan_hits),
      .losses_o         (chan_losses),
      .tmr_error_o      (monitor_tmr_error)
  );

  // Pad the counters to the index range, so no read leaves the table
  assign count_table = {{(64 - NUM_COUNTERS) {32'd0}}, count};

  // Set sticky bits from the counter events; a set wins over a clear in the same cycle
  /* verilator lint_off UNUSEDSIGNAL */
  sticky_reg_t set;  // reserved bits unused
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    set = '0;
    set.malformed = count_event[CNT_MALFORMED];
    set.number_jump = count_event[CNT_NUMBER_JUMPS];
    set.resync_error = count_event[CNT_RESYNC_ERRORS];
    set.trigger_lost = count_event[CNT_LOST_TRIGGERS];
    set.event_dropped = count_event[CNT_DROPPED_EVENTS];
    set.hit_lost = count_event[CNT_QUEUE_LOSSES] || count_event[CNT_RING_LOSSES] || walk_lost;
    set.ecc_corrected = count_event[CNT_ECC_CORRECTED];
    set.ecc_uncorrectable = count_event[CNT_ECC_UNCORRECTABLE];
    set.tmr_disagree = count_event[CNT_TMR_DISAGREE];
    set.expired = count_event[CNT_EXPIRED];
    set.truncated = count_event[CNT_TRUNCATED];
    set.time_invalid = fast_in_reset_i;
    set.status_error = count_event[CNT_STATUS_ERRORS];
    set.calib_done = calib_done_q;
    set.decode_repair = count_event[CNT_DECODE_REPAIRS];
    set.calib_fold = count_event[CNT_CALIB_FOLDS];
    sticky_set = set[STICKY_BITS-1:0];
    sticky_d = sticky_q;
    if (write_ok && sel_sticky) begin
      sticky_d = sticky_q & ~(pwdata_i[STICKY_BITS-1:0] & strobe_mask[STICKY_BITS-1:0]);
    end
    sticky_d = sticky_d | sticky_set;
  end

  // Fetch read data and check the access in the setup phase. Only APB writes change what the
  // check reads, so it still holds when the access is taken.
  always_comb begin
    status_reg_t status;
    status = '{
        reserved: '0,
        streaming: run_active_q.mode == RUN_STREAMING,
        irq: irq_q,
        shadow_pending: shadow_pending_q,
        busy: busy_i,
        time_valid: time_valid_i,
        spill_open: spill_open_i
    };
    rdata_d = '0;
    if (sel_id) rdata_d = ID_VALUE;
    if (sel_version) rdata_d = VERSION_VALUE;
    if (sel_status) rdata_d = apb_data_t'(status);
    if (sel_sticky) rdata_d = apb_data_t'(sticky_q);
    if (sel_irq_mask) rdata_d = apb_data_t'(irq_mask_q);
    if (sel_rate_gate) rdata_d = rate_gate_q;
    if (sel_shadow) rdata_d = global_word(shadow_q, global_index);
    if (sel_active) rdata_d = global_word(active_q, global_index);
    if (sel_counter) rdata_d = count_table[counter_index];
    if (sel_chan_cfg) rdata_d = chan_word(chan_shadow_q[chan_index], chan_walk_shadow[chan_index]);
    if (sel_chan_active) begin
      rdata_d = chan_word(chan_active_q[chan_index], chan_walk_active[chan_index]);
    end
    if (sel_chan_hits) rdata_d = chan_hits[chan_index];
    if (sel_chan_losses) rdata_d = chan_losses[chan_index];
    if (sel_run) rdata_d = run_word(run_shadow_q, run_index);
    if (sel_run_active) rdata_d = run_word(run_active_q, run_index);
    if (sel_pack) rdata_d = pack_word(pack_shadow_q, pack_index);
    if (sel_pack_active) rdata_d = pack_word(pack_active_q, pack_index);
    if (calib_mapped) rdata_d = calib_rdata;
    if (walk_mapped) rdata_d = walk_rdata;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= 1'b0;
      gate_restart_q <= 1'b0;
      rdata_q        <= '0;
      irq_q          <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      gate_restart_q <= write_ok && sel_rate_gate;
      if (psel_i) begin
        rdata_q <= rdata_d;
      end
      irq_q <= |(sticky_q & irq_mask_q);
    end
  end

  // step the status state
  always_comb begin
    status_d = status_q;
    if (psel_i) begin
      status_d.early_error = early_error;
    end
    status_d.sticky = sticky_d;
    if (write_ok && (sel_shadow || sel_chan_cfg || sel_run || sel_pack || walk_shadow_write)) begin
      status_d.shadow_pending = 1'b1;
    end else if (copy) begin
      status_d.shadow_pending = 1'b0;
    end
    status_d.calib_done = |calib_done_i;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(status_state_t)),
      .RESET_VALUE('0)
  ) u_status (
      .clk_i,
      .rst_ni,
      .d_i       (status_d),
      .q_o       (status_q),
      .mismatch_o(status_mismatch)
  );

  assign early_error_q = status_q.early_error;
  assign sticky_q = status_q.sticky;
  assign shadow_pending_q = status_q.shadow_pending;
  assign calib_done_q = status_q.calib_done;

  // Register the response at the edge that takes the access. The voted window and spill
  // state reach the port only through these flops.
  assign pready_d = taken && calib_ready && walk_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pready_d && error;
      if (pready_d) begin
        prdata_q <= rdata_q;
        if (calib_answer_valid) prdata_q <= calib_answer_rdata;
        if (walk_answer_valid) prdata_q <= walk_answer_rdata;
      end
    end
  end

  assign prdata_o = prdata_q;
  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign core_ready_o = ready_q;
  assign global_cfg_o = active_q;
  assign latency_next_o = active_d.latency;
  assign chan_cfg_o = chan_active_q;
  assign run_cfg_o = run_active_q;
  assign pack_cfg_o = pack_active_q;
  assign cfg_copy_o = copy;
  assign cfg_time_o = bos_i ? bos_time_i : now_i + CORE_TICKS;
  assign irq_o = irq_q;

  // APB4 protocol
  `RBT_ASSERT(EnableAfterSetup, $rose(penable_i) |-> $past(psel_i) && psel_i, clk_i, rst_ni)
  `RBT_ASSERT(AddressStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i), clk_i,
              rst_ni)
  `RBT_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i && $past(taken), clk_i, rst_ni)
  `RBT_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o, clk_i, rst_ni)
  `RBT_ASSERT(FirstAccessWaits, psel_i && !penable_i |=> !pready_o, clk_i, rst_ni)
  `RBT_ASSERT(ActiveHoldsInSpill, spill_open_i && !bos_i |=> $stable(active_q) && $stable
                                  (run_active_q) && $stable(pack_active_q) && $stable(walk_cfg_o),
              clk_i, rst_ni)
  `RBT_ASSERT(HeldInWait, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                          (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i),
              clk_i, rst_ni)
  `RBT_ASSERT(DirectOneWait, taken && !sel_window |=> pready_o, clk_i, rst_ni)
  `RBT_ASSERT(OneWindowAnswers, !(calib_answer_valid && walk_answer_valid), clk_i, rst_ni)
  `RBT_ASSERT(DirectWriteAgrees, taken && !sel_window |-> write_ok == (pwrite_i && !error), clk_i,
              rst_ni)
  `RBT_ASSERT(ApplyAgrees, apply == (write_ok && sel_ctrl && pstrb_i[0] && pwdata_i[CTRL_APPLY]),
              clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(ReadDataKnown, prdata_o, clk_i, rst_ni)
  `RBT_COVER(ApplyRefused, taken && apply_refused, clk_i, rst_ni)
  `RBT_COVER(ApplyRefusedOpening, taken && apply_refused && !apply_guard_q.spill_open, clk_i,
             rst_ni)
  `RBT_COVER(WriteMeetsCopy, write_ok && sel_shadow && bos_i, clk_i, rst_ni)

endmodule
