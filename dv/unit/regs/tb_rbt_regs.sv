// Register block testbench

module tb_rbt_regs;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_TRANSFERS = 1500;

  // Addresses and reset values as the interface specification gives them
  localparam logic [11:0] CHAN_ACTIVE_BASE = 12'hA00;
  localparam logic [31:0] SHADOW_RESET[8] = '{
      32'd7963,
      32'd62,
      32'd2047,
      32'd249,
      32'd0,
      (32'd24 << 16) | 32'd8,
      (32'd48 << 16) | 32'd16,
      (32'd192 << 16) | 32'd64
  };
  localparam logic [31:0] SHADOW_FIELDS[8] = '{
      32'h0000_3FFF,
      32'h0000_07FF,
      32'h0000_07FF,
      32'h0000_03FF,
      32'h0000_FFFF,
      32'h03FF_03FF,
      32'h03FF_03FF,
      32'h03FF_03FF
  };
  localparam int unsigned BUSY_DEPTH[8] = '{0, 0, 0, 0, 0, 32, 64, 256};
  localparam logic [31:0] CHAN_RESET = 32'h0000_0014;
  localparam logic [31:0] RATE_RESET = 32'd311_040;
  localparam logic [31:0] STICKY_ALL = 32'h0000_FFFF;
  localparam logic [31:0] RUN_RESET[3] = '{32'd0, 32'd128, 32'd0};
  localparam logic [31:0] RUN_FIELDS[3] = '{32'h1, 32'h7FF, 32'h1};
  localparam logic [31:0] PACK_RESET_WORDS[2] = '{32'd0, 32'd12};
  localparam logic [31:0] PACK_FIELDS[2] = '{32'h1, 32'h1F};
  localparam logic [31:0] CALIB_HITS_RESET_VALUE = 32'd16;
  localparam logic [31:0] CALIB_ADDR_FIELDS = 32'h0000_3FFF;
  localparam int unsigned BINS = 32;
  localparam int unsigned ANSWER_BOUND = 16;
  localparam logic [31:0] WALK_SHIFT_RESET_VALUE = 32'd9;
  localparam logic [31:0] WALK_ADDR_FIELDS = 32'h0000_1FFF;
  localparam logic [31:0] CHAN_FIELDS = 32'h0001_FFFF;
  localparam int unsigned SEGMENTS = 32;
  localparam int unsigned WALK_SWAPS_INDEX = 26;
  localparam int unsigned SPEC_COUNTERS = 27;

  logic clk;
  logic rst_n;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic pready, pslverr;
  logic bos, spill_open, time_valid, fast_in_reset, busy;
  logic [NUM_COUNTERS-1:0][NUM_CHANNELS-1:0] cnt_pulse;
  logic [NUM_CHANNELS-1:0] chan_hit, chan_queue_loss, chan_ring_loss;
  global_cfg_t                    global_cfg;
  chan_cfg_t   [NUM_CHANNELS-1:0] chan_cfg;
  logic                           irq;
  coarse_t now, bos_time;
  run_cfg_t run_cfg;
  pack_cfg_t pack_cfg;
  logic cfg_copy;
  coarse_t cfg_time;
  calib_log2_t calib_log2;
  logic [NUM_CHANNELS-1:0] calib_start, calib_abort;
  coarse_t calib_start_time;
  calib_access_t [NUM_GROUPS-1:0] calib_access;
  calib_answer_t [NUM_GROUPS-1:0] calib_answer;
  calib_state_t [NUM_GROUPS-1:0] calib_state;
  logic [NUM_GROUPS-1:0] calib_done;
  logic [NUM_CHANNELS-1:0] chan_walk_loss;
  walk_cfg_t [NUM_GROUPS-1:0] walk_cfg;
  logic [NUM_GROUPS-1:0] walk_swap_request;
  walk_access_t [NUM_GROUPS-1:0] walk_access;
  walk_answer_t [NUM_GROUPS-1:0] walk_answer;
  walk_state_t [NUM_GROUPS-1:0] walk_state;
  logic [NUM_GROUPS-1:0] walk_swap_requested;

  int unsigned cycle;
  int unsigned errors;

  // Reference model of the register contents
  logic [31:0] m_shadow[8];
  logic [31:0] m_active[8];
  logic [31:0] m_chan[NUM_CHANNELS];
  logic [31:0] m_chan_active[NUM_CHANNELS];
  logic [31:0] m_irq_mask;
  logic [31:0] m_rate_gate;
  logic [31:0] m_sticky;
  logic m_pending;
  longint unsigned m_count[SPEC_COUNTERS];
  longint unsigned m_losses[NUM_CHANNELS];
  logic [31:0] m_run[3];
  logic [31:0] m_run_active[3];
  logic [31:0] m_pack[2];
  logic [31:0] m_pack_active[2];
  logic [31:0] m_calib_hits;
  logic [31:0] m_calib_addr;
  logic [8:0] m_table[NUM_GROUPS][2][GROUP_CHANNELS][BINS];
  logic [20:0] m_hist[NUM_GROUPS][GROUP_CHANNELS][BINS];
  logic [NUM_CHANNELS-1:0] m_exp_start, m_exp_abort;
  bit                 m_exp_copy;
  logic [31:0] m_walk_shift;
  logic [31:0] m_walk_shift_active;
  logic [31:0] m_walk_addr;
  logic [NUM_GROUPS-1:0] m_walk_requested;
  logic [NUM_GROUPS-1:0] m_exp_swap;
  logic [21:0] m_walk_table[NUM_GROUPS][2][GROUP_CHANNELS][SEGMENTS];

  // Group model: its own table and histogram contents, answer latency and read errors
  logic        [ 8:0] g_table             [NUM_GROUPS] [             2][GROUP_CHANNELS] [BINS];
  logic        [20:0] g_hist              [NUM_GROUPS] [GROUP_CHANNELS][          BINS];
  int unsigned        g_latency_max;
  bit                 g_read_error        [NUM_GROUPS];
  bit                 g_silent;
  int unsigned        g_answers;
  int unsigned        g_last_answer_cycle;

  // Walk side of the group model: tables, requests taken from the pulses, answers
  logic        [21:0] w_table             [NUM_GROUPS] [             2][GROUP_CHANNELS] [SEGMENTS];
  logic [NUM_GROUPS-1:0] w_requested;
  logic [NUM_GROUPS-1:0] w_taken_at_bos;
  int unsigned        w_latency_max;
  bit                 w_silent;
  int unsigned        w_answers;
  int unsigned        w_last_answer_cycle;
  logic [NUM_GROUPS-1:0] seen_swap;
  int unsigned swap_cycles;
  int unsigned swap_edge;
  int unsigned take_edge;

  // Pulses seen by the monitor since the last write
  logic [NUM_CHANNELS-1:0] seen_start, seen_abort;
  int unsigned pulse_cycles;
  int unsigned copy_count;
  int unsigned last_waits;
  bit held_in_reset;

  // Sources, stimulus kinds and write forms of the clear tests
  localparam int unsigned SOURCE_QUEUE = SPEC_COUNTERS;
  localparam int unsigned SOURCE_RING = SPEC_COUNTERS + 1;
  localparam int unsigned SOURCE_WALK = SPEC_COUNTERS + 2;
  localparam int unsigned SOURCES = SPEC_COUNTERS + 3;
  localparam int unsigned TARGETS = SPEC_COUNTERS + NUM_CHANNELS;
  localparam int unsigned LATENCY_LIMIT = 12;
  localparam int unsigned CLEAR_REACH = 8;
  localparam int unsigned CLEAR_SLOTS = 2 * CLEAR_REACH + 1;
  localparam int unsigned SHOW_SPAN = 48;
  localparam int unsigned SPAN_CLEAR = 16;
  localparam int KIND_ONE = 0;
  localparam int KIND_SUM = 1;
  localparam int KIND_CYCLE = 2;
  localparam int KIND_LOSS = 3;
  localparam int KIND_ALL = 4;
  localparam int KINDS = 5;
  localparam int CLEAR_PLAIN = 0;
  localparam int CLEAR_IN_SPILL = 1;
  localparam int CLEAR_APPLY = 2;
  localparam int CLEAR_APPLY_REFUSED = 3;
  localparam int CLEAR_NO_STROBE = 4;
  localparam int CLEAR_TWICE = 5;
  localparam int CLEAR_MODES = 6;

  // Clear model. It holds the measured latency of every source and, for each counter and
  // CHAN_LOSSES register, the value before the span and the increments by show edge. Edges
  // count from the start of the span.
  int unsigned source_latency[SOURCES];
  bit source_measured[SOURCES];
  longint unsigned clear_base[TARGETS];
  longint unsigned clear_inc[TARGETS][SHOW_SPAN];
  int clear_at[$];
  string clear_name;
  bit clear_trace;

  // The drop of increments that show at n + 1 or n + 2 is given for counters only. For
  // CHAN_LOSSES either the drop applies or the clear only zeroes it at edge n, and a run is
  // held to whichever it shows first.
  localparam int LOSSES_UNKNOWN = 0;
  localparam int LOSSES_DROP = 1;
  localparam int LOSSES_KEEP = 2;
  int losses_reading;

  rbt_regs dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .psel_i            (psel),
      .penable_i         (penable),
      .pwrite_i          (pwrite),
      .paddr_i           (paddr),
      .pwdata_i          (pwdata),
      .pstrb_i           (pstrb),
      .pprot_i           (pprot),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .bos_i             (bos),
      .spill_open_i      (spill_open),
      .time_valid_i      (time_valid),
      .fast_in_reset_i   (fast_in_reset),
      .busy_i            (busy),
      .now_i             (now),
      .bos_time_i        (bos_time),
      .cnt_pulse_i       (cnt_pulse),
      .chan_hit_i        (chan_hit),
      .chan_queue_loss_i (chan_queue_loss),
      .chan_ring_loss_i  (chan_ring_loss),
      .chan_walk_loss_i  (chan_walk_loss),
      .global_cfg_o      (global_cfg),
      .chan_cfg_o        (chan_cfg),
      .run_cfg_o         (run_cfg),
      .pack_cfg_o        (pack_cfg),
      .cfg_copy_o        (cfg_copy),
      .cfg_time_o        (cfg_time),
      .calib_log2_o      (calib_log2),
      .calib_start_o     (calib_start),
      .calib_abort_o     (calib_abort),
      .calib_start_time_o(calib_start_time),
      .calib_access_o    (calib_access),
      .calib_answer_i    (calib_answer),
      .calib_state_i     (calib_state),
      .calib_done_i      (calib_done),
      .walk_cfg_o        (walk_cfg),
      .walk_swap_request_o(walk_swap_request),
      .walk_access_o     (walk_access),
      .walk_answer_i     (walk_answer),
      .walk_state_i      (walk_state),
      .walk_swap_requested_i(walk_swap_requested),
      .irq_o             (irq)
  );

  // Time base: now shows C of the fast period that began at the last core edge, two ticks a
  // core cycle
  always @(posedge clk) now <= now + coarse_t'(2);

  // Monitor the pulses to the groups: sample in mid-cycle, check after the edge that takes
  // them, when now shows the C of the period that edge begins
  initial begin
    logic [NUM_CHANNELS-1:0] start_v, abort_v;
    coarse_t start_time_v, copy_time_v, bos_time_v;
    logic copy_v, bos_v;
    forever begin
      @(negedge clk);
      start_v = calib_start;
      abort_v = calib_abort;
      start_time_v = calib_start_time;
      copy_v = cfg_copy;
      copy_time_v = cfg_time;
      bos_v = bos;
      bos_time_v = bos_time;
      @(posedge clk);
      #1;
      if (!rst_n) continue;
      if (|start_v || |abort_v) begin
        pulse_cycles++;
        seen_start |= start_v;
        seen_abort |= abort_v;
        if (|start_v && start_time_v !== now) begin
          fail($sformatf("start time %0d, expected %0d", start_time_v, now));
        end
      end
      if (copy_v) begin
        copy_count++;
        if (copy_time_v !== (bos_v ? bos_time_v : now)) begin
          fail($sformatf(
               "copy time %0d, expected %0d (begin-of-spill %b)",
               copy_time_v,
               bos_v ? bos_time_v : now,
               bos_v
               ));
        end
      end
    end
  end

  // Group model: answer every window access after a random latency
  initial begin
    calib_access_t req;
    int g;
    int unsigned latency;
    calib_answer = '0;
    g_answers = 0;
    forever begin
      @(negedge clk);
      g = -1;
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        if (calib_access[k].valid) begin
          if (g >= 0) fail("window access to two groups at once");
          g = k;
        end
      end
      if (g < 0 || !rst_n || g_silent) continue;
      req = calib_access[g];
      latency = $urandom_range(0, g_latency_max);
      if (latency > 0) begin
        repeat (latency) @(posedge clk);
        #1;
      end
      calib_answer[g].done  = 1'b1;
      calib_answer[g].error = 1'b0;
      calib_answer[g].rdata = '0;
      if (req.write) begin
        if (req.histogram) begin
          fail("a histogram write reached a group");
          calib_answer[g].error = 1'b1;
        end else if (req.bank == calib_state[g].active_bank || calib_state[g].swap_pending) begin
          calib_answer[g].error = 1'b1;
        end else begin
          g_table[g][req.bank][req.slice][req.bin] = req.wdata[8:0];
        end
      end else if (g_read_error[g]) begin
        calib_answer[g].error = 1'b1;
        calib_answer[g].rdata = calib_count_t'($urandom);
      end else if (req.histogram) begin
        calib_answer[g].rdata = g_hist[g][req.slice][req.bin];
      end else begin
        calib_answer[g].rdata = {12'($urandom), g_table[g][req.bank][req.slice][req.bin]};
      end
      g_answers++;
      g_last_answer_cycle = cycle;
      @(posedge clk);
      #1;
      calib_answer[g] = '0;
    end
  end

  // Walk side of the group model: answer every window access after a random latency. A
  // write is refused for the active bank and while a swap is requested or pending.
  initial begin
    walk_access_t req;
    int g;
    int unsigned latency;
    walk_answer = '0;
    w_answers = 0;
    forever begin
      @(negedge clk);
      g = -1;
      for (int unsigned k = 0; k < NUM_GROUPS; k++) begin
        if (walk_access[k].valid) begin
          if (g >= 0) fail("walk window access to two groups at once");
          g = k;
        end
        if (rst_n && walk_access[k].valid && calib_access[k].valid) begin
          fail("both windows asked at once");
        end
      end
      if (g < 0 || !rst_n || w_silent) continue;
      req = walk_access[g];
      latency = $urandom_range(0, w_latency_max);
      if (latency > 0) begin
        repeat (latency) @(posedge clk);
        #1;
      end
      walk_answer[g].done  = 1'b1;
      walk_answer[g].error = 1'b0;
      walk_answer[g].rdata = '0;
      if (req.write) begin
        if (req.bank == walk_state[g].active_bank || walk_state[g].swap_pending ||
            w_requested[g]) begin
          walk_answer[g].error = 1'b1;
        end else begin
          w_table[g][req.bank][req.slice][req.segment] = req.wdata;
          if (req.segment == 5'd31) walk_state[g].loaded[req.slice] = 1'b1;
        end
      end else begin
        walk_answer[g].rdata = w_table[g][req.bank][req.slice][req.segment];
      end
      w_answers++;
      w_last_answer_cycle = cycle;
      @(posedge clk);
      #1;
      walk_answer[g] = '0;
    end
  end

  // Swap pulses: the group takes a request at the edge that samples the pulse. A
  // begin-of-spill takes the requests held during its cycle and clears them, and a pulse in
  // that cycle to a group it swaps changes nothing. Walk configuration changes only at the
  // edge after a copy.
  initial begin
    logic [NUM_GROUPS-1:0] swap_v, taken_v, spec_taken_v;
    logic bos_v, copy_v;
    walk_cfg_t [NUM_GROUPS-1:0] walk_cfg_v;
    w_requested = '0;
    w_taken_at_bos = '0;
    forever begin
      @(negedge clk);
      swap_v = walk_swap_request;
      bos_v = bos;
      copy_v = cfg_copy;
      walk_cfg_v = walk_cfg;
      taken_v = '0;
      spec_taken_v = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        taken_v[g] = bos_v && w_requested[g] && !walk_state[g].swap_pending;
        spec_taken_v[g] = bos_v && m_walk_requested[g] && !walk_state[g].swap_pending;
      end
      @(posedge clk);
      #1;
      if (!rst_n) begin
        w_requested = '0;
        continue;
      end
      if (bos_v) w_taken_at_bos = taken_v;
      m_walk_requested &= ~spec_taken_v;
      if (|swap_v) begin
        swap_cycles++;
        swap_edge = cycle;
        seen_swap |= swap_v;
      end
      w_requested = (w_requested | swap_v) & ~taken_v;
      if (walk_cfg !== walk_cfg_v && !copy_v) fail("walk configuration changed without a copy");
    end
  end

  assign walk_swap_requested = w_requested;

  // Check the response outside transfers: pready only in the access phase and never in reset,
  // pslverr only with pready, and exactly one wait state before a direct access completes
  initial begin
    int unsigned access_cycles;
    access_cycles = 0;
    @(posedge clk);
    forever begin
      @(negedge clk);
      if (pready !== 1'b0 && (!rst_n || !(psel && penable))) begin
        fail($sformatf("pready %b outside the access phase (reset %b)", pready, !rst_n));
      end
      if (pslverr !== 1'b0 && pready !== 1'b1) fail("pslverr without pready");
      if (psel && penable && rst_n) access_cycles++;
      else access_cycles = 0;
      if (pready === 1'b1 && access_cycles != 2 && paddr != 12'h0A8 && paddr != 12'h0BC &&
          !held_in_reset) begin
        fail($sformatf("access to 0x%03h completed in access-phase cycle %0d, expected 2", paddr,
                       access_cycles));
      end
      if (pready === 1'b1) access_cycles = 0;
    end
  end

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Wait for a number of clock edges, then step past the edge
  task automatic cycles(int unsigned n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // APB host: inputs change 1 ns after an edge, outputs are sampled in mid-cycle
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom);
    cycles(1);
    penable = 1'b1;
    last_waits = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      last_waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    cycles(1);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_check(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                             logic expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf(
           "write 0x%03h = 0x%08h strobe %b: pslverr %b, expected %b",
           addr,
           data,
           strb,
           err,
           expect_err
           ));
    end
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] expected, logic expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err !== expect_err) begin
      fail($sformatf("read 0x%03h: pslverr %b, expected %b", addr, err, expect_err));
    end else if (!expect_err && rdata !== expected) begin
      fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, rdata, expected));
    end
  endtask

  // Model: merged value of a strobed write
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    for (int lane = 0; lane < 4; lane++) begin
      value[lane*8+:8] = strb[lane] ? data[lane*8+:8] : old[lane*8+:8];
    end
    return value;
  endfunction

  function automatic bit shadow_legal(int index, logic [31:0] value);
    int unsigned low, high;
    case (index)
      0: return value >= 16 && value <= 15926;
      1: return value >= 1 && value <= 1991;
      3: return value >= 1;
      5, 6, 7: begin
        low  = value[9:0];
        high = value[25:16];
        return low <= high && high <= BUSY_DEPTH[index];
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic bit chan_legal(logic [31:0] value);
    return value[8:3] >= 2 && value[15:9] <= 64;
  endfunction

  // Model: group and channel of the window pointer
  function automatic int pointer_group();
    return m_calib_addr[11:9];
  endfunction

  function automatic int pointer_slice();
    return m_calib_addr[8:5];
  endfunction

  function automatic void pointer_step();
    m_calib_addr[11:0] = m_calib_addr[11:0] + 12'd1;
  endfunction

  // Model: group and channel of the walk window pointer, stepped over segment and channel
  function automatic int walk_group();
    return m_walk_addr[11:9];
  endfunction

  function automatic int walk_slice();
    return m_walk_addr[8:5];
  endfunction

  function automatic void walk_step();
    m_walk_addr[11:0] = m_walk_addr[11:0] + 12'd1;
  endfunction

  // Model: write; returns the expected pslverr
  function automatic logic model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    int index;
    m_exp_start = '0;
    m_exp_abort = '0;
    m_exp_copy  = 1'b0;
    m_exp_swap  = '0;
    if (addr[1:0] != 0) return 1'b1;
    if (addr >= 12'h040 && addr <= 12'h048) begin
      index = (addr - 12'h040) / 4;
      value = merge(m_run[index], data, strb) & RUN_FIELDS[index];
      if (index == 1 && (value < 128 || value > 1991)) return 1'b1;
      m_run[index] = value;
      m_pending = 1'b1;
      return 1'b0;
    end
    if (addr == 12'h0D0 || addr == 12'h0D4) begin
      index = addr[2];
      value = merge(m_pack[index], data, strb) & PACK_FIELDS[index];
      if (index == 1 && (value < 8 || value > 18)) return 1'b1;
      m_pack[index] = value;
      m_pending = 1'b1;
      return 1'b0;
    end
    if (addr >= 12'h050 && addr <= 12'h06C) begin
      index = (addr & 12'h00C) / 4;
      value = data & merge('0, '1, strb);
      if (addr < 12'h060) m_exp_start[32*index+:32] = value;
      else m_exp_abort[32*index+:32] = value;
      return 1'b0;
    end
    if (addr >= 12'h070 && addr <= 12'h0A0) return 1'b1;
    if (addr == 12'h0B4 || (addr >= 12'h0C0 && addr <= 12'h0CC)) return 1'b1;
    if (addr == 12'h0AC) begin
      value = merge(m_walk_shift, data, strb) & 32'hF;
      if (value < 4 || value > 14) return 1'b1;
      m_walk_shift = value;
      m_pending = 1'b1;
      return 1'b0;
    end
    if (addr == 12'h0B0) begin
      m_exp_swap = data[7:0] & merge('0, '1, strb) & 32'hFF;
      m_walk_requested |= m_exp_swap;
      return 1'b0;
    end
    if (addr == 12'h0B8) begin
      m_walk_addr = merge(m_walk_addr, data, strb) & WALK_ADDR_FIELDS;
      return 1'b0;
    end
    if (addr == 12'h0BC) begin
      int g;
      int slice;
      int bank;
      int segment;
      g = walk_group();
      slice = walk_slice();
      bank = m_walk_addr[12];
      segment = m_walk_addr[4:0];
      if (bank == walk_state[g].active_bank || walk_state[g].swap_pending || m_walk_requested[g])
        return 1'b1;
      value = merge(32'(m_walk_table[g][bank][slice][segment]), data, strb);
      m_walk_table[g][bank][slice][segment] = value[21:0];
      walk_step();
      return 1'b0;
    end
    if (addr == 12'h04C) begin
      value = merge(m_calib_hits, data, strb) & 32'h1F;
      if (value < 12 || value > 20) return 1'b1;
      m_calib_hits = value;
      return 1'b0;
    end
    if (addr == 12'h0A4) begin
      m_calib_addr = merge(m_calib_addr, data, strb) & CALIB_ADDR_FIELDS;
      return 1'b0;
    end
    if (addr == 12'h0A8) begin
      int g;
      int slice;
      int bank;
      int bin;
      g = pointer_group();
      slice = pointer_slice();
      bank = m_calib_addr[12];
      bin = m_calib_addr[4:0];
      if (m_calib_addr[13] || bank == calib_state[g].active_bank || calib_state[g].swap_pending)
        return 1'b1;
      value = merge(32'(m_table[g][bank][slice][bin]), data, strb);
      m_table[g][bank][slice][bin] = value[8:0];
      pointer_step();
      return 1'b0;
    end
    if (addr >= 12'h020 && addr <= 12'h03C) begin
      index = (addr - 12'h020) / 4;
      value = merge(m_shadow[index], data, strb) & SHADOW_FIELDS[index];
      if (!shadow_legal(index, value)) return 1'b1;
      m_shadow[index] = value;
      m_pending = 1'b1;
      return 1'b0;
    end
    if (addr >= 12'h400 && addr <= 12'h5FC) begin
      index = (addr - 12'h400) / 4;
      value = merge(m_chan[index], data, strb) & CHAN_FIELDS;
      if (!chan_legal(value)) return 1'b1;
      m_chan[index] = value;
      m_pending = 1'b1;
      return 1'b0;
    end
    case (addr)
      12'h008: begin
        if (strb[0] && data[0] && spill_open) return 1'b1;
        if (strb[0] && data[0]) begin
          model_copy();
          m_exp_copy = 1'b1;
        end
        if (strb[0] && data[1]) model_clear();
        return 1'b0;
      end
      12'h010: begin
        m_sticky &= ~(data & merge('0, '1, strb));
        return 1'b0;
      end
      12'h014: begin
        m_irq_mask = merge(m_irq_mask, data, strb) & STICKY_ALL;
        return 1'b0;
      end
      12'h018: begin
        value = merge(m_rate_gate, data, strb);
        if (value == 0) return 1'b1;
        m_rate_gate = value;
        return 1'b0;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic void model_copy();
    m_walk_shift_active = m_walk_shift;
    m_active = m_shadow;
    m_chan_active = m_chan;
    m_run_active = m_run;
    m_pack_active = m_pack;
    m_pending = 1'b0;
  endfunction

  // Model: a state word of four channel masks, channel 32k + i in bit i of word k
  function automatic logic [31:0] state_word(int kind, int k);
    logic [31:0] word;
    for (int i = 0; i < 32; i++) begin
      int c;
      c = 32 * k + i;
      case (kind)
        0: word[i] = calib_state[c/16].running[c%16];
        1: word[i] = calib_state[c/16].done[c%16];
        default: word[i] = calib_state[c/16].skipped[c%16];
      endcase
    end
    return word;
  endfunction

  function automatic logic [31:0] bank_word();
    logic [31:0] word;
    word = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      word[g] = calib_state[g].active_bank;
      word[8+g] = calib_state[g].swap_pending;
      word[16+g] = calib_state[g].active_valid;
    end
    return word;
  endfunction

  // Model: WALK_STATUS and WALK_LOADED from the group state, one bit per group or channel
  function automatic logic [31:0] walk_status_word();
    logic [31:0] word;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      word[g] = m_walk_requested[g];
      word[8+g] = walk_state[g].swap_pending;
      word[16+g] = walk_state[g].active_bank;
      word[24+g] = walk_state[g].active_valid;
    end
    return word;
  endfunction

  function automatic logic [31:0] walk_loaded_word(int k);
    logic [31:0] word;
    for (int i = 0; i < 32; i++) word[i] = walk_state[(32*k+i)/16].loaded[(32*k+i)%16];
    return word;
  endfunction

  function automatic void model_clear();
    foreach (m_count[n]) m_count[n] = 0;
    foreach (m_losses[c]) m_losses[c] = 0;
  endfunction

  // Model: read; mapped reports whether the address exists, modelled whether the
  // returned value is the expected read data
  function automatic logic [31:0] model_read(logic [11:0] addr, output bit mapped,
                                             output bit modelled);
    mapped   = 1'b1;
    modelled = 1'b1;
    if (addr[1:0] != 0) begin
      mapped = 1'b0;
      return '0;
    end
    if (addr >= 12'h020 && addr <= 12'h03C) return m_shadow[(addr-12'h020)/4];
    if (addr >= 12'h120 && addr <= 12'h13C) return m_active[(addr-12'h120)/4];
    if (addr >= 12'h040 && addr <= 12'h048) return m_run[(addr-12'h040)/4];
    if (addr >= 12'h140 && addr <= 12'h148) return m_run_active[(addr-12'h140)/4];
    if (addr >= 12'h050 && addr <= 12'h06C) return '0;
    if (addr >= 12'h070 && addr <= 12'h09C) return state_word((addr - 12'h070) / 16, addr[3:2]);
    if (addr >= 12'h200 && addr < 12'h200 + 4 * SPEC_COUNTERS) begin
      return m_count[(addr-12'h200)/4] > 32'hFFFF_FFFF ? 32'hFFFF_FFFF :
          32'(m_count[(addr-12'h200)/4]);
    end
    if (addr >= 12'h400 && addr <= 12'h5FC) return m_chan[(addr-12'h400)/4];
    if (addr >= CHAN_ACTIVE_BASE && addr <= CHAN_ACTIVE_BASE + 12'h1FC) begin
      return m_chan_active[(addr-CHAN_ACTIVE_BASE)/4];
    end
    if (addr >= 12'h800 && addr <= 12'h9FC) begin
      return m_losses[(addr-12'h800)/4] > 32'hFFFF_FFFF ? 32'hFFFF_FFFF :
          32'(m_losses[(addr-12'h800)/4]);
    end
    if (addr >= 12'h600 && addr <= 12'h7FC) begin
      modelled = 1'b0;
      return '0;
    end
    case (addr)
      12'h000: return 32'h5254_4443;
      12'h004: return 32'h0001_0000;
      12'h008: return '0;
      12'h00C:
      return {
        26'd0, m_run_active[0][0], |(m_sticky & m_irq_mask), m_pending, busy, time_valid, spill_open
      };
      12'h010: return m_sticky;
      12'h014: return m_irq_mask;
      12'h018: return m_rate_gate;
      12'h04C: return m_calib_hits;
      12'h0A0: return bank_word();
      12'h0A4: return m_calib_addr;
      12'h0AC: return m_walk_shift;
      12'h0B0: return '0;
      12'h0B4: return walk_status_word();
      12'h0B8: return m_walk_addr;
      12'h0C0, 12'h0C4, 12'h0C8, 12'h0CC: return walk_loaded_word((addr - 12'h0C0) / 4);
      12'h1AC: return m_walk_shift_active;
      12'h0D0, 12'h0D4: return m_pack[addr[2]];
      12'h1D0, 12'h1D4: return m_pack_active[addr[2]];
      default: begin
        mapped = 1'b0;
        return '0;
      end
    endcase
  endfunction

  task automatic model_reset();
    for (int i = 0; i < 8; i++) begin
      m_shadow[i] = SHADOW_RESET[i];
      m_active[i] = SHADOW_RESET[i];
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      m_chan[c] = CHAN_RESET;
      m_chan_active[c] = CHAN_RESET;
      m_losses[c] = 0;
    end
    foreach (m_count[n]) m_count[n] = 0;
    m_irq_mask = '0;
    m_rate_gate = RATE_RESET;
    m_sticky = '0;
    m_pending = 1'b0;
    m_run = RUN_RESET;
    m_run_active = RUN_RESET;
    m_pack = PACK_RESET_WORDS;
    m_pack_active = PACK_RESET_WORDS;
    m_calib_hits = CALIB_HITS_RESET_VALUE;
    m_calib_addr = '0;
    m_walk_shift = WALK_SHIFT_RESET_VALUE;
    m_walk_shift_active = WALK_SHIFT_RESET_VALUE;
    m_walk_addr = '0;
    m_walk_requested = '0;
  endtask

  // Fill the group model and the spec model with the same random contents
  task automatic fill_windows();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        for (int b = 0; b < BINS; b++) begin
          g_hist[g][s][b] = 21'($urandom);
          m_hist[g][s][b] = g_hist[g][s][b];
          for (int k = 0; k < 2; k++) begin
            g_table[g][k][s][b] = 9'($urandom);
            m_table[g][k][s][b] = g_table[g][k][s][b];
            w_table[g][k][s][b] = 22'($urandom);
            m_walk_table[g][k][s][b] = w_table[g][k][s][b];
          end
        end
      end
    end
  endtask

  // Random calibration state of every group
  task automatic random_calib_state();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      calib_state[g] = '{
          running: 16'($urandom),
          done: 16'($urandom),
          skipped: 16'($urandom),
          active_bank: 1'($urandom),
          active_valid: 1'($urandom),
          swap_pending: $urandom_range(0, 3) == 0
      };
    end
  endtask

  // Random walk state of every group, without swaps pending
  task automatic random_walk_state();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      walk_state[g] = '{
          loaded: 16'($urandom),
          active_bank: 1'($urandom),
          active_valid: 1'($urandom),
          swap_pending: 1'b0
      };
    end
  endtask

  // Read WALK_DATA and compare with the spec model; the pointer steps after every read
  task automatic walk_data_read();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic err;
    int start;
    expected = 32'(m_walk_table[walk_group()][m_walk_addr[12]][walk_slice()][m_walk_addr[4:0]]);
    start = w_answers;
    apb(1'b0, 12'h0BC, '0, '0, rdata, err);
    if (w_answers != start + 1) begin
      fail($sformatf("walk window read asked %0d times", w_answers - start));
    end
    if (err !== 1'b0) begin
      fail($sformatf("walk window read at 0x%04h: pslverr", m_walk_addr));
    end else if (rdata !== expected) begin
      fail($sformatf(
           "walk window read at 0x%04h: 0x%08h, expected 0x%08h", m_walk_addr, rdata, expected));
    end
    if (cycle <= w_last_answer_cycle) fail("walk window read completed before the answer");
    walk_step();
  endtask

  // Read CALIB_DATA and compare with the spec model; the pointer steps after every read
  task automatic data_read();
    logic [31:0] rdata;
    logic [31:0] expected;
    logic err;
    int g;
    int start;
    g = pointer_group();
    expected = m_calib_addr[13] ? 32'(m_hist[g][pointer_slice()][m_calib_addr[4:0]]) :
        32'(m_table[g][m_calib_addr[12]][pointer_slice()][m_calib_addr[4:0]]);
    start = g_answers;
    apb(1'b0, 12'h0A8, '0, '0, rdata, err);
    if (g_answers != start + 1) fail($sformatf("window read asked %0d times", g_answers - start));
    if (err !== g_read_error[g]) begin
      fail($sformatf("window read at 0x%04h: pslverr %b", m_calib_addr, err));
    end else if (!err && rdata !== expected) begin
      fail($sformatf("window read at 0x%04h: 0x%08h, expected 0x%08h", m_calib_addr, rdata, expected
           ));
    end
    if (cycle <= g_last_answer_cycle) fail("window read completed before the answer");
    pointer_step();
  endtask

  // Read one address and compare with the model
  task automatic check_addr(logic [11:0] addr);
    logic [31:0] expected;
    bit mapped;
    bit modelled;
    if (addr == 12'h0A8) begin
      data_read();
      return;
    end
    if (addr == 12'h0BC) begin
      walk_data_read();
      return;
    end
    expected = model_read(addr, mapped, modelled);
    if (!modelled) begin
      logic [31:0] rdata;
      logic err;
      apb(1'b0, addr, '0, '0, rdata, err);
      if (err) fail($sformatf("read 0x%03h: pslverr", addr));
    end else begin
      read_check(addr, expected, !mapped);
    end
  endtask

  // Compare the active outputs with the model
  task automatic check_outputs();
    logic [31:0] word;
    word = 32'(global_cfg.latency);
    if (word !== m_active[0])
      fail($sformatf("active latency %0d, expected %0d", word, m_active[0]));
    word = 32'(global_cfg.window);
    if (word !== m_active[1]) fail($sformatf("active window %0d, expected %0d", word, m_active[1]));
    word = 32'(global_cfg.hit_limit);
    if (word !== m_active[2]) fail("active hit limit");
    word = 32'(global_cfg.orphan_timeout);
    if (word !== m_active[3]) fail("active orphan timeout");
    word = 32'(global_cfg.resync_offset);
    if (word !== m_active[4]) fail("active resync offset");
    if ({global_cfg.busy_trigger.high, global_cfg.busy_trigger.low} !==
        {m_active[5][25:16], m_active[5][9:0]})
      fail("active busy trigger");
    if ({global_cfg.busy_fragment.high, global_cfg.busy_fragment.low} !==
        {m_active[6][25:16], m_active[6][9:0]})
      fail("active busy fragment");
    if ({global_cfg.busy_readout.high, global_cfg.busy_readout.low} !==
        {m_active[7][25:16], m_active[7][9:0]})
      fail("active busy readout");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      word = {
        15'd0,
        walk_cfg[c/16].enable[c%16],
        chan_cfg[c].glitch,
        chan_cfg[c].dead_time,
        chan_cfg[c].mode,
        chan_cfg[c].enable
      };
      if (word !== m_chan_active[c]) begin
        fail($sformatf("active channel %0d: 0x%05h, expected 0x%05h", c, word, m_chan_active[c]));
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (32'(walk_cfg[g].shift) !== m_walk_shift_active) begin
        fail($sformatf("active walk shift of group %0d: %0d, expected %0d", g, walk_cfg[g].shift,
                       m_walk_shift_active));
      end
    end
    if (32'(run_cfg.mode) !== m_run_active[0]) fail("active mode");
    if (32'(run_cfg.frame_length) !== m_run_active[1]) fail("active frame length");
    if (32'(run_cfg.calib_enable) !== m_run_active[2]) fail("active calibration enable");
    if (32'(calib_log2) !== m_calib_hits) fail("calibration hit count");
    if (32'(pack_cfg.enable) !== m_pack_active[0]) begin
      fail($sformatf("active PACK %0d, expected %0d", pack_cfg.enable, m_pack_active[0]));
    end
    if (32'(pack_cfg.tot_bits) !== m_pack_active[1]) begin
      fail($sformatf("active PACK_TOT_BITS %0d, expected %0d", pack_cfg.tot_bits,
                     m_pack_active[1]));
    end
  endtask

  // Compare the whole window contents of the group model with the spec model
  task automatic check_windows();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        for (int b = 0; b < BINS; b++) begin
          for (int k = 0; k < 2; k++) begin
            if (g_table[g][k][s][b] !== m_table[g][k][s][b]) begin
              fail($sformatf(
                   "table of group %0d bank %0d channel %0d entry %0d: 0x%03h, expected 0x%03h",
                   g,
                   k,
                   s,
                   b,
                   g_table[g][k][s][b],
                   m_table[g][k][s][b]
                   ));
            end
          end
          if (g_hist[g][s][b] !== m_hist[g][s][b]) fail("a histogram changed");
          for (int k = 0; k < 2; k++) begin
            if (w_table[g][k][s][b] !== m_walk_table[g][k][s][b]) begin
              fail($sformatf(
                   "walk table of group %0d bank %0d channel %0d segment %0d: 0x%06h, expected 0x%06h",
                   g,
                   k,
                   s,
                   b,
                   w_table[g][k][s][b],
                   m_walk_table[g][k][s][b]
                   ));
            end
          end
        end
      end
    end
  endtask

  // Read every register
  task automatic check_all();
    for (int a = 0; a <= 12'h0FC; a += 4) check_addr(12'(a));
    for (int a = 12'h120; a <= 12'h148; a += 4) check_addr(12'(a));
    check_addr(12'h1AC);
    for (int a = 12'h1CC; a <= 12'h1D8; a += 4) check_addr(12'(a));
    for (int n = 0; n < SPEC_COUNTERS + 2; n++) check_addr(12'(12'h200 + 4 * n));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_addr(12'(12'h400 + 4 * c));
      check_addr(12'(CHAN_ACTIVE_BASE + 4 * c));
      check_addr(12'(12'h800 + 4 * c));
    end
    check_outputs();
  endtask

  // Write through the model and the host
  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic expect_err;
    int answers;
    int walk_answers;
    logic [13:0] pointer;
    pointer = m_calib_addr[13:0];
    expect_err = model_write(addr, data, strb);
    seen_start = '0;
    seen_abort = '0;
    seen_swap = '0;
    pulse_cycles = 0;
    swap_cycles = 0;
    copy_count = 0;
    answers = g_answers;
    walk_answers = w_answers;
    write_check(addr, data, strb, expect_err);
    take_edge = cycle - 1;
    #1;
    // A swap request leaves one edge after the write is taken
    if (addr == 12'h0B0) begin
      cycles(1);
      #1;
    end
    if (seen_swap !== m_exp_swap) begin
      fail($sformatf("write 0x%03h = 0x%08h: swap pulses 0x%02h, expected 0x%02h", addr, data,
                     seen_swap, m_exp_swap));
    end
    if (|m_exp_swap && (swap_cycles != 1 || swap_edge != take_edge + 1)) begin
      fail($sformatf("swap pulse in %0d cycles, at edge %0d of a write taken at edge %0d",
                     swap_cycles, swap_edge, take_edge));
    end
    if (addr == 12'h0BC && w_answers != walk_answers + (strb[2:0] == 3'b111 ? 1 : 2)) begin
      fail($sformatf("walk window write asked %0d times", w_answers - walk_answers));
    end
    if (addr == 12'h0BC && cycle <= w_last_answer_cycle) begin
      fail("walk window write completed before the answer");
    end
    if (addr != 12'h0BC && w_answers != walk_answers) fail("walk window asked by another write");
    if (seen_start !== m_exp_start || seen_abort !== m_exp_abort) begin
      fail($sformatf("write 0x%03h = 0x%08h: start or abort pulses differ", addr, data));
    end
    if ((|m_exp_start || |m_exp_abort) && pulse_cycles != 1) begin
      fail($sformatf("pulses of one write in %0d cycles", pulse_cycles));
    end
    if (m_exp_copy && copy_count != 1) fail($sformatf("APPLY copied %0d times", copy_count));
    if (addr == 12'h0A8) begin
      // Only a partial entry write asks twice; a histogram write is refused without asking
      if (pointer[13] && g_answers != answers) fail("histogram write asked a group");
      if (!pointer[13] && g_answers != answers + (strb[1:0] == 2'b11 ? 1 : 2)) begin
        fail($sformatf("window write asked %0d times", g_answers - answers));
      end
      if (!pointer[13] && cycle <= g_last_answer_cycle) begin
        fail("window write completed before the answer");
      end
    end
  endtask

  // Random address, mostly mapped ones
  function automatic logic [11:0] random_addr();
    case ($urandom_range(
        0, 9
    ))
      0: begin
        case ($urandom_range(
            0, 4
        ))
          0: return 12'($urandom);
          4: return ($urandom_range(0, 1) ? 12'h1D0 : 12'h0D0) + 12'(4 * $urandom_range(0, 1));
          1: return 12'h040 + 12'(4 * $urandom_range(0, 35));
          2: return $urandom_range(0, 1) ? 12'h1AC : 12'h140 + 12'(4 * $urandom_range(0, 3));
          default: return $urandom_range(0, 1) ? 12'h0A8 : 12'h0BC;
        endcase
      end
      1: return 12'h000 + 12'(4 * $urandom_range(0, 6));
      2, 3: return 12'h020 + 12'(4 * $urandom_range(0, 7));
      4: return 12'h120 + 12'(4 * $urandom_range(0, 7));
      5: return 12'h200 + 12'(4 * $urandom_range(0, 31));
      6, 7: return 12'h400 + 12'(4 * $urandom_range(0, 127));
      8: return CHAN_ACTIVE_BASE + 12'(4 * $urandom_range(0, 127));
      default: return 12'h800 + 12'(4 * $urandom_range(0, 127));
    endcase
  endfunction

  // Values near the limits of every field
  function automatic logic [31:0] random_data(logic [11:0] addr);
    logic [31:0] value;
    value = $urandom;
    case ($urandom_range(
        0, 3
    ))
      0: return value;
      1: return value & 32'h0000_FFFF;
      default: begin
        if (addr >= 12'h400 && addr <= 12'h5FC) begin
          value = $urandom & 32'h7;
          value[8:3] = 6'($urandom_range(0, 4)) ^ ($urandom_range(0, 1) ? 6'd63 : 6'd0);
          value[15:9] = 7'($urandom_range(62, 66)) ^ ($urandom_range(0, 1) ? 7'd0 : 7'd64);
          value[16] = 1'($urandom);
          return value;
        end
        case (addr)
          12'h020:
          return $urandom_range(0, 1) ? $urandom_range(14, 17) : $urandom_range(15924, 15928);
          12'h024: return $urandom_range(0, 1) ? $urandom_range(0, 2) : $urandom_range(1989, 1993);
          12'h02C: return $urandom_range(0, 2) | ($urandom_range(0, 1) ? 32'h3FE : 32'h0);
          12'h034: return ($urandom_range(30, 34) << 16) | $urandom_range(28, 34);
          12'h038: return ($urandom_range(60, 66) << 16) | $urandom_range(60, 66);
          12'h03C: return ($urandom_range(250, 258) << 16) | $urandom_range(250, 258);
          12'h018: return $urandom_range(0, 3);
          12'h044:
          return $urandom_range(0, 1) ? $urandom_range(126, 129) : $urandom_range(1989, 1993);
          12'h04C: return $urandom_range(0, 1) ? $urandom_range(10, 13) : $urandom_range(19, 22);
          12'h0AC: return $urandom_range(2, 16) | ($urandom_range(0, 1) ? 32'hFFFF_FFF0 : 32'h0);
          12'h0D4: return $urandom_range(6, 20) | ($urandom_range(0, 1) ? 32'hFFFF_FFE0 : 32'h0);
          12'h0B0: return $urandom_range(0, 3) == 0 ? 32'h0000_0100 << $urandom_range(0, 23) : value;
          default: return value;
        endcase
      end
    endcase
  endfunction

  // Pulse counter rows and model the counts
  task automatic pulse_counters(int unsigned n, int unsigned bits, int unsigned times);
    for (int unsigned t = 0; t < times; t++) begin
      cnt_pulse[n] = '0;
      for (int unsigned b = 0; b < bits; b++) cnt_pulse[n][(b*37+t)%NUM_CHANNELS] = 1'b1;
      m_count[n] += (n == CNT_TMR_DISAGREE) ? 1 : bits;
      m_sticky |= sticky_of(n);
      cycles(1);
    end
    cnt_pulse[n] = '0;
  endtask

  function automatic logic [31:0] sticky_of(int unsigned n);
    case (n)
      CNT_MALFORMED: return 32'h1 << 0;
      CNT_NUMBER_JUMPS: return 32'h1 << 1;
      CNT_RESYNC_ERRORS: return 32'h1 << 2;
      CNT_LOST_TRIGGERS: return 32'h1 << 3;
      CNT_DROPPED_EVENTS: return 32'h1 << 4;
      CNT_QUEUE_LOSSES, CNT_RING_LOSSES: return 32'h1 << 5;
      CNT_ECC_CORRECTED: return 32'h1 << 6;
      CNT_ECC_UNCORRECTABLE: return 32'h1 << 7;
      CNT_TMR_DISAGREE: return 32'h1 << 8;
      CNT_EXPIRED: return 32'h1 << 9;
      CNT_TRUNCATED: return 32'h1 << 10;
      CNT_STATUS_ERRORS: return 32'h1 << 12;
      CNT_DECODE_REPAIRS: return 32'h1 << 14;
      CNT_CALIB_FOLDS: return 32'h1 << 15;
      default: return '0;
    endcase
  endfunction

  // Assert the core reset and release it right after an edge
  task automatic core_reset(int unsigned length);
    #1;
    rst_n = 1'b0;
    model_reset();
    cycles(length);
    rst_n = 1'b1;
  endtask

  task automatic check_reset_state();
    logic [31:0] rdata;
    logic err;
    read_check(12'h000, 32'h5254_4443, 1'b0);
    read_check(12'h004, 32'h0001_0000, 1'b0);
    check_all();
    for (int c = 0; c < NUM_CHANNELS; c++) read_check(12'(12'h600 + 4 * c), 32'd0, 1'b0);
  endtask

  // Wait until just after core edge e of the cycle count
  task automatic wait_edge(int unsigned e);
    if (cycle > e) fail($sformatf("%s: schedule missed edge %0d", clear_name, e));
    while (cycle < e) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic logic [NUM_CHANNELS-1:0] random_bits();
    logic [NUM_CHANNELS-1:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom};
    if (bits == '0) bits[$urandom_range(0, NUM_CHANNELS - 1)] = 1'b1;
    return bits;
  endfunction

  function automatic logic [11:0] target_addr(int target);
    if (target < SPEC_COUNTERS) return 12'(12'h200 + 4 * target);
    return 12'(12'h800 + 4 * (target - SPEC_COUNTERS));
  endfunction

  function automatic string source_text(int source);
    case (source)
      SOURCE_QUEUE: return "queue loss";
      SOURCE_RING: return "ring loss";
      SOURCE_WALK: return "walk loss";
      CNT_TRIGGERS: return "TRIGGERS";
      CNT_GLITCHES: return "GLITCHES";
      CNT_TMR_DISAGREE: return "TMR_DISAGREE";
      default: return $sformatf("counter %0d", source);
    endcase
  endfunction

  // Drive one source's pulse inputs for the cycle that ends at the next edge
  function automatic void drive_source(int source, logic [NUM_CHANNELS-1:0] bits);
    case (source)
      SOURCE_QUEUE: chan_queue_loss = bits;
      SOURCE_RING: chan_ring_loss = bits;
      SOURCE_WALK: chan_walk_loss = bits;
      default: cnt_pulse[source] = bits;
    endcase
  endfunction

  function automatic void drive_none();
    cnt_pulse = '0;
    chan_queue_loss = '0;
    chan_ring_loss = '0;
    chan_walk_loss = '0;
  endfunction

  // Model: the increments of one cycle of a source, added at once or logged at their show edge
  function automatic void add_pulse(int source, logic [NUM_CHANNELS-1:0] bits, int show = -1);
    if (bits == '0) return;
    if (show >= int'(SHOW_SPAN)) begin
      fail($sformatf("%s: increment shows past the span", clear_name));
      return;
    end
    if (source < SPEC_COUNTERS) begin
      longint unsigned amount;
      amount = source == CNT_TMR_DISAGREE ? 1 : $countones(bits);
      if (show < 0) m_count[source] += amount;
      else clear_inc[source][show] += amount;
      m_sticky |= sticky_of(source);
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!bits[c]) continue;
        if (show < 0) m_losses[c]++;
        else clear_inc[SPEC_COUNTERS+c][show]++;
      end
      m_sticky |= 32'h20;
    end
  endfunction

  // Model: a counter or CHAN_LOSSES at edge m of the span. A clear at edge n zeroes it and
  // drops every increment that shows at n + 1 or n + 2, or with keep only those up to n.
  function automatic longint unsigned clear_expect(int target, int m, bit keep = 1'b0);
    int last;
    longint unsigned value;
    last = -1;
    foreach (clear_at[k]) if (clear_at[k] <= m && clear_at[k] > last) last = clear_at[k];
    value = last < 0 ? clear_base[target] : 0;
    for (int s = 0; s <= m && s < int'(SHOW_SPAN); s++) begin
      if (last < 0 || s >= last + (keep ? 1 : 3)) value += clear_inc[target][s];
    end
    return value > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : value;
  endfunction

  function automatic longint unsigned clear_final(int target);
    if (target < SPEC_COUNTERS) return clear_expect(target, SHOW_SPAN);
    if (losses_reading == LOSSES_UNKNOWN &&
        clear_expect(target, SHOW_SPAN) != clear_expect(target, SHOW_SPAN, 1'b1)) begin
      fail($sformatf("%s: reading of the clear for CHAN_LOSSES not known yet", clear_name));
    end
    return clear_expect(target, SHOW_SPAN, losses_reading == LOSSES_KEEP);
  endfunction

  function automatic string edge_text(int m);
    int offset;
    offset = m - int'(SPAN_CLEAR);
    return offset < 0 ? $sformatf("n - %0d", -offset) : $sformatf("n + %0d", offset);
  endfunction

  // Read a counter or CHAN_LOSSES whose setup phase begins at edge m of the span
  task automatic clear_read(int target, int m);
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] kept;
    logic err;
    expected = 32'(clear_expect(target, m));
    kept = 32'(clear_expect(target, m, 1'b1));
    apb(1'b0, target_addr(target), '0, '0, rdata, err);
    if (clear_trace) begin
      $display("tb_rbt_regs: %s: read 0x%03h at edge %s: 0x%08h", clear_name, target_addr(target),
               edge_text(m), rdata);
    end

    // Take the reading of CHAN_LOSSES from the first read that tells them apart
    if (target >= SPEC_COUNTERS && kept != expected && err === 1'b0) begin
      if (losses_reading == LOSSES_UNKNOWN && rdata === kept) begin
        losses_reading = LOSSES_KEEP;
        $display("tb_rbt_regs: %s: CHAN_LOSSES keeps increments that show after the clear's edge",
                 clear_name);
      end else if (losses_reading == LOSSES_UNKNOWN && rdata === expected) begin
        losses_reading = LOSSES_DROP;
        $display("tb_rbt_regs: %s: CHAN_LOSSES drops increments that show at n + 1 and n + 2",
                 clear_name);
      end
      if (losses_reading == LOSSES_KEEP) expected = kept;
    end
    if (err !== 1'b0) begin
      fail($sformatf("%s: read 0x%03h at edge %s: pslverr", clear_name, target_addr(target),
                     edge_text(m)));
    end else if (rdata !== expected) begin
      fail($sformatf("%s: read 0x%03h at edge %s: 0x%08h, expected 0x%08h", clear_name,
                     target_addr(target), edge_text(m), rdata, expected));
    end
  endtask

  // Measure the edges from a pulse to the first read that shows it, without a clear
  task automatic measure_latency(int source, logic [NUM_CHANNELS-1:0] bits, int target);
    logic [31:0] rdata;
    logic [31:0] earlier;
    logic [31:0] later;
    logic err;
    bit mapped;
    bit modelled;
    int unsigned pulse_edge;
    int latency;
    latency = -1;
    clear_name = $sformatf("latency of %s", source_text(source));
    for (int d = 0; d <= int'(LATENCY_LIMIT) && latency < 0; d++) begin
      cycles(LATENCY_LIMIT + 2);
      earlier = model_read(target_addr(target), mapped, modelled);
      add_pulse(source, bits);
      later = model_read(target_addr(target), mapped, modelled);
      pulse_edge = cycle + 2;
      fork
        begin
          wait_edge(pulse_edge - 1);
          drive_source(source, bits);
          wait_edge(pulse_edge);
          drive_none();
        end
        begin
          wait_edge(pulse_edge + d);
          apb(1'b0, target_addr(target), '0, '0, rdata, err);
        end
      join
      if (err !== 1'b0) fail($sformatf("%s: pslverr", clear_name));
      else if (rdata === later) latency = d;
      else if (rdata !== earlier) begin
        fail($sformatf("%s: read %0d edges after the pulse: 0x%08h, expected 0x%08h or 0x%08h",
                       clear_name, d, rdata, earlier, later));
      end
    end
    cycles(LATENCY_LIMIT + 2);
    check_addr(target_addr(target));
    if (latency < 0) begin
      fail($sformatf("%s: no read within %0d edges shows the pulse", clear_name, LATENCY_LIMIT));
      latency = LATENCY_LIMIT;
    end
    if (source_measured[source] && source_latency[source] != latency) begin
      fail($sformatf("%s: %0d edges at 0x%03h, %0d edges before", clear_name, latency,
                     target_addr(target), source_latency[source]));
    end
    source_latency[source] = latency;
    source_measured[source] = 1'b1;
  endtask

  // Load every counter and CHAN_LOSSES with one value
  task automatic preload_counts(logic [31:0] value);
    apb_data_t [NUM_COUNTERS-1:0] counts;
    apb_data_t [NUM_CHANNELS-1:0] losses;
    for (int n = 0; n < SPEC_COUNTERS; n++) begin
      counts[n]  = value;
      m_count[n] = value;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      losses[c]   = value;
      m_losses[c] = value;
    end
    force dut.u_counters.count_q = counts;
    force dut.u_monitor.losses_q = losses;
    #1;
    release dut.u_counters.count_q;
    release dut.u_monitor.losses_q;
  endtask

  // Pulses of a stimulus kind in the cycle ending at edge slot of the span
  function automatic void drive_kind(int kind, int channel, int slot);
    logic [NUM_CHANNELS-1:0] lane;
    if (kind == KIND_ONE || kind == KIND_ALL) begin
      cnt_pulse[CNT_TRIGGERS] = 128'h1;
      add_pulse(CNT_TRIGGERS, 128'h1, slot + int'(source_latency[CNT_TRIGGERS]));
    end
    if (kind == KIND_SUM || kind == KIND_ALL) begin
      lane = random_bits();
      cnt_pulse[CNT_GLITCHES] = lane;
      add_pulse(CNT_GLITCHES, lane, slot + int'(source_latency[CNT_GLITCHES]));
    end
    if (kind == KIND_CYCLE || kind == KIND_ALL) begin
      lane = random_bits();
      cnt_pulse[CNT_TMR_DISAGREE] = lane;
      add_pulse(CNT_TMR_DISAGREE, lane, slot + int'(source_latency[CNT_TMR_DISAGREE]));
    end
    if (kind == KIND_LOSS || kind == KIND_ALL) begin
      // Pulse both lanes of the read channel and others at random. A walk loss goes only to
      // a channel with at most one other loss, because a third loss of a channel in one cycle
      // shows an edge later.
      chan_queue_loss = random_bits();
      chan_queue_loss[channel] = 1'b1;
      add_pulse(SOURCE_QUEUE, chan_queue_loss, slot + int'(source_latency[SOURCE_QUEUE]));
      chan_ring_loss = random_bits();
      chan_ring_loss[channel] = 1'b1;
      add_pulse(SOURCE_RING, chan_ring_loss, slot + int'(source_latency[SOURCE_RING]));
      lane = random_bits() & random_bits() & ~(chan_queue_loss & chan_ring_loss);
      chan_walk_loss = lane;
      add_pulse(SOURCE_WALK, lane, slot + int'(source_latency[SOURCE_WALK]));
    end
  endfunction

  // One clearing write at edge n with pulses sampled at the edges of mask (bit 0 at n - 8),
  // reads before it, from edge n + 1 + first (the earliest after the write) and at the end
  task automatic clear_case(int kind, logic [CLEAR_SLOTS-1:0] mask, int mode, int first,
                            int saturate, int target);
    int unsigned n;
    int unsigned span_start;
    int unsigned read_edge;
    int unsigned copies;
    logic [31:0] data;
    logic [3:0] strb;
    logic expect_err;
    int channel;
    clear_name = $sformatf("clear %0d kind %0d pulses 0x%05h first read %0d saturate %0d", mode,
                           kind, mask, first, saturate);
    channel = target >= SPEC_COUNTERS ? target - SPEC_COUNTERS : $urandom_range(0, NUM_CHANNELS - 1);
    cycles(LATENCY_LIMIT + 2);
    spill_open = mode == CLEAR_IN_SPILL || mode == CLEAR_APPLY_REFUSED;
    if (saturate == 1) preload_counts(32'hFFFF_FFFF);
    if (saturate == 2) preload_counts(32'hFFFF_FFFF - 32'($urandom_range(0, 200)));
    for (int t = 0; t < TARGETS; t++) begin
      clear_base[t] = t < SPEC_COUNTERS ? m_count[t] : m_losses[t-SPEC_COUNTERS];
      for (int s = 0; s < SHOW_SPAN; s++) clear_inc[t][s] = 0;
    end
    clear_at.delete();
    data = mode == CLEAR_APPLY || mode == CLEAR_APPLY_REFUSED ? 32'h3 : 32'h2;
    strb = mode == CLEAR_NO_STROBE ? 4'b1110 : 4'b1111;
    expect_err = mode == CLEAR_APPLY_REFUSED;
    if (mode != CLEAR_APPLY_REFUSED && mode != CLEAR_NO_STROBE) clear_at.push_back(SPAN_CLEAR);
    if (mode == CLEAR_TWICE) clear_at.push_back(SPAN_CLEAR + 3);
    if (mode == CLEAR_APPLY) model_copy();
    cycles(2);
    n = cycle + 12;
    span_start = n - SPAN_CLEAR;
    copies = copy_count;
    fork
      begin
        for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
          wait_edge(n - CLEAR_REACH + slot - 1);
          drive_none();
          if (mask[slot]) drive_kind(kind, channel, int'(n - CLEAR_REACH + slot - span_start));
        end
        wait_edge(n + CLEAR_REACH);
        drive_none();
      end
      begin
        logic [31:0] rdata;
        logic err;
        wait_edge(n - 5);
        clear_read(target, n - 5 - span_start);
        apb(1'b1, 12'h008, data, strb, rdata, err);
        if (err !== expect_err) begin
          fail($sformatf("%s: clearing write pslverr %b, expected %b", clear_name, err, expect_err));
        end
        read_edge = n + 1 + first;
        if (mode == CLEAR_TWICE) begin
          apb(1'b1, 12'h008, 32'h2, 4'hF, rdata, err);
          if (err !== 1'b0) fail($sformatf("%s: second clear refused", clear_name));
          read_edge += 3;
        end
        for (int r = 0; r < 4; r++) begin
          wait_edge(read_edge);
          clear_read(target, read_edge - span_start);
          read_edge += 3;
        end
        wait_edge(n + CLEAR_REACH + LATENCY_LIMIT + 3);
        clear_read(target, n + CLEAR_REACH + LATENCY_LIMIT + 3 - span_start);
      end
    join
    if (copy_count - copies != (mode == CLEAR_APPLY ? 1 : 0)) begin
      fail($sformatf("%s: %0d copies", clear_name, copy_count - copies));
    end
    spill_open = 1'b0;
    for (int t = 0; t < TARGETS; t++) begin
      if (t < SPEC_COUNTERS) m_count[t] = clear_final(t);
      else m_losses[t-SPEC_COUNTERS] = clear_final(t);
    end
  endtask

  // The counter or CHAN_LOSSES read in case number k of a kind
  function automatic int kind_target(int kind, int k);
    int choice;
    choice = kind == KIND_ALL ? k % 4 : kind;
    case (choice)
      KIND_ONE: return CNT_TRIGGERS;
      KIND_SUM: return CNT_GLITCHES;
      KIND_CYCLE: return CNT_TMR_DISAGREE;
      default: begin
        case (k % 5)
          0: return SPEC_COUNTERS;
          1: return SPEC_COUNTERS + 5;
          2: return SPEC_COUNTERS + 64;
          3: return SPEC_COUNTERS + NUM_CHANNELS - 1;
          default: return SPEC_COUNTERS + $urandom_range(0, NUM_CHANNELS - 1);
        endcase
      end
    endcase
  endfunction

  // Every pulse offset, trains, write forms and saturation for one stimulus kind
  task automatic clear_kind(int kind);
    logic [CLEAR_SLOTS-1:0] trains[5];
    int k;
    k = 0;
    trains[0] = '1;
    trains[1] = 17'h15555;
    trains[2] = 17'h0AAAA;
    trains[3] = CLEAR_SLOTS'($urandom);
    trains[4] = CLEAR_SLOTS'($urandom) | 17'h00F80;

    // Pulse once at every offset, with every early read
    for (int slot = 0; slot < CLEAR_SLOTS; slot++) begin
      for (int first = 0; first < 3; first++) begin
        clear_case(kind, CLEAR_SLOTS'(1) << slot, CLEAR_PLAIN, first, 0, kind_target(kind, k++));
      end
      for (int mode = 1; mode < CLEAR_MODES; mode++) begin
        clear_case(kind, CLEAR_SLOTS'(1) << slot, mode, (slot + mode) % 3, 0, kind_target(kind, k++));
      end
    end

    // Run trains over every write form
    foreach (trains[t]) begin
      for (int mode = 0; mode < CLEAR_MODES; mode++) begin
        clear_case(kind, trains[t], mode, (t + mode) % 3, 0, kind_target(kind, k++));
      end
    end
    for (int first = 0; first < 3; first++) begin
      clear_case(kind, trains[0], CLEAR_PLAIN, first, 0, kind_target(kind, k++));
    end

    // Clear saturated counters, and counters that saturate just before the clear
    for (int saturate = 1; saturate <= 2; saturate++) begin
      foreach (trains[t]) begin
        clear_case(kind, trains[t], t % 2 ? CLEAR_APPLY_REFUSED : CLEAR_PLAIN, t % 3, saturate,
                   kind_target(kind, k++));
      end
      clear_case(kind, trains[0], CLEAR_TWICE, 0, saturate, kind_target(kind, k++));
    end
    cycles(LATENCY_LIMIT + 2);
    check_all();
  endtask

  // A clear taken at edge offset of a fresh gate keeps the per-channel hit counts
  task automatic clear_gate_case(int offset, int unsigned gate);
    int unsigned start;
    int unsigned hits[NUM_CHANNELS];
    clear_name = $sformatf("clear at edge %0d of a %0d-cycle gate", offset, gate);
    foreach (hits[c]) hits[c] = 0;
    write(12'h018, gate);
    start = take_edge;
    fork
      begin
        for (int unsigned e = start + 10; e < start + gate - 20; e++) begin
          wait_edge(e - 1);
          chan_hit = random_bits() & random_bits();
          for (int c = 0; c < NUM_CHANNELS; c++) hits[c] += chan_hit[c];
        end
        wait_edge(start + gate - 21);
        chan_hit = '0;
      end
      begin
        wait_edge(start + offset - 2);
        write(12'h008, 32'h2);
      end
    join
    wait_edge(start + gate + 8);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [31:0] rdata;
      logic err;
      apb(1'b0, 12'(12'h600 + 4 * c), '0, '0, rdata, err);
      if (err !== 1'b0 || rdata !== hits[c]) begin
        fail($sformatf("%s: CHAN_HITS[%0d] 0x%08h pslverr %b, expected %0d", clear_name, c, rdata,
                       err, hits[c]));
      end
    end
    if (cycle >= start + 2 * gate) fail($sformatf("%s: reads ran into the next gate", clear_name));
  endtask

  initial begin
    logic [31:0] rdata;
    logic err;
    apb_data_t [NUM_COUNTERS-1:0] counts;
    apb_data_t [NUM_CHANNELS-1:0] losses;
    errors = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    bos = 1'b0;
    spill_open = 1'b0;
    time_valid = 1'b1;
    fast_in_reset = 1'b0;
    busy = 1'b0;
    cnt_pulse = '0;
    chan_hit = '0;
    chan_queue_loss = '0;
    chan_ring_loss = '0;
    now = coarse_t'($urandom);
    bos_time = '0;
    calib_done = '0;
    chan_walk_loss = '0;
    walk_state = '0;
    w_latency_max = 8;
    w_silent = 1'b0;
    w_last_answer_cycle = 0;
    seen_swap = '0;
    swap_cycles = 0;
    if (NUM_COUNTERS != SPEC_COUNTERS) begin
      fail($sformatf("%0d counters, the specification has %0d", NUM_COUNTERS, SPEC_COUNTERS));
    end
    g_latency_max = 8;
    g_last_answer_cycle = 0;
    foreach (g_read_error[g]) g_read_error[g] = 1'b0;
    g_silent = 1'b0;
    random_calib_state();
    fill_windows();
    model_reset();

    // Hold a transfer while in reset: pready stays low and nothing is written. The write is
    // taken at the second edge after the reset ends and completes at the third.
    $display("tb_rbt_regs: transfer during reset");
    held_in_reset = 1'b1;
    cycles(2);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'h014;
    pwdata = 32'h0000_0155;
    pstrb  = 4'hF;
    cycles(1);
    penable = 1'b1;
    repeat (5) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready high during reset");
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    last_waits = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      last_waits++;
    end
    if (last_waits != 2) fail($sformatf("held write completed after %0d wait states", last_waits));
    if (pslverr) fail("pslverr on the held write");
    cycles(1);
    psel = 1'b0;
    penable = 1'b0;
    held_in_reset = 1'b0;
    void'(model_write(12'h014, 32'h0000_0155, 4'hF));
    read_check(12'h014, 32'h0000_0155, 1'b0);

    // Access in the first cycle after a reset ends
    $display("tb_rbt_regs: access in the first cycle after reset");
    core_reset(3);
    apb(1'b0, 12'h000, '0, '0, rdata, err);
    if (err || rdata !== 32'h5254_4443) fail($sformatf("first read after reset: 0x%08h", rdata));
    core_reset(4);
    write(12'h024, 32'd100);
    read_check(12'h024, 32'd100, 1'b0);
    core_reset(2);

    // Reset values
    $display("tb_rbt_regs: reset values");
    check_reset_state();

    // Read-only registers refuse writes and keep their values
    $display("tb_rbt_regs: access rights");
    foreach (SHADOW_RESET[i]) write(12'(12'h120 + 4 * i), $urandom);
    write(12'h000, '1);
    write(12'h004, '1);
    write(12'h00C, '1);
    write(12'h200, '1);
    write(12'h600, '1);
    write(12'h800, '1);
    write(CHAN_ACTIVE_BASE + 12'h10, 32'h1);
    write(12'h01C, 32'h1);
    write(12'h021, 32'h20);
    write(12'h040, 32'h1);
    write(12'h200 + 12'(4 * SPEC_COUNTERS), 32'h1);
    write(12'h200 + 12'(4 * SPEC_COUNTERS), 32'h1, 4'b0000);
    write(12'hC00, 32'h1);
    read_check(12'h01C, 0, 1'b1);
    read_check(12'h026, 0, 1'b1);
    read_check(12'hFFC, 0, 1'b1);
    check_all();

    // Strobes and field limits
    $display("tb_rbt_regs: strobes and ranges");
    write(12'h020, 32'hFFFF_0010, 4'b0001);
    write(12'h020, 32'h0000_3E00, 4'b0010);
    write(12'h020, 32'h0000_0000, 4'b0011);
    write(12'h020, 32'd15926);
    write(12'h020, 32'd15927);
    write(12'h020, 32'd15);
    write(12'h024, 32'd0);
    write(12'h024, 32'd1991);
    write(12'h024, 32'd1992);
    write(12'h02C, 32'd0);
    write(12'h02C, 32'd1023);
    write(12'h034, (32'd33 << 16) | 32'd1);
    write(12'h034, (32'd32 << 16) | 32'd32);
    write(12'h034, (32'd10 << 16) | 32'd11);
    write(12'h03C, (32'd256 << 16) | 32'd0);
    write(12'h03C, 32'hFFFF_FFFF, 4'b0100);
    write(12'h400, 32'h0000_0008);
    write(12'h400, 32'h0000_0010 | (32'd64 << 9));
    write(12'h400, 32'h0000_0010 | (32'd65 << 9));
    write(12'h404, 32'h0000_01F8 | (32'd3 << 1) | 32'h1);
    write(12'h404, 32'hFFFF_FF00, 4'b0010);
    write(12'h018, 32'd0);
    write(12'h018, 32'h0000_0000, 4'b0001);
    write(12'h018, 32'h0000_0000, 4'b1111);
    write(12'h018, 32'd5);
    check_all();

    // Random transfers against the model
    $display("tb_rbt_regs: %0d random transfers", RANDOM_TRANSFERS);
    for (int t = 0; t < RANDOM_TRANSFERS; t++) begin
      logic [11:0] addr;
      addr = random_addr();
      if ($urandom_range(0, 2) == 0) begin
        check_addr(addr);
      end else begin
        write(addr, random_data(addr), 4'($urandom));
      end
      if (t % 500 == 499) check_all();
    end
    check_all();

    // Copy by APPLY and at begin-of-spill
    $display("tb_rbt_regs: shadow and active copies");
    write(12'h020, 32'd1000);
    write(12'h440, 32'h0000_0105);
    check_addr(12'h00C);
    check_outputs();
    write(12'h008, 32'h1);
    check_addr(12'h00C);
    check_outputs();
    write(12'h024, 32'd500);
    spill_open = 1'b1;
    write(12'h008, 32'h1);
    write(12'h008, 32'h3);
    check_addr(12'h00C);
    check_outputs();
    write(12'h008, 32'h1, 4'b0010);
    #1 bos = 1'b1;
    model_copy();
    cycles(1);
    bos = 1'b0;
    check_addr(12'h00C);
    check_all();

    // A shadow write that meets a copy: the copy takes the old shadow, the write stays pending
    $display("tb_rbt_regs: write meets begin-of-spill");
    write(12'h028, 32'd77);
    model_copy();
    fork
      write(12'h028, 32'd88);
      begin
        cycles(1);
        bos = 1'b1;
        cycles(1);
        bos = 1'b0;
      end
    join
    check_addr(12'h00C);
    check_addr(12'h128);
    check_addr(12'h028);
    spill_open = 1'b0;
    write(12'h008, 32'h1);
    check_all();

    // Sticky bits, W1C and irq masking
    $display("tb_rbt_regs: sticky bits and irq");
    for (int unsigned n = 0; n < SPEC_COUNTERS; n++) begin
      pulse_counters(n, 1 + n % 5, 1 + n % 3);
    end
    cycles(4);
    check_addr(12'h010);
    write(12'h014, 32'h0);
    cycles(2);
    if (irq !== 1'b0) fail("irq with an empty mask");
    write(12'h014, 32'h0000_0040);
    cycles(2);
    if (irq !== 1'b1) fail("no irq for a masked sticky bit");
    write(12'h010, 32'h0000_0040, 4'b0010);
    cycles(2);
    if (irq !== 1'b1) fail("irq dropped by a clear without strobe");
    write(12'h010, 32'h0000_0040);
    cycles(2);
    if (irq !== 1'b0) fail("irq stays after the clear");
    check_addr(12'h00C);
    // A set during the clear wins
    fork
      pulse_counters(CNT_EXPIRED, 1, 12);
      begin
        cycles(3);
        write(12'h010, 32'h0000_0200);
      end
    join
    m_sticky |= 32'h200;
    cycles(4);
    check_addr(12'h010);
    // A set that lands in the clearing cycle itself
    write(12'h010, 32'h0000_1FFF);
    fork
      write(12'h010, 32'h0000_0200);
      pulse_counters(CNT_EXPIRED, 1, 1);
    join
    m_sticky |= 32'h200;
    cycles(4);
    check_addr(12'h010);
    write(12'h010, 32'h0000_1FFF);
    fast_in_reset = 1'b1;
    cycles(3);
    fast_in_reset = 1'b0;
    m_sticky |= 32'h800;
    time_valid = 1'b0;
    busy = 1'b1;
    cycles(4);
    check_addr(12'h010);
    check_addr(12'h00C);
    time_valid = 1'b1;
    busy = 1'b0;

    // Counters: several sources in one cycle add, a clear zeroes them, saturation holds
    $display("tb_rbt_regs: counters");
    write(12'h008, 32'h2);
    pulse_counters(CNT_GLITCHES, 128, 3);
    pulse_counters(CNT_ORPHANS, 17, 5);
    pulse_counters(CNT_TMR_DISAGREE, 9, 4);
    cycles(4);
    check_all();
    counts = dut.u_counters.count_q;
    counts[CNT_EVENTS] = 32'hFFFF_FF80;
    force dut.u_counters.count_q = counts;
    #1 release dut.u_counters.count_q;
    m_count[CNT_EVENTS] = 64'hFFFF_FF80;
    pulse_counters(CNT_EVENTS, 100, 2);
    cycles(4);
    check_addr(12'h200 + 4 * CNT_EVENTS);
    pulse_counters(CNT_EVENTS, 1, 1);
    cycles(4);
    check_addr(12'h200 + 4 * CNT_EVENTS);
    write(12'h008, 32'h2);
    check_all();

    // A triplicated copy upset is corrected and counted
    $display("tb_rbt_regs: upset of a triplicated copy");
    write(12'h008, 32'h2);
    dut.u_shadow.upset(1, 5);
    dut.gen_chan[9].u_active.upset(2, 0);
    cycles(4);
    m_count[CNT_TMR_DISAGREE] = 1;
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    check_all();

    // Per-channel monitors
    $display("tb_rbt_regs: per-channel monitors");
    // Hits before the new gate starts are dropped with the open gate
    chan_hit[5] = 1'b1;
    cycles(10);
    chan_hit = '0;
    write(12'h018, 32'd300);
    cycles(10);
    for (int t = 0; t < 40; t++) begin
      chan_hit = '0;
      chan_hit[5] = 1'b1;
      if (t < 7) chan_hit[100] = 1'b1;
      if (t % 2 == 0) chan_hit[127] = 1'b1;
      chan_queue_loss = '0;
      chan_ring_loss = '0;
      chan_walk_loss = '0;
      chan_queue_loss[3] = 1'b1;
      if (t < 10) chan_ring_loss[3] = 1'b1;
      chan_ring_loss[64] = 1'b1;
      // walk losses meet queue and ring losses of their channel
      if (t % 3 == 0) chan_walk_loss[3] = 1'b1;
      if (t < 6) chan_walk_loss[64] = 1'b1;
      chan_walk_loss[90] = 1'b1;
      cycles(1);
    end
    chan_hit = '0;
    chan_queue_loss = '0;
    chan_ring_loss = '0;
    chan_walk_loss = '0;
    m_losses[3] += 50 + 14;
    m_losses[64] += 40 + 6;
    m_losses[90] += 40;
    m_sticky |= 32'h20;
    cycles(300);
    read_check(12'h600 + 4 * 5, 32'd40, 1'b0);
    read_check(12'h600 + 4 * 100, 32'd7, 1'b0);
    read_check(12'h600 + 4 * 127, 32'd20, 1'b0);
    read_check(12'h600 + 4 * 6, 32'd0, 1'b0);
    check_addr(12'h800 + 4 * 3);
    check_addr(12'h800 + 4 * 64);
    check_addr(12'h800 + 4 * 90);
    cycles(300);
    read_check(12'h600 + 4 * 5, 32'd0, 1'b0);
    losses = dut.u_monitor.losses_q;
    losses[64] = 32'hFFFF_FFFE;
    force dut.u_monitor.losses_q = losses;
    #1 release dut.u_monitor.losses_q;
    chan_queue_loss[64] = 1'b1;
    chan_ring_loss[64]  = 1'b1;
    chan_walk_loss[64]  = 1'b1;
    cycles(2);
    chan_queue_loss = '0;
    chan_ring_loss = '0;
    chan_walk_loss = '0;
    m_losses[64] = 64'hFFFF_FFFF;
    cycles(3);
    check_addr(12'h800 + 4 * 64);
    write(12'h008, 32'h2);
    check_all();

    // Streaming and calibration configuration: shadow, range, copies and STATUS.streaming
    $display("tb_rbt_regs: run configuration");
    write(12'h040, 32'h0000_0003);
    write(12'h044, 32'd127);
    write(12'h044, 32'd128);
    write(12'h044, 32'd1992);
    write(12'h044, 32'd1991);
    write(12'h044, 32'h0000_0900, 4'b0010);
    write(12'h044, 32'h0000_0000, 4'b0010);
    write(12'h048, 32'hFFFF_FFFF);
    check_addr(12'h00C);
    check_outputs();
    write(12'h008, 32'h1);
    check_addr(12'h00C);
    check_all();
    write(12'h040, 32'h0);
    write(12'h048, 32'h0);
    write(12'h044, 32'd700);
    spill_open = 1'b1;
    write(12'h008, 32'h1);
    copy_count = 0;
    #1 bos = 1'b1;
    bos_time = coarse_t'($urandom);
    model_copy();
    cycles(1);
    bos = 1'b0;
    #1;
    if (copy_count != 1) fail($sformatf("begin-of-spill copied %0d times", copy_count));
    check_addr(12'h00C);
    check_all();
    // A begin-of-spill and APPLY in one cycle copy once, at the begin-of-spill time
    spill_open = 1'b0;
    write(12'h040, 32'h1);
    fork
      write(12'h008, 32'h1);
      begin
        cycles(1);
        bos = 1'b1;
        bos_time = coarse_t'($urandom);
        cycles(1);
        bos = 1'b0;
      end
    join
    check_all();

    // Packing configuration: reset values, range, strobes, read-only copies and both copies
    $display("tb_rbt_regs: packing configuration");
    for (int a = 12'h0D0; a <= 12'h0D4; a += 4) begin
      check_addr(12'(a));
      check_addr(12'(a + 12'h100));
    end
    check_outputs();
    write(12'h0D4, 32'd8);
    check_addr(12'h0D4);
    check_addr(12'h00C);
    write(12'h0D4, 32'd18);
    check_addr(12'h0D4);
    write(12'h0D4, 32'd7);
    check_addr(12'h0D4);
    write(12'h0D4, 32'd19);
    check_addr(12'h0D4);
    write(12'h0D4, 32'd0);
    write(12'h0D4, 32'd31);
    write(12'h0D4, 32'h0000_0020);
    check_addr(12'h0D4);
    write(12'h0D4, 32'hFFFF_FF2B);
    check_addr(12'h0D4);
    write(12'h0D4, 32'h0000_0003, 4'b0000);
    write(12'h0D4, 32'h0000_0103, 4'b1110);
    write(12'h0D4, 32'hFFFF_FF11, 4'b0001);
    write(12'h0D4, 32'h0000_0013, 4'b0001);
    check_addr(12'h0D4);
    write(12'h0D0, 32'hFFFF_FFFF);
    check_addr(12'h0D0);
    write(12'h0D0, 32'h0000_0000, 4'b1110);
    write(12'h0D0, 32'hFFFF_FFFE, 4'b0001);
    write(12'h0D0, 32'h0000_0001);
    write(12'h0D2, 32'h0000_0001);
    write(12'h1D0, 32'h0000_0001);
    write(12'h1D4, 32'd10);
    write(12'h1D4, 32'd10, 4'b0000);
    check_addr(12'h00C);
    check_addr(12'h1D0);
    check_addr(12'h1D4);
    check_outputs();
    // APPLY with no spill open copies both
    write(12'h008, 32'h1);
    check_addr(12'h00C);
    check_addr(12'h1D0);
    check_addr(12'h1D4);
    check_outputs();
    // Refused while a spill is open, copied at the begin-of-spill
    write(12'h0D4, 32'd9);
    write(12'h0D0, 32'h0);
    spill_open = 1'b1;
    write(12'h008, 32'h1);
    check_addr(12'h1D0);
    check_addr(12'h1D4);
    check_outputs();
    copy_count = 0;
    #1 bos = 1'b1;
    bos_time = coarse_t'($urandom);
    model_copy();
    cycles(1);
    bos = 1'b0;
    #1;
    if (copy_count != 1) fail($sformatf("begin-of-spill copied %0d times", copy_count));
    check_addr(12'h00C);
    check_addr(12'h1D0);
    check_addr(12'h1D4);
    check_outputs();
    // A write that meets the copy stays pending, the copy takes the old shadow
    write(12'h0D4, 32'd15);
    model_copy();
    fork
      write(12'h0D4, 32'd11);
      begin
        cycles(1);
        bos = 1'b1;
        cycles(1);
        bos = 1'b0;
      end
    join
    check_addr(12'h00C);
    check_addr(12'h0D4);
    check_addr(12'h1D4);
    check_outputs();
    spill_open = 1'b0;
    write(12'h008, 32'h1);
    check_addr(12'h1D4);
    check_outputs();
    // An upset of one copy is corrected and counted
    write(12'h008, 32'h2);
    dut.u_pack_shadow.upset(0, 1);
    cycles(2);
    dut.u_pack_active.upset(2, 5);
    cycles(4);
    m_count[CNT_TMR_DISAGREE] = 2;
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    check_all();
    write(12'h008, 32'h2);
    check_all();

    // CALIB_HITS range and the start and abort pulses with their start time
    $display("tb_rbt_regs: calibration start and abort");
    write(12'h04C, 32'd11);
    write(12'h04C, 32'd12);
    write(12'h04C, 32'd21);
    write(12'h04C, 32'd20);
    write(12'h04C, 32'h0000_0100, 4'b0010);
    write(12'h04C, 32'h0000_00F0, 4'b0001);
    write(12'h04C, 32'd16);
    check_outputs();
    for (int t = 0; t < 40; t++) begin
      logic [11:0] addr;
      addr = 12'h050 + 12'(4 * $urandom_range(0, 7));
      write(addr, $urandom, t < 8 ? 4'hF : 4'($urandom));
      if (t % 5 == 0) cycles($urandom_range(0, 3));
    end
    check_all();

    // State words follow the groups
    $display("tb_rbt_regs: calibration state words");
    for (int t = 0; t < 6; t++) begin
      random_calib_state();
      for (int a = 12'h070; a <= 12'h0A0; a += 4) check_addr(12'(a));
    end

    // Window: reads, writes, strobes, refusals, wraps and wait states
    $display("tb_rbt_regs: calibration window");
    random_calib_state();
    for (int g = 0; g < NUM_GROUPS; g++) calib_state[g].swap_pending = 1'b0;
    write(12'h0A4, 32'hFFFF_FFFF);
    check_addr(12'h0A4);
    // Entries across a channel boundary, written into the inactive bank and read back
    write(12'h0A4, {18'd0, 1'b0, !calib_state[3].active_bank, 7'd53, 5'd29});
    for (int t = 0; t < 6; t++) write(12'h0A8, $urandom);
    check_addr(12'h0A4);
    write(12'h0A4, {18'd0, 1'b0, !calib_state[3].active_bank, 7'd53, 5'd29});
    for (int t = 0; t < 6; t++) data_read();
    check_windows();
    // Strobes merge with the stored entry
    write(12'h0A4, {18'd0, 1'b0, !calib_state[0].active_bank, 7'd2, 5'd7});
    write(12'h0A8, 32'hFFFF_FF5A, 4'b0001);
    write(12'h0A8, 32'hFFFF_FFFF, 4'b0010);
    write(12'h0A8, 32'h0000_0000, 4'b0010);
    write(12'h0A8, 32'h0000_0000, 4'b0000);
    write(12'h0A8, 32'h1234_5678, 4'b1100);
    write(12'h0A8, 32'h1234_5678, 4'b1111);
    check_windows();
    // Active bank and histogram writes are refused and keep the pointer
    write(12'h0A4, {18'd0, 1'b0, calib_state[6].active_bank, 7'd100, 5'd3});
    write(12'h0A8, 32'h0000_0055);
    write(12'h0A8, 32'h0000_0055, 4'b0001);
    check_addr(12'h0A4);
    write(12'h0A4, {18'd0, 1'b1, 1'b0, 7'd100, 5'd3});
    write(12'h0A8, 32'h0000_0055);
    check_addr(12'h0A4);
    // Writes during a swap are refused
    calib_state[6].swap_pending = 1'b1;
    write(12'h0A4, {18'd0, 1'b0, !calib_state[6].active_bank, 7'd100, 5'd3});
    write(12'h0A8, 32'h0000_0055);
    check_addr(12'h0A4);
    calib_state[6].swap_pending = 1'b0;
    write(12'h0A8, 32'h0000_0055);
    check_addr(12'h0A4);
    // Histogram reads return 21 bits; the pointer wraps from channel 127 to 0, bank kept
    write(12'h0A4, {18'd0, 1'b1, 1'b1, 7'd127, 5'd30});
    for (int t = 0; t < 4; t++) data_read();
    check_addr(12'h0A4);
    write(12'h0A4, {18'd0, 1'b0, 1'b1, 7'd127, 5'd31});
    data_read();
    check_addr(12'h0A4);
    // A read error is reported and the pointer still steps
    g_read_error[0] = 1'b1;
    data_read();
    data_read();
    g_read_error[0] = 1'b0;
    check_addr(12'h0A4);
    // Answers in the same cycle and at the bound
    for (int limit = 0; limit <= ANSWER_BOUND; limit += ANSWER_BOUND / 2) begin
      g_latency_max = limit;
      for (int t = 0; t < 60; t++) begin
        if ($urandom_range(0, 1)) begin
          data_read();
          if (limit < ANSWER_BOUND && last_waits > limit + 2) begin
            fail($sformatf(
                 "window read took %0d wait states for a %0d-cycle group", last_waits, limit));
          end
          if (last_waits < 2) fail($sformatf("window read took %0d wait states", last_waits));
        end else begin
          write(12'h0A8, $urandom, $urandom_range(0, 1) ? 4'hF : 4'($urandom));
        end
        if (t % 7 == 0) write(12'h0A4, $urandom);
      end
    end
    g_latency_max = 8;
    check_windows();
    check_all();

    // A group that never answers: the transfer ends with an error and a write keeps the pointer
    $display("tb_rbt_regs: window without an answer");
    $assertoff(0, dut.u_calib.AnswerInTime);
    g_silent = 1'b1;
    write(12'h0A4, {18'd0, 1'b0, !calib_state[1].active_bank, 7'd20, 5'd5});
    write_check(12'h0A8, 32'h0000_0123, 4'hF, 1'b1);
    if (last_waits < ANSWER_BOUND) fail($sformatf("unanswered write ended after %0d", last_waits));
    check_addr(12'h0A4);
    read_check(12'h0A8, '0, 1'b1);
    pointer_step();
    check_addr(12'h0A4);
    g_silent = 1'b0;
    $asserton(0, dut.u_calib.AnswerInTime);
    check_windows();
    check_all();

    // calib_done sets its sticky bit and raises irq
    $display("tb_rbt_regs: calib_done sticky bit");
    write(12'h010, STICKY_ALL);
    write(12'h014, 32'h0000_2000);
    cycles(2);
    if (irq !== 1'b0) fail("irq before calib_done");
    calib_done[5] = 1'b1;
    calib_done[2] = 1'b1;
    cycles(1);
    calib_done = '0;
    m_sticky |= 32'h2000;
    cycles(3);
    if (irq !== 1'b1) fail("no irq for calib_done");
    check_addr(12'h010);
    check_addr(12'h00C);
    write(12'h010, 32'h0000_2000);
    cycles(2);
    if (irq !== 1'b0) fail("irq stays after clearing calib_done");
    check_addr(12'h010);
    write(12'h014, 32'h0);

    // Decode repairs count every channel of a cycle and raise irq through sticky bit 14
    $display("tb_rbt_regs: decode repairs");
    write(12'h008, 32'h2);
    write(12'h010, STICKY_ALL);
    write(12'h014, 32'h0000_4000);
    cycles(2);
    if (irq !== 1'b0) fail("irq before a decode repair");
    pulse_counters(CNT_DECODE_REPAIRS, 128, 2);
    pulse_counters(CNT_DECODE_REPAIRS, 1, 3);
    cycles(4);
    if (irq !== 1'b1) fail("no irq for decode_repair");
    check_addr(12'h200 + 4 * CNT_DECODE_REPAIRS);
    check_addr(12'h010);
    check_addr(12'h00C);
    write(12'h010, 32'h0000_4000);
    cycles(2);
    if (irq !== 1'b0) fail("irq stays after clearing decode_repair");
    check_addr(12'h010);
    write(12'h014, 32'h0);
    write(12'h008, 32'h2);
    check_all();

    // New counters take several pulses of a row in one cycle
    $display("tb_rbt_regs: streaming and calibration counters");
    write(12'h008, 32'h2);
    pulse_counters(CNT_FRAMES, 1, 7);
    pulse_counters(CNT_SHORT_FRAMES, 1, 3);
    pulse_counters(CNT_IGNORED_TRIGGERS, 1, 5);
    pulse_counters(CNT_CALIB_SKIPS, 16, 3);
    pulse_counters(CNT_CALIB_SWAPS, 8, 2);
    pulse_counters(CNT_ECC_CORRECTED, 34, 2);
    pulse_counters(CNT_ECC_UNCORRECTABLE, 34, 1);
    cycles(4);
    check_all();

    // Upsets in the new triplicated registers are corrected and counted
    $display("tb_rbt_regs: upset of the new triplicated registers");
    write(12'h008, 32'h2);
    dut.u_run_active.upset(0, 1);
    dut.u_run_shadow.upset(2, 0);
    cycles(2);
    dut.u_calib.u_pointer.upset(1, 4);
    dut.u_calib.u_hits.upset(0, 2);
    cycles(4);
    m_count[CNT_TMR_DISAGREE] = 2;
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    check_all();
    write(12'h008, 32'h2);
    check_all();

    // Upsets of the window's transfer state during transfers are corrected and counted once
    $display("tb_rbt_regs: upset of the window transfer state in mid-transfer");
    g_latency_max = 8;
    write(12'h0A4, {18'd0, 1'b0, 1'b1, 7'd40, 5'd3});
    write(12'h008, 32'h2);
    for (int t = 0; t < 36; t++) begin
      fork
        data_read();
        begin
          cycles(1 + t % 6);
          dut.u_calib.u_window.upset(t % 3, $urandom_range(0, dut.u_calib.u_window.WIDTH - 1));
        end
      join
      m_count[CNT_TMR_DISAGREE]++;
      if (t % 9 == 0) write(12'h0A4, $urandom);
    end
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    check_windows();
    check_all();
    write(12'h008, 32'h2);

    // Configuration folds count every group of a cycle and raise irq through sticky bit 15
    $display("tb_rbt_regs: calibration configuration folds");
    write(12'h010, STICKY_ALL);
    write(12'h014, 32'h0000_8000);
    cycles(2);
    if (irq !== 1'b0) fail("irq before a fold");
    pulse_counters(CNT_CALIB_FOLDS, NUM_GROUPS, 2);
    pulse_counters(CNT_CALIB_FOLDS, 1, 3);
    cycles(4);
    if (irq !== 1'b1) fail("no irq for calib_fold");
    check_addr(12'h200 + 4 * CNT_CALIB_FOLDS);
    check_addr(12'h010);
    write(12'h010, 32'h0000_8000);
    cycles(2);
    if (irq !== 1'b0) fail("irq stays after clearing calib_fold");
    check_addr(12'h010);
    write(12'h014, 32'h0);
    write(12'h008, 32'h2);
    check_all();

    // APPLY taken 0 to 4 edges after a begin-of-spill copy: the first joins the copy, and later
    // ones are refused, also before the spill state arrives. A shadow write meeting the copy
    // stays pending.
    $display("tb_rbt_regs: APPLY right after a begin-of-spill");
    for (int k = 0; k <= 4; k++) begin
      for (int change = 0; change < 3; change++) begin
        logic [11:0] meet_addr;
        logic [31:0] meet_data;
        logic apply_err;
        logic expect_err;
        meet_addr = change == 2 ? 12'h044 : 12'h040;
        meet_data = change == 0 ? 32'd1 : (change == 1 ? 32'd0 : 32'(300 + 100 * k));
        spill_open = 1'b0;
        cycles(4);
        write(12'h040, change == 1 ? 32'd1 : 32'd0);
        write(12'h044, 32'd200);
        expect_err = k >= 1;

        // Copy at the begin-of-spill, then the shadow write that meets it
        model_copy();
        if (k >= 3 && model_write(meet_addr, meet_data, 4'hF)) fail("meeting write refused");
        copy_count = 0;
        fork
          begin
            cycles(2);
            bos = 1'b1;
            bos_time = coarse_t'($urandom);
            cycles(1);
            bos = 1'b0;
            cycles(1);
            spill_open = 1'b1;
          end
          begin
            logic [31:0] rdata;
            logic err;
            if (k >= 3) begin
              cycles(1);
              apb(1'b1, meet_addr, meet_data, 4'hF, rdata, err);
              if (err !== 1'b0) fail("shadow write meeting the copy refused");
              if (k == 4) cycles(1);
            end else begin
              cycles(k + 1);
            end
            apb(1'b1, 12'h008, 32'h1, 4'hF, rdata, apply_err);
          end
        join
        #1;
        if (apply_err !== expect_err) begin
          fail($sformatf("APPLY %0d edges after a begin-of-spill copy (change %0d): pslverr %b, expected %b",
                         k, change, apply_err, expect_err));
        end
        if (copy_count != 1) begin
          fail($sformatf("APPLY %0d edges after a begin-of-spill copy: %0d copies", k, copy_count));
        end
        check_outputs();
        check_addr(12'h00C);
        check_addr(12'h140);
        check_addr(12'h144);
      end
    end
    spill_open = 1'b0;
    cycles(4);
    write(12'h008, 32'h1);
    check_all();

    // Walk configuration: shift range, strobes, walk bits of CHAN_CFG and their copies
    $display("tb_rbt_regs: walk configuration");
    spill_open = 1'b0;
    write(12'h0AC, 32'd3);
    write(12'h0AC, 32'd4);
    write(12'h0AC, 32'd15);
    write(12'h0AC, 32'd14);
    write(12'h0AC, 32'h0000_0000, 4'b0010);
    write(12'h0AC, 32'hFFFF_FF05, 4'b1110);
    write(12'h0AC, 32'hFFFF_FF06);
    write(12'h1AC, 32'd7);
    check_addr(12'h0AC);
    check_addr(12'h1AC);
    check_addr(12'h00C);
    write(12'h400 + 4 * 17, 32'h0001_0015);
    write(12'h400 + 4 * 18, 32'h0001_0001);
    write(12'h400 + 4 * 127, 32'h0000_0000, 4'b0100);
    write(12'h400 + 4 * 127, 32'hFFFF_FFFF, 4'b0100);
    write(12'h400 + 4 * 126, 32'h0001_0000, 4'b0100);
    write(12'h400 + 4 * 126, 32'h0001_0000, 4'b1011);
    check_outputs();
    write(12'h008, 32'h1);
    check_outputs();
    check_addr(12'h1AC);
    check_addr(12'h00C);
    write(12'h0AC, 32'd12);
    write(12'h400, 32'h0001_0014);
    spill_open = 1'b1;
    write(12'h008, 32'h1);
    check_outputs();
    #1 bos = 1'b1;
    bos_time = coarse_t'($urandom);
    model_copy();
    cycles(1);
    bos = 1'b0;
    check_all();
    spill_open = 1'b0;
    // Walk writes that meet a copy stay pending, the copy takes the old shadow
    write(12'h0AC, 32'd5);
    write(12'h400 + 4 * 33, 32'h0001_0014);
    model_copy();
    fork
      begin
        write(12'h0AC, 32'd13);
        model_copy();
        write(12'h400 + 4 * 33, 32'h0000_0014);
      end
      begin
        cycles(1);
        bos = 1'b1;
        cycles(1);
        bos = 1'b0;
        cycles(1);
        bos = 1'b1;
        cycles(1);
        bos = 1'b0;
      end
    join
    check_outputs();
    check_addr(12'h00C);
    check_addr(12'h0AC);
    check_addr(12'h1AC);
    check_addr(12'h400 + 4 * 33);
    check_addr(12'hA00 + 4 * 33);
    write(12'h008, 32'h1);
    check_all();

    // Clear the requests left by the random transfers with a begin-of-spill
    #1 bos = 1'b1;
    model_copy();
    cycles(1);
    bos = 1'b0;
    cycles(2);
    if (w_requested !== '0) fail("swap requests left after a begin-of-spill");

    // Swap requests: one pulse an edge after the write, shown in WALK_STATUS at once
    $display("tb_rbt_regs: walk swap requests");
    random_walk_state();
    write(12'h0B0, 32'h0000_0024);
    check_addr(12'h0B4);
    // WALK_STATUS read right after the request
    begin
      logic [31:0] rdata;
      logic err;
      apb(1'b1, 12'h0B0, 32'h0000_0008, 4'hF, rdata, err);
      m_walk_requested[3] = 1'b1;
      apb(1'b0, 12'h0B4, '0, '0, rdata, err);
      if (err || rdata !== walk_status_word()) begin
        fail($sformatf("WALK_STATUS right after a request: 0x%08h, expected 0x%08h", rdata,
                       walk_status_word()));
      end
    end
    write(12'h0B0, 32'h0000_00FF, 4'b0000);
    write(12'h0B0, 32'h0000_FF81, 4'b0010);
    write(12'h0B0, 32'h0000_FF81, 4'b0011);
    check_addr(12'h0B4);
    check_addr(12'h0B0);
    write(12'h0B1, 32'h0000_0001);
    for (int t = 0; t < 4; t++) begin
      random_walk_state();
      for (int a = 12'h0B0; a <= 12'h0CC; a += 4) if (a != 12'h0BC) check_addr(12'(a));
    end
    #1 bos = 1'b1;
    model_copy();
    cycles(1);
    bos = 1'b0;
    cycles(2);
    if (w_taken_at_bos !== 8'hAD) begin
      fail($sformatf("begin-of-spill took requests 0x%02h, expected 0xAD", w_taken_at_bos));
    end
    check_addr(12'h0B4);

    // A request at the edge of a begin-of-spill waits for the next one; one a cycle earlier is
    // taken. A request to a group whose request is set changes nothing.
    $display("tb_rbt_regs: walk swap request meets begin-of-spill");
    for (int d = -2; d <= 2; d++) begin
      logic [NUM_GROUPS-1:0] bits;
      logic [NUM_GROUPS-1:0] expected_taken;
      logic [NUM_GROUPS-1:0] expected_left;
      for (int g = 0; g < NUM_GROUPS; g++) walk_state[g].swap_pending = 1'b0;
      if (d == 2) begin
        write(12'h0B0, 32'h0000_0020);
        bits = 8'h20;
        expected_taken = 8'h20;
        expected_left = 8'h00;
      end else begin
        bits = 8'h04;
        expected_taken = d <= -1 ? 8'h04 : 8'h00;
        expected_left = d <= -1 ? 8'h00 : 8'h04;
      end
      model_copy();
      fork
        begin
          logic [31:0] rdata;
          logic err;
          apb(1'b1, 12'h0B0, 32'(bits), 4'hF, rdata, err);
          if (err !== 1'b0) fail("swap request refused");
        end
        begin
          cycles(d == 2 ? 2 : 2 - d);
          bos = 1'b1;
          bos_time = coarse_t'($urandom);
          cycles(1);
          bos = 1'b0;
        end
      join
      cycles(3);
      if (w_taken_at_bos !== expected_taken) begin
        fail($sformatf("request %0d edges from a begin-of-spill: taken 0x%02h, expected 0x%02h",
                       d, w_taken_at_bos, expected_taken));
      end
      m_walk_requested = expected_left;
      check_addr(12'h0B4);
      #1 bos = 1'b1;
      model_copy();
      cycles(1);
      bos = 1'b0;
      cycles(2);
      check_addr(12'h0B4);
    end

    // Walk window: reads, writes, strobes, refusals, wraps and wait states
    $display("tb_rbt_regs: walk window");
    random_walk_state();
    write(12'h0B8, 32'hFFFF_FFFF);
    check_addr(12'h0B8);
    write(12'h0B8, 32'h0000_1FFF, 4'b0001);
    check_addr(12'h0B8);
    // Entries across a channel boundary, written into the inactive bank and read back
    write(12'h0B8, {19'd0, !walk_state[3].active_bank, 7'd53, 5'd29});
    for (int t = 0; t < 6; t++) write(12'h0BC, $urandom);
    check_addr(12'h0B8);
    check_addr(12'h0C4);
    write(12'h0B8, {19'd0, !walk_state[3].active_bank, 7'd53, 5'd29});
    for (int t = 0; t < 6; t++) walk_data_read();
    check_windows();
    // Strobes merge with the stored entry
    write(12'h0B8, {19'd0, !walk_state[0].active_bank, 7'd2, 5'd7});
    write(12'h0BC, 32'hFFFF_FF5A, 4'b0001);
    write(12'h0BC, 32'hFFFF_FFFF, 4'b0010);
    write(12'h0BC, 32'hFFFF_FFFF, 4'b0100);
    write(12'h0BC, 32'h0000_0000, 4'b0100);
    write(12'h0BC, 32'h0000_0000, 4'b0000);
    write(12'h0BC, 32'h1234_5678, 4'b1000);
    write(12'h0BC, 32'h1234_5678, 4'b1111);
    write(12'h0BC, 32'h8765_4321, 4'b0111);
    check_windows();
    // Writes to the active bank, during a swap and while requested are refused and keep the
    // pointer; reads go on
    write(12'h0B8, {19'd0, walk_state[6].active_bank, 7'd100, 5'd3});
    write(12'h0BC, 32'h0000_0055);
    write(12'h0BC, 32'h0000_0055, 4'b0001);
    check_addr(12'h0B8);
    walk_data_read();
    check_addr(12'h0B8);
    walk_state[6].swap_pending = 1'b1;
    write(12'h0B8, {19'd0, !walk_state[6].active_bank, 7'd100, 5'd3});
    write(12'h0BC, 32'h0000_0055);
    check_addr(12'h0B8);
    check_addr(12'h0B4);
    walk_state[6].swap_pending = 1'b0;
    write(12'h0B0, 32'h0000_0040);
    write(12'h0BC, 32'h0000_0055);
    check_addr(12'h0B8);
    #1 bos = 1'b1;
    model_copy();
    cycles(1);
    bos = 1'b0;
    cycles(2);
    check_addr(12'h0B4);
    write(12'h0BC, 32'h0000_0055);
    check_addr(12'h0B8);
    // Segment 31 of a channel, then the pointer wraps from channel 127 to 0 with the bank kept
    write(12'h0B8, {19'd0, !walk_state[7].active_bank, 7'd126, 5'd30});
    for (int t = 0; t < 4; t++) write(12'h0BC, $urandom);
    check_addr(12'h0B8);
    check_addr(12'h0CC);
    write(12'h0B8, {19'd0, 1'b1, 7'd127, 5'd30});
    for (int t = 0; t < 4; t++) walk_data_read();
    check_addr(12'h0B8);
    // Answers in the same cycle and at the bound
    for (int limit = 0; limit <= ANSWER_BOUND; limit += ANSWER_BOUND / 2) begin
      w_latency_max = limit;
      for (int t = 0; t < 60; t++) begin
        if ($urandom_range(0, 1)) begin
          walk_data_read();
          if (limit < ANSWER_BOUND && last_waits > limit + 2) begin
            fail($sformatf(
                 "walk window read took %0d wait states for a %0d-cycle group", last_waits, limit));
          end
          if (last_waits < 2) fail($sformatf("walk window read took %0d wait states", last_waits));
        end else begin
          write(12'h0BC, $urandom, $urandom_range(0, 1) ? 4'hF : 4'($urandom));
        end
        if (t % 7 == 0) write(12'h0B8, $urandom);
        if (t % 13 == 0) random_walk_state();
      end
    end
    w_latency_max = 8;
    check_windows();
    check_all();

    // A group that never answers: the transfer ends with an error and a write keeps the pointer
    $display("tb_rbt_regs: walk window without an answer");
    $assertoff(0, dut.u_walk.AnswerInTime);
    w_silent = 1'b1;
    write(12'h0B8, {19'd0, !walk_state[1].active_bank, 7'd20, 5'd5});
    write_check(12'h0BC, 32'h0000_0123, 4'hF, 1'b1);
    if (last_waits < 32) fail($sformatf("unanswered walk write ended after %0d", last_waits));
    check_addr(12'h0B8);
    read_check(12'h0BC, '0, 1'b1);
    if (last_waits < 32) fail($sformatf("unanswered walk read ended after %0d", last_waits));
    walk_step();
    check_addr(12'h0B8);
    w_silent = 1'b0;
    $asserton(0, dut.u_walk.AnswerInTime);
    check_windows();
    check_all();

    // Counters of the walk unit: swaps, and a row of ECC pulses with the walk pulses
    $display("tb_rbt_regs: walk counters");
    write(12'h008, 32'h2);
    write(12'h010, STICKY_ALL);
    pulse_counters(WALK_SWAPS_INDEX, NUM_GROUPS, 3);
    pulse_counters(WALK_SWAPS_INDEX, 1, 2);
    pulse_counters(CNT_ECC_CORRECTED, 42, 2);
    pulse_counters(CNT_ECC_UNCORRECTABLE, 42, 1);
    cycles(4);
    check_all();
    // A walk loss alone sets hit_lost
    write(12'h010, STICKY_ALL);
    chan_walk_loss[77] = 1'b1;
    cycles(1);
    chan_walk_loss = '0;
    m_losses[77]++;
    m_sticky |= 32'h20;
    cycles(4);
    check_addr(12'h010);
    check_addr(12'h800 + 4 * 77);
    write(12'h010, STICKY_ALL);

    // Upsets of the walk registers are corrected and counted, also in mid-transfer
    $display("tb_rbt_regs: upset of the walk registers");
    write(12'h008, 32'h2);
    dut.u_walk.u_shadow.upset(0, 3);
    cycles(2);
    dut.u_walk.u_active.upset(1, 20);
    cycles(2);
    dut.u_walk.u_pointer.upset(2, 7);
    cycles(2);
    dut.u_walk.u_swap.upset(0, 6);
    cycles(4);
    m_count[CNT_TMR_DISAGREE] = 4;
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    if (w_requested !== '0) fail("an upset of one swap copy reached a group");
    check_all();
    write(12'h008, 32'h2);
    write(12'h0B8, {19'd0, 1'b0, 7'd40, 5'd3});
    for (int t = 0; t < 36; t++) begin
      fork
        walk_data_read();
        begin
          cycles(1 + t % 6);
          dut.u_walk.u_window.upset(t % 3, $urandom_range(0, dut.u_walk.u_window.WIDTH - 1));
        end
      join
      m_count[CNT_TMR_DISAGREE]++;
      if (t % 9 == 0) write(12'h0B8, $urandom);
    end
    m_sticky |= sticky_of(CNT_TMR_DISAGREE);
    check_windows();
    check_all();
    write(12'h008, 32'h2);

    // Latency of every counter and loss source, measured without a clear, then clears with
    // pulses around them. A clear taken at edge n drops increments that show at n + 1 or n + 2.
    $display("tb_rbt_regs: latency of counter and loss increments");
    write(12'h008, 32'h2);
    foreach (source_measured[s]) source_measured[s] = 1'b0;
    clear_trace = $test$plusargs("clear_trace");
    losses_reading = $test$plusargs("clear_strict") ? LOSSES_DROP : LOSSES_UNKNOWN;
    measure_latency(CNT_TRIGGERS, 128'h1, CNT_TRIGGERS);
    measure_latency(CNT_GLITCHES, 128'h1, CNT_GLITCHES);
    measure_latency(CNT_GLITCHES, 128'h1 << (NUM_CHANNELS - 1), CNT_GLITCHES);
    measure_latency(CNT_GLITCHES, '1, CNT_GLITCHES);
    measure_latency(CNT_TMR_DISAGREE, 128'h8, CNT_TMR_DISAGREE);
    measure_latency(CNT_TMR_DISAGREE, '1, CNT_TMR_DISAGREE);
    for (int source = SOURCE_QUEUE; source <= SOURCE_WALK; source++) begin
      measure_latency(source, 128'h1, SPEC_COUNTERS);
      measure_latency(source, 128'h1 << 93, SPEC_COUNTERS + 93);
      measure_latency(source, '1, SPEC_COUNTERS + NUM_CHANNELS - 1);
    end
    $display("tb_rbt_regs: edges from pulse to first read: TRIGGERS %0d, GLITCHES %0d, TMR_DISAGREE %0d, queue loss %0d, ring loss %0d, walk loss %0d",
             source_latency[CNT_TRIGGERS], source_latency[CNT_GLITCHES],
             source_latency[CNT_TMR_DISAGREE], source_latency[SOURCE_QUEUE],
             source_latency[SOURCE_RING], source_latency[SOURCE_WALK]);
    check_all();
    for (int kind = 0; kind < KINDS; kind++) begin
      $display("tb_rbt_regs: clears around pulses of kind %0d", kind);
      clear_kind(kind);
    end

    // A clear keeps the gate and the per-channel hit counts
    $display("tb_rbt_regs: clears during the rate gate");
    clear_gate_case(200, 420);
    for (int offset = -4; offset <= 4; offset++) clear_gate_case(420 + offset, 420);
    write(12'h018, m_rate_gate == 420 ? RATE_RESET : m_rate_gate);
    check_all();

    // A window read whose access phase spans a core reset asks its group once the reset ends
    $display("tb_rbt_regs: window reads held through a core reset");
    for (int w = 0; w < 2; w++) begin
      logic [31:0] expected;
      int unsigned start;
      held_in_reset = 1'b1;
      #1 rst_n = 1'b0;
      model_reset();
      expected = w ? 32'(m_walk_table[0][0][0][0]) : 32'(m_table[0][0][0][0]);
      start = w ? w_answers : g_answers;
      psel = 1'b1;
      pwrite = 1'b0;
      paddr = w ? 12'h0BC : 12'h0A8;
      pwdata = $urandom;
      pstrb = 4'b0000;
      cycles(1);
      penable = 1'b1;
      cycles(3);
      @(posedge clk);
      #1 rst_n = 1'b1;
      last_waits = 0;
      forever begin
        @(negedge clk);
        if (pready) break;
        last_waits++;
        if (last_waits > 64) break;
      end
      if (pready !== 1'b1) begin
        fail($sformatf("window read held through a reset: no pready (window %0d)", w));
      end else if (pslverr !== 1'b0 || prdata !== expected) begin
        fail($sformatf("window read held through a reset: 0x%08h pslverr %b, expected 0x%08h",
                       prdata, pslverr, expected));
      end
      if ((w ? w_answers : g_answers) != start + 1) begin
        fail($sformatf("window read held through a reset asked %0d times",
                       (w ? w_answers : g_answers) - start));
      end
      cycles(1);
      psel = 1'b0;
      penable = 1'b0;
      held_in_reset = 1'b0;
      if (w) walk_step();
      else pointer_step();
      check_addr(w ? 12'h0B8 : 12'h0A4);
    end

    // A core reset returns everything to reset values
    $display("tb_rbt_regs: core reset");
    core_reset(5);
    check_reset_state();

    cycles(5);
    if (errors != 0) $fatal(1, "tb_rbt_regs: %0d errors", errors);
    $display("tb_rbt_regs: PASS");
    $finish;
  end

endmodule
