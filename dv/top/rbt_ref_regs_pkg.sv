// Reference register file

// The model counts in int and longint and narrows to port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds the model's classes, which carry their own names
/* verilator lint_off DECLFILENAME */
// Class members are set and read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

package rbt_ref_regs_pkg;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  // Identity, reset values and limits as the specification gives them
  localparam apb_data_t SPEC_ID = 32'h5254_4443;
  localparam apb_data_t SPEC_VERSION = 32'h0001_0000;
  localparam apb_data_t SPEC_RATE_GATE = 32'd311_040;
  localparam int SPEC_LATENCY = 7963;
  localparam int SPEC_WINDOW = 62;
  localparam int SPEC_HIT_LIMIT = 2047;
  localparam int SPEC_ORPHAN_TIMEOUT = 249;
  localparam int SPEC_RESYNC_OFFSET = 0;
  localparam int SPEC_BUSY_HIGH[3] = '{24, 48, 192};
  localparam int SPEC_BUSY_LOW[3] = '{8, 16, 64};
  localparam int SPEC_BUSY_LIMIT[3] = '{32, 64, 256};
  localparam apb_data_t SPEC_CHAN_CFG = 32'h0000_0014;
  localparam int SPEC_LATENCY_MIN = 16;
  localparam int SPEC_LATENCY_MAX = 15926;
  localparam int SPEC_WINDOW_MIN = 1;
  localparam int SPEC_WINDOW_MAX = 1991;
  localparam int SPEC_ORPHAN_MIN = 1;
  localparam int SPEC_DEAD_TIME_MIN = 2;
  localparam int SPEC_GLITCH_MAX = 64;
  localparam int SPEC_FRAME_LENGTH = 128;
  localparam int SPEC_FRAME_MIN = 128;
  localparam int SPEC_FRAME_MAX = 1991;
  localparam int SPEC_CALIB_HITS = 16;
  localparam int SPEC_CALIB_HITS_MIN = 12;
  localparam int SPEC_CALIB_HITS_MAX = 20;
  localparam apb_data_t SPEC_CALIB_ADDR_BITS = 32'h0000_3fff;
  localparam int SPEC_COUNTERS = 27;
  localparam apb_data_t SPEC_STICKY_BITS = 32'h0000_ffff;
  localparam apb_data_t SPEC_CHAN_CFG_BITS = 32'h0001_ffff;
  localparam int SPEC_WALK_SHIFT_RESET = 9;
  localparam int SPEC_WALK_SHIFT_MIN = 4;
  localparam int SPEC_WALK_SHIFT_MAX = 14;
  localparam apb_data_t SPEC_WALK_ADDR_BITS = 32'h0000_1fff;
  localparam int SPEC_PACK_TOT_BITS_RESET = 12;
  localparam int SPEC_PACK_TOT_BITS_MIN = 8;
  localparam int SPEC_PACK_TOT_BITS_MAX = 18;

  // Last shadow configuration word, CALIB_ENABLE (index 10 from LATENCY)
  localparam apb_addr_t SPEC_GLOBAL_LAST = 12'h048;

  // Calibration control words
  localparam apb_addr_t SPEC_CALIB_HITS_ADDR = 12'h04C;
  localparam apb_addr_t SPEC_CALIB_START = 12'h050;
  localparam apb_addr_t SPEC_CALIB_RUNNING = 12'h070;
  localparam apb_addr_t SPEC_CALIB_BANK = 12'h0A0;
  localparam apb_addr_t SPEC_CALIB_ADDR = 12'h0A4;
  localparam apb_addr_t SPEC_CALIB_DATA = 12'h0A8;

  // Walk correction words
  localparam apb_addr_t SPEC_WALK_SHIFT = 12'h0AC;
  localparam apb_addr_t SPEC_WALK_SWAP = 12'h0B0;
  localparam apb_addr_t SPEC_WALK_STATUS = 12'h0B4;
  localparam apb_addr_t SPEC_WALK_ADDR = 12'h0B8;
  localparam apb_addr_t SPEC_WALK_DATA = 12'h0BC;
  localparam apb_addr_t SPEC_WALK_LOADED = 12'h0C0;
  localparam apb_addr_t SPEC_WALK_SHIFT_ACTIVE = 12'h1AC;

  // Packed hit format words, PACK then PACK_TOT_BITS
  localparam apb_addr_t SPEC_PACK = 12'h0D0;
  localparam apb_addr_t SPEC_PACK_TOT_BITS = 12'h0D4;
  localparam apb_addr_t SPEC_PACK_ACTIVE = 12'h1D0;

  // What the model knows about one APB read
  typedef struct {
    bit        error;
    bit        known;
    apb_data_t value;
    apb_data_t mask;
  } ref_read_t;

  // Address classes
  typedef enum int {
    REG_UNMAPPED,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_STATUS,
    REG_STICKY,
    REG_IRQ_MASK,
    REG_RATE_GATE,
    REG_GLOBAL,
    REG_GLOBAL_ACTIVE,
    REG_COUNTER,
    REG_CHAN_CFG,
    REG_CHAN_CFG_ACTIVE,
    REG_CHAN_HITS,
    REG_CHAN_LOSSES,
    REG_CALIB_HITS,
    REG_CALIB_COMMAND,
    REG_CALIB_STATUS,
    REG_CALIB_ADDR,
    REG_CALIB_DATA,
    REG_WALK_SHIFT,
    REG_WALK_SHIFT_ACTIVE,
    REG_WALK_SWAP,
    REG_WALK_STATUS,
    REG_WALK_ADDR,
    REG_WALK_DATA,
    REG_WALK_LOADED,
    REG_PACK,
    REG_PACK_ACTIVE
  } reg_class_e;

  class rbt_ref_regs;
    global_cfg_t   shadow;
    global_cfg_t   active;
    chan_cfg_reg_t chan_shadow    [NUM_CHANNELS];
    chan_cfg_reg_t chan_active    [NUM_CHANNELS];
    apb_data_t     run_shadow     [3];
    apb_data_t     run_active     [3];
    apb_data_t     irq_mask;
    apb_data_t     rate_gate;
    apb_data_t     calib_hits;
    int            walk_shift_shadow;
    int            walk_shift_active;
    pack_cfg_t     pack_shadow;
    pack_cfg_t     pack_active;
    bit            spill_open;
    bit            shadow_pending;

    function new();
      reset();
    endfunction

    function void reset();
      shadow.latency = latency_t'(SPEC_LATENCY);
      shadow.window = window_t'(SPEC_WINDOW);
      shadow.hit_limit = hit_limit_t'(SPEC_HIT_LIMIT);
      shadow.orphan_timeout = orphan_t'(SPEC_ORPHAN_TIMEOUT);
      shadow.resync_offset = ref_tick_t'(SPEC_RESYNC_OFFSET);
      shadow.busy_trigger = busy_word(SPEC_BUSY_HIGH[0], SPEC_BUSY_LOW[0]);
      shadow.busy_fragment = busy_word(SPEC_BUSY_HIGH[1], SPEC_BUSY_LOW[1]);
      shadow.busy_readout = busy_word(SPEC_BUSY_HIGH[2], SPEC_BUSY_LOW[2]);
      active = shadow;
      foreach (chan_shadow[c]) begin
        chan_shadow[c] = chan_cfg_reg_t'(SPEC_CHAN_CFG);
        chan_active[c] = chan_cfg_reg_t'(SPEC_CHAN_CFG);
      end
      run_shadow     = '{0, SPEC_FRAME_LENGTH, 0};
      run_active     = run_shadow;
      irq_mask       = '0;
      rate_gate      = SPEC_RATE_GATE;
      calib_hits     = SPEC_CALIB_HITS;
      walk_shift_shadow = SPEC_WALK_SHIFT_RESET;
      walk_shift_active = SPEC_WALK_SHIFT_RESET;
      pack_shadow    = '{enable: 1'b0, tot_bits: pack_tot_t'(SPEC_PACK_TOT_BITS_RESET)};
      pack_active    = pack_shadow;
      spill_open     = 1'b0;
      shadow_pending = 1'b0;
    endfunction

    static function busy_reg_t busy_word(int high, int low);
      return busy_reg_t'((apb_data_t'(high) << 16) | apb_data_t'(low));
    endfunction

    // Copy shadow to active
    function void copy();
      active = shadow;
      chan_active = chan_shadow;
      run_active = run_shadow;
      walk_shift_active = walk_shift_shadow;
      pack_active = pack_shadow;
      shadow_pending = 1'b0;
    endfunction

    // Walk enable of a channel configuration word
    static function bit walk_bit(chan_cfg_reg_t cfg);
      return cfg.reserved[0];
    endfunction

    static function reg_class_e classify(apb_addr_t addr, output int index);
      index = 0;
      if (addr[1:0] != 2'b00) return REG_UNMAPPED;
      if (addr == ADDR_ID) return REG_ID;
      if (addr == ADDR_VERSION) return REG_VERSION;
      if (addr == ADDR_CTRL) return REG_CTRL;
      if (addr == ADDR_STATUS) return REG_STATUS;
      if (addr == ADDR_STICKY) return REG_STICKY;
      if (addr == ADDR_IRQ_MASK) return REG_IRQ_MASK;
      if (addr == ADDR_RATE_GATE) return REG_RATE_GATE;
      if (addr >= ADDR_LATENCY && addr <= SPEC_GLOBAL_LAST) begin
        index = (addr - ADDR_LATENCY) >> 2;
        return REG_GLOBAL;
      end
      if (addr >= ADDR_LATENCY + ACTIVE_OFFSET && addr <= SPEC_GLOBAL_LAST + ACTIVE_OFFSET) begin
        index = (addr - ADDR_LATENCY - ACTIVE_OFFSET) >> 2;
        return REG_GLOBAL_ACTIVE;
      end
      if (addr == SPEC_CALIB_HITS_ADDR) return REG_CALIB_HITS;
      if (addr >= SPEC_CALIB_START && addr < SPEC_CALIB_RUNNING) begin
        index = (addr - SPEC_CALIB_START) >> 2;
        return REG_CALIB_COMMAND;
      end
      if (addr >= SPEC_CALIB_RUNNING && addr <= SPEC_CALIB_BANK) begin
        index = (addr - SPEC_CALIB_RUNNING) >> 2;
        return REG_CALIB_STATUS;
      end
      if (addr == SPEC_CALIB_ADDR) return REG_CALIB_ADDR;
      if (addr == SPEC_CALIB_DATA) return REG_CALIB_DATA;
      if (addr == SPEC_WALK_SHIFT) return REG_WALK_SHIFT;
      if (addr == SPEC_WALK_SHIFT_ACTIVE) return REG_WALK_SHIFT_ACTIVE;
      if (addr == SPEC_WALK_SWAP) return REG_WALK_SWAP;
      if (addr == SPEC_WALK_STATUS) return REG_WALK_STATUS;
      if (addr == SPEC_WALK_ADDR) return REG_WALK_ADDR;
      if (addr == SPEC_WALK_DATA) return REG_WALK_DATA;
      if (addr >= SPEC_WALK_LOADED && addr < SPEC_WALK_LOADED + 16) begin
        index = (addr - SPEC_WALK_LOADED) >> 2;
        return REG_WALK_LOADED;
      end
      if (addr == SPEC_PACK || addr == SPEC_PACK_TOT_BITS) begin
        index = (addr - SPEC_PACK) >> 2;
        return REG_PACK;
      end
      if (addr == SPEC_PACK_ACTIVE || addr == SPEC_PACK_ACTIVE + 4) begin
        index = (addr - SPEC_PACK_ACTIVE) >> 2;
        return REG_PACK_ACTIVE;
      end
      if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + 4 * SPEC_COUNTERS) begin
        index = (addr - ADDR_COUNTERS) >> 2;
        return REG_COUNTER;
      end
      if (addr >= ADDR_CHAN_CFG && addr < ADDR_CHAN_HITS) begin
        index = (addr - ADDR_CHAN_CFG) >> 2;
        return REG_CHAN_CFG;
      end
      if (addr >= ADDR_CHAN_HITS && addr < ADDR_CHAN_LOSSES) begin
        index = (addr - ADDR_CHAN_HITS) >> 2;
        return REG_CHAN_HITS;
      end
      if (addr >= ADDR_CHAN_LOSSES && addr < ADDR_CHAN_LOSSES + 4 * NUM_CHANNELS) begin
        index = (addr - ADDR_CHAN_LOSSES) >> 2;
        return REG_CHAN_LOSSES;
      end
      if (addr >= ADDR_CHAN_CFG_ACTIVE && addr < ADDR_CHAN_CFG_ACTIVE + 4 * NUM_CHANNELS) begin
        index = (addr - ADDR_CHAN_CFG_ACTIVE) >> 2;
        return REG_CHAN_CFG_ACTIVE;
      end
      return REG_UNMAPPED;
    endfunction

    // Configuration word by index, 0 (LATENCY) to 10 (CALIB_ENABLE), shadow or active
    function apb_data_t config_word(bit from_active, int index);
      if (index >= 8) return from_active ? run_active[index-8] : run_shadow[index-8];
      return global_word(from_active ? active : shadow, index);
    endfunction

    // Global configuration word by index 0 (LATENCY) to 7 (BUSY_READOUT)
    static function apb_data_t global_word(global_cfg_t cfg, int index);
      case (index)
        0: return apb_data_t'(cfg.latency);
        1: return apb_data_t'(cfg.window);
        2: return apb_data_t'(cfg.hit_limit);
        3: return apb_data_t'(cfg.orphan_timeout);
        4: return apb_data_t'(cfg.resync_offset);
        5: return apb_data_t'(cfg.busy_trigger);
        6: return apb_data_t'(cfg.busy_fragment);
        default: return apb_data_t'(cfg.busy_readout);
      endcase
    endfunction

    // Writable bits of a global word
    static function apb_data_t global_mask(int index);
      case (index)
        0: return apb_data_t'((1 << LATENCY_W) - 1);
        1, 2: return apb_data_t'((1 << WINDOW_W) - 1);
        3: return apb_data_t'((1 << ORPHAN_W) - 1);
        4: return 32'h0000_ffff;
        8, 10: return 32'h0000_0001;
        9: return 32'h0000_07ff;
        default: return 32'h03ff_03ff;
      endcase
    endfunction

    static function bit global_in_range(int index, apb_data_t value);
      int high;
      int low;
      high = value[25:16];
      low  = value[9:0];
      case (index)
        0: return value >= SPEC_LATENCY_MIN && value <= SPEC_LATENCY_MAX;
        1: return value >= SPEC_WINDOW_MIN && value <= SPEC_WINDOW_MAX;
        2: return 1'b1;
        3: return value >= SPEC_ORPHAN_MIN;
        4, 8, 10: return 1'b1;
        9: return value >= SPEC_FRAME_MIN && value <= SPEC_FRAME_MAX;
        default: return low <= high && high <= SPEC_BUSY_LIMIT[index-5];
      endcase
    endfunction

    static function global_cfg_t set_global(global_cfg_t cfg, int index, apb_data_t value);
      case (index)
        0: cfg.latency = latency_t'(value);
        1: cfg.window = window_t'(value);
        2: cfg.hit_limit = hit_limit_t'(value);
        3: cfg.orphan_timeout = orphan_t'(value);
        4: cfg.resync_offset = ref_tick_t'(value);
        5: cfg.busy_trigger = busy_reg_t'(value);
        6: cfg.busy_fragment = busy_reg_t'(value);
        default: cfg.busy_readout = busy_reg_t'(value);
      endcase
      return cfg;
    endfunction

    // PACK (index 0) or PACK_TOT_BITS (index 1) of a copy
    static function apb_data_t pack_word(pack_cfg_t cfg, int index);
      return index == 0 ? apb_data_t'(cfg.enable) : apb_data_t'(cfg.tot_bits);
    endfunction

    static function apb_data_t merge(apb_data_t old, apb_data_t data, logic [3:0] strobe);
      apb_data_t merged;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
      return merged;
    endfunction

    // Apply one APB write; returns the expected pslverr
    // A ranged field written with reserved bits set may be refused or taken; 'either' says so.
    function bit write(apb_addr_t addr, apb_data_t data, logic [3:0] strobe, output bit apply,
                       output bit clear_counters, output apb_data_t sticky_clear,
                       output bit either);
      reg_class_e kind;
      int index;
      apb_data_t merged;
      chan_cfg_reg_t chan;

      apply          = 1'b0;
      clear_counters = 1'b0;
      sticky_clear   = '0;
      either         = 1'b0;
      kind           = classify(addr, index);
      case (kind)
        REG_CTRL: begin
          merged = merge('0, data, strobe);
          if (merged[CTRL_APPLY] && spill_open) return 1'b1;
          apply          = merged[CTRL_APPLY];
          clear_counters = merged[CTRL_CLEAR_COUNTERS];
          return 1'b0;
        end
        REG_STICKY: begin
          sticky_clear = merge('0, data, strobe) & SPEC_STICKY_BITS;
          return 1'b0;
        end
        REG_IRQ_MASK: begin
          irq_mask = merge(irq_mask, data, strobe) & SPEC_STICKY_BITS;
          return 1'b0;
        end
        REG_RATE_GATE: begin
          merged = merge(rate_gate, data, strobe);
          if (merged == 0) return 1'b1;
          rate_gate = merged;
          return 1'b0;
        end
        REG_GLOBAL: begin
          merged = merge(config_word(1'b0, index), data, strobe);
          either = (merged & ~global_mask(index)) != 0;
          merged &= global_mask(index);
          if (!global_in_range(index, merged)) return 1'b1;
          if (index >= 8) run_shadow[index-8] = merged;
          else shadow = set_global(shadow, index, merged);
          shadow_pending = 1'b1;
          return 1'b0;
        end
        REG_CALIB_HITS: begin
          merged = merge(calib_hits, data, strobe);
          either = merged[31:5] != 0;
          merged &= 32'h0000_001f;
          if (merged < SPEC_CALIB_HITS_MIN || merged > SPEC_CALIB_HITS_MAX) return 1'b1;
          calib_hits = merged;
          return 1'b0;
        end
        REG_CALIB_COMMAND, REG_CALIB_ADDR: return 1'b0;

        // A table write is refused when it targets the active bank, which the model does
        // not follow
        REG_CALIB_DATA: begin
          either = 1'b1;
          return 1'b0;
        end
        REG_WALK_SHIFT: begin
          merged = merge(apb_data_t'(walk_shift_shadow), data, strobe);
          either = merged[31:4] != 0;
          merged &= 32'h0000_000f;
          if (merged < SPEC_WALK_SHIFT_MIN || merged > SPEC_WALK_SHIFT_MAX) return 1'b1;
          walk_shift_shadow = merged;
          shadow_pending = 1'b1;
          return 1'b0;
        end

        // Swap requests, the table address and the table window belong to the walk model;
        // WALK_SWAP's reserved bits may be ignored or refused
        REG_WALK_SWAP: begin
          either = merge('0, data, strobe) > 32'h0000_00ff;
          return 1'b0;
        end
        REG_WALK_ADDR: return 1'b0;
        REG_WALK_DATA: begin
          either = 1'b1;
          return 1'b0;
        end
        REG_PACK: begin
          merged = merge(pack_word(pack_shadow, index), data, strobe);
          if (index == 0) begin
            either = merged[31:1] != 0;
            pack_shadow.enable = merged[0];
          end else begin
            either = merged[31:PACK_TOT_W] != 0;
            merged &= apb_data_t'((1 << PACK_TOT_W) - 1);
            if (merged < SPEC_PACK_TOT_BITS_MIN || merged > SPEC_PACK_TOT_BITS_MAX) return 1'b1;
            pack_shadow.tot_bits = pack_tot_t'(merged);
          end
          shadow_pending = 1'b1;
          return 1'b0;
        end
        REG_CHAN_CFG: begin
          merged = merge(apb_data_t'(chan_shadow[index]), data, strobe);
          either = (merged & ~SPEC_CHAN_CFG_BITS) != 0;
          merged &= SPEC_CHAN_CFG_BITS;
          chan = chan_cfg_reg_t'(merged);
          if (chan.dead_time < SPEC_DEAD_TIME_MIN || chan.glitch > SPEC_GLITCH_MAX) return 1'b1;
          chan_shadow[index] = chan;
          shadow_pending = 1'b1;
          return 1'b0;
        end
        default: return 1'b1;
      endcase
    endfunction

    // Expected read of registers whose value the model holds
    function ref_read_t read(apb_addr_t addr);
      ref_read_t result;
      reg_class_e kind;
      int index;

      kind         = classify(addr, index);
      result.error = kind == REG_UNMAPPED;
      result.known = 1'b1;
      result.mask  = '1;
      result.value = '0;
      case (kind)
        REG_ID: result.value = SPEC_ID;
        REG_VERSION: result.value = SPEC_VERSION;
        REG_CTRL: result.value = '0;
        REG_IRQ_MASK: result.value = irq_mask;
        REG_RATE_GATE: result.value = rate_gate;
        REG_GLOBAL: result.value = config_word(1'b0, index);
        REG_GLOBAL_ACTIVE: result.value = config_word(1'b1, index);
        REG_CALIB_HITS: result.value = calib_hits;
        REG_CALIB_COMMAND: result.value = '0;
        REG_WALK_SHIFT: result.value = apb_data_t'(walk_shift_shadow);
        REG_WALK_SHIFT_ACTIVE: result.value = apb_data_t'(walk_shift_active);
        REG_WALK_SWAP: result.value = '0;
        REG_PACK: result.value = pack_word(pack_shadow, index);
        REG_PACK_ACTIVE: result.value = pack_word(pack_active, index);
        REG_CHAN_CFG: result.value = apb_data_t'(chan_shadow[index]);
        REG_CHAN_CFG_ACTIVE: result.value = apb_data_t'(chan_active[index]);

        // CALIB_ADDR and WALK_ADDR move with every access of their window, reads included,
        // which this model does not see, so the scenarios check them themselves. The walk
        // status words belong to the walk model.
        default: result.known = 1'b0;
      endcase
      return result;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
