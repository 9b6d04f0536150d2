// Rabat-TDC shared definitions

`ifndef RBT_COARSE_W
`define RBT_COARSE_W 16
`endif
`ifndef RBT_RING_DEPTH
`define RBT_RING_DEPTH 2048
`endif
`ifndef RBT_INDEX_DEPTH
`define RBT_INDEX_DEPTH 512
`endif
`ifndef RBT_EXPIRY_TICKS
`define RBT_EXPIRY_TICKS 24576
`endif
`ifndef RBT_TRIG_FIFO_DEPTH
`define RBT_TRIG_FIFO_DEPTH 32
`endif
`ifndef RBT_FRAG_FIFO_DEPTH
`define RBT_FRAG_FIFO_DEPTH 64
`endif
`ifndef RBT_READOUT_FIFO_DEPTH
`define RBT_READOUT_FIFO_DEPTH 256
`endif

package rbt_pkg;

  // channel geometry
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned GROUP_CHANNELS = 16;
  localparam int unsigned NUM_CHANNELS = NUM_GROUPS * GROUP_CHANNELS;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned SLICE_W = 4;
  localparam int unsigned CHANNEL_W = GROUP_W + SLICE_W;

  // tap-latch macro
  localparam int unsigned TAPS = 32;
  localparam int unsigned POS_W = 5;
  localparam int unsigned TAP_CYCLE_W = 4;
  localparam int unsigned MAX_TAP_DELAY = 8;

  // time units: a tick is one fast period, a bin is 1/32 tick, fine is 1/16 bin
  localparam int unsigned COARSE_W = `RBT_COARSE_W;
  localparam int unsigned FINE_W = 9;
  localparam int unsigned SPILL_TIME_W = 32;
  localparam int unsigned REF_TICK_W = 16;
  localparam int unsigned REF_TICK_SHIFT = 4;

  // programmable ranges in ticks
  localparam int unsigned LATENCY_W = 14;
  localparam int unsigned LATENCY_MIN = 16;
  localparam int unsigned LATENCY_MAX = 15926;
  localparam int unsigned WINDOW_W = 11;
  localparam int unsigned WINDOW_MIN = 1;
  localparam int unsigned WINDOW_MAX = 1991;
  localparam int unsigned DEAD_TIME_W = 6;
  localparam int unsigned DEAD_TIME_MIN = 2;
  localparam int unsigned DEAD_TIME_MAX = 63;
  localparam int unsigned GLITCH_W = 7;
  localparam int unsigned GLITCH_MAX_BINS = 64;
  localparam int unsigned ORPHAN_W = 10;
  localparam int unsigned ORPHAN_MIN = 1;
  localparam int unsigned HIT_LIMIT_W = 11;
  localparam int unsigned FRAME_MIN = 128;
  localparam int unsigned FRAME_MAX = 1991;

  // time-over-threshold in fine units, below (2^ORPHAN_W) ticks
  localparam int unsigned TOT_W = ORPHAN_W + FINE_W;

  // latency bounds of the hit path in ticks
  localparam int unsigned CAPTURE_BOUND = 32;
  localparam int unsigned TRIGGER_MARGIN = 16;
  localparam int unsigned EXPIRY_TICKS = `RBT_EXPIRY_TICKS;

  // level-1 buffer
  localparam int unsigned RING_DEPTH = `RBT_RING_DEPTH;
  localparam int unsigned RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int unsigned BUCKET_SHIFT = 6;
  localparam int unsigned BUCKET_TICKS = 1 << BUCKET_SHIFT;
  localparam int unsigned INDEX_DEPTH = `RBT_INDEX_DEPTH;
  localparam int unsigned INDEX_ADDR_W = $clog2(INDEX_DEPTH);
  localparam int unsigned BUCKET_W = COARSE_W - BUCKET_SHIFT;

  // queues
  localparam int unsigned CHAN_QUEUE_DEPTH = 8;
  localparam int unsigned TRIG_FIFO_DEPTH = `RBT_TRIG_FIFO_DEPTH;
  localparam int unsigned TRIG_PTR_W = $clog2(TRIG_FIFO_DEPTH);
  // The builder holds one request it has already popped, so an engine can run one
  // request further ahead than the trigger FIFO holds.
  localparam int unsigned STATUS_FIFO_DEPTH = TRIG_FIFO_DEPTH + 1;
  localparam int unsigned RUN_QUEUE_DEPTH = 4;
  localparam int unsigned FRAG_FIFO_DEPTH = `RBT_FRAG_FIFO_DEPTH;
  localparam int unsigned READOUT_FIFO_DEPTH = `RBT_READOUT_FIFO_DEPTH;
  localparam int unsigned FILL_W = 10;

  // timing message and event identity
  localparam int unsigned EVENT_NUM_W = 24;
  localparam int unsigned EVENT_TYPE_W = 5;
  localparam int unsigned SPILL_NUM_W = 16;
  localparam int unsigned RUN_COUNT_W = 16;
  // Event counts of the trigger FIFO wrap at 2^17, which covers two full runs read with
  // double-bit errors in a row.
  localparam int unsigned EVENT_COUNT_W = RUN_COUNT_W + 1;
  localparam int unsigned REQUEST_TAG_W = 8;
  localparam int unsigned WORD_COUNT_W = 12;

  // output stream
  localparam int unsigned DATA_W = 64;
  localparam int unsigned CRC_W = 32;

  // time types
  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [TAPS-1:0] snapshot_t;
  typedef logic [TAP_CYCLE_W-1:0] tap_cycle_t;
  typedef logic [SPILL_TIME_W-1:0] spill_time_t;
  typedef logic [REF_TICK_W-1:0] ref_tick_t;
  typedef logic [TOT_W-1:0] tot_t;
  typedef logic [BUCKET_W-1:0] bucket_t;

  // time-walk correction: 32 segments of ToT per channel, corrections below WALK_REACH ticks
  localparam int unsigned WALK_REACH = 8;
  localparam int unsigned WALK_SEGMENTS = 32;
  localparam int unsigned WALK_SEGMENT_W = 5;
  localparam int unsigned WALK_SHIFT_W = 4;
  localparam int unsigned WALK_SHIFT_MIN = 4;
  localparam int unsigned WALK_SHIFT_MAX = 14;
  localparam int unsigned WALK_OFFSET_W = 12;
  localparam int unsigned WALK_SLOPE_W = 10;
  localparam int unsigned WALK_CORR_W = 12;
  localparam int unsigned WALK_CORR_MAX = (1 << WALK_CORR_W) - 1;
  localparam int unsigned WALK_BANKS = 2;

  // cycles from a hit taken by the walk unit to its corrected hit, without stalls
  localparam int unsigned WALK_LATENCY = 6;

  typedef logic [WALK_SHIFT_W-1:0] walk_shift_t;

  // packed hit format: records in words of 60 payload bits, the ToT of a PAIRED record in a
  // short field of PACK_TOT_BITS bits or in full
  localparam int unsigned PACK_TOT_W = 5;
  localparam int unsigned PACK_TOT_MIN = 8;
  localparam int unsigned PACK_TOT_MAX = 18;
  localparam int unsigned PACK_PAYLOAD_W = 60;
  localparam int unsigned PACK_HEAD_W = 1 + CHANNEL_W + 2;
  localparam int unsigned PACK_RECORD_MAX = PACK_HEAD_W + FINE_W + WINDOW_W + 2 + TOT_W;

  typedef logic [PACK_TOT_W-1:0] pack_tot_t;

  // packing of one request
  typedef struct packed {
    logic      enable;
    pack_tot_t tot_bits;
  } pack_cfg_t;
  typedef logic [WALK_SEGMENT_W-1:0] walk_segment_t;
  typedef logic [WALK_CORR_W-1:0] walk_corr_t;

  // configuration values
  typedef logic [LATENCY_W-1:0] latency_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [DEAD_TIME_W-1:0] dead_time_t;
  typedef logic [GLITCH_W-1:0] glitch_t;
  typedef logic [ORPHAN_W-1:0] orphan_t;
  typedef logic [HIT_LIMIT_W-1:0] hit_limit_t;

  // identities
  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [EVENT_NUM_W-1:0] event_num_t;
  typedef logic [EVENT_TYPE_W-1:0] event_type_t;
  typedef logic [SPILL_NUM_W-1:0] spill_num_t;
  typedef logic [RUN_COUNT_W-1:0] run_count_t;
  typedef logic [EVENT_COUNT_W-1:0] event_count_t;
  typedef logic [REQUEST_TAG_W-1:0] request_tag_t;
  typedef logic [RING_ADDR_W-1:0] ring_addr_t;
  typedef logic [WORD_COUNT_W-1:0] word_count_t;
  typedef logic [FILL_W-1:0] fill_t;

  // sort key: coarse count, then raw tap position
  typedef struct packed {
    coarse_t coarse;
    pos_t    pos;
  } key_t;

  // per-channel edge mode
  typedef enum logic [1:0] {
    MODE_LEADING  = 2'd0,
    MODE_TRAILING = 2'd1,
    MODE_PAIRED   = 2'd2,
    MODE_OFF      = 2'd3
  } edge_mode_e;

  // hit kind as sent in the hit word
  typedef enum logic [1:0] {
    KIND_LEADING  = 2'd0,
    KIND_TRAILING = 2'd1,
    KIND_PAIRED   = 2'd2,
    KIND_ORPHAN   = 2'd3
  } hit_kind_e;

  // per-channel configuration as capture and pairing see it
  typedef struct packed {
    logic       enable;
    edge_mode_e mode;
    dead_time_t dead_time;
    glitch_t    glitch;
  } chan_cfg_t;

  // one accepted edge from capture
  typedef struct packed {
    logic    rising;
    coarse_t coarse;
    pos_t    pos;
  } edge_t;

  // capture hand-off to the core domain, two lanes per core cycle. Loss-after is set when
  // edges that followed this one were lost at a full hand-off queue.
  typedef struct packed {
    logic  valid;
    edge_t edge_data;
    logic  loss_after;
  } edge_lane_t;

  // hit out of pairing with raw positions, before the fine-time stage
  typedef struct packed {
    key_t                key;
    slice_t              slice;
    hit_kind_e           kind;
    logic [ORPHAN_W-1:0] tot_coarse;
    pos_t                tot_pos;
  } raw_hit_t;

  // hit as stored in the ring
  typedef struct packed {
    key_t      key;
    fine_t     fine;
    slice_t    slice;
    hit_kind_e kind;
    tot_t      tot;
  } hit_t;

  localparam int unsigned HIT_W = $bits(hit_t);

  // walk table state that calibration's copies select for a hit at its key: whether it is
  // corrected, bank, shift, and the last begin-of-spill clamp before it
  typedef struct packed {
    logic        walk;
    logic        bank;
    walk_shift_t shift;
    logic        floor;
    coarse_t     floor_time;
  } walk_select_t;

  // group stream into the ring: a hit or a loss mark, with the in-band watermark.
  // A loss mark covers the lost hits from hit.key to hit.key.coarse + loss_span. Like the
  // watermark, walk_settled travels in every beat: it is the walk bank of every hit that
  // follows.
  typedef struct packed {
    logic         hit_valid;
    logic         loss_valid;
    hit_t         hit;
    coarse_t      loss_span;
    walk_select_t walk;
    logic         walk_settled;
    coarse_t      watermark;
  } group_stream_t;

  // hit as stored in the ring with time-walk correction: the raw hit, the mark and the
  // correction subtracted from its time, in fine units
  typedef struct packed {
    hit_t       hit;
    logic       walk;
    walk_corr_t correction;
  } walk_hit_t;

  localparam int unsigned WALK_HIT_W = $bits(walk_hit_t);

  // group stream from the walk unit into the ring
  typedef struct packed {
    logic      hit_valid;
    logic      loss_valid;
    walk_hit_t hit;
    coarse_t   loss_span;
    coarse_t   watermark;
  } walk_stream_t;

  // request flags, known when the request is made (header word 1)
  typedef struct packed {
    logic [1:0] reserved;
    logic short_frame;
    logic no_spill;
    logic resync_error;
    logic time_invalid;
    logic number_jump;
    logic lost;
  } request_flags_t;

  // data flags, known when the event ends (trailer)
  typedef struct packed {
    logic [1:0] reserved;
    logic fragment_error;
    logic status_mismatch;
    logic ecc_error;
    logic expired;
    logic incomplete;
    logic truncated;
  } data_flags_t;

  // trigger FIFO entry, one per trigger or per lost run. The uncorrectable bit is set by the
  // FIFO's decoder on a read with a double-bit error and is not stored. The event index counts
  // the events of all entries pushed before this one, so the builder can tell how many events
  // an unreadable entry stood for.
  typedef struct packed {
    logic           uncorrectable;
    logic           is_run;
    logic           frame;
    logic           expired;
    event_num_t     event_num;
    run_count_t     run_count;
    event_count_t   event_index;
    event_type_t    event_type;
    spill_num_t     spill_num;
    spill_time_t    spill_time;
    coarse_t        window_start;
    window_t        window_len;
    hit_limit_t     hit_limit;
    pack_cfg_t      pack;
    coarse_t        arrival;
    request_flags_t flags;
  } request_t;

  // matching engine status, one per request. The uncorrectable bit is set by the status
  // FIFO's decoder on a read with a double-bit error and is not stored.
  typedef struct packed {
    logic         uncorrectable;
    request_tag_t request_tag;
    hit_limit_t   hit_count;
    logic         loss;
    logic         truncated;
    logic         incomplete;
    logic         expired;
    logic         ecc_error;
  } status_t;

  // Fragment words and status entries carry the low bits of a count of the requests taken in
  // FIFO order. Each engine and the builder keep their own count, so the tags stay in step
  // across event-number jumps.
  typedef struct packed {
    request_tag_t request_tag;
    channel_t     channel;
    hit_kind_e    kind;
    window_t      rel_coarse;
    fine_t        fine;
    tot_t         tot;
  } fragment_t;

  // fragment word with the walk mark of the hit
  typedef struct packed {
    request_tag_t request_tag;
    channel_t     channel;
    hit_kind_e    kind;
    logic         walk;
    window_t      rel_coarse;
    fine_t        fine;
    tot_t         tot;
  } walk_fragment_t;

  // calibration: histogram counts up to 2^CALIB_LOG2_MAX, table entries in fine units
  localparam int unsigned CALIB_LOG2_MIN = 12;
  localparam int unsigned CALIB_LOG2_MAX = 20;
  localparam int unsigned CALIB_LOG2_W = 5;
  localparam int unsigned CALIB_COUNT_W = CALIB_LOG2_MAX + 1;
  localparam int unsigned CALIB_BANKS = 2;
  // cycles from a hit taken by calibration to its fine values, both edges read from one port
  localparam int unsigned CALIB_LOOKUP_LATENCY = 3;

  typedef logic [CALIB_LOG2_W-1:0] calib_log2_t;
  typedef logic [CALIB_COUNT_W-1:0] calib_count_t;

  // APB window access to one group's histograms and correction tables
  typedef struct packed {
    logic         valid;
    logic         write;
    logic         histogram;
    logic         bank;
    slice_t       slice;
    pos_t         bin;
    calib_count_t wdata;
  } calib_access_t;

  // answer of a group to a window access, one cycle wide
  typedef struct packed {
    logic         done;
    logic         error;
    calib_count_t rdata;
  } calib_answer_t;

  // calibration state of a group as the registers show it
  typedef struct packed {
    logic [GROUP_CHANNELS-1:0] running;
    logic [GROUP_CHANNELS-1:0] done;
    logic [GROUP_CHANNELS-1:0] skipped;
    logic                      active_bank;
    logic                      active_valid;
    logic                      swap_pending;
  } calib_state_t;

  // walk table entry: the correction at the segment start and its signed change over the
  // whole segment, both in fine units
  typedef struct packed {
    logic signed [WALK_SLOPE_W-1:0] slope;
    logic [WALK_OFFSET_W-1:0]       offset;
  } walk_entry_t;

  localparam int unsigned WALK_ENTRY_W = $bits(walk_entry_t);

  // walk configuration of a group as one configuration copy carries it
  typedef struct packed {
    walk_shift_t               shift;
    logic [GROUP_CHANNELS-1:0] enable;
  } walk_cfg_t;

  // APB window access to one group's walk tables
  typedef struct packed {
    logic          valid;
    logic          write;
    logic          bank;
    slice_t        slice;
    walk_segment_t segment;
    walk_entry_t   wdata;
  } walk_access_t;

  // answer of a group to a walk window access, one cycle wide
  typedef struct packed {
    logic        done;
    logic        error;
    walk_entry_t rdata;
  } walk_answer_t;

  // walk table state of a group as the registers show it
  typedef struct packed {
    logic [GROUP_CHANNELS-1:0] loaded;
    logic                      active_bank;
    logic                      active_valid;
    logic                      swap_pending;
  } walk_state_t;

  // a frame that has ended, from the time base's frame markers to the trigger unit
  typedef struct packed {
    logic        valid;
    logic        short_frame;
    logic        time_invalid;
    event_num_t  number;
    coarse_t     start;
    window_t     length;
    spill_time_t start_spill_time;
  } frame_mark_t;

  // output word tags, bits 63:60
  typedef enum logic [3:0] {
    TAG_HIT     = 4'h0,
    TAG_PACKED  = 4'h1,
    TAG_HEADER0 = 4'hA,
    TAG_HEADER1 = 4'hB,
    TAG_TRAILER = 4'hE
  } word_tag_e;

  // output words on AXI4-Stream
  typedef struct packed {
    word_tag_e   tag;
    logic        frame;
    event_type_t event_type;
    event_num_t  event_num;
    spill_num_t  spill_num;
    logic [2:0]  reserved;
    window_t     window_len;
  } header0_word_t;

  typedef struct packed {
    word_tag_e      tag;
    request_flags_t flags;
    logic           packed_hits;
    pack_tot_t      tot_bits;
    logic [13:0]    reserved;
    spill_time_t    spill_time;
  } header1_word_t;

  typedef struct packed {
    word_tag_e   tag;
    channel_t    channel;
    hit_kind_e   kind;
    logic [11:0] reserved;
    window_t     rel_coarse;
    fine_t       fine;
    tot_t        tot;
  } hit_word_t;

  // hit word with the walk mark in bit 50, the highest of the reserved bits
  localparam int unsigned HIT_WALK_BIT = 50;

  typedef struct packed {
    word_tag_e   tag;
    channel_t    channel;
    hit_kind_e   kind;
    logic        walk;
    logic [10:0] reserved;
    window_t     rel_coarse;
    fine_t       fine;
    tot_t        tot;
  } walk_hit_word_t;

  // word of packed records, the first record bit in payload bit 0
  typedef struct packed {
    word_tag_e                 tag;
    logic [PACK_PAYLOAD_W-1:0] payload;
  } packed_word_t;

  typedef struct packed {
    word_tag_e             tag;
    word_count_t           word_count;
    logic [NUM_GROUPS-1:0] loss_mask;
    data_flags_t           flags;
    logic [CRC_W-1:0]      crc;
  } trailer_word_t;

  // timing message kinds, one-hot in bits 63:61
  localparam int unsigned MSG_KIND_LSB = 61;
  typedef enum logic [2:0] {
    MSG_TRIGGER = 3'b001,
    MSG_BOS     = 3'b010,
    MSG_EOS     = 3'b100
  } msg_kind_e;

  // timing message layout
  typedef struct packed {
    logic [2:0]  kind;
    event_type_t event_type;
    event_num_t  event_num;
    spill_num_t  spill_num;
    ref_tick_t   ref_tick;
  } timing_msg_t;

  // SECDED check bits for a data width, overall parity included
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned parity_w;
    parity_w = 1;
    while ((1 << parity_w) < data_w + parity_w + 1) parity_w++;
    return parity_w + 1;
  endfunction

  // modular time comparison: a is before b
  function automatic logic time_before(coarse_t a, coarse_t b);
    coarse_t diff;
    diff = b - a;
    return (diff != '0) && !diff[COARSE_W-1];
  endfunction

  // modular key order: a is not after b
  function automatic logic key_not_after(key_t a, key_t b);
    logic signed [$bits(key_t)-1:0] diff;
    diff = b - a;
    return diff >= 0;
  endfunction

endpackage
