// Rabat-TDC register map

package rbt_reg_pkg;

  import rbt_pkg::*;

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  localparam apb_data_t ID_VALUE = 32'h5254_4443;
  localparam apb_data_t VERSION_VALUE = 32'h0001_0000;

  // global registers
  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_VERSION = 12'h004;
  localparam apb_addr_t ADDR_CTRL = 12'h008;
  localparam apb_addr_t ADDR_STATUS = 12'h00C;
  localparam apb_addr_t ADDR_STICKY = 12'h010;
  localparam apb_addr_t ADDR_IRQ_MASK = 12'h014;
  localparam apb_addr_t ADDR_RATE_GATE = 12'h018;

  // shadow configuration; the active copy reads at ACTIVE_OFFSET above
  localparam apb_addr_t ADDR_LATENCY = 12'h020;
  localparam apb_addr_t ADDR_WINDOW = 12'h024;
  localparam apb_addr_t ADDR_HIT_LIMIT = 12'h028;
  localparam apb_addr_t ADDR_ORPHAN_TIMEOUT = 12'h02C;
  localparam apb_addr_t ADDR_RESYNC_OFFSET = 12'h030;
  localparam apb_addr_t ADDR_BUSY_TRIGGER = 12'h034;
  localparam apb_addr_t ADDR_BUSY_FRAGMENT = 12'h038;
  localparam apb_addr_t ADDR_BUSY_READOUT = 12'h03C;
  localparam apb_addr_t ADDR_MODE = 12'h040;
  localparam apb_addr_t ADDR_FRAME_LENGTH = 12'h044;
  localparam apb_addr_t ADDR_CALIB_ENABLE = 12'h048;
  localparam apb_addr_t ACTIVE_OFFSET = 12'h100;

  // calibration control, immediate; per-channel masks take four words, channel 32k + i in
  // bit i of word k
  localparam apb_addr_t ADDR_CALIB_HITS = 12'h04C;
  localparam apb_addr_t ADDR_CALIB_START = 12'h050;
  localparam apb_addr_t ADDR_CALIB_ABORT = 12'h060;
  localparam apb_addr_t ADDR_CALIB_RUNNING = 12'h070;
  localparam apb_addr_t ADDR_CALIB_DONE = 12'h080;
  localparam apb_addr_t ADDR_CALIB_SKIPPED = 12'h090;
  localparam apb_addr_t ADDR_CALIB_BANK = 12'h0A0;
  localparam apb_addr_t ADDR_CALIB_ADDR = 12'h0A4;
  localparam apb_addr_t ADDR_CALIB_DATA = 12'h0A8;
  localparam int unsigned CHANNEL_MASK_WORDS = NUM_CHANNELS / APB_DATA_W;

  // time-walk correction. WALK_SHIFT is shadow configuration with its active copy at
  // ACTIVE_OFFSET above, the rest acts at once. WALK_LOADED takes four words like the
  // calibration masks.
  localparam apb_addr_t ADDR_WALK_SHIFT = 12'h0AC;
  localparam apb_addr_t ADDR_WALK_SWAP = 12'h0B0;
  localparam apb_addr_t ADDR_WALK_STATUS = 12'h0B4;
  localparam apb_addr_t ADDR_WALK_ADDR = 12'h0B8;
  localparam apb_addr_t ADDR_WALK_DATA = 12'h0BC;
  localparam apb_addr_t ADDR_WALK_LOADED = 12'h0C0;

  // packed hit format, shadow configuration with its active copy at ACTIVE_OFFSET above
  localparam apb_addr_t ADDR_PACK = 12'h0D0;
  localparam apb_addr_t ADDR_PACK_TOT_BITS = 12'h0D4;

  // counters, read only, cleared by CTRL.CLEAR_COUNTERS
  localparam apb_addr_t ADDR_COUNTERS = 12'h200;
  typedef enum logic [4:0] {
    CNT_TRIGGERS          = 5'd0,
    CNT_MALFORMED         = 5'd1,
    CNT_NUMBER_JUMPS      = 5'd2,
    CNT_RESYNC_ERRORS     = 5'd3,
    CNT_LOST_TRIGGERS     = 5'd4,
    CNT_DROPPED_EVENTS    = 5'd5,
    CNT_EXPIRED           = 5'd6,
    CNT_GLITCHES          = 5'd7,
    CNT_DEAD_TIME_DROPS   = 5'd8,
    CNT_UNPAIRED_TRAILING = 5'd9,
    CNT_ORPHANS           = 5'd10,
    CNT_QUEUE_LOSSES      = 5'd11,
    CNT_RING_LOSSES       = 5'd12,
    CNT_ECC_CORRECTED     = 5'd13,
    CNT_ECC_UNCORRECTABLE = 5'd14,
    CNT_TMR_DISAGREE      = 5'd15,
    CNT_EVENTS            = 5'd16,
    CNT_TRUNCATED         = 5'd17,
    CNT_STATUS_ERRORS     = 5'd18,
    CNT_FRAMES            = 5'd19,
    CNT_SHORT_FRAMES      = 5'd20,
    CNT_IGNORED_TRIGGERS  = 5'd21,
    CNT_CALIB_SKIPS       = 5'd22,
    CNT_CALIB_SWAPS       = 5'd23,
    CNT_DECODE_REPAIRS    = 5'd24,
    CNT_CALIB_FOLDS       = 5'd25,
    CNT_WALK_SWAPS        = 5'd26
  } counter_e;
  localparam int unsigned NUM_COUNTERS = 27;

  // per-channel registers, 4 bytes a channel
  localparam apb_addr_t ADDR_CHAN_CFG = 12'h400;
  localparam apb_addr_t ADDR_CHAN_CFG_ACTIVE = 12'hA00;
  localparam apb_addr_t ADDR_CHAN_HITS = 12'h600;
  localparam apb_addr_t ADDR_CHAN_LOSSES = 12'h800;

  // CTRL, write-one commands that read as zero
  localparam int unsigned CTRL_APPLY = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;

  // STATUS
  typedef struct packed {
    logic [25:0] reserved;
    logic        streaming;
    logic        irq;
    logic        shadow_pending;
    logic        busy;
    logic        time_valid;
    logic        spill_open;
  } status_reg_t;

  // STICKY and IRQ_MASK bits
  typedef struct packed {
    logic [15:0] reserved;
    logic        calib_fold;
    logic        decode_repair;
    logic        calib_done;
    logic        status_error;
    logic        time_invalid;
    logic        truncated;
    logic        expired;
    logic        tmr_disagree;
    logic        ecc_uncorrectable;
    logic        ecc_corrected;
    logic        hit_lost;
    logic        event_dropped;
    logic        trigger_lost;
    logic        resync_error;
    logic        number_jump;
    logic        malformed;
  } sticky_reg_t;

  // busy thresholds on a fill level
  typedef struct packed {
    logic [5:0] reserved_high;
    fill_t      high;
    logic [5:0] reserved_low;
    fill_t      low;
  } busy_reg_t;

  // per-channel configuration word
  typedef struct packed {
    logic [15:0] reserved;
    glitch_t     glitch;
    dead_time_t  dead_time;
    edge_mode_e  mode;
    logic        enable;
  } chan_cfg_reg_t;

  // walk enable of a channel in its configuration word, reset 0
  localparam int unsigned CHAN_CFG_WALK_BIT = 16;

  // run mode
  typedef enum logic {
    RUN_TRIGGERED = 1'b0,
    RUN_STREAMING = 1'b1
  } run_mode_e;

  // calibration window address, auto-incremented by every CALIB_DATA access
  typedef struct packed {
    logic [17:0] reserved;
    logic        histogram;
    logic        bank;
    channel_t    channel;
    pos_t        bin;
  } calib_addr_reg_t;

  // walk window address, auto-incremented by every WALK_DATA access
  typedef struct packed {
    logic [18:0]   reserved;
    logic          bank;
    channel_t      channel;
    walk_segment_t segment;
  } walk_addr_reg_t;

  // walk window data word
  typedef struct packed {
    logic [9:0]  reserved;
    walk_entry_t entry;
  } walk_data_reg_t;

  // WALK_STATUS, one bit per group in each field
  typedef struct packed {
    logic [NUM_GROUPS-1:0] active_valid;
    logic [NUM_GROUPS-1:0] active_bank;
    logic [NUM_GROUPS-1:0] swap_pending;
    logic [NUM_GROUPS-1:0] swap_requested;
  } walk_status_reg_t;

  // active streaming and calibration configuration, applied with the rest at begin-of-spill
  typedef struct packed {
    run_mode_e mode;
    window_t   frame_length;
    logic      calib_enable;
  } run_cfg_t;

  // reset values
  localparam latency_t LATENCY_RESET = 14'd7963;
  localparam window_t WINDOW_RESET = 11'd62;
  localparam hit_limit_t HIT_LIMIT_RESET = 11'd2047;
  localparam orphan_t ORPHAN_TIMEOUT_RESET = 10'd249;
  localparam ref_tick_t RESYNC_OFFSET_RESET = 16'd0;
  localparam fill_t BUSY_TRIGGER_HIGH_RESET = 10'd24;
  localparam fill_t BUSY_TRIGGER_LOW_RESET = 10'd8;
  localparam fill_t BUSY_FRAGMENT_HIGH_RESET = 10'd48;
  localparam fill_t BUSY_FRAGMENT_LOW_RESET = 10'd16;
  localparam fill_t BUSY_READOUT_HIGH_RESET = 10'd192;
  localparam fill_t BUSY_READOUT_LOW_RESET = 10'd64;
  localparam apb_data_t RATE_GATE_RESET = 32'd311_040;
  localparam window_t FRAME_LENGTH_RESET = 11'd128;
  localparam calib_log2_t CALIB_HITS_RESET = 5'd16;
  localparam walk_shift_t WALK_SHIFT_RESET = 4'd9;
  localparam pack_cfg_t PACK_CFG_RESET = '{enable: 1'b0, tot_bits: 5'd12};
  localparam run_cfg_t RUN_CFG_RESET = '{
      mode: RUN_TRIGGERED,
      frame_length: FRAME_LENGTH_RESET,
      calib_enable: 1'b0
  };
  localparam chan_cfg_reg_t CHAN_CFG_RESET = '{
      reserved: '0,
      glitch: '0,
      dead_time: 6'd2,
      mode: MODE_PAIRED,
      enable: 1'b0
  };

  // active global configuration, as the units see it
  typedef struct packed {
    latency_t   latency;
    window_t    window;
    hit_limit_t hit_limit;
    orphan_t    orphan_timeout;
    ref_tick_t  resync_offset;
    busy_reg_t  busy_trigger;
    busy_reg_t  busy_fragment;
    busy_reg_t  busy_readout;
  } global_cfg_t;

endpackage
