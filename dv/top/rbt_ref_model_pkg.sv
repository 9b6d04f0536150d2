// Reference model of the trigger-matching readout

// The model counts in int and longint and narrows to port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds the model's classes, which carry their own names
/* verilator lint_off DECLFILENAME */
// Decoded words are read field by field, so some bits of each stay unread
/* verilator lint_off UNUSEDSIGNAL */

package rbt_ref_model_pkg;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;
  import rbt_ref_stream_pkg::*;
  import rbt_ref_capture_pkg::*;
  import rbt_ref_regs_pkg::*;
  import rbt_ref_calib_pkg::*;
  import rbt_ref_walk_pkg::*;

  // Periods after which every snapshot of a period has arrived
  localparam int SETTLE_TICKS = MAX_TAP_DELAY + 2;
  // Ticks after a window end until every hit keyed in it is decided
  localparam int DECIDE_TICKS = (1 << ORPHAN_W) + SETTLE_TICKS + 8;
  // Core cycles a reset or a configuration change needs to reach the other domain
  localparam int CROSS_CYCLES = 16;
  // Core edge after the fast reset pin falls from which every trigger is flagged time_invalid,
  // counted from the edge before the fall
  localparam int INVALID_EDGE = 4;
  // Core cycles before a counter or status change must be visible on APB
  localparam int READ_SETTLE = 8;
  localparam int SOFT_MARGIN = 32;
  // Ticks past a change until dead time can no longer carry its doubt
  localparam int SOFT_ZONE = SOFT_MARGIN + (1 << DEAD_TIME_W);
  localparam int FLOOR_MARGIN = 4 * BUCKET_TICKS;
  localparam longint ORPHAN_REACH = 1 << ORPHAN_W;
  localparam longint LATENCY_REACH = LATENCY_MAX + WINDOW_MAX + 4 * BUCKET_TICKS;
  localparam longint EXPIRY = EXPIRY_TICKS;
  localparam real FAST_PERIOD_NS = 1.6075;
  // Ticks by which a request can enter the trigger FIFO, or a latency take effect, after
  // the model takes it
  localparam longint HOLD_SLACK = 64;
  // Closed lost runs that the run queue holds, and the most triggers of one run
  localparam int RUN_QUEUE_HELD = 4;
  localparam int RUN_TRIGGERS_MAX = 65_535;
  // runs taken as closed once a lost frame leaves the run queue unknown
  localparam int RUNS_UNKNOWN = 1 << 20;
  // age-out bound B = max(min(C - latency - 16, S_i), C - 24,648) of Hit retention
  localparam longint AGE_OUT_MARGIN = 16;
  localparam longint AGE_OUT_REACH = 24_648;
  localparam real LATENCY_TARGET_NS = 1000.0;
  // After a fast reset alone the core first takes hand-off edges at the core edge that begins
  // C = 25, or C = 26 when that is no core edge (Resets). Possible loss spans are still
  // followed for every core edge from C = 13 to 57, the starts that a block of 2 to 16 core
  // cycles would give, with 4 core cycles either side.
  localparam longint HANDOFF_START = 25;
  localparam longint HANDOFF_FIRST = 2 * (2 + 8) - 8;
  localparam longint HANDOFF_LAST = 2 * (16 + 8) + 8;
  // A channel with this many edges within this many ticks runs near the highest edge rate,
  // far above the rated load, and the keys this far around such edges may be lost at its
  // derandomizer queue
  localparam int OVERRUN_EDGES = 16;
  localparam longint OVERRUN_TICKS = 32;
  localparam longint OVERRUN_REACH = 64;

  typedef enum int {
    TIME_VALID,
    TIME_INVALID,
    TIME_EITHER
  } time_state_e;

  typedef enum int {
    RESYNC_OK,
    RESYNC_BAD,
    RESYNC_EITHER
  } resync_state_e;

  // Request flag bits in header word 1
  localparam int FLAG_LOST = 0;
  localparam int FLAG_NUMBER_JUMP = 1;
  localparam int FLAG_TIME_INVALID = 2;
  localparam int FLAG_RESYNC = 3;
  localparam int FLAG_NO_SPILL = 4;
  // request flags that a trigger must share with a lost run to join it
  localparam logic [7:0] RUN_FLAGS = (1 << FLAG_TIME_INVALID) | (1 << FLAG_RESYNC) |
      (1 << FLAG_NO_SPILL);

  // Data flag bits in the trailer
  localparam int DATA_TRUNCATED = 0;
  localparam int DATA_INCOMPLETE = 1;
  localparam int DATA_EXPIRED = 2;
  localparam int DATA_ECC = 3;
  localparam int DATA_STATUS = 4;
  localparam int DATA_FRAGMENT = 5;

  // Sticky bits the model can prove
  localparam int STICKY_MALFORMED = 0;
  localparam int STICKY_NUMBER_JUMP = 1;
  localparam int STICKY_RESYNC = 2;
  localparam int STICKY_TRIGGER_LOST = 3;
  localparam int STICKY_EVENT_DROPPED = 4;
  localparam int STICKY_HIT_LOST = 5;
  localparam int STICKY_ECC_UNCORRECTABLE = 7;
  localparam int STICKY_EXPIRED = 9;
  localparam int STICKY_TRUNCATED = 10;
  localparam int STICKY_TIME_INVALID = 11;
  localparam int STICKY_STATUS = 12;
  localparam int STICKY_DECODE_REPAIR = 14;
  localparam int STICKY_CALIB_FOLD = 15;
  localparam int STICKY_BITS = 16;

  // IEEE CRC-32 of one word, eight bytes, least significant first
  function automatic logic [31:0] crc32_word(logic [31:0] crc, logic [63:0] word);
    for (int b = 0; b < 8; b++) begin
      crc ^= {24'h0, word[8*b+:8]};
      for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return crc;
  endfunction

  // ------------------------------------------------------------------
  // Packed hit format

  // Record shapes, counted for the scenarios
  typedef enum int {
    PACK_SHAPE_LEADING,
    PACK_SHAPE_TRAILING,
    PACK_SHAPE_ORPHAN,
    PACK_SHAPE_PAIRED_SHORT,
    PACK_SHAPE_PAIRED_FULL,
    PACK_SHAPE_CROSSING,
    PACK_SHAPE_WORD_END
  } pack_shape_e;
  localparam int PACK_SHAPES = 7;
  localparam int PACK_FULL_TOT_W = TOT_W;

  // One record as decoded, with the hit word it stands for
  typedef struct {
    logic [63:0] hit;
    int          first;
    int          length;
    pack_shape_e shape;
    bit          crossing;
    bit          word_end;
  } pack_record_t;

  // Time field width W = 9 + b, b the bit count of window - 1
  function automatic int pack_time_width(int window);
    int b;
    b = 0;
    while (window > 1 && ((window - 1) >> b) != 0) b++;
    return FINE_W + b;
  endfunction

  // Stream bits 'at' to 'at + count - 1' of the payloads, bit 0 first
  function automatic longint pack_field(ref logic [PACK_PAYLOAD_W-1:0] payload[$], input int at,
                                       input int count);
    longint value;
    value = 0;
    for (int i = 0; i < count; i++)
      if (payload[(at+i)/PACK_PAYLOAD_W][(at+i)%PACK_PAYLOAD_W]) value |= longint'(1) << i;
    return value;
  endfunction

  // Decode the words between the headers and the trailer of a whole event, W from header
  // word 0 and P from header word 1. Returns "" or the first fault, with the records read
  // up to it.
  function automatic string pack_decode(logic [63:0] words[$], output pack_record_t records[$]);
    header0_word_t             header0;
    header1_word_t             header1;
    logic [PACK_PAYLOAD_W-1:0] payload[$];
    walk_hit_word_t            hit;
    pack_record_t              record;
    int                        total;
    int                        width;
    int                        short_width;
    int                        at;
    int                        stop;
    longint                    time_value;

    records.delete();
    header0 = header0_word_t'(words[0]);
    header1 = header1_word_t'(words[1]);
    for (int i = 2; i < words.size() - 1; i++) payload.push_back(words[i][PACK_PAYLOAD_W-1:0]);
    total       = payload.size() * PACK_PAYLOAD_W;
    width       = pack_time_width(header0.window_len);
    short_width = header1.tot_bits;

    // read records while the next bit is 1
    at = 0;
    while (at < total && pack_field(payload, at, 1) == 1) begin
      record.first = at;
      if (at + PACK_HEAD_W + width > total)
        return $sformatf("record %0d at stream bit %0d runs past the stream end (%0d bits) in its time field",
                         records.size(), at, total);
      hit            = '0;
      hit.tag        = TAG_HIT;
      hit.channel    = channel_t'(pack_field(payload, at + 1, CHANNEL_W));
      hit.kind       = hit_kind_e'(pack_field(payload, at + 1 + CHANNEL_W, 2));
      time_value     = pack_field(payload, at + PACK_HEAD_W, width);
      hit.rel_coarse = window_t'(time_value >> FINE_W);
      hit.fine       = fine_t'(time_value);
      at += PACK_HEAD_W + width;
      case (hit.kind)
        KIND_LEADING: record.shape = PACK_SHAPE_LEADING;
        KIND_TRAILING: record.shape = PACK_SHAPE_TRAILING;
        KIND_ORPHAN: record.shape = PACK_SHAPE_ORPHAN;
        default: begin
          int field_width;
          bit full;
          if (at + 2 > total)
            return $sformatf("PAIRED record %0d at stream bit %0d runs past the stream end (%0d bits) before its selector",
                             records.size(), record.first, total);
          hit.walk    = pack_field(payload, at, 1);
          full        = pack_field(payload, at + 1, 1);
          field_width = full ? PACK_FULL_TOT_W : short_width;
          at += 2;
          if (at + field_width > total)
            return $sformatf("PAIRED record %0d at stream bit %0d runs past the stream end (%0d bits) in its %0d-bit ToT",
                             records.size(), record.first, total, field_width);
          hit.tot = tot_t'(pack_field(payload, at, field_width));
          at += field_width;
          if (full && longint'(hit.tot) < (longint'(1) << short_width))
            return $sformatf("PAIRED record %0d at stream bit %0d: ToT %0d below 2^%0d in the full field",
                             records.size(), record.first, hit.tot, short_width);
          record.shape = full ? PACK_SHAPE_PAIRED_FULL : PACK_SHAPE_PAIRED_SHORT;
        end
      endcase
      record.hit      = 64'(hit);
      record.length   = at - record.first;
      record.crossing = record.first / PACK_PAYLOAD_W != (at - 1) / PACK_PAYLOAD_W;
      record.word_end = at % PACK_PAYLOAD_W == 0;
      records.push_back(record);
    end

    // zero fill after the last record, and no word without a record bit
    stop = at;
    for (int i = stop; i < total; i++)
      if (pack_field(payload, i, 1) == 1)
        return $sformatf("stream bit %0d set after the last record, which ends at bit %0d", i, stop);
    if (payload.size() != (stop + PACK_PAYLOAD_W - 1) / PACK_PAYLOAD_W)
      return $sformatf("%0d packed words for %0d record bits", payload.size(), stop);
    return "";
  endfunction

  // One trigger as the model took it
  class rbt_ref_trigger;
    int unsigned        number;
    int unsigned        event_type;
    int unsigned        spill;
    longint             time_tick;
    longint             start;
    int                 window;
    int                 latency;
    int                 hit_limit;
    pack_cfg_t          pack;
    logic        [ 7:0] flags;
    logic        [ 7:0] flags_either;
    bit                 spill_time_known;
    logic        [31:0] spill_time;
    longint             cycle;
    realtime            close_time;
    bit                 frame;
    bit                 optional;
    bit                 doubtful;
    bit                 alternative;
    int                 pair;
    // begin-of-spill messages taken before it, which close lost runs
    longint             bos_serial;

    // age-out: what the request holds, and how far age-out may have reached at its arrival
    bit                 resolved;
    bit                 holds;
    longint             held_floor = FOREVER;
    // first key the rings take after the last reset before it
    longint             ring_start = -FOREVER;
  endclass

  // One event as seen on AXI4-Stream
  class rbt_ref_event;
    logic           [63:0] words      [$];
    realtime               first_time;
    longint                end_tick;
    longint                end_cycle;
    longint                ready_tick;
    rbt_ref_trigger        trigger;
    // hit words as sent, or as decoded from packed words
    logic           [63:0] hits       [$];
    bit                    packed_hits;
    bit                    pack_failed;
  endclass

  // ------------------------------------------------------------------
  // Time-walk correction

  // Ticks a walk register change needs to show in a read
  localparam longint WALK_STATE_SETTLE = 16;
  // Ticks past a copy's longest wait until its swap has surely taken effect
  localparam longint WALK_PENDING_MARGIN = 64;
  // Ticks around a table upset in which a lookup may have read the entry before or after it
  localparam longint WALK_BREAK_BEFORE = 2048;
  localparam longint WALK_BREAK_AFTER = 16;
  // Ticks after a dropped hit's trailing edge until its counts and sticky bits show
  localparam longint WALK_DROP_SETTLE = 2048;
  localparam longint WALK_FINE = 512;
  // Ticks from a read that finds a one-bit error to its write-back, eight core cycles
  localparam longint WALK_WRITE_BACK = 16;
  // Ticks from a counted read until the count surely shows, and from a clear until a read
  // surely counts after it
  localparam longint WALK_COUNT_SETTLE = 32;
  // Ticks a window read can take, its wait states included
  localparam longint WALK_WINDOW_WAIT = 32;
  // Ticks before a clear in which a hit can still be lost and counted after it
  localparam longint WALK_LOSS_REACH = 4096;
  // Ticks by which a rate gate's restart and its update of CHAN_HITS are uncertain
  localparam longint GATE_MARGIN = 64;
  // Longest rate gate, in core cycles, whose hits the model keeps for CHAN_HITS
  localparam longint GATE_FOLLOWED = 65_536;

  // A hit with its walk correction, as the model predicts it
  typedef struct {
    longint key;
    int     pos;
    int     channel;
    int     kind;
    int     fine;
    int     tot;
    int     correction;
    longint corrected;
    bit     marked;
    bit     certain;
    bit     dropped;
    int     bank;
    int     segment;
    bit     sent;
  } ref_walk_hit_t;

  // Walk configuration in force for a group's hits from one key on
  class rbt_walk_epoch;
    longint          from_tick;
    longint          copy_tick;
    bit              certain;
    int              shift;
    bit              enable     [GROUP_CHANNELS];
    int              bank;
    bit              valid      [GROUP_CHANNELS];
    ref_walk_table_t tables     [GROUP_CHANNELS];
    longint          spill_tick;
  endclass

  // Drops the model expects, for the counters and sticky bits
  typedef struct {
    int     channel;
    longint key;
    longint settled;
    longint cause_cycle;
    bit     marked;
  } ref_walk_drop_t;

  // A hit that left the store, with the ticks at which it may have entered the level-1 stage
  typedef struct {
    longint earliest;
    longint latest;
    bit     sent;
    bit     dropped;
  } ref_gate_hit_t;

  // A table entry in error, from its upset until it is written
  typedef struct {
    int     group;
    int     bank;
    int     slot;
    int     segment;
    bit     double_bit;
    longint from;
    longint ends;
  } ref_walk_fault_t;

  // A lookup or window read that may find an entry in error, and the ticks it may read at
  typedef struct {
    int     fault;
    int     channel;
    bit     lookup;
    bit     sure;
    longint earliest;
    longint latest;
  } ref_walk_read_t;

  class rbt_ref_walk_state;

    // tables as loaded over APB, and what the model knows of each entry
    ref_walk_table_t tables       [NUM_GROUPS][2][GROUP_CHANNELS];
    bit              entry_known  [NUM_GROUPS][2][GROUP_CHANNELS][REF_WALK_SEGMENTS];
    longint          broken_from  [NUM_GROUPS][2][GROUP_CHANNELS][REF_WALK_SEGMENTS];
    longint          broken_until [NUM_GROUPS][2][GROUP_CHANNELS][REF_WALK_SEGMENTS];

    // newest state of each group, as WALK_STATUS and WALK_LOADED show it
    int              bank         [NUM_GROUPS];
    bit              valid        [NUM_GROUPS][GROUP_CHANNELS];
    bit              loaded       [NUM_GROUPS][GROUP_CHANNELS];
    bit              request      [NUM_GROUPS];
    bit              certain      [NUM_GROUPS];
    longint          changed      [NUM_GROUPS];
    longint          loaded_changed[NUM_GROUPS][GROUP_CHANNELS];
    longint          request_changed[NUM_GROUPS];

    // the last swap of each group, until its copy has passed
    bit              swapped      [NUM_GROUPS];
    longint          swap_key     [NUM_GROUPS];
    longint          swap_forced  [NUM_GROUPS];
    bit              swap_at_copy [NUM_GROUPS];
    // earliest leading edge open now in each group, which holds its stream
    longint          open_rise    [NUM_GROUPS];

    // configuration by key, and keys a possible fold leaves in doubt
    rbt_walk_epoch   epochs       [NUM_GROUPS][$];
    longint          doubt_from   [NUM_GROUPS][$];
    longint          doubt_to     [NUM_GROUPS][$];
    longint          bos_key;

    // window address
    logic     [12:0] window_address;

    // drops told by the tests, drops predicted, swaps for the counter
    bit              told         [longint];
    ref_walk_drop_t  drops        [longint];
    longint          drops_total  [NUM_CHANNELS];
    longint          swap_log     [$];
    bit              swap_log_sure[$];

    // entries in error and the reads that may find them; a hit whose configuration is in
    // doubt near an entry in error leaves its group's counts open
    ref_walk_fault_t faults       [$];
    ref_walk_read_t  fault_lookups[longint];
    ref_walk_read_t  window_finds [$];
    bit              fault_open   [NUM_GROUPS];

    // results
    int              errors;
    int              errors_taken;
    bit              allow_upsets;
    longint          marked_checked;
    longint          reads_checked;
    longint          entries_loaded;
    longint          swaps;
    longint          uncertain_hits;

    function new(bit upsets);
      allow_upsets = upsets;
      for (int g = 0; g < NUM_GROUPS; g++)
        for (int b = 0; b < 2; b++)
          for (int s = 0; s < GROUP_CHANNELS; s++)
            for (int e = 0; e < REF_WALK_SEGMENTS; e++) begin
              tables[g][b][s][e] = '{offset: 0, slope: 0};
              entry_known[g][b][s][e] = 1'b0;
              broken_from[g][b][s][e] = FOREVER;
              broken_until[g][b][s][e] = FOREVER;
            end
      foreach (drops_total[c]) drops_total[c] = 0;
      foreach (open_rise[g]) open_rise[g] = FOREVER;
      reset_core(0);
    endfunction

    function void fail(string text);
      errors++;
      $error("checker: walk: %s", text);
    endfunction

    function int take_errors();
      int fresh;
      fresh = errors - errors_taken;
      errors_taken = errors;
      return fresh;
    endfunction

    // ------------------------------------------------------------------
    // Resets and copies

    function rbt_walk_epoch fresh_epoch(int g, longint from);
      rbt_walk_epoch epoch;
      epoch = new();
      epoch.from_tick = from;
      epoch.copy_tick = from;
      epoch.certain = certain[g];
      epoch.shift = SPEC_WALK_SHIFT_RESET;
      epoch.bank = bank[g];
      epoch.spill_tick = REF_WALK_NO_SPILL;
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        epoch.enable[s] = 1'b0;
        epoch.valid[s] = valid[g][s];
        epoch.tables[s] = tables[g][bank[g]][s];
      end
      return epoch;
    endfunction

    function void reset_core(longint now);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        bank[g] = 0;
        request[g] = 1'b0;
        certain[g] = 1'b1;
        swapped[g] = 1'b0;
        swap_at_copy[g] = 1'b0;
        swap_forced[g] = FOREVER;
        changed[g] = -FOREVER;
        request_changed[g] = -FOREVER;
        for (int s = 0; s < GROUP_CHANNELS; s++) begin
          valid[g][s] = 1'b0;
          loaded[g][s] = 1'b0;
          loaded_changed[g][s] = -FOREVER;
        end
        epochs[g].delete();
        epochs[g].push_back(fresh_epoch(g, -FOREVER));
        doubt_from[g].delete();
        doubt_to[g].delete();
      end
      window_address = '0;
      bos_key = -FOREVER;
    endfunction

    // Every waiting copy applies, which ends a pending swap, and the clamp is gone
    function void reset_fast(longint now);
      rbt_walk_epoch epoch;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (swapped[g] && swap_forced[g] > now + 2 * CROSS_CYCLES) swap_forced[g] = now + 2 * CROSS_CYCLES;
        epoch = new epochs[g][$];
        epoch.from_tick = now;
        epoch.copy_tick = now;
        epoch.spill_tick = REF_WALK_NO_SPILL;
        epochs[g].push_back(epoch);
      end
    endfunction

    // 0: no swap pending, 1: surely pending, 2: either. The stream surely has not passed T
    // before T + 32, nor while a leading edge keyed before T is open.
    function int pending_state(rbt_ref_calib calib, int g, longint now);
      if (!swapped[g]) return 0;
      if (now >= swap_forced[g]) return 0;
      if (swap_forced[g] != FOREVER) return 2;
      if (now < swap_key[g] + COPY_WAIT_MIN || open_rise[g] < swap_key[g]) return 1;
      if (calib.copy_latest(g, swap_key[g]) == NEVER) return 2;
      if (now < calib.copy_latest(g, swap_key[g]) + WALK_PENDING_MARGIN) return 2;
      swapped[g] = 1'b0;
      return 0;
    endfunction

    // Begin-of-spill at key T: groups with a request and no pending swap swap their banks
    function void begin_spill(rbt_ref_calib calib, longint now);
      int pending;
      bos_key = now;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        swap_at_copy[g] = 1'b0;
        if (!request[g]) continue;
        pending = pending_state(calib, g, now);
        if (pending == 1) continue;
        if (pending == 2 && certain[g]) begin
          certain[g] = 1'b0;
          $display("checker: walk: group %0d swap request meets a swap that may still be pending, group left undecided",
                   g);
        end
        bank[g] = 1 - bank[g];
        for (int s = 0; s < GROUP_CHANNELS; s++) begin
          valid[g][s] = loaded[g][s];
          loaded[g][s] = 1'b0;
          loaded_changed[g][s] = now;
        end
        request[g] = 1'b0;
        request_changed[g] = now;
        changed[g] = now;
        swapped[g] = 1'b1;
        swap_key[g] = now;
        swap_forced[g] = FOREVER;
        swap_at_copy[g] = 1'b1;
        swap_log.push_back(now);
        swap_log_sure.push_back(certain[g]);
        swaps++;
      end
    endfunction

    // Copy of the configuration at key T, after calibration decided its folds
    function void copy(int g, longint key, longint copy_tick, bit from_bos, int shift,
                       bit enables[GROUP_CHANNELS], bit folded, bit maybe_folded,
                       longint folded_tick);
      rbt_walk_epoch epoch;
      longint spill;

      // a fold takes the newest waiting copy out, with its clamp
      if (folded && epochs[g].size() > 1 && epochs[g][$].copy_tick == folded_tick) begin
        if (swapped[g] && swap_key[g] == epochs[g][$].from_tick) swap_key[g] = key;
        void'(epochs[g].pop_back());
      end
      if (maybe_folded) begin
        for (int i = epochs[g].size() - 1; i > 0; i--) begin
          if (epochs[g][i].copy_tick == folded_tick) begin
            doubt_from[g].push_back(epochs[g][i].from_tick);
            doubt_to[g].push_back(key);
            break;
          end
        end
      end
      spill = epochs[g][$].spill_tick;
      if (from_bos) spill = key;
      epoch = fresh_epoch(g, key);
      epoch.copy_tick = copy_tick;
      epoch.shift = shift;
      epoch.spill_tick = spill;
      epoch.enable = enables;
      epochs[g].push_back(epoch);
    endfunction

    function rbt_walk_epoch epoch_at(int g, longint key);
      for (int i = epochs[g].size() - 1; i >= 0; i--) if (key >= epochs[g][i].from_tick) return epochs[g][i];
      return epochs[g][0];
    endfunction

    // Forget epochs that no kept hit can reach
    function void prune(longint floor);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        while (epochs[g].size() > 1 && epochs[g][1].from_tick < floor) void'(epochs[g].pop_front());
        while (doubt_to[g].size() > 0 && doubt_to[g][0] < floor) begin
          void'(doubt_from[g].pop_front());
          void'(doubt_to[g].pop_front());
        end
      end
    endfunction

    // ------------------------------------------------------------------
    // Correction of one hit

    function bit in_doubt(int g, longint key);
      for (int i = 0; i < doubt_from[g].size(); i++) if (key >= doubt_from[g][i] && key < doubt_to[g][i]) return 1'b1;
      return 1'b0;
    endfunction

    // Correction, mark and drop of a hit whose fine value and ToT are known. drop_doubt says
    // that the hit may or may not be dropped.
    function ref_walk_hit_t compute(ref_hit_t hit, output bit drop_doubt);
      rbt_walk_epoch epoch;
      ref_walk_result_t result;
      ref_walk_place_t where;
      ref_walk_hit_t walk;
      int g;
      int s;
      g = hit.channel / GROUP_CHANNELS;
      s = hit.channel % GROUP_CHANNELS;
      epoch = epoch_at(g, hit.key);
      result = rbt_ref_walk::apply(hit.key, hit.fine, hit.kind, hit.tot, epoch.enable[s], epoch.valid[s],
                                   epoch.tables[s], epoch.shift, epoch.spill_tick);
      walk.key = hit.key;
      walk.pos = hit.pos;
      walk.channel = hit.channel;
      walk.kind = hit.kind;
      walk.fine = hit.fine;
      walk.tot = hit.tot;
      walk.correction = result.correction;
      walk.corrected = result.corrected;
      walk.marked = result.marked;
      walk.certain = epoch.certain && !in_doubt(g, hit.key);
      walk.dropped = 1'b0;
      walk.bank = epoch.bank;
      walk.segment = -1;
      drop_doubt = 1'b0;

      // a double-bit entry drops every marked hit that reads it
      if (result.marked) begin
        where = rbt_ref_walk::place(hit.tot, epoch.shift);
        walk.segment = where.segment;
        if (hit.trail_key < broken_until[g][epoch.bank][s][where.segment]) begin
          if (hit.trail_key > broken_from[g][epoch.bank][s][where.segment] + WALK_BREAK_AFTER)
            walk.dropped = 1'b1;
          else if (hit.trail_key >= broken_from[g][epoch.bank][s][where.segment] - WALK_BREAK_BEFORE)
            drop_doubt = 1'b1;
        end
      end
      if (told.exists(told_key(hit.channel, hit.key))) begin
        walk.dropped = 1'b1;
        drop_doubt = 1'b0;
      end
      return walk;
    endfunction

    static function longint told_key(int channel, longint key);
      return (key << 8) | longint'(channel);
    endfunction

    // ------------------------------------------------------------------
    // APB

    static function bit owns(logic [11:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      return addr >= SPEC_WALK_SWAP && addr < SPEC_WALK_LOADED + 16;
    endfunction

    // One completed access of the swap, status, address, data or loaded words
    function void apb(rbt_ref_calib calib, logic write, logic [11:0] addr, logic [31:0] wdata,
                      logic [3:0] strobe, logic [31:0] rdata, logic slverr, longint now);
      apb_data_t merged;
      apb_data_t expected;
      apb_data_t mask;
      bit expect_error;
      bit either;

      either = 1'b0;
      expect_error = 1'b0;
      if (write) begin
        if (addr == SPEC_WALK_SWAP) begin
          merged = rbt_ref_regs::merge('0, wdata, strobe);
          either = merged[31:8] != 0;
          if (!slverr) begin
            for (int g = 0; g < NUM_GROUPS; g++) begin
              if (!merged[g] || request[g]) continue;
              request[g] = 1'b1;
              request_changed[g] = now;
            end
          end
        end else if (addr == SPEC_WALK_ADDR) begin
          merged = rbt_ref_regs::merge(apb_data_t'(window_address), wdata, strobe);
          either = (merged & ~SPEC_WALK_ADDR_BITS) != 0;
          if (!slverr) window_address = merged[12:0];
        end else if (addr == SPEC_WALK_DATA) begin
          load(calib, wdata, strobe, slverr, now, expect_error, either);
        end else begin
          expect_error = 1'b1;
        end
        if (!either && slverr != expect_error)
          fail($sformatf("APB write 0x%03h data 0x%08h strobe %b: pslverr expected %0d, seen %0d", addr,
                         wdata, strobe, expect_error, slverr));
        return;
      end

      // reads; a window read ends with pslverr only after an upset
      if (slverr) begin
        if (addr == SPEC_WALK_DATA && allow_upsets) begin
          window_address[11:0] = window_address[11:0] + 1;
          return;
        end
        fail($sformatf("APB read 0x%03h refused", addr));
        return;
      end
      expected = '0;
      mask = '1;
      if (addr == SPEC_WALK_SWAP) expected = '0;
      else if (addr == SPEC_WALK_STATUS) status_word(calib, now, expected, mask);
      else if (addr == SPEC_WALK_ADDR) expected = apb_data_t'(window_address);
      else if (addr == SPEC_WALK_DATA) begin
        note_window(calib, now);
        window_read(now, expected, mask);
      end
      else loaded_word((addr - SPEC_WALK_LOADED) >> 2, now, expected, mask);
      reads_checked++;
      if ((rdata & mask) != (expected & mask))
        fail($sformatf("APB read 0x%03h: expected 0x%08h under mask 0x%08h, seen 0x%08h", addr,
                       expected, mask, rdata));
    endfunction

    function void status_word(rbt_ref_calib calib, longint now, output apb_data_t value,
                              output apb_data_t mask);
      bit any_valid;
      int pending;
      value = '0;
      mask = '1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        any_valid = 1'b0;
        for (int s = 0; s < GROUP_CHANNELS; s++) any_valid |= valid[g][s];
        pending = pending_state(calib, g, now);
        value[g] = request[g];
        value[8+g] = pending == 1;
        value[16+g] = bank[g];
        value[24+g] = any_valid;
        if (pending == 2) mask[8+g] = 1'b0;
        if (now < request_changed[g] + WALK_STATE_SETTLE) mask[g] = 1'b0;
        if (now < changed[g] + WALK_STATE_SETTLE) begin
          mask[8+g] = 1'b0;
          mask[16+g] = 1'b0;
          mask[24+g] = 1'b0;
        end
        if (!certain[g]) begin
          mask[g] = 1'b0;
          mask[8+g] = 1'b0;
          mask[16+g] = 1'b0;
          mask[24+g] = 1'b0;
        end
      end
    endfunction

    function void loaded_word(int word, longint now, output apb_data_t value, output apb_data_t mask);
      int c;
      int g;
      value = '0;
      mask = '1;
      for (int i = 0; i < 32; i++) begin
        c = 32 * word + i;
        g = c / GROUP_CHANNELS;
        value[i] = loaded[g][c%GROUP_CHANNELS];
        if (now < loaded_changed[g][c%GROUP_CHANNELS] + WALK_STATE_SETTLE || !certain[g]) mask[i] = 1'b0;
      end
    endfunction

    // Selected entry, then the address moves on
    function void window_read(longint now, output apb_data_t value, output apb_data_t mask);
      int g;
      int s;
      int b;
      int e;
      e = window_address[4:0];
      g = window_address[11:5] / GROUP_CHANNELS;
      s = window_address[11:5] % GROUP_CHANNELS;
      b = window_address[12];
      value = rbt_ref_walk::word_of_entry(tables[g][b][s][e]);
      mask = '1;
      if (!entry_known[g][b][s][e] || broken_from[g][b][s][e] < broken_until[g][b][s][e] || !certain[g])
        mask = '1 << REF_WALK_ENTRY_BITS;
      window_address[11:0] = window_address[11:0] + 1;
    endfunction

    // Table write into the inactive bank; entry 31 marks the channel loaded
    function void load(rbt_ref_calib calib, logic [31:0] wdata, logic [3:0] strobe, logic slverr,
                       longint now, output bit expect_error, output bit either);
      int g;
      int s;
      int b;
      int e;
      int pending;
      apb_data_t merged;
      e = window_address[4:0];
      g = window_address[11:5] / GROUP_CHANNELS;
      s = window_address[11:5] % GROUP_CHANNELS;
      b = window_address[12];
      pending = pending_state(calib, g, now);
      expect_error = b == bank[g] || request[g] || pending == 1;
      either = pending == 2 || !certain[g] || (allow_upsets && !expect_error) ||
          now < request_changed[g] + WALK_STATE_SETTLE;
      if (write_back_waits(g, b, s, e, now)) either = 1'b1;
      if (slverr) return;
      merged = rbt_ref_regs::merge(rbt_ref_walk::word_of_entry(tables[g][b][s][e]), wdata, strobe);
      tables[g][b][s][e] = rbt_ref_walk::entry_of_word(merged);
      entry_known[g][b][s][e] = entry_known[g][b][s][e] || strobe[2:0] == 3'b111;
      if (broken_from[g][b][s][e] != FOREVER && broken_until[g][b][s][e] == FOREVER) broken_until[g][b][s][e] = now;
      foreach (faults[f])
        if (faults[f].ends == FOREVER && faults[f].group == g && faults[f].bank == b && faults[f].slot == s &&
            faults[f].segment == e)
          faults[f].ends = now;
      entries_loaded++;
      if (e == REF_WALK_SEGMENTS - 1) begin
        loaded[g][s] = 1'b1;
        loaded_changed[g][s] = now;
      end
      window_address[11:0] = window_address[11:0] + 1;
    endfunction

    // ------------------------------------------------------------------
    // Counters

    function bit swap_bounds(longint cleared, longint now, output longint low, output longint high);
      low = 0;
      high = 0;
      foreach (certain[g]) if (!certain[g]) return 1'b0;
      foreach (swap_log[i]) begin
        if (swap_log[i] > cleared + WALK_STATE_SETTLE && swap_log[i] <= now - WALK_STATE_SETTLE) low++;
        if (swap_log[i] >= cleared - WALK_STATE_SETTLE) high++;
      end
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------
    // Table errors

    function int fault_of(int g, int b, int s, int e, longint earliest, longint latest);
      int found;
      found = -1;
      foreach (faults[f])
        if (faults[f].group == g && faults[f].bank == b && faults[f].slot == s && faults[f].segment == e &&
            latest >= faults[f].from && earliest < faults[f].ends)
          found = f;
      return found;
    endfunction

    // A test flipped one or two bits of an entry now
    function void upset(int g, int b, int s, int e, bit double_bit, longint now);
      ref_walk_fault_t fault;
      foreach (faults[f])
        if (faults[f].ends == FOREVER && faults[f].group == g && faults[f].bank == b && faults[f].slot == s &&
            faults[f].segment == e)
          faults[f].ends = now;
      fault = '{group: g, bank: b, slot: s, segment: e, double_bit: double_bit, from: now, ends: FOREVER};
      faults.push_back(fault);
    endfunction

    // The lookup of a marked hit, against the entries in error it may read
    function void note_lookup(longint id, ref_walk_hit_t hit, longint trail, bit config_sure, bit drop_doubt);
      ref_walk_read_t read;
      int g;
      int f;
      g = hit.channel / GROUP_CHANNELS;
      if (fault_lookups.exists(id)) fault_lookups.delete(id);
      if (hit.kind != REF_WALK_KIND_PAIRED) return;
      if (!config_sure) begin
        foreach (faults[k])
          if (faults[k].group == g && trail + WALK_DROP_SETTLE >= faults[k].from &&
              trail - WALK_BREAK_AFTER < faults[k].ends)
            fault_open[g] = 1'b1;
        return;
      end
      if (!hit.marked) return;
      read.earliest = trail - WALK_BREAK_AFTER;
      read.latest = trail + WALK_DROP_SETTLE;
      f = fault_of(g, hit.bank, hit.channel % GROUP_CHANNELS, hit.segment, read.earliest, read.latest);
      if (f < 0) return;
      read.fault = f;
      read.channel = hit.channel;
      read.lookup = 1'b1;
      if (faults[f].double_bit) begin
        if (!hit.dropped && !drop_doubt) return;
        read.sure = hit.dropped && !drop_doubt;
      end else begin
        read.sure = read.earliest > faults[f].from + WALK_BREAK_AFTER && read.latest < faults[f].ends;
      end
      fault_lookups[id] = read;
    endfunction

    // A window read counts an error where the channel's table in that bank is valid or loaded
    function void note_window(rbt_ref_calib calib, longint now);
      ref_walk_read_t read;
      bit settled;
      bit counts;
      int g;
      int s;
      int b;
      int f;
      g = window_address[11:5] / GROUP_CHANNELS;
      s = window_address[11:5] % GROUP_CHANNELS;
      b = window_address[12];
      f = fault_of(g, b, s, window_address[4:0], now - WALK_WINDOW_WAIT, now);
      if (f < 0) return;
      settled = certain[g] && now >= changed[g] + WALK_STATE_SETTLE &&
          now >= loaded_changed[g][s] + WALK_STATE_SETTLE && pending_state(calib, g, now) == 0;
      counts = (b == bank[g]) ? valid[g][s] : loaded[g][s];
      if (settled && !counts) return;
      read.fault = f;
      read.channel = g * GROUP_CHANNELS + s;
      read.lookup = 1'b0;
      read.earliest = now - WALK_WINDOW_WAIT;
      read.latest = now;
      read.sure = settled && read.earliest > faults[f].from + WALK_BREAK_AFTER && now < faults[f].ends;
      window_finds.push_back(read);
    endfunction

    // A write of an entry whose one-bit error a read may have found in the last few cycles
    // can meet its write-back and be refused
    function bit write_back_waits(int g, int b, int s, int e, longint now);
      int f;
      f = fault_of(g, b, s, e, now, now);
      if (f < 0 || faults[f].double_bit) return 1'b0;
      foreach (fault_lookups[id])
        if (fault_lookups[id].fault == f && fault_lookups[id].earliest <= now &&
            fault_lookups[id].latest + WALK_WRITE_BACK + WALK_COUNT_SETTLE >= now)
          return 1'b1;
      foreach (window_finds[i])
        if (window_finds[i].fault == f && window_finds[i].latest + WALK_WRITE_BACK + WALK_COUNT_SETTLE >= now)
          return 1'b1;
      return 1'b0;
    endfunction

    function void fault_reads(int f, ref ref_walk_read_t reads[$]);
      reads.delete();
      foreach (fault_lookups[id]) if (fault_lookups[id].fault == f) reads.push_back(fault_lookups[id]);
      foreach (window_finds[i]) if (window_finds[i].fault == f) reads.push_back(window_finds[i]);
    endfunction

    // A read surely counted since the clear, and one that may be
    static function bit read_sure(ref_walk_read_t read, longint cleared, longint now);
      return read.sure && read.earliest > cleared + WALK_STATE_SETTLE &&
          read.latest + WALK_COUNT_SETTLE <= now;
    endfunction

    static function bit read_maybe(ref_walk_read_t read, longint cleared, longint now);
      return read.earliest <= now && read.latest + WALK_COUNT_SETTLE >= cleared;
    endfunction

    // A one-bit entry counts at its first read, which writes it back within eight core
    // cycles, and again at each read before that write-back, at most twice in lookups
    function void single_bounds(int f, longint cleared, longint now, inout longint low,
                                inout longint high);
      ref_walk_read_t reads[$];
      longint first_latest;
      longint first_earliest;
      int lookups;
      int windows;
      fault_reads(f, reads);
      first_latest = FOREVER;
      first_earliest = FOREVER;
      foreach (reads[i]) begin
        if (reads[i].sure && reads[i].latest < first_latest) first_latest = reads[i].latest;
        if (reads[i].earliest < first_earliest) first_earliest = reads[i].earliest;
      end
      lookups = 0;
      windows = 0;
      foreach (reads[i]) begin
        if (reads[i].earliest > first_latest + WALK_WRITE_BACK || !read_maybe(reads[i], cleared, now)) continue;
        if (reads[i].lookup) lookups++;
        else windows++;
      end
      high += (lookups > 2 ? 2 : lookups) + windows;
      if (first_latest + WALK_COUNT_SETTLE <= now && first_earliest > cleared + WALK_STATE_SETTLE) low++;
    endfunction

    // Walk table counts of ECC_CORRECTED or ECC_UNCORRECTABLE since a clear. open says that
    // a hit in doubt may have read an entry in error, so no upper bound holds.
    function void ecc_bounds(bit double_bit, longint cleared, longint now, output longint low,
                             output longint high, output bit open);
      ref_walk_read_t reads[$];
      low = 0;
      high = 0;
      open = 1'b0;
      foreach (fault_open[g]) if (fault_open[g]) open = 1'b1;
      foreach (faults[f]) begin
        if (faults[f].double_bit != double_bit) continue;
        if (!double_bit) begin
          single_bounds(f, cleared, now, low, high);
          continue;
        end
        fault_reads(f, reads);
        foreach (reads[i]) begin
          if (read_sure(reads[i], cleared, now)) low++;
          if (read_maybe(reads[i], cleared, now)) high++;
        end
      end
      if (double_bit) told_bounds(-1, cleared, now, low, high);
    endfunction

    // Drops a test told of without an entry in error
    function void told_bounds(int channel, longint cleared, longint now, inout longint low,
                              inout longint high);
      foreach (drops[id]) begin
        if (!told.exists(id) || fault_lookups.exists(id)) continue;
        if (channel >= 0 && drops[id].channel != channel) continue;
        if (drops[id].key > cleared + WALK_STATE_SETTLE && drops[id].settled <= now) low++;
        if (drops[id].settled + WALK_COUNT_SETTLE >= cleared) high++;
      end
    endfunction

    // Walk drops of one channel since a clear
    function void drop_bounds(int channel, longint cleared, longint now, output longint low,
                              output longint high, output bit open);
      low = 0;
      high = 0;
      open = fault_open[channel/GROUP_CHANNELS];
      foreach (fault_lookups[id]) begin
        if (fault_lookups[id].channel != channel || !faults[fault_lookups[id].fault].double_bit) continue;
        if (read_sure(fault_lookups[id], cleared, now)) low++;
        if (read_maybe(fault_lookups[id], cleared, now)) high++;
      end
      told_bounds(channel, cleared, now, low, high);
    endfunction

    function void report();
      longint total;
      total = 0;
      foreach (drops_total[c]) total += drops_total[c];
      $display("checker: walk: %0d marked hits checked, %0d swaps, %0d entries loaded, %0d window and status reads checked, %0d hits dropped, %0d uncertain",
               marked_checked, swaps, entries_loaded, reads_checked, total, uncertain_hits);
    endfunction
  endclass

  class rbt_ref_model;
    rbt_ref_regs           regs;
    rbt_ref_regs           regs_recent;
    rbt_ref_regs           regs_prior;
    rbt_ref_framer         framer;
    rbt_ref_channel        channels              [NUM_CHANNELS];
    rbt_ref_calib          calib;
    ref_hit_t              store                 [  NUM_GROUPS] [$];

    // walk correction of each stored hit, at the same place as the hit
    rbt_ref_walk_state     walk;
    ref_walk_hit_t         store_walk            [  NUM_GROUPS] [$];
    bit                    copy_from_bos;

    rbt_ref_trigger        pending               [           $];
    // alternative frame endings whose pair has left
    bit                    pairs_met             [int];
    rbt_ref_event          deferred              [           $];
    rbt_ref_event          current;

    // time base
    longint                tick;
    longint                cycle;
    realtime               edge_time;
    realtime               previous_core_time;
    realtime               core_time;
    realtime               fast_period;
    int                    tag_history           [          16];
    bit                    tag_known             [          16];
    bit                    copy_due;
    int                    previous_tag;

    // reset state of both domains
    bit                    fast_started;
    bit                    core_started;
    bit                    fast_in_reset;
    bit                    fast_pin_high;
    longint                fast_pin_tick;
    bit                    core_in_reset;
    longint                core_pin_cycle;
    longint                core_release_cycle;
    longint                fast_fall_tick;
    longint                fast_release_tick;
    longint                fast_release_cycle;
    longint                core_fall_tick;
    longint                core_end_tick = -FOREVER;
    longint                incomplete_floor;
    // First key a ring can take after each domain's last reset, and the one a window must
    // not start before without the incomplete flag. When the two resets overlap, the earlier
    // start is required and the later one decides where the flag stops being allowed.
    longint                ring_start_fast = -FOREVER;
    longint                ring_start_core = -FOREVER;
    longint                ring_start = -FOREVER;
    longint                ring_start_events;

    // timing receiver state
    time_state_e           time_state;
    longint                time_invalid_at;
    resync_state_e         resync_state;
    bit                    resync_active;
    bit                    resync_exact;
    bit                    no_spill;
    bit                    spill_time_known;
    longint                spill_cycle;
    bit                    number_first;
    int unsigned           number_expected;
    longint                copy_cycle;
    longint                status_change_cycle;

    // spill boundaries as the APPLY guard sees them, and the CTRL write taken at its edge
    longint                boundary_cycles       [           $];
    bit                    boundary_opens        [           $];
    bit                    ctrl_taken;
    bit                    ctrl_deferred;
    bit                    ctrl_error;

    // state of the last core edge, where an APB access completing now was taken
    longint                apb_cycle = -FOREVER;
    longint                apb_tick;
    rbt_ref_regs           apb_regs_prior;
    bit             [ 1:0] apb_busy_history;
    bit             [ 1:0] apb_irq_history;

    // output stream state
    bit                    presented;
    realtime               presented_time;
    bit                    held;
    logic           [63:0] held_data;
    logic                  held_last;
    bit                    previous_lost;

    // Lost runs as the events show them: the open run, its fields as its last event showed
    // them, and the runs closed since a request last entered the trigger FIFO, which is the
    // most the run queue can hold
    longint                bos_serial;
    bit                    run_open;
    int unsigned           run_next;
    int unsigned           run_spill;
    longint                run_bos;
    int                    run_count;
    int unsigned           run_type;
    logic           [ 7:0] run_flags;
    int                    runs_closed;

    // register state
    rbt_ref_tally          triggers_tally;
    rbt_ref_tally          malformed_tally;
    rbt_ref_tally          jumps_tally;
    rbt_ref_tally          resync_tally;
    rbt_ref_tally          glitches;
    rbt_ref_tally          dead_drops;
    rbt_ref_tally          unpaired;
    rbt_ref_tally          orphans;
    rbt_ref_tally          repairs_tally;
    longint                counters_cleared;
    longint                counters_cleared_tick;
    longint                filter_doubt_tick;
    longint                change_from[NUM_CHANNELS];
    longint                change_to[NUM_CHANNELS];
    longint                lost_since_clear;
    longint                dropped_since_clear;
    longint                expired_since_clear;
    longint                events_since_clear;
    longint                truncated_since_clear;
    // upsets beyond the walk entries the model follows, and hits that left the store unsent
    bit                    ecc_open;
    longint                loss_unsent           [NUM_CHANNELS] [$];
    // reads of ECC_CORRECTED, ECC_UNCORRECTABLE, CHAN_LOSSES and CHAN_HITS checked: all, to
    // one value, and from below only
    longint                bound_reads           [4];
    longint                bound_exact           [4];
    longint                bound_below           [4];
    // start of the rate gate, and the hits of the last gates when the gate is short
    longint                gate_start_tick;
    bit                    gate_from_reset;
    ref_gate_hit_t         gate_log              [NUM_CHANNELS] [$];
    longint                triggers_since_reset;
    longint                sticky_cause          [ STICKY_BITS];
    longint                sticky_learned        [ STICKY_BITS];
    longint                sticky_cleared        [ STICKY_BITS];
    bit             [ 1:0] irq_history;
    bit             [ 1:0] busy_history;
    longint                mask_change_cycle;
    bit                    sticky_read;
    logic           [31:0] sticky_read_value;

    // options
    bit                    allow_upsets;
    bit                    verbose;
    int                    trace_channel;

    // results
    int                    errors;
    longint                events_checked;
    longint                hits_checked;
    longint                hits_soft;
    longint                hits_missing;
    longint                hits_extra;
    longint                hits_duplicated;
    longint                lost_events;
    longint                dropped_events;
    longint                loss_mask_events;
    longint                loss_mask_hits;
    longint                request_flag_events   [           8];
    longint                data_flag_events      [           8];
    longint                data_flag_hits        [           8];
    longint                cut_events;
    real                   latency_worst;
    real                   latency_sum;
    longint                latency_count;
    longint                latency_over;

    // packed hit format: the event sent last since the core reset, and counts for the
    // scenarios
    bit                    last_known;
    logic           [ 5:0] last_pack_bits;
    bit                    last_lost;
    bit                    last_unreadable;
    int unsigned           last_number;
    int unsigned           last_type;
    int unsigned           last_spill;
    bit                    last_frame;
    logic           [ 7:0] last_flags;
    longint                last_cycle;
    longint                bos_cycle = -FOREVER;
    longint                pack_event_count;
    longint                pack_sent_count;
    longint                pack_unpacked_count;
    longint                pack_shape_count      [PACK_SHAPES];
    longint                pack_failure_count;
    longint                pack_joined_runs;

    // triggers by number as taken, kept when a scenario asks
    bit                    keep_taken = 1'b0;
    rbt_ref_trigger        taken                 [int unsigned];

    // age-out bound: arrivals, latency changes
    rbt_ref_trigger        arrivals              [           $];
    rbt_ref_trigger        holders               [           $];
    longint                latency_ticks         [           $];
    longint                latency_values        [           $];
    int                    latency_points;
    longint                freed_bound;
    longint                reset_floor;
    longint                held_checked;

    // capture hand-off queues after the last fast reset, and the spans of their losses
    rbt_ref_handoff        handoffs              [int];
    longint                handoff_origin;
    longint                handoff_until;
    longint                core_tick;
    ref_span_t             handoff_possible      [NUM_CHANNELS] [$];
    ref_span_t             handoff_required      [NUM_CHANNELS] [$];
    ref_span_t             overrun               [NUM_CHANNELS] [$];
    longint                overrun_edges         [NUM_CHANNELS] [$];
    longint                handoff_count_low     [NUM_CHANNELS];
    longint                handoff_count_high    [NUM_CHANNELS];
    longint                handoff_lost_most     [NUM_CHANNELS];
    longint                handoff_runs;
    longint                handoff_flagged;
    longint                handoff_spared;
    longint                overrun_hits;
    // Hits near a fast reset are compared exactly, and a loss mask bit needs a capture
    // loss in reach
    bit                    exact_reset;

    function new();
      regs            = new();
      regs_recent     = new();
      regs_prior      = new();
      triggers_tally  = new();
      malformed_tally = new();
      jumps_tally     = new();
      resync_tally    = new();
      glitches        = new();
      dead_drops      = new();
      unpaired        = new();
      orphans         = new();
      framer          = new();
      repairs_tally   = new();
      foreach (channels[c]) channels[c] = new(c, glitches, dead_drops, unpaired, orphans);
      calib = new();
      foreach (sticky_cause[b]) begin
        sticky_cause[b]   = -FOREVER;
        sticky_learned[b] = -FOREVER;
        sticky_cleared[b] = -FOREVER;
      end
      time_state        = TIME_INVALID;
      resync_state      = RESYNC_OK;
      resync_exact      = 1'b1;
      no_spill          = 1'b1;
      number_first      = 1'b1;
      incomplete_floor  = 0;
      reset_floor       = 0;
      freed_bound       = -FOREVER;
      time_invalid_at   = FOREVER;
      copy_cycle        = -FOREVER;
      counters_cleared  = -FOREVER;
      filter_doubt_tick = -FOREVER;
      foreach (change_from[c]) begin
        change_from[c] = FOREVER;
        change_to[c]   = -FOREVER;
      end
      mask_change_cycle = -FOREVER;
      void'($value$plusargs("rbt_allow_upsets=%d", allow_upsets));
      void'($value$plusargs("rbt_checker_verbose=%d", verbose));
      void'($value$plusargs("rbt_exact_reset=%d", exact_reset));
      handoff_until = -FOREVER;
      trace_channel = -1;
      void'($value$plusargs("rbt_trace_channel=%d", trace_channel));
      walk = new(allow_upsets);
    endfunction

    function void fail(string text);
      errors++;
      $error("checker: %s", text);
    endfunction

    function void note(string text);
      if (verbose) $display("%t checker: %s", $realtime, text);
    endfunction

    // ------------------------------------------------------------------
    // Fast domain

    // Start of fast period 'tick'; tag is the coarse tag shown in the period before
    function void fast_edge(logic reset_n, logic [3:0] tag);
      tick++;
      if (tick > 1) fast_period = $realtime - edge_time;
      edge_time = $realtime;

      if (reset_n !== 1'b1) begin
        if (!fast_in_reset) fast_reset_begin();
        if (tick - fast_fall_tick > 6 && tag !== 4'd0)
          fail($sformatf("coarse tag %0d during fast reset", tag));
        previous_tag = 0;
        tag_known[(tick-1)&15] = 1'b0;
        return;
      end

      // out of reset at the first period whose coarse tag advances; the one before is C = 0
      if (fast_in_reset) begin
        if (tag === 4'd0) begin
          if (tick - fast_pin_tick > 32) begin
            fail("coarse_tag_o stays 0 long after the fast reset pin rose");
            fast_pin_tick = tick;
          end
          if (!fast_pin_high) fast_pin_tick = tick;
          fast_pin_high = 1'b1;
          previous_tag = 0;
          tag_history[(tick-1)&15] = 0;
          tag_known[(tick-1)&15] = 1'b1;
          return;
        end
        fast_reset_end();
      end
      if (!fast_started) return;

      if ($isunknown(tag)) begin
        fail("coarse_tag_o unknown");
        return;
      end
      if (tag != ((previous_tag + 1) & 15))
        fail($sformatf("coarse tag %0d follows %0d", tag, previous_tag));
      previous_tag = tag;
      tag_history[(tick-1)&15] = tag;
      tag_known[(tick-1)&15] = 1'b1;
    endfunction

    function void fast_reset_begin();
      fast_in_reset   = 1'b1;
      fast_pin_high   = 1'b0;
      fast_pin_tick   = FOREVER;
      fast_started    = 1'b1;
      fast_fall_tick  = tick;
      incomplete_floor = FOREVER;
      reset_floor     = FOREVER;
      handoff_close(1'b1);
      foreach (channels[c]) begin
        if (!exact_reset) begin
          if (channels[c].in_pulse)
            channels[c].open_soft(channels[c].rise_tick - SOFT_MARGIN, FOREVER);
          else channels[c].open_soft(tick - SOFT_MARGIN, FOREVER);
        end
        channels[c].reset_fast();
      end

      // repairs still in the capture carry are lost with it
      foreach (repairs_tally.stamps[i])
      if (repairs_tally.stamps[i] > cycle - CROSS_CYCLES) repairs_tally.maybe[i] = 1'b1;
      if (sticky_cause[STICKY_DECODE_REPAIR] > cycle - CROSS_CYCLES)
        sticky_cause[STICKY_DECODE_REPAIR] = -FOREVER;
      foreach (tag_known[i]) tag_known[i] = 1'b0;
      calib.reset_fast(tick);
      walk.reset_fast(tick);

      // the core learns of the reset a few cycles later
      time_state       = TIME_EITHER;
      time_invalid_at  = cycle + INVALID_EDGE;
      resync_active    = 1'b0;
      resync_state     = RESYNC_EITHER;
      resync_exact     = 1'b0;
      spill_time_known = 1'b0;
      if (core_started && !core_in_reset) mark_sticky(STICKY_TIME_INVALID, cycle + CROSS_CYCLES);
      framer.fast_reset_fall(tick);
      note("fast reset");
    endfunction

    function void fast_reset_end();
      bit overlap;
      fast_in_reset      = 1'b0;
      fast_release_tick  = tick;
      fast_release_cycle = cycle;

      // rings restart at C = 0, the period two before this edge
      ring_start_fast = tick - 2;
      overlap = core_in_reset || core_end_tick >= fast_fall_tick;
      if (overlap && !core_in_reset && ring_start_core < ring_start_fast) ring_start = ring_start_core;
      else ring_start = ring_start_fast;
      incomplete_floor = overlap ? tick + FLOOR_MARGIN : ring_start_fast;
      reset_floor      = incomplete_floor;
      foreach (channels[c]) channels[c].end_zone(tick + SOFT_ZONE);

      // the period before this edge is C = 1
      handoff_origin = tick - 2;
      handoff_until  = handoff_origin + 1 + HANDOFF_LAST;
      note("fast reset released");
    endfunction

    // One snapshot sampled at this edge
    function void snapshot(int channel, snapshot_t taps, logic [3:0] capture_tag);
      longint period;
      int timeout;
      longint repairs;

      if (fast_in_reset || !fast_started) return;
      if ($isunknown(taps) || $isunknown(capture_tag)) begin
        fail($sformatf("channel %0d snapshot unknown", channel));
        return;
      end

      // find the period one to eight cycles back that showed this tag
      period = -1;
      for (int delay = 1; delay <= MAX_TAP_DELAY; delay++) begin
        longint candidate = tick - 1 - delay;
        if (candidate >= 0 && tag_known[candidate&15] && tag_history[candidate&15] == capture_tag) begin
          period = candidate;
          break;
        end
      end
      if (period < 0) begin
        if (tick - fast_release_tick > 12)
          fail($sformatf(
               "channel %0d tap_cycle %0d is not 1 to 8 periods back", channel, capture_tag));
        return;
      end

      // a snapshot keyed before the count's first advance after a fast reset is not taken
      if (period <= ring_start_fast) return;

      timeout = regs.active.orphan_timeout;
      channels[channel].stamp = cycle;
      if (channel == trace_channel)
        $display(
            "checker: channel %0d period %0d (tick %0d) taps %b level %0d",
            channel,
            period,
            tick,
            taps,
            channels[channel].level
        );
      repairs = channels[channel].repairs;
      channels[channel].snapshot(period, taps, regs.chan_active[channel], timeout);
      if (channels[channel].edge_tick >= change_from[channel] &&
          channels[channel].edge_tick <= change_to[channel])
        filter_doubt_tick = tick;
      overrun_track(channel);
      handoff_arrive(channel);
      take_hits(channel);

      // count a repair, which the core may still block just after a reset of either domain
      if (channels[channel].repairs != repairs) begin
        if (core_in_reset || cycle < core_release_cycle + READ_SETTLE ||
            cycle < fast_release_cycle + CROSS_CYCLES) begin
          repairs_tally.add_maybe(cycle);
        end else begin
          repairs_tally.add(cycle);
          mark_sticky(STICKY_DECODE_REPAIR, cycle);
        end
      end
    endfunction

    function void take_hits(int channel);
      int group;
      int place;
      ref_hit_t hit;

      group = channel / GROUP_CHANNELS;
      while (channels[channel].out.size() > 0) begin
        hit   = channels[channel].out.pop_front();
        if (!calib.take(hit, tick, hit_release(hit))) channels[channel].add_soft(hit.key, hit.key + 1);
        errors += calib.take_errors();
        place = store[group].size();
        while (place > 0 && hit_before(hit, store[group][place-1])) place--;
        store[group].insert(place, hit);
        store_walk[group].insert(place, ref_walk_hit_t'{default: 0});
        walk_set(group, place);
      end
    endfunction

    // Earliest tick at which the design can let a hit out of capture
    function longint hit_release(ref_hit_t hit);
      longint timed_out;
      case (hit.kind)
        KIND_PAIRED: return hit.trail_key;
        KIND_ORPHAN: begin
          timed_out = hit.key + longint'(channels[hit.channel].rise_timeout);
          return timed_out < tick - SETTLE_TICKS - 4 ? timed_out : tick - SETTLE_TICKS - 4;
        end
        default: return hit.key;
      endcase
    endfunction

    static function bit hit_before(ref_hit_t a, ref_hit_t b);
      if (a.key != b.key) return a.key < b.key;
      if (a.pos != b.pos) return a.pos < b.pos;
      return a.channel < b.channel;
    endfunction

    // Decide pulses that can no longer change
    function void resolve();
      foreach (channels[c]) begin
        if (channels[c].in_pulse && !channels[c].decided) begin
          channels[c].stamp = cycle;
          channels[c].resolve(tick - SETTLE_TICKS);
          take_hits(c);
        end
      end
    endfunction

    // ------------------------------------------------------------------
    // Capture hand-off queues after a fast reset

    // Edges of this snapshot enter the channel's queue
    function void handoff_arrive(int channel);
      longint first;
      longint sure_start;
      if (channels[channel].edges.size() == 0) return;
      if (!handoffs.exists(channel)) begin
        if (tick > handoff_until) begin
          channels[channel].edges.delete();
          return;
        end

        // starts are core edges, which share the parity of the last one
        first = handoff_origin + 1 + HANDOFF_FIRST;
        if (((first - core_tick) % 2) != 0) first++;
        sure_start = handoff_origin + HANDOFF_START;
        if (((sure_start - core_tick) % 2) != 0) sure_start++;
        handoffs[channel] = new(channel, handoff_origin, first,
                                first + ((HANDOFF_LAST - HANDOFF_FIRST) / 2) * 2, sure_start,
                                tick - 1);
      end
      handoff_check_exact(channel);
      handoffs[channel].arrive(tick, channels[channel].edges);
      channels[channel].edges.delete();
      while (handoffs[channel].fresh.size() > 0) begin
        ref_span_t span;
        span = handoffs[channel].fresh.pop_front();
        if (!handoff_known(channel, span)) begin
          handoff_possible[channel].push_back(span);
          note($sformatf("channel %0d: capture loss possible over C = %0d to %0d", channel,
                         span.low - span.origin, span.high - span.origin));
        end
      end
    endfunction

    // The queue's edges are those the model decoded only with both filters passing every
    // pulse, no glitch hold, and the core out of reset since before the fast reset
    function void handoff_check_exact(int channel);
      chan_cfg_reg_t cfg;
      cfg = regs.chan_active[channel];
      if (cfg.glitch != 0 || cfg.mode == MODE_OFF || !cfg.enable ||
          channels[channel].drop_cycle >= fast_release_cycle || !core_started || core_in_reset ||
          core_release_cycle + CROSS_CYCLES > fast_release_cycle)
        handoffs[channel].exact = 1'b0;
    endfunction

    function bit handoff_known(int channel, ref_span_t span);
      for (int i = 0; i < handoff_possible[channel].size(); i++) begin
        if (handoff_possible[channel][i].low == span.low &&
            handoff_possible[channel][i].high == span.high)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Close the queues that have emptied under every start, or all of them
    function void handoff_close(bit all);
      int done[$];
      ref_span_t span;
      longint low;
      longint high;
      longint lost;
      foreach (handoffs[c]) if (all || handoffs[c].finished(tick)) done.push_back(c);
      foreach (done[i]) begin
        int c = done[i];
        handoff_check_exact(c);
        span = handoffs[c].required();
        if (span.low <= span.high) begin
          handoff_required[c].push_back(span);
          $display("checker: channel %0d loses edges at its capture hand-off queue, loss span C = %0d to %0d",
                   c, span.low - span.origin, span.high - span.origin);
        end
        handoffs[c].counts(low, high, lost);
        handoff_count_low[c]  += low;
        handoff_count_high[c] += high;
        handoff_lost_most[c]  += lost;
        handoff_runs          += low;
        if (high > 0)
          $display("checker: channel %0d capture hand-off losses: %0d to %0d counted, at most %0d edges lost",
                   c, low, high, lost);
        handoffs.delete(c);
      end
    endfunction

    // Key of a channel inside a span it may have lost
    function bit handoff_reach(int channel, longint key);
      for (int i = 0; i < handoff_possible[channel].size(); i++)
        if (key >= handoff_possible[channel][i].low && key <= handoff_possible[channel][i].high)
          return 1'b1;
      return 1'b0;
    endfunction

    // The specification gives no derandomizer queue depth, so a channel near the highest edge
    // rate can lose hits there whatever the reset did. Such a loss is flagged and counted per
    // hit; the model takes it only around the edges of such a channel.
    function void overrun_track(int channel);
      ref_span_t span;
      foreach (channels[channel].edges[e]) begin
        overrun_edges[channel].push_back(channels[channel].edges[e].period);
        while (overrun_edges[channel][0] < channels[channel].edges[e].period - OVERRUN_TICKS)
          void'(overrun_edges[channel].pop_front());
        if (overrun_edges[channel].size() < OVERRUN_EDGES) continue;
        span.low    = overrun_edges[channel][0] - OVERRUN_REACH;
        span.high   = channels[channel].edges[e].period + OVERRUN_REACH;
        span.origin = handoff_origin;
        if (overrun[channel].size() > 0 && overrun[channel][$].high >= span.low) begin
          overrun[channel][$].high = span.high;
        end else begin
          overrun[channel].push_back(span);
          note($sformatf("channel %0d near the highest edge rate from C = %0d", channel,
                         span.low - span.origin));
        end
      end
    endfunction

    function bit overrun_reach(int channel, longint key);
      for (int i = overrun[channel].size() - 1; i >= 0; i--)
        if (key >= overrun[channel][i].low && key <= overrun[channel][i].high) return 1'b1;
      return 1'b0;
    endfunction

    // Loss mask of one event against the capture loss spans of each group. A loss keyed in
    // [start, end + reach) needs the bit, one elsewhere in the buckets that range touches
    // allows it.
    function void handoff_mask(int number, longint start, longint window, logic [7:0] mask);
      bit required;
      bit possible;
      int which;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        required = 1'b0;
        possible = 1'b0;
        which    = -1;
        for (int c = g * GROUP_CHANNELS; c < (g + 1) * GROUP_CHANNELS; c++) begin
          for (int i = 0; i < handoff_required[c].size(); i++) begin
            if (handoff_required[c][i].low < start + window + REF_WALK_REACH &&
                handoff_required[c][i].high >= start) begin
              required = 1'b1;
              which    = c;
            end
          end
          for (int i = 0; i < handoff_possible[c].size(); i++)
            if (span_touched(handoff_possible[c][i], start, window + REF_WALK_REACH)) possible = 1'b1;
          for (int i = 0; i < overrun[c].size(); i++)
            if (span_touched(overrun[c][i], start, window + REF_WALK_REACH)) possible = 1'b1;
        end
        if (required && !mask[g])
          fail($sformatf("event %0d: window touches the capture loss span of channel %0d, loss mask bit %0d clear",
                         number, which, g));
        else if (required) handoff_flagged++;
        if (exact_reset && mask[g] && !possible)
          fail($sformatf("event %0d: loss mask bit %0d set, no capture loss or overrun in reach of the window",
                         number, g));
        if (exact_reset && !mask[g] && !possible && handoff_runs > 0) handoff_spared++;
      end
    endfunction

    // End of a fast edge: compare what is ready, drop what no window can reach
    function void settle();
      if ((tick & 7) == 0 && handoffs.size() > 0) handoff_close(1'b0);
      if ((tick & 7) == 0) resolve();
      while (deferred.size() > 0 && deferred[0].ready_tick <= tick) begin
        resolve();
        compare(deferred.pop_front());
      end
      if ((tick & 63) == 0) walk_settle_drops();
      if ((tick & 1023) == 0) prune();
    endfunction

    function void prune();
      longint floor;
      floor = tick - LATENCY_REACH;
      foreach (pending[i]) if (pending[i].start < floor) floor = pending[i].start;
      foreach (deferred[i])
      if (deferred[i].trigger.start < floor) floor = deferred[i].trigger.start;
      foreach (store[g])
      while (store[g].size() > 0 && store[g][0].key < floor) begin
        counters_note_pruned(g);
        void'(store[g].pop_front());
        void'(store_walk[g].pop_front());
      end
      foreach (channels[c]) channels[c].prune_soft(floor);
      walk.prune(floor);
      walk_prune_drops(floor);
    endfunction

    // ------------------------------------------------------------------
    // Core domain

    // Start of a core cycle; returns 1 when the core takes transfers. window_waiting says that
    // a CALIB_DATA or WALK_DATA access is presented, whose wait states can hold pready_o low.
    function bit core_edge(logic reset_n, logic ready, bit window_waiting = 1'b0,
                           logic busy = 1'b1);
      int release_lag;
      cycle++;
      core_tick = tick;
      if (framer.reset_edge()) stream_fast_reset();
      previous_core_time = core_time;
      core_time = $realtime;
      regs_prior  = regs_recent;
      regs_recent = new regs;
      if (reset_n !== 1'b1) begin
        if (!core_in_reset) core_reset_begin();
        core_pin_cycle = FOREVER;
        return 1'b0;
      end

      // The end of a core reset shows only on the outputs: busy_o falls two cycles after it,
      // and the registered pready_o rises one cycle after an access presented at it is taken
      if (core_in_reset) begin
        if (core_pin_cycle == FOREVER) core_pin_cycle = cycle;
        if (ready === 1'b1) release_lag = 1;
        else if (busy === 1'b0 && cycle - core_pin_cycle > 2) release_lag = 2;
        else begin
          if (cycle - core_pin_cycle > 32) begin
            fail("core reset not ended 32 core cycles after its pin rose");
            core_pin_cycle = cycle;
          end
          return 1'b0;
        end
        core_reset_end();
        core_release_cycle = cycle - release_lag;
        core_ring_start(tick - 2 * (release_lag + 1));
        if (window_waiting && release_lag == 2) note("core reset end taken from busy_o under a window access");
      end
      if (!core_started) return 1'b0;
      if (time_state == TIME_EITHER && cycle >= time_invalid_at) begin
        time_state      = TIME_INVALID;
        time_invalid_at = FOREVER;
      end
      return 1'b1;
    endfunction

    function void core_reset_begin();
      core_in_reset  = 1'b1;
      copy_due       = 1'b0;
      core_fall_tick = tick;

      // compare what was seen, then drop everything the reset empties
      resolve();
      foreach (channels[c])
      if (channels[c].in_pulse) channels[c].open_soft(channels[c].rise_tick - SOFT_MARGIN, FOREVER);
      while (deferred.size() > 0) compare(deferred.pop_front());
      if (current != null) cut_events++;
      current   = null;
      last_known = 1'b0;
      held      = 1'b0;
      presented = 1'b0;
      if (core_started) note($sformatf("core reset drops %0d pending events", pending.size()));
      pending.delete();
      run_open    = 1'b0;
      runs_closed = 0;
      foreach (store[g]) store[g].delete();
      foreach (store_walk[g]) store_walk[g].delete();
      arrivals.delete();
      holders.delete();
      freed_bound  = -FOREVER;
      apply_copy(1'b1);
    endfunction

    // The reset ended at the core edge before the first one that takes transfers, and the
    // rings restart at that edge's key
    function void core_ring_start(longint end_tick);
      core_end_tick   = end_tick;
      ring_start_core = end_tick;
      if (fast_in_reset) ring_start = ring_start_core;
      else if (fast_release_tick >= core_fall_tick && ring_start_fast < ring_start_core)
        ring_start = ring_start_fast;
      else ring_start = ring_start_core;
    endfunction

    function void core_reset_end();
      core_in_reset = 1'b0;
      core_started  = 1'b1;
      core_release_cycle = cycle;
      gate_restart(1'b1);
      if (tick + FLOOR_MARGIN > incomplete_floor) incomplete_floor = tick + FLOOR_MARGIN;
      if (tick + FLOOR_MARGIN > reset_floor) reset_floor = tick + FLOOR_MARGIN;
      foreach (channels[c]) begin
        channels[c].end_zone(tick + SOFT_ZONE);
        channels[c].add_soft(core_fall_tick - SOFT_MARGIN, tick + SOFT_ZONE);
      end

      if (time_state == TIME_VALID) time_state = TIME_EITHER;
      resync_active    = 1'b0;
      resync_state     = RESYNC_OK;
      resync_exact     = 1'b1;
      no_spill         = 1'b1;
      spill_time_known = 1'b0;
      number_first     = 1'b1;
      previous_lost    = 1'b0;
      triggers_tally.clear(cycle);
      malformed_tally.clear(cycle);
      jumps_tally.clear(cycle);
      resync_tally.clear(cycle);
      glitches.clear(cycle);
      dead_drops.clear(cycle);
      unpaired.clear(cycle);
      orphans.clear(cycle);
      framer.clear_counts(cycle);
      framer.frames_since_reset = 0;
      repairs_tally.clear(cycle);
      counters_cleared      = cycle;
      counters_cleared_tick = tick;
      lost_since_clear      = 0;
      dropped_since_clear   = 0;
      expired_since_clear   = 0;
      events_since_clear    = 0;
      truncated_since_clear = 0;
      triggers_since_reset  = 0;
      foreach (sticky_cause[b]) begin
        sticky_cause[b]   = -FOREVER;
        sticky_cleared[b] = cycle;
      end
      mask_change_cycle = cycle;
      copy_cycle        = cycle;
      note("core reset released");
    endfunction

    // Timing message taken at an edge between the end of a core reset and the later edge at
    // which the outputs showed that end
    function void release_message(logic [63:0] message, int edges_back);
      longint now_cycle;
      longint now_tick;
      now_cycle = cycle;
      now_tick  = tick;
      cycle -= edges_back;
      tick  -= 2 * edges_back;
      timing(message);
      cycle = now_cycle;
      tick  = now_tick;
    endfunction

    // Copy at the edge after a begin-of-spill, ahead of the writes taken at that edge
    function void copy_if_due();
      if (!copy_due) return;
      copy_due = 1'b0;
      copy_from_bos = 1'b1;
      apply_copy(1'b0);
      copy_from_bos = 1'b0;
    endfunction

    // Copy shadow to active, or reset both, and mark the keys the change makes uncertain
    function void apply_copy(bit reset_values);
      chan_cfg_reg_t previous_cfg[NUM_CHANNELS];
      global_cfg_t   old;
      bit            had_copy[NUM_GROUPS];
      longint        newest_copy[NUM_GROUPS];
      int            doubts_before[NUM_GROUPS];
      longint        copy_key;
      longint        doubt_from;

      previous_cfg = regs.chan_active;
      if (reset_values) framer.reset_config();
      else framer.copy();
      old    = regs.active;
      if (reset_values) regs.reset();
      else regs.copy();

      // leading edges open now in each group, for how long a copy waits
      foreach (calib.open_rise[g]) begin
        calib.open_rise[g] = FOREVER;
        calib.open_end[g] = -FOREVER;
      end
      foreach (channels[c]) begin
        if (channels[c].in_pulse && !channels[c].decided && channels[c].rise_cfg.mode == MODE_PAIRED &&
            channels[c].rise_tick < calib.open_rise[c/GROUP_CHANNELS]) begin
          calib.open_rise[c/GROUP_CHANNELS] = channels[c].rise_tick;
          calib.open_end[c/GROUP_CHANNELS] = channels[c].rise_tick + longint'(channels[c].rise_timeout);
        end
      end
      foreach (had_copy[g]) begin
        had_copy[g] = calib.copy_ticks[g].size() > 0;
        newest_copy[g] = had_copy[g] ? calib.copy_ticks[g][$] : -FOREVER;
        doubts_before[g] = calib.doubt_from[g].size();
      end
      calib.copy(reset_values, tick);
      if (calib.fold_marked) mark_sticky(STICKY_CALIB_FOLD, cycle);
      walk_copy(reset_values, had_copy, newest_copy, doubts_before);
      copy_cycle = cycle;

      // a fold moves a copy's key, so hits already taken between the two copies change
      if (calib.refold_to > calib.refold_from) begin
        foreach (store[g]) begin
          for (int i = 0; i < store[g].size(); i++) begin
            ref_hit_t hit;
            if (store[g][i].key < calib.refold_from || store[g][i].key >= calib.refold_to) continue;
            hit = store[g][i];
            if (!calib.refine(hit)) channels[hit.channel].add_soft(hit.key, hit.key + 1);
            store[g][i] = hit;
            walk_set(g, i);
          end
        end
        calib.refold_from = calib.refold_to;
      end
      // An edge keyed at the copy's T or up to SOFT_MARGIN ticks before it may take either
      // value. A pulse that rose before that keeps the enable and mode of its rising edge, and
      // only a change of its glitch width or dead time leaves it open.
      copy_key = copy_from_bos ? tick - 2 : tick;
      foreach (channels[c]) begin
        if ((apb_data_t'(previous_cfg[c]) & 32'h0000_ffff) != (apb_data_t'(regs.chan_active[c]) & 32'h0000_ffff)) begin
          doubt_from = copy_key - SOFT_MARGIN;
          if (channels[c].in_pulse && channels[c].rise_tick < tick &&
              (channels[c].rise_tick >= doubt_from ||
               (apb_data_t'(previous_cfg[c]) & 32'h0000_fff8) != (apb_data_t'(regs.chan_active[c]) & 32'h0000_fff8)))
            doubt_from = channels[c].rise_tick - SOFT_MARGIN;
          channels[c].open_soft(doubt_from, tick + SOFT_ZONE);
          if (!reset_values) filter_doubt(c, doubt_from, tick + SOFT_ZONE);
        end
      end
      if (old.orphan_timeout != regs.active.orphan_timeout) begin
        foreach (channels[c]) begin
          channels[c].open_soft(tick - ORPHAN_REACH - SOFT_MARGIN, tick + SOFT_MARGIN);
          if (!reset_values) filter_doubt(c, tick - ORPHAN_REACH - SOFT_MARGIN, tick + SOFT_MARGIN);
        end
      end
      if (regs.active.latency > old.latency && tick - longint'(old.latency) + FLOOR_MARGIN > incomplete_floor)
        incomplete_floor = tick - longint'(old.latency) + FLOOR_MARGIN;
      if (latency_values.size() == 0 || regs.active.latency != latency_values[$]) begin
        latency_ticks.push_back(tick);
        latency_values.push_back(regs.active.latency);
      end
    endfunction

    // A pulse with an edge near a channel change may be filtered under either configuration,
    // and the counters keep that doubt until they are cleared
    function void filter_doubt(int c, longint from, longint to);
      if (from < change_from[c] || change_to[c] < tick - SOFT_ZONE) change_from[c] = from;
      if (to > change_to[c]) change_to[c] = to;
      if ((channels[c].in_pulse && channels[c].rise_tick >= from) || channels[c].edge_tick >= from)
        filter_doubt_tick = tick;
    endfunction

    function void mark_sticky(int bit_index, longint cause);
      if (cause > sticky_cause[bit_index]) begin
        sticky_cause[bit_index]   = cause;
        sticky_learned[bit_index] = cycle;
      end
    endfunction

    // Spill time of a message sampled now
    function logic [31:0] spill_time_now();
      return 32'(2 * (cycle - spill_cycle));
    endfunction

    function bit resync_pass(logic [31:0] spill_time, logic [15:0] ref_tick, logic [15:0] offset);
      return ref_tick == 16'(spill_time[19:4] - offset);
    endfunction

    // One timing message taken at this core edge
    function void timing(logic [63:0] message);
      timing_msg_t msg;
      logic [31:0] spill_time;
      bit pass;
      bit pass_old;
      resync_state_e resync_before;
      rbt_ref_trigger trigger;
      global_cfg_t old;

      if ($isunknown(message)) begin
        fail("timing message unknown while valid");
        return;
      end
      msg = timing_msg_t'(message);
      if (!$onehot(msg.kind)) begin
        malformed_tally.add(cycle);
        mark_sticky(STICKY_MALFORMED, cycle);
        note("malformed message");
        return;
      end

      // begin-of-spill: new spill, configuration copy, checks restart
      if (msg.kind == MSG_BOS) begin
        stream_begin_spill(msg.spill_num);
        old = regs.active;
        walk_open_edges();
        walk.begin_spill(calib, tick);
        calib.begin_spill(tick, regs.chan_active);
        copy_due            = 1'b1;
        regs.spill_open     = 1'b1;
        status_change_cycle = cycle;
        spill_cycle         = cycle;
        bos_cycle           = cycle;
        bos_serial++;
        mark_boundary(1'b1);
        number_first        = 1'b1;
        no_spill            = 1'b0;
        if (fast_in_reset || time_invalid_at != FOREVER || cycle < fast_release_cycle + CROSS_CYCLES) begin
          time_state       = TIME_EITHER;
          spill_time_known = 1'b0;
        end else begin
          time_state       = TIME_VALID;
          spill_time_known = 1'b1;
        end
        time_invalid_at = FOREVER;
        resync_active   = 1'b1;
        pass            = resync_pass(0, msg.ref_tick, regs.shadow.resync_offset);
        pass_old        = resync_pass(0, msg.ref_tick, old.resync_offset);
        if (pass != pass_old) begin
          resync_state = RESYNC_EITHER;
          resync_exact = 1'b0;
        end else resync_result(pass);
        note($sformatf("begin-of-spill %0d", msg.spill_num));
        return;
      end

      spill_time = spill_time_now();
      resync_before = resync_state;
      if (resync_active) begin
        if (spill_time_known)
          resync_result(resync_pass(spill_time, msg.ref_tick, regs.active.resync_offset));
        else begin
          resync_state = RESYNC_EITHER;
          resync_exact = 1'b0;
        end
      end

      if (msg.kind == MSG_EOS) begin
        stream_end_spill(resync_before);
        regs.spill_open     = 1'b0;
        status_change_cycle = cycle;
        mark_boundary(1'b0);
        note("end-of-spill");
        return;
      end

      // trigger
      triggers_tally.add(cycle);
      triggers_since_reset++;
      trigger            = new();
      trigger.number     = msg.event_num;
      trigger.event_type = msg.event_type;
      trigger.spill      = msg.spill_num;
      trigger.time_tick  = tick;
      trigger.latency    = regs.active.latency;
      trigger.window     = regs.active.window;
      trigger.hit_limit  = regs.active.hit_limit;
      trigger.pack       = regs.pack_active;
      trigger.start      = tick - trigger.latency;
      trigger.ring_start = ring_start;
      trigger.cycle      = cycle;
      trigger.close_time = $realtime;
      trigger.bos_serial = bos_serial;
      if (trigger.window > trigger.latency)
        trigger.close_time += (trigger.window - trigger.latency) * fast_period;
      trigger.flags        = '0;
      trigger.flags_either = '0;

      if (!number_first && msg.event_num != number_expected) begin
        trigger.flags[FLAG_NUMBER_JUMP] = 1'b1;
        jumps_tally.add(cycle);
        mark_sticky(STICKY_NUMBER_JUMP, cycle);
      end
      number_first    = 1'b0;
      number_expected = (msg.event_num + 1) & 24'hff_ffff;

      case (time_state)
        TIME_INVALID: trigger.flags[FLAG_TIME_INVALID] = 1'b1;
        TIME_EITHER: trigger.flags_either[FLAG_TIME_INVALID] = 1'b1;
        default: ;
      endcase
      case (resync_before)
        RESYNC_BAD: begin
          trigger.flags[FLAG_RESYNC] = 1'b1;
          if (resync_state != RESYNC_BAD) trigger.flags_either[FLAG_RESYNC] = 1'b1;
        end
        RESYNC_EITHER: trigger.flags_either[FLAG_RESYNC] = 1'b1;
        default: ;
      endcase
      note($sformatf("trigger %0d taken", msg.event_num));
      trigger.flags[FLAG_NO_SPILL] = no_spill;
      trigger.spill_time_known     = spill_time_known;
      trigger.spill_time           = spill_time;
      if (keep_taken) taken[msg.event_num] = trigger;
      if (framer.streaming()) begin
        framer.ignore(cycle);
        return;
      end
      pending.push_back(trigger);
      arrivals.push_back(trigger);
    endfunction

    function void resync_result(bit pass);
      if (pass) resync_state = RESYNC_OK;
      else begin
        resync_state = RESYNC_BAD;
        resync_tally.add(cycle);
        if (resync_exact) mark_sticky(STICKY_RESYNC, cycle);
      end
    endfunction

    // ------------------------------------------------------------------
    // APB

    function void mark_boundary(bit opens);
      boundary_cycles.push_back(cycle);
      boundary_opens.push_back(opens);
      while (boundary_cycles.size() > 8) begin
        void'(boundary_cycles.pop_front());
        void'(boundary_opens.pop_front());
      end
    endfunction

    // Refusal of an APPLY taken at this edge. A begin-of-spill taken at edge b closes the guard
    // from edge b + 2, an end-of-spill taken at e opens it from e + 4. Two boundaries within
    // four edges of each other are not covered by the specification, so an APPLY up to four
    // edges after the later one may go either way.
    function bit apply_refused(output bit either);
      int latest;
      bit refused;
      either = 1'b0;
      latest = -1;
      foreach (boundary_cycles[i]) begin
        if (boundary_cycles[i] < core_release_cycle) continue;
        if (i > 0 && boundary_cycles[i-1] >= core_release_cycle &&
            boundary_cycles[i] - boundary_cycles[i-1] <= 4 && cycle - boundary_cycles[i] <= 4)
          either = 1'b1;
        if (boundary_opens[i] && boundary_cycles[i] + 2 <= cycle) latest = i;
      end
      if (latest < 0) return 1'b0;
      refused = 1'b1;
      for (int i = latest + 1; i < boundary_cycles.size(); i++)
        if (!boundary_opens[i] && boundary_cycles[i] + 4 <= cycle) refused = 1'b0;
      return refused;
    endfunction

    // First edge of an access phase, ahead of the timing message of the same edge. A CTRL
    // write is carried out here, so a trigger taken at the edge of an APPLY gets the new
    // settings; every other access is compared and applied when it completes.
    function void apb_take(logic write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe);
      logic [31:0] merged;
      bit either;
      int index;

      ctrl_taken = 1'b0;
      ctrl_deferred = 1'b0;
      if (write !== 1'b1 || $isunknown(addr) || rbt_ref_regs::classify(addr, index) != REG_CTRL)
        return;
      if ($isunknown({wdata, strobe})) return;
      merged = rbt_ref_regs::merge('0, wdata, strobe);
      ctrl_taken = 1'b1;
      ctrl_error = merged[CTRL_APPLY] && apply_refused(either);
      if (merged[CTRL_APPLY] && either) begin
        ctrl_deferred = 1'b1;
        return;
      end
      if (ctrl_error) return;
      if (merged[CTRL_APPLY]) begin
        apply_copy(1'b0);
        status_change_cycle = cycle;
        note("APPLY");
      end
      if (merged[CTRL_CLEAR_COUNTERS]) clear_tallies();
    endfunction

    // Keep the state of this edge for an access that completes at the next one
    function void apb_mark();
      apb_cycle        = cycle;
      apb_tick         = tick;
      apb_regs_prior   = regs_prior;
      apb_busy_history = busy_history;
      apb_irq_history  = irq_history;
    endfunction

    // Completed access. Its response was loaded at the edge before, so the access is compared
    // and applied in the state of that edge, ahead of everything taken at this one.
    function void apb_complete(logic write, logic [11:0] addr, logic [31:0] wdata,
                               logic [3:0] strobe, logic [31:0] rdata, logic slverr);
      longint      now_cycle;
      longint      now_tick;
      rbt_ref_regs now_prior;
      bit [1:0]    now_busy;
      bit [1:0]    now_irq;
      bit          shifted;

      if (ctrl_taken && !ctrl_deferred) begin
        ctrl_taken = 1'b0;
        if ($isunknown(slverr)) fail($sformatf("pslverr unknown at 0x%03h", addr));
        else if (slverr != ctrl_error)
          fail($sformatf("APB write 0x%03h data 0x%08h strobe %b: pslverr expected %0d, seen %0d",
                         addr, wdata, strobe, ctrl_error, slverr));
        return;
      end
      ctrl_taken = 1'b0;
      ctrl_deferred = 1'b0;

      shifted = apb_cycle == cycle - 1;
      if (shifted) begin
        now_cycle    = cycle;
        now_tick     = tick;
        now_prior    = regs_prior;
        now_busy     = busy_history;
        now_irq      = irq_history;
        cycle        = apb_cycle;
        tick         = apb_tick;
        regs_prior   = apb_regs_prior;
        busy_history = apb_busy_history;
        irq_history  = apb_irq_history;
      end
      apb(write, addr, wdata, strobe, rdata, slverr);
      if (!shifted) return;
      cycle        = now_cycle;
      tick         = now_tick;
      regs_prior   = now_prior;
      busy_history = now_busy;
      irq_history  = now_irq;

      // irq_o at the edge before follows the STICKY value this read shows
      if (sticky_read) begin
        if (apb_cycle - mask_change_cycle > 4 &&
            irq_history[0] != |(sticky_read_value[STICKY_BITS-1:0] & regs.irq_mask[STICKY_BITS-1:0]))
          fail($sformatf("irq_o %0d after STICKY read 0x%04h with IRQ_MASK 0x%04h", irq_history[0],
                         sticky_read_value, regs.irq_mask));
        sticky_read = 1'b0;
      end
    endfunction

    // One access, in the state of the edge at which it was taken
    function void apb(logic write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                      logic [31:0] rdata, logic slverr);
      bit expected_error;
      bit apply;
      bit clear_counters;
      logic [31:0] sticky_clear;
      rbt_ref_regs saved;
      bit either;
      ref_read_t expected;
      int index;
      reg_class_e kind;

      if ($isunknown({write, addr}) || (write && $isunknown({wdata, strobe}))) begin
        fail("APB request unknown");
        return;
      end
      if ($isunknown(slverr)) begin
        fail($sformatf("pslverr unknown at 0x%03h", addr));
        return;
      end
      if (stream_apb(write, addr, wdata, strobe, rdata, slverr)) return;
      kind = rbt_ref_regs::classify(addr, index);

      // walk swap, status and table window
      if (rbt_ref_walk_state::owns(addr)) begin
        walk_open_edges();
        walk.apb(calib, write, addr, wdata, strobe, rdata, slverr, tick);
        errors += walk.take_errors();
        return;
      end

      // calibration registers and the table window
      if (rbt_ref_calib::owns(addr)) begin
        calib.apb(write, addr, wdata, strobe, rdata, slverr, tick);
        errors += calib.take_errors();
        if (write && !slverr && calib.shadow_written) begin
          regs.shadow_pending = 1'b1;
          status_change_cycle = cycle;
        end
        return;
      end

      if (write) begin
        saved = new regs;
        expected_error =
            regs.write(addr, wdata, strobe, apply, clear_counters, sticky_clear, either);

        // An APPLY the guard leaves open, or whose first access edge came before the core
        // reset ended, follows the design
        if (kind == REG_CTRL && (wdata[CTRL_APPLY] && strobe[0])) begin
          expected_error = slverr;
          apply = !slverr;
          if (!slverr) clear_counters = wdata[CTRL_CLEAR_COUNTERS] && strobe[0];
        end else if (either) begin
          expected_error = slverr;
        end else if (slverr != expected_error) begin
          fail($sformatf(
               "APB write 0x%03h data 0x%08h strobe %b: pslverr expected %0d, seen %0d",
               addr,
               wdata,
               strobe,
               expected_error,
               slverr
               ));
        end
        if (slverr) begin
          regs = saved;
          return;
        end
        if (kind == REG_GLOBAL || kind == REG_CHAN_CFG || kind == REG_WALK_SHIFT || kind == REG_PACK)
          status_change_cycle = cycle;
        if (kind == REG_IRQ_MASK) mask_change_cycle = cycle;
        if (kind == REG_RATE_GATE) gate_restart(1'b0);
        if (apply) begin
          apply_copy(1'b0);
          status_change_cycle = cycle;
          note("APPLY");
        end
        if (clear_counters) clear_tallies();
        for (int b = 0; b < STICKY_BITS; b++) if (sticky_clear[b]) sticky_cleared[b] = cycle;
        return;
      end

      // read, against the registers as they stood in the setup cycle
      expected = regs_prior.read(addr);
      if (slverr != expected.error) begin
        fail($sformatf(
             "APB read 0x%03h: pslverr expected %0d, seen %0d", addr, expected.error, slverr));
        return;
      end
      if (slverr) return;
      if ($isunknown(rdata)) begin
        fail($sformatf("APB read 0x%03h: data unknown", addr));
        return;
      end
      if (expected.known) begin
        if ((rdata & expected.mask) != (expected.value & expected.mask))
          fail($sformatf(
               "APB read 0x%03h: expected 0x%08h, seen 0x%08h", addr, expected.value, rdata));
        return;
      end
      case (kind)
        REG_STATUS: check_status(rdata);
        REG_STICKY: begin
          check_sticky(rdata);
          sticky_read       = 1'b1;
          sticky_read_value = rdata;
        end
        REG_COUNTER: check_counter(index, rdata);
        REG_CHAN_LOSSES: check_losses(index, rdata);
        REG_CHAN_HITS: check_chan_hits(index, rdata);
        default: ;
      endcase
    endfunction

    function void clear_tallies();
      triggers_tally.clear(cycle);
      malformed_tally.clear(cycle);
      jumps_tally.clear(cycle);
      resync_tally.clear(cycle);
      glitches.clear(cycle);
      dead_drops.clear(cycle);
      unpaired.clear(cycle);
      orphans.clear(cycle);
      framer.clear_counts(cycle);
      repairs_tally.clear(cycle);
      if (resync_state != RESYNC_EITHER) resync_exact = 1'b1;
      counters_cleared      = cycle;
      counters_cleared_tick = tick;
      lost_since_clear      = 0;
      dropped_since_clear   = 0;
      expired_since_clear   = 0;
      events_since_clear    = 0;
      truncated_since_clear = 0;
    endfunction

    function void check_status(logic [31:0] value);
      status_reg_t status;
      status = status_reg_t'(value);
      if (status.reserved != 0) fail($sformatf("STATUS reserved bits 0x%08h", value));
      if (cycle - status_change_cycle > 2) begin
        if (status.spill_open != regs.spill_open)
          fail($sformatf(
               "STATUS.spill_open expected %0d, seen %0d", regs.spill_open, status.spill_open));
        if (status.shadow_pending != regs.shadow_pending)
          fail($sformatf(
               "STATUS.shadow_pending expected %0d, seen %0d",
               regs.shadow_pending,
               status.shadow_pending
               ));
      end
      if (time_state != TIME_EITHER && cycle - status_change_cycle > 2 && status.time_valid != (time_state == TIME_VALID))
        fail($sformatf(
             "STATUS.time_valid expected %0d, seen %0d", time_state == TIME_VALID, status.time_valid
             ));
      if (busy_history != 2'b01 && busy_history != 2'b10 && status.busy != busy_history[0])
        fail($sformatf("STATUS.busy %0d while busy_o is %0d", status.busy, busy_history[0]));
      if (irq_history != 2'b01 && irq_history != 2'b10 && status.irq != irq_history[0])
        fail($sformatf("STATUS.irq %0d while irq_o is %0d", status.irq, irq_history[0]));
      check_stream_status(status);
    endfunction

    // Bits proven set since their last clear
    function logic [31:0] sticky_required();
      logic [31:0] required;
      required = '0;
      for (int b = 0; b < STICKY_BITS; b++) begin
        if (sticky_cause[b] > sticky_cleared[b] + 2 && cycle >= sticky_learned[b] + READ_SETTLE &&
            cycle >= sticky_cause[b] + READ_SETTLE)
          required[b] = 1'b1;
      end
      return required;
    endfunction

    function void check_sticky(logic [31:0] value);
      logic [31:0] required;
      required = sticky_required();
      if (value[31:STICKY_BITS] != 0) fail($sformatf("STICKY reserved bits 0x%08h", value));
      if ((value & required) != required)
        fail($sformatf("STICKY expected bits 0x%04h set, seen 0x%08h", required, value));
    endfunction

    function void check_range(string name, logic [31:0] value, longint low, longint high);
      if (value < low || value > high)
        fail($sformatf("counter %s: expected %0d to %0d, seen %0d", name, low, high, value));
    endfunction

    function void check_counter(int index, logic [31:0] value);
      longint low;
      longint high;
      longint pending_pulses;
      bit uncertain;
      bit open;

      // A channel change under traffic leaves the filter counts open until the next clear,
      // also once its keys have aged out of the soft spans
      pending_pulses = 0;
      uncertain = filter_doubt_tick > counters_cleared_tick;
      foreach (channels[c]) begin
        if (channels[c].in_pulse && !channels[c].decided) pending_pulses++;
        if (channels[c].soft_since(counters_cleared_tick)) uncertain = 1'b1;
      end
      case (index)
        CNT_TRIGGERS: begin
          triggers_tally.bounds(cycle, READ_SETTLE, low, high);
          check_range("TRIGGERS", value, low, high);
        end
        CNT_MALFORMED: begin
          malformed_tally.bounds(cycle, READ_SETTLE, low, high);
          check_range("MALFORMED", value, low, high);
        end
        CNT_NUMBER_JUMPS: begin
          jumps_tally.bounds(cycle, READ_SETTLE, low, high);
          check_range("NUMBER_JUMPS", value, low, high);
        end
        CNT_RESYNC_ERRORS: begin
          if (resync_exact) begin
            resync_tally.bounds(cycle, READ_SETTLE, low, high);
            check_range("RESYNC_ERRORS", value, low, high);
          end
        end
        CNT_LOST_TRIGGERS: check_range("LOST_TRIGGERS", value, lost_since_clear, 64'hffff_ffff);
        CNT_DROPPED_EVENTS:
        check_range("DROPPED_EVENTS", value, dropped_since_clear, 64'hffff_ffff);
        CNT_EXPIRED: check_range("EXPIRED", value, expired_since_clear, 64'hffff_ffff);
        CNT_EVENTS:
        check_range("EVENTS", value, events_since_clear,
                    triggers_since_reset + framer.frames_since_reset);
        CNT_TRUNCATED: check_range("TRUNCATED", value, truncated_since_clear, 64'hffff_ffff);
        CNT_DECODE_REPAIRS: begin
          repairs_tally.bounds(cycle, 2 * READ_SETTLE, low, high);
          check_range("DECODE_REPAIRS", value, low, high);
        end
        CNT_GLITCHES, CNT_DEAD_TIME_DROPS, CNT_UNPAIRED_TRAILING, CNT_ORPHANS: begin
          if (uncertain) return;
          case (index)
            CNT_GLITCHES: glitches.bounds(cycle, 4 * READ_SETTLE, low, high);
            CNT_DEAD_TIME_DROPS: dead_drops.bounds(cycle, 4 * READ_SETTLE, low, high);
            CNT_UNPAIRED_TRAILING: unpaired.bounds(cycle, 4 * READ_SETTLE, low, high);
            default: orphans.bounds(cycle, 4 * READ_SETTLE, low, high);
          endcase
          check_range($sformatf("%0d", index), value, low, high + pending_pulses);
        end
        CNT_CALIB_SWAPS: begin
          if (calib.swap_bounds(counters_cleared_tick, tick, low, high))
            check_range("CALIB_SWAPS", value, low, high);
        end
        CNT_CALIB_FOLDS: begin
          calib.fold_bounds(counters_cleared_tick, tick, low, high);
          check_range("CALIB_FOLDS", value, low, high);
        end
        CNT_WALK_SWAPS: begin
          if (walk.swap_bounds(counters_cleared_tick, tick, low, high))
            check_range("WALK_SWAPS", value, low, high);
        end
        CNT_QUEUE_LOSSES, CNT_RING_LOSSES: begin
          high = 0;
          for (int c = 0; c < NUM_CHANNELS; c++)
            high += loss_unsent_since(c, counters_cleared_tick - WALK_LOSS_REACH) +
                loss_soft(c, counters_cleared_tick - WALK_LOSS_REACH) + handoff_count_high[c];
          check_range(index == CNT_QUEUE_LOSSES ? "QUEUE_LOSSES" : "RING_LOSSES", value, 0, high);
        end
        CNT_ECC_CORRECTED, CNT_ECC_UNCORRECTABLE: begin
          walk.ecc_bounds(index == CNT_ECC_UNCORRECTABLE, counters_cleared_tick, tick, low, high, open);
          if (open || ecc_open) high = 64'hffff_ffff;
          check_bounded(index == CNT_ECC_CORRECTED ? 0 : 1,
                        index == CNT_ECC_CORRECTED ? "ECC_CORRECTED" : "ECC_UNCORRECTABLE", value, low, high);
        end
        default: check_stream_counter(index, value);
      endcase
    endfunction

    // Walk drops of the channel, and up to every other hit of it that no event has shown,
    // which may have been lost at a full queue or ring. A run of edges lost at a capture
    // hand-off queue can count the channel's hits of a core cycle, sent ones too, so the
    // largest count of every such run since the start is added.
    function void check_losses(int channel, logic [31:0] value);
      longint low;
      longint high;
      bit open;
      walk.drop_bounds(channel, counters_cleared_tick, tick, low, high, open);
      high += loss_unsent_since(channel, counters_cleared_tick - WALK_LOSS_REACH) + handoff_count_high[channel];
      high += loss_soft(channel, counters_cleared_tick - WALK_LOSS_REACH);
      if (open) high = 64'hffff_ffff;
      check_bounded(2, $sformatf("CHAN_LOSSES[%0d]", channel), value, low, high);
    endfunction

    function void check_bounded(int which, string name, logic [31:0] value, longint low, longint high);
      bound_reads[which]++;
      if (low == high) bound_exact[which]++;
      if (high >= 64'hffff_ffff) bound_below[which]++;
      note($sformatf("%s read %0d, expected %0d to %0d", name, value, low, high));
      check_range(name, value, low, high);
    endfunction

    // Edges in a span where the channel's decode is in doubt can make hits the model has not,
    // at most two for each pulse there. The model's own hits near the span stand for those
    // pulses, and any edge since the span's start for one more.
    function longint loss_soft(int channel, longint from);
      longint count;
      longint hits;
      longint low;
      longint high;
      int g;
      g = channel / GROUP_CHANNELS;
      count = 0;
      for (int k = 0; k <= channels[channel].soft_high.size(); k++) begin
        if (k < channels[channel].soft_high.size()) begin
          if (channels[channel].soft_high[k] <= from) continue;
          low = channels[channel].soft_low[k] - SOFT_MARGIN;
          high = channels[channel].soft_high[k] + SOFT_MARGIN;
        end else begin
          if (!channels[channel].soft_open) continue;
          low = channels[channel].soft_from - SOFT_MARGIN;
          high = FOREVER;
        end
        hits = 0;
        foreach (loss_unsent[channel][i]) if (loss_unsent[channel][i] >= low && loss_unsent[channel][i] < high) hits++;
        foreach (store[g][i]) if (store[g][i].channel == channel && store[g][i].key >= low && store[g][i].key < high) hits++;
        if (hits > 0 || channels[channel].edge_tick >= low) count += 2 * hits + 2;
      end
      return count;
    endfunction

    // Hits of a channel keyed from a tick on that no event has shown, not counting sure drops
    function longint loss_unsent_since(int channel, longint from);
      longint count;
      int g;
      g = channel / GROUP_CHANNELS;
      while (loss_unsent[channel].size() > 0 && loss_unsent[channel][0] < from) void'(loss_unsent[channel].pop_front());
      count = loss_unsent[channel].size();
      for (int i = store[g].size() - 1; i >= 0 && store[g][i].key >= from; i--)
        if (store[g][i].channel == channel && !store_walk[g][i].sent && !walk_dropped(g, i)) count++;
      return count;
    endfunction

    // The oldest hit of a group leaves the store: an unsent one may be a loss, and every one
    // may count in CHAN_HITS
    function void counters_note_pruned(int g);
      ref_gate_hit_t hit;
      int c;
      c = store[g][0].channel;
      if (!store_walk[g][0].sent && !walk_dropped(g, 0) && store[g][0].key >= counters_cleared_tick - WALK_LOSS_REACH)
        loss_unsent[c].push_back(store[g][0].key);
      if (regs.rate_gate > GATE_FOLLOWED) return;
      gate_entry(g, 0, hit.earliest, hit.latest);
      hit.sent = store_walk[g][0].sent;
      hit.dropped = walk_dropped(g, 0);
      gate_log[c].push_back(hit);
      while (gate_log[c].size() > 0 && gate_log[c][0].latest < tick - 4 * GATE_FOLLOWED - LATENCY_REACH)
        void'(gate_log[c].pop_front());
    endfunction

    // Ticks at which a stored hit may enter the level-1 stage: once its last edge is decoded,
    // and before the lookup's latest time
    function void gate_entry(int g, int i, output longint earliest, output longint latest);
      case (store[g][i].kind)
        KIND_PAIRED: earliest = store[g][i].trail_key;
        KIND_ORPHAN: earliest = store[g][i].key;
        default: earliest = store[g][i].key;
      endcase
      latest = earliest + WALK_DROP_SETTLE;
      if (store[g][i].kind == KIND_ORPHAN) latest += ORPHAN_REACH;
      earliest -= WALK_BREAK_AFTER;
    endfunction

    // A RATE_GATE write or the end of a core reset starts the gate again
    function void gate_restart(bit from_reset);
      gate_start_tick = tick;
      gate_from_reset = from_reset;
    endfunction

    // Hits that entered the level-1 stage in the last whole gate: at least those sent in an
    // event that surely entered in it, at most those not surely dropped that may have. Before
    // the first whole gate after a core reset the word reads 0. Near a gate's end either gate
    // may show.
    function void check_chan_hits(int channel, logic [31:0] value);
      longint length;
      longint last_sure;
      longint last_maybe;
      longint low;
      longint high;
      longint gate_low;
      longint gate_high;
      int g;
      length = 2 * longint'(regs.rate_gate);
      if (length <= 0 || tick < gate_start_tick) return;
      last_sure = (tick - GATE_MARGIN - gate_start_tick) / length - 1;
      last_maybe = (tick + GATE_MARGIN - gate_start_tick) / length - 1;
      if (last_maybe < 0) begin
        if (gate_from_reset) check_bounded(3, $sformatf("CHAN_HITS[%0d] before the first gate", channel), value, 0, 0);
        return;
      end
      if (last_sure < 0 || regs.rate_gate > GATE_FOLLOWED) return;
      g = channel / GROUP_CHANNELS;
      low = FOREVER;
      high = 0;
      for (longint k = last_sure; k <= last_maybe; k++) begin
        longint start;
        longint finish;
        start = gate_start_tick + k * length;
        finish = start + length;
        gate_low = 0;
        gate_high = loss_soft(channel, start - GATE_MARGIN - WALK_DROP_SETTLE - ORPHAN_REACH);
        foreach (gate_log[channel][i])
          gate_count(gate_log[channel][i], start, finish, gate_low, gate_high);
        for (int i = 0; i < store[g].size(); i++) begin
          ref_gate_hit_t hit;
          if (store[g][i].channel != channel) continue;
          gate_entry(g, i, hit.earliest, hit.latest);
          hit.sent = store_walk[g][i].sent;
          hit.dropped = walk_dropped(g, i);
          gate_count(hit, start, finish, gate_low, gate_high);
        end
        if (gate_low < low) low = gate_low;
        if (gate_high > high) high = gate_high;
      end
      check_bounded(3, $sformatf("CHAN_HITS[%0d]", channel), value, low, high);
    endfunction

    static function void gate_count(ref_gate_hit_t hit, longint start, longint finish,
                                    inout longint low, inout longint high);
      if (hit.sent && hit.earliest >= start + GATE_MARGIN && hit.latest < finish - GATE_MARGIN) low++;
      if (!hit.dropped && hit.latest >= start - GATE_MARGIN && hit.earliest < finish + GATE_MARGIN) high++;
    endfunction

    // Level history, also kept while the core is in reset
    function void track_levels(logic busy, logic irq);
      busy_history = {busy_history[0], busy === 1'b1};
      irq_history  = {irq_history[0], irq === 1'b1};
    endfunction

    // Level outputs, sampled each core cycle
    function void levels(logic busy, logic irq);
      logic [31:0] required;
      if ($isunknown({busy, irq})) begin
        fail("busy_o or irq_o unknown");
        return;
      end
      track_levels(busy, irq);

      // irq_o follows the sticky bits one cycle late, and a STICKY read shows that cycle
      if (sticky_read && cycle - mask_change_cycle > 4 &&
          irq != |(sticky_read_value[STICKY_BITS-1:0] & regs.irq_mask[STICKY_BITS-1:0]))
        fail($sformatf("irq_o %0d after STICKY read 0x%04h with IRQ_MASK 0x%04h", irq,
                       sticky_read_value, regs.irq_mask));
      sticky_read = 1'b0;

      // busy_o is high for two cycles after a core reset ends
      if (cycle - core_release_cycle < 2 && !busy)
        fail($sformatf("busy_o low %0d cycles after the core reset ended",
                       cycle - core_release_cycle));
      if (cycle - mask_change_cycle > 4) begin
        required = sticky_required() & regs.irq_mask;
        if (regs.irq_mask[STICKY_BITS-1:0] == 0 && irq) fail("irq_o high with IRQ_MASK zero");
        if (required != 0 && !irq)
          fail($sformatf("irq_o low with sticky bits 0x%04h set and enabled", required));
      end
    endfunction

    // ------------------------------------------------------------------
    // AXI4-Stream

    // Output port sampled at a core edge
    function void stream(logic valid, logic ready, logic [63:0] data, logic last);
      if ($isunknown(valid)) begin
        fail("m_axis_tvalid_o unknown");
        return;
      end

      // a valid word stays until taken
      if (held) begin
        if (!valid) fail("m_axis_tvalid_o dropped before ready");
        else if (data !== held_data || last !== held_last)
          fail("m_axis_tdata_o changed while stalled");
      end
      if (valid && !presented) begin
        presented      = 1'b1;
        presented_time = previous_core_time;
      end
      held      = valid && ready !== 1'b1;
      held_data = data;
      held_last = last;
      if (!(valid && ready === 1'b1)) return;
      if ($isunknown({data, last})) begin
        fail("m_axis_tdata_o or tlast unknown on a transfer");
        presented = 1'b0;
        return;
      end
      word(data, last);
      presented = 1'b0;
    endfunction

    function void word(logic [63:0] data, logic last);
      logic [3:0] tag;
      header1_word_t header1;
      tag = data[63:60];

      if (tag == TAG_HEADER0) begin
        if (current != null) begin
          fail($sformatf(
               "event %0d cut by a new header without its trailer", current.words[0][53:30]));
          cut_events++;
        end
        current            = new();
        current.first_time = presented_time;
      end else if (current == null) begin
        fail($sformatf("word 0x%016h outside an event", data));
        return;
      end
      current.words.push_back(data);

      if (tag == TAG_TRAILER) begin
        if (!last) fail($sformatf("event %0d: trailer without tlast", current.words[0][53:30]));
        current.end_tick  = tick;
        current.end_cycle = cycle;
        event_done(current);
        current = null;
        return;
      end
      if (last) fail($sformatf("tlast on a word with tag 0x%h", tag));
      if (current.words.size() == 2 && tag != TAG_HEADER1)
        fail($sformatf("second word of an event has tag 0x%h", tag));
      if (current.words.size() > 2) header1 = header1_word_t'(current.words[1]);
      if (current.words.size() > 2 && header1.packed_hits) begin
        if (tag != TAG_PACKED) begin
          fail($sformatf("event %0d: word with tag 0x%h among packed words", current.words[0][53:30],
                         tag));
          current.pack_failed = 1'b1;
        end
      end else if (current.words.size() > 2 && tag != TAG_HIT)
        fail($sformatf("word with tag 0x%h among hits", tag));
    endfunction

    // Structure, CRC and header checks of a whole event
    function void event_done(rbt_ref_event seen);
      header0_word_t header0;
      header1_word_t header1;
      trailer_word_t trailer;
      logic [31:0] crc;
      int size;
      rbt_ref_trigger trigger;
      real latency;
      bit after_clear;
      bit unreadable;

      size    = seen.words.size();
      header0 = header0_word_t'(seen.words[0]);
      header1 = header1_word_t'(seen.words[1]);
      trailer = trailer_word_t'(seen.words[size-1]);
      if (size < 3 || header1.tag != TAG_HEADER1) begin
        fail($sformatf("event %0d: %0d words, too short", header0.event_num, size));
        return;
      end

      // structure and integrity
      if (trailer.word_count != size)
        fail($sformatf(
             "event %0d: word count expected %0d, seen %0d",
             header0.event_num,
             size,
             trailer.word_count
             ));
      crc = 32'hffff_ffff;
      for (int i = 0; i < size - 1; i++) crc = crc32_word(crc, seen.words[i]);
      crc = crc32_word(crc, {seen.words[size-1][63:32], 32'h0}) ^ 32'hffff_ffff;
      if (trailer.crc != crc)
        fail($sformatf(
             "event %0d: CRC expected 0x%08h, seen 0x%08h", header0.event_num, crc, trailer.crc));
      if (header0.reserved != 0 || header1.reserved != 0 || header1.flags[7:6] != 0 ||
          trailer.flags[7:6] != 0)
        fail($sformatf("event %0d: reserved or unbuilt field set", header0.event_num));
      seen.packed_hits = header1.packed_hits;
      if (header1.packed_hits) pack_event(seen, header0.event_num);
      else begin
        if (header1.tot_bits != 0)
          fail($sformatf("event %0d: ToT bits %0d in header word 1 of an unpacked event",
                         header0.event_num, header1.tot_bits));
        for (int i = 2; i < size - 1; i++) begin
          if (seen.words[i][49:39] != 0)
            fail($sformatf("event %0d: hit %0d reserved bits set", header0.event_num, i - 2));
          seen.hits.push_back(seen.words[i]);
        end
      end

      // flags seen
      for (int b = 0; b < 8; b++) begin
        if (header1.flags[b]) request_flag_events[b]++;
        if (trailer.flags[b]) data_flag_events[b]++;
      end
      if (trailer.loss_mask != 0) loss_mask_events++;

      note($sformatf("event %0d: %0d words, request flags 0x%02h, data flags 0x%02h",
                     header0.event_num, size, header1.flags, trailer.flags));
      unreadable = header1.flags[FLAG_LOST] && trailer.flags[DATA_ECC];
      trigger = match(header0, header1.flags[FLAG_LOST], header1.flags, unreadable);
      if (unreadable) unreadable_check(header0, header1);
      pack_check(seen, trigger);
      if (trigger == null) begin
        if (seen.pack_failed) pack_failure_count++;
        return;
      end
      seen.trigger = trigger;

      // what the request held, then how far age-out may have reached when it arrived
      trigger.resolved     = 1'b1;
      trigger.holds        = !header1.flags[FLAG_LOST] && !header1.flags[FLAG_TIME_INVALID];
      age_out_until(trigger.time_tick);
      after_clear  = trigger.cycle > counters_cleared + READ_SETTLE;
      if (after_clear) events_since_clear++;

      // header against the trigger; a lost run only takes triggers whose flags match its own
      for (int b = FLAG_NUMBER_JUMP; b <= FLAG_SHORT_FRAME; b++) begin
        if (!unreadable && !trigger.flags_either[b] && header1.flags[b] != trigger.flags[b])
          fail($sformatf(
               "event %0d%s: request flag %0d expected %0d, seen %0d",
               header0.event_num,
               header1.flags[FLAG_LOST] ? " (lost)" : "",
               b,
               trigger.flags[b],
               header1.flags[b]
               ));
      end
      if (header1.flags[FLAG_LOST]) begin
        lost_events++;
        if (after_clear) lost_since_clear++;
        mark_sticky(STICKY_TRIGGER_LOST, trigger.cycle);
        if (header0.window_len != 0 || header1.spill_time != 0)
          fail($sformatf(
               "event %0d: lost event with window %0d and spill time %0d",
               header0.event_num,
               header0.window_len,
               header1.spill_time
               ));
      end else begin
        if (header0.window_len != trigger.window)
          fail($sformatf(
               "event %0d: window expected %0d, seen %0d",
               header0.event_num,
               trigger.window,
               header0.window_len
               ));
        if (trigger.spill_time_known && !header1.flags[FLAG_TIME_INVALID] && header1.spill_time != trigger.spill_time)
          fail($sformatf(
               "event %0d: spill time expected %0d, seen %0d",
               header0.event_num,
               trigger.spill_time,
               header1.spill_time
               ));
        if (trigger.frame) frame_latency(seen);
        else if (!header1.flags[FLAG_TIME_INVALID]) begin
          latency = (seen.first_time - trigger.close_time) / fast_period * FAST_PERIOD_NS;
          if (latency < 0) latency = 0;
          if (latency > latency_worst) latency_worst = latency;
          if (latency > LATENCY_TARGET_NS) latency_over++;
          latency_sum += latency;
          latency_count++;
        end
      end
      previous_lost = header1.flags[FLAG_LOST];

      if (trailer.flags[DATA_TRUNCATED]) begin
        if (after_clear) truncated_since_clear++;
        mark_sticky(STICKY_TRUNCATED, trigger.cycle);
      end
      if (trailer.flags[DATA_EXPIRED]) begin
        if (after_clear) expired_since_clear++;
        mark_sticky(STICKY_EXPIRED, trigger.cycle);
      end
      if (trailer.flags[DATA_STATUS] || trailer.flags[DATA_FRAGMENT])
        mark_sticky(STICKY_STATUS, trigger.cycle);
      if (trailer.loss_mask != 0)
        mark_sticky(STICKY_HIT_LOST, trigger.cycle - (trigger.latency + FLOOR_MARGIN) / 2);

      // hits wait until every pulse keyed in the window is decided
      if (header1.flags[FLAG_LOST] || header1.flags[FLAG_TIME_INVALID]) seen.ready_tick = tick;
      else seen.ready_tick = trigger.start + trigger.window + REF_WALK_REACH + DECIDE_TICKS;
      deferred.push_back(seen);
    endfunction

    // Find the trigger of a seen event; triggers skipped on the way were dropped. None of the
    // fields of an unreadable request is known, so its events take the requests in order.
    function rbt_ref_trigger match(header0_word_t header0, bit lost, logic [7:0] flags = '0,
                                   bit unreadable = 1'b0);
      int found;
      rbt_ref_trigger trigger;
      rbt_ref_trigger target;

      found = -1;
      if (unreadable && pending.size() > 0) found = 0;
      else foreach (pending[i]) begin
        if (pending[i].number == header0.event_num &&
            (pending[i].event_type == header0.event_type || (lost && run_shows(pending[i], header0, flags))) &&
            pending[i].spill == header0.spill_num && pending[i].frame == header0.frame &&
            (!pending[i].optional || lost || pending[i].flags[FLAG_SHORT_FRAME] == flags[FLAG_SHORT_FRAME]) &&
            (!pending[i].alternative || lost ||
             pending[i].flags[FLAG_TIME_INVALID] == flags[FLAG_TIME_INVALID])) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        if (pending.size() == 0)
          fail($sformatf(
               "event %0d type %0d spill %0d: no trigger outstanding",
               header0.event_num,
               header0.event_type,
               header0.spill_num
               ));
        else
          fail($sformatf(
               "event %0d type %0d spill %0d: expected event %0d",
               header0.event_num,
               header0.event_type,
               header0.spill_num,
               pending[0].number
               ));
        return null;
      end
      target = pending[found];
      if (target.pair != 0) pairs_met[target.pair] = 1'b1;
      for (int i = 0; i < found; i++) begin
        trigger = pending.pop_front();
        trigger.resolved = 1'b1;
        if (trigger.pair != 0 && !pairs_met.exists(trigger.pair) && target.pair != trigger.pair) begin
          pairs_met[trigger.pair] = 1'b1;
          fail($sformatf("frame %0d of spill %0d left neither cut by its message nor ended by the fast reset",
                         trigger.number, trigger.spill));
        end
        if (trigger.doubtful && target.frame && target.spill == trigger.spill)
          fail($sformatf("frame %0d of spill %0d missing before frame %0d", trigger.number,
                         trigger.spill, target.number));
        if (trigger.optional) continue;
        dropped_events++;
        if (trigger.cycle > counters_cleared + READ_SETTLE) dropped_since_clear++;
        mark_sticky(STICKY_EVENT_DROPPED, trigger.cycle);
        if (!previous_lost && !lost)
          fail($sformatf(
               "event %0d missing before event %0d, with no lost run next to it",
               trigger.number,
               header0.event_num
               ));
        else if (!trigger.frame && (runs_closed < RUN_QUEUE_HELD || (run_sure(trigger) && runs_closed < RUNS_UNKNOWN)))
          fail($sformatf(
               "event %0d missing before event %0d, while the run queue held at most %0d closed runs%s",
               trigger.number, header0.event_num, runs_closed,
               run_sure(trigger) ? " and the trigger joins the open run" : ""));
        run_follow(trigger, 1'b1, 1'b1, 0, '0);
      end
      if (unreadable) begin
        run_open    = 1'b0;
        runs_closed = RUNS_UNKNOWN;
      end else run_follow(target, lost, 1'b0, header0.event_type, flags);
      return pending.pop_front();
    endfunction

    // A trigger with these request flags joins the open run when its number is the next one,
    // its spill number and flags match, no begin-of-spill came between and the run is not
    // full, whatever its type
    function bit run_takes(rbt_ref_trigger trigger, logic [7:0] flags);
      return run_open && !trigger.frame && trigger.number == run_next &&
          trigger.spill == run_spill && trigger.bos_serial == run_bos &&
          run_count < RUN_TRIGGERS_MAX && (flags & RUN_FLAGS) == run_flags;
    endfunction

    // the trigger joins the open run whatever the flags the model leaves open
    function bit run_sure(rbt_ref_trigger trigger);
      return run_takes(trigger, trigger.flags) && (trigger.flags_either & RUN_FLAGS) == '0;
    endfunction

    // A lost event that joins the open run carries the type of the run's first trigger
    function bit run_shows(rbt_ref_trigger trigger, header0_word_t header0, logic [7:0] flags);
      return run_takes(trigger, flags) && header0.event_type == run_type &&
          !flags[FLAG_NUMBER_JUMP];
    endfunction

    // Follow the lost runs as each request is resolved in order. A request that entered the
    // trigger FIFO found no run waiting. A lost trigger joins the open run, or closes it and
    // opens the next. A dropped trigger changes neither. The type of a run is taken as its
    // last event showed it, because a run that entered the FIFO when it had room is closed
    // with no sign at the ports.
    function void run_follow(rbt_ref_trigger trigger, bit lost, bit dropped,
                             int unsigned shown_type, logic [7:0] shown_flags);
      if (!lost && !dropped) begin
        run_open    = 1'b0;
        runs_closed = 0;
      end else if (trigger.frame) begin
        run_open    = 1'b0;
        runs_closed = RUNS_UNKNOWN;
      end else if (!dropped) begin
        if (run_takes(trigger, shown_flags)) run_count++;
        else begin
          if (run_open && runs_closed < RUNS_UNKNOWN) runs_closed++;
          run_open  = 1'b1;
          run_count = 1;
          run_spill = trigger.spill;
          run_bos   = trigger.bos_serial;
        end
        run_next  = (trigger.number + 1) & 24'hff_ffff;
        run_type  = shown_type;
        run_flags = shown_flags & RUN_FLAGS;
      end
    endfunction

    // ------------------------------------------------------------------
    // Packed hit format

    // Decode a packed event into the hit words it stands for and count its records
    function void pack_event(rbt_ref_event seen, int unsigned number);
      pack_record_t records[$];
      string fault;

      fault = pack_decode(seen.words, records);
      foreach (records[i]) begin
        seen.hits.push_back(records[i].hit);
        pack_shape_count[records[i].shape]++;
        if (records[i].crossing) pack_shape_count[PACK_SHAPE_CROSSING]++;
        if (records[i].word_end) pack_shape_count[PACK_SHAPE_WORD_END]++;
      end
      if (fault != "") begin
        fail($sformatf("event %0d: packed words do not decode after %0d records: %s", number,
                       records.size(), fault));
        seen.pack_failed = 1'b1;
      end
      pack_event_count++;
      pack_sent_count += seen.words.size();
      pack_unpacked_count += records.size() + 3;
      note($sformatf("event %0d: %0d packed records in %0d words", number, records.size(),
                     seen.words.size() - 3));
    endfunction

    // An unreadable request leaves numbered on from the event sent before it, with that event's
    // frame bit, type, spill number and request flags; after a core reset with no event sent
    // its fields are as read
    function void unreadable_check(header0_word_t header0, header1_word_t header1);
      logic [7:0] carried;
      if (!last_known) return;
      carried = (1 << FLAG_TIME_INVALID) | (1 << FLAG_RESYNC) | (1 << FLAG_NO_SPILL) |
          (1 << FLAG_SHORT_FRAME);
      if (header0.event_num != ((last_number + 1) & 24'hff_ffff) || header0.frame != last_frame ||
          header0.event_type != last_type || header0.spill_num != last_spill ||
          (header1.flags & carried) != (last_flags & carried))
        fail($sformatf(
             "event %0d (unreadable request): frame %0d type %0d spill %0d request flags 0x%02h, expected event %0d frame %0d type %0d spill %0d request flags 0x%02h (mask 0x%02h) from the event before it",
             header0.event_num, header0.frame, header0.event_type, header0.spill_num,
             header1.flags, (last_number + 1) & 24'hff_ffff, last_frame, last_type, last_spill,
             last_flags, carried));
    endfunction

    // Header word 1 pack bits against the request. A lost event that can belong to the run of
    // the lost event before it may carry that run's bits; an unreadable request carries the
    // bits of the event sent before it, unknown when none has left since the core reset.
    function void pack_check(rbt_ref_event seen, rbt_ref_trigger trigger);
      header0_word_t header0;
      header1_word_t header1;
      trailer_word_t trailer;
      logic [5:0] seen_bits;
      logic [5:0] own_bits;
      bit unreadable;
      bit joins;

      header0    = header0_word_t'(seen.words[0]);
      header1    = header1_word_t'(seen.words[1]);
      trailer    = trailer_word_t'(seen.words[seen.words.size()-1]);
      seen_bits  = {header1.packed_hits, header1.tot_bits};
      unreadable = header1.flags[FLAG_LOST] && trailer.flags[DATA_ECC];

      if (unreadable) begin
        if (last_known && seen_bits != last_pack_bits) begin
          fail($sformatf(
               "event %0d (unreadable request): packed %0d ToT bits %0d, expected packed %0d ToT bits %0d of the event before it",
               header0.event_num, seen_bits[5], seen_bits[4:0], last_pack_bits[5],
               last_pack_bits[4:0]));
          seen.pack_failed = 1'b1;
        end
      end else if (trigger != null) begin
        own_bits = trigger.pack.enable ? {1'b1, trigger.pack.tot_bits} : 6'h00;
        joins = header1.flags[FLAG_LOST] && last_known && last_lost && !last_unreadable &&
            header0.event_num == ((last_number + 1) & 24'hff_ffff) &&
            header0.event_type == last_type && header0.spill_num == last_spill &&
            header0.frame == last_frame && header1.flags == last_flags &&
            !header1.flags[FLAG_SHORT_FRAME] && !(bos_cycle > last_cycle && bos_cycle <= trigger.cycle);
        if (seen_bits != own_bits && joins && seen_bits == last_pack_bits) pack_joined_runs++;
        else if (seen_bits != own_bits) begin
          fail($sformatf(
               "event %0d%s: packed %0d ToT bits %0d, expected packed %0d ToT bits %0d of its request%s",
               header0.event_num, header1.flags[FLAG_LOST] ? " (lost)" : "", seen_bits[5],
               seen_bits[4:0], own_bits[5], own_bits[4:0],
               joins ? " or of the lost run before it" : ""));
          seen.pack_failed = 1'b1;
        end
      end

      last_known      = 1'b1;
      last_pack_bits  = seen_bits;
      last_lost       = header1.flags[FLAG_LOST];
      last_unreadable = unreadable;
      last_number     = header0.event_num;
      last_type       = header0.event_type;
      last_spill      = header0.spill_num;
      last_frame      = header0.frame;
      last_flags      = header1.flags;
      last_cycle      = trigger != null ? trigger.cycle : cycle;
    endfunction

    // ------------------------------------------------------------------
    // Hit comparison

    function bit soft_key(int channel, longint key);
      return channels[channel].is_soft(key);
    endfunction

    function void compare(rbt_ref_event seen);
      header1_word_t header1;
      trailer_word_t trailer;
      rbt_ref_trigger trigger;
      ref_hit_t expected[$];
      ref_walk_hit_t expected_walk[$];
      int expected_place[$];
      bit matched[$];
      int index_of[longint];
      int pos_of[longint];
      int seen_count;
      int last_order;
      longint identity;
      longint previous_order;
      longint order;
      bit allow_any;
      bit truncated_ok;
      int number;
      int lo;
      int hi;
      int errors_before;
      string form;

      errors_before = errors;
      form    = seen.packed_hits ? " (packed)" : "";
      trigger = seen.trigger;
      header1 = header1_word_t'(seen.words[1]);
      trailer = trailer_word_t'(seen.words[seen.words.size()-1]);
      number  = trigger.number;
      events_checked++;
      seen_count = seen.hits.size();

      // flags that need a cause
      if (trailer.flags[DATA_INCOMPLETE] && trigger.start >= incomplete_floor && !header1.flags[FLAG_LOST])
        fail($sformatf(
             "event %0d: incomplete, window start tick %0d (trigger %0d) not behind tick %0d of the last reset or latency increase",
             number,
             trigger.start,
             trigger.time_tick,
             incomplete_floor - FLOOR_MARGIN
             ));
      if (trailer.flags[DATA_INCOMPLETE] && !header1.flags[FLAG_LOST] &&
          trigger.start >= trigger.held_floor && trigger.start >= reset_floor)
        fail($sformatf(
             "event %0d: incomplete, but its window start tick %0d (trigger %0d) was held when the trigger arrived; age-out could have reached tick %0d at most",
             number,
             trigger.start,
             trigger.time_tick,
             trigger.held_floor
             ));
      if (!header1.flags[FLAG_LOST] && trigger.start >= trigger.held_floor &&
          trigger.start >= reset_floor)
        held_checked++;

      // a window that starts before the rings' first key after a reset must say so
      if (!header1.flags[FLAG_LOST] && !header1.flags[FLAG_TIME_INVALID] &&
          !trailer.flags[DATA_EXPIRED] && !trailer.flags[DATA_ECC] &&
          !trailer.flags[DATA_STATUS] && !trailer.flags[DATA_FRAGMENT] &&
          trigger.start < trigger.ring_start) begin
        ring_start_events++;
        if (!trailer.flags[DATA_INCOMPLETE])
          fail($sformatf(
               "event %0d: window start tick %0d (trigger %0d) is %0d ticks before the rings' first key after the reset, tick %0d, but the event is not flagged incomplete",
               number,
               trigger.start,
               trigger.time_tick,
               trigger.ring_start - trigger.start,
               trigger.ring_start
               ));
      end
      if (trailer.flags[DATA_EXPIRED] && seen.end_tick - trigger.start <= EXPIRY)
        fail($sformatf(
             "event %0d: expired %0d ticks after its window start",
             number,
             seen.end_tick - trigger.start
             ));
      if (!allow_upsets && (trailer.flags[DATA_ECC] || trailer.flags[DATA_STATUS] || trailer.flags[DATA_FRAGMENT]))
        fail($sformatf(
             "event %0d: data flags 0x%02h without an injected upset", number, trailer.flags));
      if (seen_count > trigger.hit_limit)
        fail($sformatf(
             "event %0d%s: %0d hits over the hit limit %0d", number, form, seen_count,
             trigger.hit_limit));

      // lost and time-invalid events carry no hits
      if (header1.flags[FLAG_LOST] || header1.flags[FLAG_TIME_INVALID]) begin
        if (seen_count != 0)
          fail($sformatf(
               "event %0d%s: %0d hits in a %s event",
               number,
               form,
               seen_count,
               header1.flags[FLAG_LOST] ? "lost" : "time-invalid"
               ));
        pack_compared(seen, errors_before);
        return;
      end

      // expected hits of the window on corrected time, in group and raw key order; keys up
      // to the window end plus the walk reach can be corrected into it
      for (int g = 0; g < NUM_GROUPS; g++) begin
        lo = 0;
        hi = store[g].size();
        while (lo < hi) begin
          int mid = (lo + hi) / 2;
          if (store[g][mid].key < trigger.start) lo = mid + 1;
          else hi = mid;
        end
        for (
            int i = lo;
            i < store[g].size() && store[g][i].key < trigger.start + trigger.window + REF_WALK_REACH;
            i++
        ) begin
          ref_hit_t hit;
          longint relative;
          if (walk_dropped(g, i)) continue;
          relative = store_walk[g][i].corrected / WALK_FINE - trigger.start;
          if (relative < 0 || relative >= trigger.window) continue;
          hit = store[g][i];
          hit.fine = int'(store_walk[g][i].corrected % WALK_FINE);
          index_of[identity_of(relative, hit.pos, hit.channel)] = expected.size();
          pos_of[fine_identity(relative, hit.fine, hit.channel)] = hit.pos;
          expected.push_back(hit);
          expected_walk.push_back(store_walk[g][i]);
          expected_place.push_back(i);
          matched.push_back(1'b0);
        end
        walk_loss_check(g, number, trigger, header1, trailer);
      end

      // seen hits: order by raw key, identity on corrected time, fields
      previous_order = -1;
      last_order     = -1;
      for (int i = 0; i < seen_count; i++) begin
        walk_hit_word_t hit;
        longint key;
        int pos;
        int at;

        hit      = walk_hit_word_t'(seen.hits[i]);
        pos      = hit.fine >> 4;
        if (pos_of.exists(fine_identity(hit.rel_coarse, hit.fine, hit.channel)))
          pos = pos_of[fine_identity(hit.rel_coarse, hit.fine, hit.channel)];
        key      = trigger.start + hit.rel_coarse;
        identity = identity_of(hit.rel_coarse, pos, hit.channel);
        hits_checked++;
        if (hit.rel_coarse >= trigger.window)
          fail($sformatf(
               "event %0d%s: hit %0d time %0d outside window %0d",
               number,
               form,
               i,
               hit.rel_coarse,
               trigger.window
               ));

        if (!index_of.exists(identity)) begin
          if (soft_key(hit.channel, key) || (hit.walk && walk_soft(hit.channel, key))) hits_soft++;
          else begin
            hits_extra++;
            fail($sformatf(
                 "event %0d%s: unexpected hit channel %0d time %0d (tick %0d) fine %0d kind %0d tot %0d walk %0d%s",
                 number,
                 form,
                 hit.channel,
                 hit.rel_coarse,
                 key,
                 hit.fine,
                 hit.kind,
                 hit.tot,
                 hit.walk,
                 walk_near(hit.channel, key)
                 ));
          end
          continue;
        end
        at = index_of[identity];

        // hits leave in raw key order, which walk correction can put out of time order
        order = (longint'(hit.channel / GROUP_CHANNELS) << 40) |
            identity_of(expected[at].key - trigger.start, expected[at].pos, hit.channel);
        if (order <= previous_order)
          fail($sformatf(
               "event %0d%s: hit %0d (channel %0d, time %0d, raw key %0d) out of raw key order",
               number,
               form,
               i,
               hit.channel,
               hit.rel_coarse,
               expected[at].key
               ));
        previous_order = order;
        if (matched[at]) begin
          hits_duplicated++;
          fail($sformatf(
               "event %0d%s: hit channel %0d time %0d sent twice", number, form, hit.channel,
               hit.rel_coarse
               ));
          continue;
        end
        matched[at] = 1'b1;
        store_walk[hit.channel/GROUP_CHANNELS][expected_place[at]].sent = 1'b1;
        if (at > last_order) last_order = at;
        if (expected_walk[at].marked) walk.marked_checked++;
        if (hit.kind != expected[at].kind || hit.fine != expected[at].fine || hit.tot != expected[at].tot ||
            hit.walk != expected_walk[at].marked) begin
          if (soft_key(hit.channel, expected[at].key) || !expected_walk[at].certain) hits_soft++;
          else
            fail($sformatf(
                 "event %0d%s: channel %0d time %0d (raw key %0d): %s differs, expected kind %0d fine %0d tot %0d walk %0d (correction %0d), seen kind %0d fine %0d tot %0d walk %0d",
                 number,
                 form,
                 hit.channel,
                 hit.rel_coarse,
                 expected[at].key,
                 hit.kind != expected[at].kind ? "kind" : hit.fine != expected[at].fine ? "fine" :
                 hit.tot != expected[at].tot ? "tot" : "walk",
                 expected[at].kind,
                 expected[at].fine,
                 expected[at].tot,
                 expected_walk[at].marked,
                 expected_walk[at].correction,
                 hit.kind,
                 hit.fine,
                 hit.tot,
                 hit.walk
                 ));
        end
      end

      // expected hits not seen
      allow_any = trailer.flags[DATA_INCOMPLETE] || trailer.flags[DATA_EXPIRED] || trailer.flags[DATA_ECC] ||
                  trailer.flags[DATA_STATUS] || trailer.flags[DATA_FRAGMENT];
      truncated_ok = trailer.flags[DATA_TRUNCATED] && seen_count == trigger.hit_limit;
      if (trailer.flags[DATA_TRUNCATED] && seen_count != trigger.hit_limit && !allow_any && trailer.loss_mask == 0)
        fail($sformatf(
             "event %0d%s: truncated with %0d hits, hit limit %0d",
             number,
             form,
             seen_count,
             trigger.hit_limit
             ));
      foreach (expected[i]) begin
        int group;
        if (matched[i]) continue;
        if (soft_key(expected[i].channel, expected[i].key) || !expected_walk[i].certain) begin
          hits_soft++;
          continue;
        end
        hits_missing++;
        group = expected[i].channel / GROUP_CHANNELS;
        if (trailer.loss_mask[group] && exact_reset && !allow_any &&
            !handoff_reach(expected[i].channel, expected[i].key)) begin
          if (overrun_reach(expected[i].channel, expected[i].key)) overrun_hits++;
          else
            fail($sformatf(
                 "event %0d%s: hit channel %0d time %0d (tick %0d) kind %0d missing outside every capture loss span and overrun",
                 number,
                 form,
                 expected[i].channel,
                 expected[i].key - trigger.start,
                 expected[i].key,
                 expected[i].kind
                 ));
          loss_mask_hits++;
        end else if (trailer.loss_mask[group]) loss_mask_hits++;
        else if (truncated_ok && i > last_order) data_flag_hits[DATA_TRUNCATED]++;
        else if (allow_any) begin
          for (int b = DATA_INCOMPLETE; b <= DATA_FRAGMENT; b++) begin
            if (trailer.flags[b]) begin
              data_flag_hits[b]++;
              break;
            end
          end
        end else
          fail($sformatf(
               "event %0d%s: hit channel %0d time %0d (raw key %0d) fine %0d kind %0d walk %0d (correction %0d) missing, no flag allows it",
               number,
               form,
               expected[i].channel,
               expected_walk[i].corrected / WALK_FINE - trigger.start,
               expected[i].key,
               expected[i].fine,
               expected[i].kind,
               expected_walk[i].marked,
               expected_walk[i].correction
               ));
      end
      handoff_mask(number, trigger.start, trigger.window, trailer.loss_mask);
      pack_compared(seen, errors_before);
    endfunction

    // A packed event that failed anywhere counts once
    function void pack_compared(rbt_ref_event seen, int errors_before);
      if (seen.packed_hits && (seen.pack_failed || errors > errors_before)) pack_failure_count++;
    endfunction

    static function longint identity_of(longint relative, int pos, int channel);
      return (relative << 12) | (longint'(pos) << 7) | channel;
    endfunction

    // A calibrated hit is found by its fine value, which no longer shows its position
    static function longint fine_identity(longint relative, int fine, int channel);
      return (relative << 16) | (longint'(fine) << 7) | channel;
    endfunction

    // ------------------------------------------------------------------
    // Age-out

    // Age-out may reach now minus the active latency and a margin, held back by the window
    // start of every pending request, and always AGE_OUT_REACH behind now. The bound only falls when a request
    // arrives or the latency rises, so its largest value so far is taken just before each
    // such point.
    //
    // A request counts as pending only while its window end, or that of an earlier request,
    // lies ahead, which is what Hit retention lets a reference model assume. A group that
    // reads faster frees more, and the incomplete flag answers to every group, so a request
    // queued behind a stalled output holds nothing here: a group with no hits has read it.

    function longint latency_at(longint at);
      for (int i = latency_values.size() - 1; i >= 0; i--)
        if (latency_ticks[i] <= at) return latency_values[i];
      return LATENCY_RESET;
    endfunction

    function void age_out_point(longint at);
      longint bound;
      longint latency;
      bit earlier_open;
      rbt_ref_trigger kept[$];
      latency = latency_at(at);
      if (latency_at(at - HOLD_SLACK) < latency) latency = latency_at(at - HOLD_SLACK);
      bound = at - latency - AGE_OUT_MARGIN;

      // keep the holders from the first one whose window is still open
      earlier_open = 1'b0;
      foreach (holders[i]) begin
        if (at + HOLD_SLACK < holders[i].start + holders[i].window + REF_WALK_REACH) earlier_open = 1'b1;
        if (!earlier_open) continue;
        kept.push_back(holders[i]);
        if (holders[i].start < bound) bound = holders[i].start;
      end
      holders = kept;
      if (bound < at - AGE_OUT_REACH) bound = at - AGE_OUT_REACH;
      if (bound > freed_bound) freed_bound = bound;
    endfunction

    // Take every arrival and latency rise up to a tick, in order
    function void age_out_until(longint limit);
      longint at;
      while (arrivals.size() > 0 && arrivals[0].resolved && arrivals[0].time_tick <= limit) begin
        while (latency_points < latency_ticks.size() &&
               latency_ticks[latency_points] + HOLD_SLACK - 1 < arrivals[0].time_tick) begin
          age_out_point(latency_ticks[latency_points] + HOLD_SLACK - 1);
          latency_points++;
        end
        at = arrivals[0].time_tick;
        age_out_point(at);
        arrivals[0].held_floor = freed_bound;
        if (arrivals[0].holds) holders.push_back(arrivals[0]);
        void'(arrivals.pop_front());
      end
    endfunction

    // ------------------------------------------------------------------
    // Streaming

    real                   frame_latency_worst;
    real                   frame_latency_sum;
    longint                frame_latency_count;

    // Start of a core cycle out of reset: issue the frames whose end has passed
    function void frames_due();
      framer.core_edge();
      framer.due(tick, cycle);
      take_frames();
    endfunction

    // Queue issued frames behind the requests already taken
    function void take_frames(resync_state_e frame_resync = resync_state);
      frame_request_t request;
      rbt_ref_trigger frame;

      while (framer.issued.size() > 0) begin
        request                  = framer.issued.pop_front();
        frame                    = new();
        frame.frame              = 1'b1;
        frame.optional           = request.optional;
        frame.doubtful           = request.time_doubt;
        frame.alternative        = request.alternative;
        frame.pair               = request.pair;
        frame.number             = request.number;
        frame.event_type         = 0;
        frame.spill              = request.spill;
        frame.time_tick          = tick;
        frame.start              = request.start;
        frame.window             = request.length;
        frame.latency            = 0;
        frame.hit_limit          = regs.active.hit_limit;
        frame.pack               = regs.pack_active;
        frame.cycle              = cycle;
        frame.close_time         = $realtime;
        frame.flags              = '0;
        frame.flags_either       = '0;
        frame.spill_time_known   = request.spill_time_known;
        frame.spill_time         = request.spill_time;
        frame.flags[FLAG_TIME_INVALID] = request.time_invalid;
        frame.flags[FLAG_SHORT_FRAME]  = request.short_frame;
        if (request.time_doubt) frame.flags_either[FLAG_TIME_INVALID] = 1'b1;

        // the last message checked before the frame end decides its resync flag, as it
        // would for a trigger with the frame end as its trigger time
        case (frame_resync)
          RESYNC_BAD: frame.flags[FLAG_RESYNC] = 1'b1;
          RESYNC_EITHER: frame.flags_either[FLAG_RESYNC] = 1'b1;
          default: ;
        endcase
        note($sformatf("frame %0d of spill %0d issued, start %0d, length %0d%s", frame.number,
                       frame.spill, frame.start, frame.window,
                       request.short_frame ? ", short" : ""));
        pending.push_back(frame);
        arrivals.push_back(frame);
      end
    endfunction

    // Begin-of-spill ends the open frame under the old configuration, then frame 0 opens
    function void stream_begin_spill(int unsigned spill_number);
      bit time_ok;
      time_ok = !(fast_in_reset || time_invalid_at != FOREVER ||
                  cycle < fast_release_cycle + CROSS_CYCLES);
      framer.begin_spill(tick, spill_number, time_ok, cycle);
      take_frames();
    endfunction

    function void stream_end_spill(resync_state_e state_before);
      framer.end_spill(tick, cycle);
      take_frames(state_before);
    endfunction

    function void stream_fast_reset();
      framer.fast_reset(cycle);
      take_frames();
    endfunction

    // MODE and FRAME_LENGTH, shadow and active; returns 1 when the address is one of them
    function bit stream_apb(logic write, logic [11:0] addr, logic [31:0] wdata,
                            logic [3:0] strobe, logic [31:0] rdata, logic slverr);
      bit expected_error;
      bit either;
      bit taken;
      logic [31:0] expected;

      if (!rbt_ref_framer::owns(addr)) return 1'b0;
      if (write) begin
        expected_error = framer.write(addr, wdata, strobe, slverr, either, taken);
        if (!either && slverr != expected_error)
          fail($sformatf("APB write 0x%03h data 0x%08h strobe %b: pslverr expected %0d, seen %0d",
                         addr, wdata, strobe, expected_error, slverr));
        if (taken) begin
          regs.shadow_pending = 1'b1;
          status_change_cycle = cycle;
        end
        return 1'b1;
      end

      if (slverr) begin
        fail($sformatf("APB read 0x%03h: pslverr expected 0, seen 1", addr));
        return 1'b1;
      end
      expected = framer.read_prior(addr);
      if (rdata !== expected)
        fail($sformatf("APB read 0x%03h: expected 0x%08h, seen 0x%08h", addr, expected, rdata));
      return 1'b1;
    endfunction

    function void check_stream_status(status_reg_t status);
      if (cycle - status_change_cycle > 2 && cycle - copy_cycle > 2 &&
          status.streaming != framer.streaming())
        fail($sformatf("STATUS.streaming expected %0d, seen %0d", framer.streaming(),
                       status.streaming));
    endfunction

    // Frame requests cross from the time base, so their counters get a wider settling time
    function void check_stream_counter(int index, logic [31:0] value);
      longint low;
      longint high;
      case (index)
        CNT_FRAMES: begin
          framer.frames.bounds(cycle, 4 * READ_SETTLE, low, high);
          check_range("FRAMES", value, low, high);
        end
        CNT_SHORT_FRAMES: begin
          framer.short_frames.bounds(cycle, 4 * READ_SETTLE, low, high);
          check_range("SHORT_FRAMES", value, low, high);
        end
        CNT_IGNORED_TRIGGERS: begin
          framer.ignored.bounds(cycle, READ_SETTLE, low, high);
          check_range("IGNORED_TRIGGERS", value, low, high);
        end
        default: ;
      endcase
    endfunction

    // Frame end to first word, reported beside the trigger figure
    function void frame_latency(rbt_ref_event seen);
      real latency;
      latency = (seen.first_time - seen.trigger.close_time) / fast_period * FAST_PERIOD_NS;
      if (latency < 0) latency = 0;
      if (latency > frame_latency_worst) frame_latency_worst = latency;
      frame_latency_sum += latency;
      frame_latency_count++;
    endfunction

    // Requests still expected; a frame that a fast reset leaves in doubt may never come
    function int pending_required();
      int count;
      count = 0;
      foreach (pending[i]) if (!pending[i].optional) count++;
      return count;
    endfunction

    function void stream_report();
      framer.report();
      if (frame_latency_count > 0)
        $display("checker: frame end to first word: worst %0.1f ns, mean %0.1f ns over %0d frames",
                 frame_latency_worst, frame_latency_sum / frame_latency_count,
                 frame_latency_count);
    endfunction

    // ------------------------------------------------------------------
    // Time-walk correction

    // Correction of the stored hit at a place, and its doubt and drop
    function void walk_set(int g, int i);
      ref_walk_hit_t result;
      ref_walk_hit_t previous;
      bit doubt;
      bit config_sure;
      longint id;
      previous = store_walk[g][i];
      result = walk.compute(store[g][i], doubt);
      config_sure = result.certain;
      result.sent = previous.sent;
      if (doubt) result.certain = 1'b0;
      if (!result.certain && result.kind == KIND_PAIRED) begin
        channels[result.channel].add_soft(result.key - REF_WALK_REACH, result.key + 1);
        if (previous.certain || previous.key != result.key) walk.uncertain_hits++;
      end
      store_walk[g][i] = result;

      // a sure drop is counted once, and undone when a later copy changes the hit's table
      id = rbt_ref_walk_state::told_key(result.channel, result.key);
      walk.note_lookup(id, result, store[g][i].trail_key, config_sure, doubt);
      if (result.dropped && result.certain && !walk.drops.exists(id)) begin
        walk.drops[id] = '{channel: result.channel, key: result.key,
                           settled: store[g][i].trail_key + WALK_DROP_SETTLE,
                           cause_cycle: cycle - (tick - store[g][i].trail_key) / 2, marked: 1'b0};
        walk.drops_total[result.channel]++;
        note($sformatf("walk: channel %0d hit at key %0d dropped", result.channel, result.key));
      end else if (!(result.dropped && result.certain) && walk.drops.exists(id)) begin
        walk.drops.delete(id);
        walk.drops_total[result.channel]--;
      end
    endfunction

    // Leading edges of paired channels open now, for the walk swaps that wait on them
    function void walk_open_edges();
      foreach (walk.open_rise[g]) walk.open_rise[g] = FOREVER;
      foreach (channels[c]) begin
        if (channels[c].in_pulse && !channels[c].decided && channels[c].rise_cfg.mode == MODE_PAIRED &&
            channels[c].rise_tick < walk.open_rise[c/GROUP_CHANNELS])
          walk.open_rise[c/GROUP_CHANNELS] = channels[c].rise_tick;
      end
    endfunction

    function bit walk_dropped(int g, int i);
      return store_walk[g][i].dropped && store_walk[g][i].certain;
    endfunction

    // Recompute the hits of a group keyed from a tick on
    function void walk_refresh(int g, longint from_key);
      for (int i = store[g].size() - 1; i >= 0 && store[g][i].key >= from_key; i--) walk_set(g, i);
    endfunction

    // Copy of the walk configuration, split by key at T and folded as calibration folded
    function void walk_copy(bit reset_values, bit had_copy[NUM_GROUPS],
                            longint newest_copy[NUM_GROUPS], int doubts_before[NUM_GROUPS]);
      bit enables[GROUP_CHANNELS];
      bit folded;
      bit maybe_folded;
      bit still_waiting;
      longint key;
      longint from;
      if (reset_values) begin
        walk.reset_core(tick);
        return;
      end
      key = copy_from_bos ? walk.bos_key : tick;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        still_waiting = 1'b0;
        for (int i = 0; i < calib.copy_ticks[g].size(); i++) if (calib.copy_ticks[g][i] == newest_copy[g]) still_waiting = 1'b1;
        folded = had_copy[g] && !still_waiting && calib.copy_ticks[g].size() >= COPY_SLOTS;
        maybe_folded = calib.doubt_from[g].size() > doubts_before[g];
        for (int s = 0; s < GROUP_CHANNELS; s++)
          enables[s] = rbt_ref_regs::walk_bit(regs.chan_active[g*GROUP_CHANNELS+s]);
        from = key;
        if ((folded || maybe_folded) && walk.epochs[g].size() > 1) from = walk.epochs[g][$].from_tick;
        walk.copy(g, key, tick, copy_from_bos, regs.walk_shift_active, enables, folded, maybe_folded,
                  newest_copy[g]);
        walk_refresh(g, from < key ? from : key);
      end
    endfunction

    // A seen walk hit's raw key lies up to the reach after its corrected time
    function bit walk_soft(int channel, longint coarse);
      for (longint key = coarse; key <= coarse + REF_WALK_REACH; key++) if (soft_key(channel, key)) return 1'b1;
      return 1'b0;
    endfunction

    // The model's hits of a channel near a corrected time, for a failure message
    function string walk_near(int channel, longint coarse);
      string text;
      int g;
      g = channel / GROUP_CHANNELS;
      text = "";
      for (int i = 0; i < store[g].size(); i++) begin
        if (store[g][i].channel != channel || store[g][i].key < coarse - 2 * REF_WALK_REACH ||
            store[g][i].key > coarse + 2 * REF_WALK_REACH)
          continue;
        text = {text, $sformatf("; model hit raw key %0d fine %0d tot %0d walk %0d correction %0d corrected tick %0d fine %0d%s",
                                store[g][i].key, store[g][i].fine, store[g][i].tot,
                                store_walk[g][i].marked, store_walk[g][i].correction,
                                store_walk[g][i].corrected / WALK_FINE,
                                store_walk[g][i].corrected % WALK_FINE,
                                store_walk[g][i].dropped ? " dropped" : "")};
      end
      return text;
    endfunction

    // A hit dropped at a raw key in [start, end + reach) needs the group's loss bit
    function void walk_loss_check(int g, int number, rbt_ref_trigger trigger, header1_word_t header1,
                                  trailer_word_t trailer);
      if (trailer.loss_mask[g] || trailer.flags[DATA_EXPIRED] || trailer.flags[DATA_INCOMPLETE]) return;
      foreach (walk.drops[id]) begin
        if (walk.drops[id].channel / GROUP_CHANNELS != g) continue;
        if (walk.drops[id].key < trigger.start ||
            walk.drops[id].key >= trigger.start + trigger.window + REF_WALK_REACH)
          continue;
        fail($sformatf("event %0d: channel %0d hit at raw key %0d dropped for a walk table error, loss mask bit %0d clear",
                       number, walk.drops[id].channel, walk.drops[id].key, g));
        return;
      end
    endfunction

    // Drops whose counts and sticky bits must show by now
    function void walk_settle_drops();
      foreach (walk.drops[id]) begin
        if (walk.drops[id].marked || walk.drops[id].settled > tick) continue;
        walk.drops[id].marked = 1'b1;
        mark_sticky(STICKY_HIT_LOST, walk.drops[id].cause_cycle);
        mark_sticky(STICKY_ECC_UNCORRECTABLE, walk.drops[id].cause_cycle);
      end
    endfunction

    function void walk_prune_drops(longint floor);
      longint gone[$];
      foreach (walk.drops[id]) if (walk.drops[id].marked && walk.drops[id].key < floor - LATENCY_REACH) gone.push_back(id);
      foreach (gone[i]) walk.drops.delete(gone[i]);
    endfunction

    // Place of a stored hit by channel and raw key, or -1
    function int walk_find(int channel, longint key);
      int g;
      g = channel / GROUP_CHANNELS;
      for (int i = store[g].size() - 1; i >= 0; i--) begin
        if (store[g][i].key < key) break;
        if (store[g][i].key == key && store[g][i].channel == channel) return i;
      end
      return -1;
    endfunction

    // A test says a hit was dropped for a double-bit table error
    function void walk_tell_drop(int channel, longint key);
      int at;
      walk.told[rbt_ref_walk_state::told_key(channel, key)] = 1'b1;
      at = walk_find(channel, key);
      if (at >= 0) walk_set(channel / GROUP_CHANNELS, at);
      note($sformatf("walk: told of a drop on channel %0d at key %0d", channel, key));
    endfunction

    // A test made a double-bit error in a table entry now
    function void walk_break_entry(int channel, int bank, int segment);
      int g;
      int s;
      g = channel / GROUP_CHANNELS;
      s = channel % GROUP_CHANNELS;
      walk.broken_from[g][bank][s][segment] = tick;
      walk.broken_until[g][bank][s][segment] = FOREVER;
      walk.upset(g, bank, s, segment, 1'b1, tick);
      walk_refresh(g, tick - WALK_BREAK_BEFORE - LATENCY_REACH);
      note($sformatf("walk: entry %0d of channel %0d bank %0d broken", segment, channel, bank));
    endfunction

    // A test made a one-bit error in a table entry now
    function void walk_flip_entry(int channel, int bank, int segment);
      int g;
      g = channel / GROUP_CHANNELS;
      walk.upset(g, bank, channel % GROUP_CHANNELS, segment, 1'b0, tick);
      walk_refresh(g, tick - WALK_BREAK_BEFORE - LATENCY_REACH);
      note($sformatf("walk: one-bit error in entry %0d of channel %0d bank %0d", segment, channel, bank));
    endfunction

    // A test upset a RAM other than one entry of a walk table, so ECC counts of its own add
    // to those the model predicts
    function void other_ram_upset(string path);
      if (!ecc_open) note($sformatf("ECC counters bounded below from here: upset in %s", path));
      ecc_open = 1'b1;
    endfunction

    function bit walk_predict(int channel, longint key, output ref_walk_hit_t hit);
      int at;
      at = walk_find(channel, key);
      if (at < 0) return 1'b0;
      hit = store_walk[channel/GROUP_CHANNELS][at];
      return 1'b1;
    endfunction

    function void walk_hits(int channel, longint from_key, longint to_key, ref ref_walk_hit_t hits[$]);
      int g;
      g = channel / GROUP_CHANNELS;
      hits.delete();
      for (int i = 0; i < store[g].size(); i++)
      if (store[g][i].channel == channel && store[g][i].key >= from_key && store[g][i].key < to_key)
        hits.push_back(store_walk[g][i]);
    endfunction

    function bit walk_settled();
      walk_open_edges();
      foreach (walk.request[g]) begin
        if (walk.request[g]) return 1'b0;
        if (walk.pending_state(calib, g, tick) != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------
    // Results

    function void finish();
      resolve();
      foreach (channels[c])
      if (channels[c].in_pulse && !channels[c].decided)
        channels[c].open_soft(channels[c].rise_tick, tick);
      while (deferred.size() > 0) compare(deferred.pop_front());
    endfunction

    function void report();
      $display("checker: events checked %0d, hits checked %0d, mismatches %0d", events_checked,
               hits_checked, errors);
      $display("checker: events outstanding %0d, cut by reset %0d, lost %0d, dropped %0d",
               pending.size(), cut_events, lost_events, dropped_events);
      $display(
          "checker: hits missing %0d (loss mask %0d, truncated %0d, incomplete %0d, expired %0d), extra %0d, duplicated %0d, uncertain %0d",
          hits_missing, loss_mask_hits, data_flag_hits[DATA_TRUNCATED],
          data_flag_hits[DATA_INCOMPLETE], data_flag_hits[DATA_EXPIRED], hits_extra,
          hits_duplicated, hits_soft);
      $display(
          "checker: request flags lost %0d, number_jump %0d, time_invalid %0d, resync_error %0d, no_spill %0d",
          request_flag_events[FLAG_LOST], request_flag_events[FLAG_NUMBER_JUMP],
          request_flag_events[FLAG_TIME_INVALID], request_flag_events[FLAG_RESYNC],
          request_flag_events[FLAG_NO_SPILL]);
      $display(
          "checker: data flags truncated %0d, incomplete %0d, expired %0d, ecc_error %0d, status_mismatch %0d, fragment_error %0d, loss mask %0d",
          data_flag_events[DATA_TRUNCATED], data_flag_events[DATA_INCOMPLETE],
          data_flag_events[DATA_EXPIRED], data_flag_events[DATA_ECC],
          data_flag_events[DATA_STATUS], data_flag_events[DATA_FRAGMENT], loss_mask_events);
      if (latency_count > 0)
        $display(
            "checker: window close to first word: worst %0.1f ns, mean %0.1f ns over %0d events, %0d over 1 us",
            latency_worst,
            latency_sum / latency_count,
            latency_count,
            latency_over
        );
      $display("checker: events whose window was held at arrival %0d", held_checked);
      if (ring_start_events > 0)
        $display("checker: events whose window starts before the rings' first key after a reset %0d",
                 ring_start_events);
      if (handoff_runs > 0 || handoff_flagged > 0 || overrun_hits > 0)
        $display("checker: capture hand-off loss runs %0d, group windows flagged over a loss span %0d, clean group windows checked %0d, hits missing around a channel near the highest edge rate %0d",
                 handoff_runs, handoff_flagged, handoff_spared, overrun_hits);
      $display("checker: pulses glitch %0d, dead time %0d, unpaired %0d, orphan %0d",
               glitches.total, dead_drops.total, unpaired.total, orphans.total);
      $display("checker: packed events %0d, words sent %0d, unpacked %0d, failed %0d, lost events in the run before them %0d",
               pack_event_count, pack_sent_count, pack_unpacked_count, pack_failure_count,
               pack_joined_runs);
      if (pack_event_count > 0) begin
        $display("checker: packed words per event %0.2f, unpacked %0.2f",
                 real'(pack_sent_count) / pack_event_count,
                 real'(pack_unpacked_count) / pack_event_count);
        $display("checker: packed records LEADING %0d, TRAILING %0d, ORPHAN %0d, PAIRED short %0d, PAIRED full %0d, crossing a word %0d, ending on a word boundary %0d",
                 pack_shape_count[PACK_SHAPE_LEADING], pack_shape_count[PACK_SHAPE_TRAILING],
                 pack_shape_count[PACK_SHAPE_ORPHAN], pack_shape_count[PACK_SHAPE_PAIRED_SHORT],
                 pack_shape_count[PACK_SHAPE_PAIRED_FULL], pack_shape_count[PACK_SHAPE_CROSSING],
                 pack_shape_count[PACK_SHAPE_WORD_END]);
      end
      calib.report();
      walk.report();
      $display("checker: counter reads checked: ECC_CORRECTED %0d (%0d to one value, %0d from below only), ECC_UNCORRECTABLE %0d (%0d, %0d), CHAN_LOSSES %0d (%0d, %0d), CHAN_HITS %0d (%0d, %0d)",
               bound_reads[0], bound_exact[0], bound_below[0], bound_reads[1], bound_exact[1],
               bound_below[1], bound_reads[2], bound_exact[2], bound_below[2], bound_reads[3],
               bound_exact[3], bound_below[3]);
    endfunction

    // Restart the packed format counts
    function void pack_clear();
      pack_event_count    = 0;
      pack_sent_count     = 0;
      pack_unpacked_count = 0;
      pack_failure_count  = 0;
      pack_joined_runs    = 0;
      foreach (pack_shape_count[i]) pack_shape_count[i] = 0;
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
