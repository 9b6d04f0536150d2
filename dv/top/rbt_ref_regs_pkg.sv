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
    REG_CHAN_LOSSES
  } reg_class_e;

  class rbt_ref_regs;
    global_cfg_t   shadow;
    global_cfg_t   active;
    chan_cfg_reg_t chan_shadow    [NUM_CHANNELS];
    chan_cfg_reg_t chan_active    [NUM_CHANNELS];
    apb_data_t     irq_mask;
    apb_data_t     rate_gate;
    bit            spill_open;
    bit            shadow_pending;

    function new();
      reset();
    endfunction

    function void reset();
      shadow.latency = LATENCY_RESET;
      shadow.window = WINDOW_RESET;
      shadow.hit_limit = HIT_LIMIT_RESET;
      shadow.orphan_timeout = ORPHAN_TIMEOUT_RESET;
      shadow.resync_offset = RESYNC_OFFSET_RESET;
      shadow.busy_trigger = '{
          high: BUSY_TRIGGER_HIGH_RESET,
          low: BUSY_TRIGGER_LOW_RESET,
          default: '0
      };
      shadow.busy_fragment = '{
          high: BUSY_FRAGMENT_HIGH_RESET,
          low: BUSY_FRAGMENT_LOW_RESET,
          default: '0
      };
      shadow.busy_readout = '{
          high: BUSY_READOUT_HIGH_RESET,
          low: BUSY_READOUT_LOW_RESET,
          default: '0
      };
      active = shadow;
      foreach (chan_shadow[c]) begin
        chan_shadow[c] = CHAN_CFG_RESET;
        chan_active[c] = CHAN_CFG_RESET;
      end
      irq_mask       = '0;
      rate_gate      = RATE_GATE_RESET;
      spill_open     = 1'b0;
      shadow_pending = 1'b0;
    endfunction

    // Copy shadow to active
    function void copy();
      active = shadow;
      chan_active = chan_shadow;
      shadow_pending = 1'b0;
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
      if (addr >= ADDR_LATENCY && addr <= ADDR_BUSY_READOUT) begin
        index = (addr - ADDR_LATENCY) >> 2;
        return REG_GLOBAL;
      end
      if (addr >= ADDR_LATENCY + ACTIVE_OFFSET && addr <= ADDR_BUSY_READOUT + ACTIVE_OFFSET) begin
        index = (addr - ADDR_LATENCY - ACTIVE_OFFSET) >> 2;
        return REG_GLOBAL_ACTIVE;
      end
      if (addr >= ADDR_COUNTERS && addr < ADDR_COUNTERS + 4 * NUM_COUNTERS) begin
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
        default: return 32'h03ff_03ff;
      endcase
    endfunction

    static function bit global_in_range(int index, apb_data_t value);
      int high;
      int low;
      high = value[25:16];
      low  = value[9:0];
      case (index)
        0: return value >= LATENCY_MIN && value <= LATENCY_MAX;
        1: return value >= WINDOW_MIN && value <= WINDOW_MAX;
        2: return 1'b1;
        3: return value >= ORPHAN_MIN;
        4: return 1'b1;
        5: return low <= high && high <= TRIG_FIFO_DEPTH;
        6: return low <= high && high <= FRAG_FIFO_DEPTH;
        default: return low <= high && high <= READOUT_FIFO_DEPTH;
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
          sticky_clear = merge('0, data, strobe) & 32'h0000_7fff;
          return 1'b0;
        end
        REG_IRQ_MASK: begin
          irq_mask = merge(irq_mask, data, strobe) & 32'h0000_7fff;
          return 1'b0;
        end
        REG_RATE_GATE: begin
          merged = merge(rate_gate, data, strobe);
          if (merged == 0) return 1'b1;
          rate_gate = merged;
          return 1'b0;
        end
        REG_GLOBAL: begin
          merged = merge(global_word(shadow, index), data, strobe);
          either = (merged & ~global_mask(index)) != 0;
          merged &= global_mask(index);
          if (!global_in_range(index, merged)) return 1'b1;
          shadow = set_global(shadow, index, merged);
          shadow_pending = 1'b1;
          return 1'b0;
        end
        REG_CHAN_CFG: begin
          merged = merge(apb_data_t'(chan_shadow[index]), data, strobe);
          either = merged[31:16] != 0;
          merged &= 32'h0000_ffff;
          chan = chan_cfg_reg_t'(merged);
          if (chan.dead_time < DEAD_TIME_MIN || chan.glitch > GLITCH_MAX_BINS) return 1'b1;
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
        REG_ID: result.value = ID_VALUE;
        REG_VERSION: result.value = VERSION_VALUE;
        REG_CTRL: result.value = '0;
        REG_IRQ_MASK: result.value = irq_mask;
        REG_RATE_GATE: result.value = rate_gate;
        REG_GLOBAL: result.value = global_word(shadow, index);
        REG_GLOBAL_ACTIVE: result.value = global_word(active, index);
        REG_CHAN_CFG: result.value = apb_data_t'(chan_shadow[index]);
        REG_CHAN_CFG_ACTIVE: result.value = apb_data_t'(chan_active[index]);
        default: result.known = 1'b0;
      endcase
      return result;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
