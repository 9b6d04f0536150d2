// Reference calibration

// The model counts in int and longint and narrows to port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds the model's classes, which carry their own names
/* verilator lint_off DECLFILENAME */
// Class members are set and read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

package rbt_ref_calib_pkg;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;
  import rbt_ref_capture_pkg::*;

  localparam int CODES = TAPS;
  localparam int CENTER_MAX = (1 << FINE_W) - 1;
  localparam int FINE_PER_TICK = TAPS * 16;
  localparam longint NEVER = 64'h3fff_ffff_ffff_ffff;

  // Ticks from the model's last counted edge until the design has surely counted it,
  // written the 32 centers and set CALIB_DONE
  localparam longint ENGINE_SETTLE = 2048;
  // Ticks after a begin-of-spill until the swap has reached every hit of the group
  localparam longint SWAP_SETTLE = 1100 + 64;
  // Ticks a register write needs to show in the calibration status words
  localparam longint STATE_SETTLE = 32;
  // Ticks a configuration copy waits in its group, at least and at most
  localparam longint COPY_WAIT_MIN = 32;
  localparam longint COPY_WAIT_MAX = 1100;
  localparam int COPY_SLOTS = 4;
  // Ticks until a swap's cleared CALIB_DONE bits show in a read
  localparam longint DONE_CLEAR_SETTLE = 4;
  // Ticks a hit passes through the lookup at least, one core cycle
  localparam longint LOOKUP_TICKS = 2;
  // Hits held this many ticks or more before they leave capture are kept as holds
  localparam longint HOLD_RECORD = 64;
  localparam longint HOLD_REACH = 8192;

  // Bin center in 1/16 bin, integer form with a shift
  function automatic int center_integer(longint below, longint count, int log2_hits);
    longint value;
    value = ((2 * below + count) * 256 + (longint'(1) << (log2_hits - 1))) >>> log2_hits;
    return value > CENTER_MAX ? CENTER_MAX : int'(value);
  endfunction

  // Bin center in real arithmetic, rounded half up; exact in double for every N
  function automatic int center_real(longint below, longint count, int log2_hits);
    real in_bins;
    real fine;
    in_bins = (real'(below) + 0.5 * real'(count)) * real'(TAPS) / real'(longint'(1) << log2_hits);
    fine = $floor(in_bins * 16.0 + 0.5);
    return fine > real'(CENTER_MAX) ? CENTER_MAX : int'(fine);
  endfunction

  // Tables in force for a group's hits from one key on
  class rbt_calib_epoch;
    longint from_tick;
    bit     certain;
    bit     valid [GROUP_CHANNELS];
    bit     known [GROUP_CHANNELS];
    int     fine  [GROUP_CHANNELS][CODES];
  endclass

  class rbt_ref_calib;

    // histograms
    bit     running      [NUM_CHANNELS];
    bit     done         [NUM_CHANNELS];
    bit     exact        [NUM_CHANNELS];
    int     log2_hits    [NUM_CHANNELS];
    longint start_tick   [NUM_CHANNELS];
    longint total        [NUM_CHANNELS];
    longint counts       [NUM_CHANNELS][CODES];
    longint unsure_until [NUM_CHANNELS];
    int     run_bank     [NUM_CHANNELS];

    // banks
    int     tables       [NUM_GROUPS][CALIB_BANKS][GROUP_CHANNELS][CODES];
    bit     table_known  [NUM_GROUPS][CALIB_BANKS][GROUP_CHANNELS];
    longint table_ready  [NUM_GROUPS][CALIB_BANKS][GROUP_CHANNELS];
    logic   [31:0] loaded[NUM_GROUPS][CALIB_BANKS][GROUP_CHANNELS];
    int     active_bank  [NUM_GROUPS];
    bit     group_certain[NUM_GROUPS];
    longint swap_tick    [NUM_GROUPS];
    longint bank_unsure_until[NUM_GROUPS];
    rbt_calib_epoch epochs[NUM_GROUPS][$];

    // active CALIB_ENABLE by key in each group, and as the register reads
    longint enable_from  [NUM_GROUPS][$];
    bit     enable_value [NUM_GROUPS][$];
    bit     enable_active;

    // copies that may still wait, folds, and the keys a possible fold leaves in doubt
    longint copy_ticks   [NUM_GROUPS][$];
    longint folds_sure;
    longint folds_maybe;
    longint doubt_from   [NUM_GROUPS][$];
    longint doubt_to     [NUM_GROUPS][$];
    longint refold_from;
    longint refold_to;
    bit     fold_marked;

    // leading edges that held a group's stream, the keys behind them, and the edges open now
    longint hold_key     [NUM_GROUPS][$];
    longint hold_release [NUM_GROUPS][$];
    longint key_log      [NUM_GROUPS][$];
    longint open_rise    [NUM_GROUPS];
    longint open_end     [NUM_GROUPS];

    // swaps and folds by tick, for the counters
    longint swap_log     [$];
    longint fold_log     [$];
    bit     fold_log_sure[$];
    longint cleared_until[NUM_GROUPS];

    // registers
    bit     enable_shadow;
    int     hits_shadow;
    logic   [13:0] window_address;
    longint bos_tick;
    bit     shadow_written;

    // results
    int     errors;
    int     errors_taken;
    longint swaps;
    longint centers_checked;
    longint hits_calibrated;
    longint hits_uncertain;
    longint reads_checked;
    longint loads;

    function new();
      errors = 0;
      errors_taken = 0;
      swaps = 0;
      folds_sure = 0;
      folds_maybe = 0;
      fold_marked = 1'b0;
      refold_from = 0;
      refold_to = 0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        open_rise[g] = NEVER;
        open_end[g] = -NEVER;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int b = 0; b < CALIB_BANKS; b++) begin
          for (int s = 0; s < GROUP_CHANNELS; s++) begin
            table_known[g][b][s] = 1'b0;
            table_ready[g][b][s] = 0;
            loaded[g][b][s] = '0;
          end
        end
      end
      reset_core(0);
    endfunction

    function void fail(string text);
      errors++;
      $error("checker: calibration: %s", text);
    endfunction

    // Errors not yet passed to the model's count
    function int take_errors();
      int fresh;
      fresh = errors - errors_taken;
      errors_taken = errors;
      return fresh;
    endfunction

    // ------------------------------------------------------------------
    // Resets and configuration

    function void reset_core(longint now);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        running[c] = 1'b0;
        done[c] = 1'b0;
        exact[c] = 1'b0;
        total[c] = 0;
        log2_hits[c] = CALIB_HITS_RESET;
        unsure_until[c] = now + STATE_SETTLE;
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        active_bank[g] = 0;
        group_certain[g] = 1'b1;
        swap_tick[g] = -NEVER;
        cleared_until[g] = -NEVER;
        bank_unsure_until[g] = now + STATE_SETTLE;
        epochs[g].delete();
        add_epoch(g, now, 1'b1, 1'b1);
        enable_from[g].delete();
        enable_value[g].delete();
        enable_from[g].push_back(-NEVER);
        enable_value[g].push_back(1'b0);
        copy_ticks[g].delete();
        doubt_from[g].delete();
        doubt_to[g].delete();
        hold_key[g].delete();
        hold_release[g].delete();
        key_log[g].delete();
      end
      enable_active = 1'b0;
      enable_shadow = 1'b0;
      hits_shadow = CALIB_HITS_RESET;
      window_address = '0;
      bos_tick = -NEVER;
    endfunction

    // Histograms in progress stop, as an abort does, and every waiting copy applies
    function void reset_fast(longint now);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (running[c]) stop(c, now);
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        copy_ticks[g].delete();
        hold_key[g].delete();
        hold_release[g].delete();
      end
    endfunction

    // Hits of the group keyed from one tick up to another
    function longint keys_between(int g, longint from, longint to);
      longint count;
      count = 0;
      for (int i = 0; i < key_log[g].size(); i++) if (key_log[g][i] >= from && key_log[g][i] < to) count++;
      return count;
    endfunction

    // A copy surely waits while a leading edge keyed before it is open, and after a hold
    // while the hits keyed between pass the lookup one a core cycle
    function bit copy_surely_waits(int g, longint key, longint now);
      if (now < key + COPY_WAIT_MIN) return 1'b1;
      if (open_rise[g] < key && now < open_end[g]) return 1'b1;
      for (int i = 0; i < hold_key[g].size(); i++) begin
        if (hold_key[g][i] < key &&
            now < hold_release[g][i] + LOOKUP_TICKS * (keys_between(g, hold_key[g][i], key) - 1))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // The longest a copy can wait; an edge open behind it keeps it waiting
    function longint copy_latest(int g, longint key);
      longint latest;
      latest = key + COPY_WAIT_MAX;
      if (open_rise[g] < key) return NEVER;
      for (int i = 0; i < hold_key[g].size(); i++) begin
        if (hold_key[g][i] < key && hold_release[g][i] + COPY_WAIT_MAX +
            2 * LOOKUP_TICKS * keys_between(g, hold_key[g][i], key) > latest)
          latest = hold_release[g][i] + COPY_WAIT_MAX + 2 * LOOKUP_TICKS * keys_between(g, hold_key[g][i], key);
      end
      return latest;
    endfunction

    // Shadow copy at begin-of-spill or APPLY; a core reset sends reset_values
    function void copy(bit reset_values, longint now);
      int surely_waiting;
      longint newest;
      fold_marked = 1'b0;
      if (reset_values) begin
        reset_core(now);
        return;
      end

      // In each group, a fifth copy while four wait folds into the newest one, which then
      // takes effect here. Copies past their longest wait are gone.
      refold_from = now;
      refold_to = now;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int i = copy_ticks[g].size() - 1; i >= 0; i--)
          if (copy_latest(g, copy_ticks[g][i]) <= now) copy_ticks[g].delete(i);
        if (copy_ticks[g].size() >= COPY_SLOTS) begin
          surely_waiting = 0;
          for (int i = 0; i < copy_ticks[g].size(); i++) surely_waiting += copy_surely_waits(g, copy_ticks[g][i], now);
          newest = copy_ticks[g][$];
          if (newest < refold_from) refold_from = newest;
          fold_log.push_back(now);
          fold_log_sure.push_back(surely_waiting >= COPY_SLOTS);
          if (surely_waiting >= COPY_SLOTS) begin
            folds_sure++;
            fold_marked = 1'b1;
            if (enable_from[g].size() > 1 && enable_from[g][$] == newest) enable_from[g][$] = now;
            void'(copy_ticks[g].pop_back());
          end else begin
            folds_maybe++;
            doubt_from[g].push_back(newest);
            doubt_to[g].push_back(now);
          end
          if (group_certain[g] && (swap_tick[g] > now - COPY_WAIT_MAX || swap_tick[g] + 4 >= copy_ticks[g][0]))
            set_unsure(g, now);
        end
        copy_ticks[g].push_back(now);
        if (enable_shadow != enable_value[g][$]) begin
          enable_from[g].push_back(now);
          enable_value[g].push_back(enable_shadow);
        end
      end
      enable_active = enable_shadow;
    endfunction

    function bit enable_at(int g, longint key);
      for (int i = enable_value[g].size() - 1; i >= 0; i--) begin
        if (key >= enable_from[g][i]) return enable_value[g][i];
      end
      return 1'b0;
    endfunction

    function rbt_calib_epoch epoch_at(int g, longint key);
      for (int i = epochs[g].size() - 1; i >= 0; i--) begin
        if (key >= epochs[g][i].from_tick) return epochs[g][i];
      end
      return epochs[g][0];
    endfunction

    // Open an epoch from a key on, a copy of the active bank
    function void add_epoch(int g, longint from, bit certain, bit fresh);
      rbt_calib_epoch epoch;
      epoch = new();
      epoch.from_tick = from;
      epoch.certain = certain;
      for (int s = 0; s < GROUP_CHANNELS; s++) begin
        epoch.valid[s] = 1'b0;
        epoch.known[s] = table_known[g][active_bank[g]][s];
        for (int i = 0; i < CODES; i++) epoch.fine[s][i] = tables[g][active_bank[g]][s][i];
      end
      if (!fresh && epochs[g].size() > 0) epoch.valid = epochs[g][$].valid;
      epochs[g].push_back(epoch);
    endfunction

    // ------------------------------------------------------------------
    // Histograms and centers

    function void start(int c, longint now);
      running[c] = 1'b1;
      done[c] = 1'b0;
      exact[c] = 1'b1;
      total[c] = 0;
      log2_hits[c] = hits_shadow;
      start_tick[c] = now;
      for (int i = 0; i < CODES; i++) counts[c][i] = 0;
      unsure_until[c] = now + STATE_SETTLE;

      // the start is taken ahead of a begin-of-spill in the same cycle, which the model
      // has already decided, so that swap can no longer be predicted
      if (now == bos_tick && group_certain[c/GROUP_CHANNELS]) set_unsure(c / GROUP_CHANNELS, now);
    endfunction

    // Abort, or a fast reset; counts still in flight may or may not land
    function void stop(int c, longint now);
      running[c] = 1'b0;
      exact[c] = 1'b0;
      unsure_until[c] = now + ENGINE_SETTLE;
    endfunction

    function void count_edge(int c, int pos, longint now);
      if (total[c] >= (longint'(1) << log2_hits[c])) return;
      counts[c][pos]++;
      total[c]++;
      if (total[c] == (longint'(1) << log2_hits[c])) finish(c, now);
    endfunction

    // Centers into the inactive bank, done once the design has surely caught up
    function void finish(int c, longint now);
      int g;
      int s;
      int bank;
      longint below;
      int by_integer;
      int by_real;
      g = c / GROUP_CHANNELS;
      s = c % GROUP_CHANNELS;
      bank = 1 - active_bank[g];
      below = 0;
      for (int i = 0; i < CODES; i++) begin
        by_integer = center_integer(below, counts[c][i], log2_hits[c]);
        by_real = center_real(below, counts[c][i], log2_hits[c]);
        if (by_integer != by_real)
          fail($sformatf("channel %0d bin %0d: integer center %0d, real center %0d", c, i,
                         by_integer, by_real));
        tables[g][bank][s][i] = by_real;
        below += counts[c][i];
        centers_checked++;
      end
      table_known[g][bank][s] = exact[c];
      table_ready[g][bank][s] = now + ENGINE_SETTLE;
      loaded[g][bank][s] = '0;
      run_bank[c] = bank;
      running[c] = 1'b0;
      done[c] = 1'b1;
      unsure_until[c] = now + ENGINE_SETTLE;
      if (!group_certain[g]) unsure_until[c] = NEVER;
    endfunction

    // Fine value of an edge by the tables in force at the hit's key
    function int fine_of(int c, longint key, int pos, ref bit certain);
      rbt_calib_epoch epoch;
      int s;
      s = c % GROUP_CHANNELS;
      for (int i = 0; i < doubt_from[c/GROUP_CHANNELS].size(); i++)
        if (key >= doubt_from[c/GROUP_CHANNELS][i] && key < doubt_to[c/GROUP_CHANNELS][i]) certain = 1'b0;
      if (!enable_at(c / GROUP_CHANNELS, key)) return pos * 16 + 8;
      epoch = epoch_at(c / GROUP_CHANNELS, key);
      if (!epoch.certain || (epoch.valid[s] && !epoch.known[s])) begin
        certain = 1'b0;
        return pos * 16 + 8;
      end
      if (!epoch.valid[s]) return pos * 16 + 8;
      hits_calibrated++;
      return epoch.fine[s][pos];
    endfunction

    // Count a hit's edges and give it its fine value and ToT; false when the model cannot tell.
    // Freed is the earliest tick at which the design can have let the hit go.
    function bit take(ref ref_hit_t hit, input longint now, input longint freed);
      int c;
      int g;
      c = hit.channel;
      g = c / GROUP_CHANNELS;
      while (key_log[g].size() > 0 && key_log[g][0] < now - HOLD_REACH) void'(key_log[g].pop_front());
      key_log[g].push_back(hit.key);
      while (hold_release[g].size() > 0 && hold_release[g][0] < now - HOLD_REACH) begin
        void'(hold_key[g].pop_front());
        void'(hold_release[g].pop_front());
      end
      if (freed - hit.key >= HOLD_RECORD) begin
        hold_key[g].push_back(hit.key);
        hold_release[g].push_back(freed);
      end
      if (running[c] && hit.key >= start_tick[c]) begin
        count_edge(c, hit.pos, now);
        if (hit.kind == KIND_PAIRED && running[c]) count_edge(c, hit.trail_pos, now);
      end
      return refine(hit);
    endfunction

    // Fine value and ToT by the configuration in force at the hit's key
    function bit refine(ref ref_hit_t hit);
      bit certain;
      int trail_fine;
      int c;
      c = hit.channel;
      certain = 1'b1;
      hit.fine = fine_of(c, hit.key, hit.pos, certain);
      if (hit.kind == KIND_PAIRED) begin
        trail_fine = fine_of(c, hit.key, hit.trail_pos, certain);
        hit.tot = int'((hit.trail_key - hit.key) * FINE_PER_TICK) + trail_fine - hit.fine;
        if (hit.tot < 0) hit.tot = 0;
      end
      if (!certain) hits_uncertain++;
      return certain;
    endfunction

    // ------------------------------------------------------------------
    // Bank swap at begin-of-spill, split by key at T

    function void set_unsure(int g, longint now);
      group_certain[g] = 1'b0;
      add_epoch(g, now, 1'b0, 1'b0);
      for (int s = 0; s < GROUP_CHANNELS; s++) unsure_until[g*GROUP_CHANNELS+s] = NEVER;
      bank_unsure_until[g] = NEVER;
    endfunction

    function void begin_spill(longint now, chan_cfg_reg_t chan_before[NUM_CHANNELS]);
      bit any_done;
      bit all_done;
      bit unsure;
      int c;
      bos_tick = now;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (!group_certain[g]) continue;

        // one that comes while the group's swap is still in progress keeps the banks
        if (now < swap_tick[g] + COPY_WAIT_MIN) continue;
        any_done = 1'b0;
        all_done = 1'b1;
        unsure = 1'b0;
        for (int s = 0; s < GROUP_CHANNELS; s++) begin
          c = g * GROUP_CHANNELS + s;

          // the swap cleared CALIB_DONE at the edge that took it, only reads lag
          if (now < unsure_until[c] && unsure_until[c] != cleared_until[g]) unsure = 1'b1;
          if (done[c]) any_done = 1'b1;
          if (chan_before[c].enable && !done[c]) all_done = 1'b0;
        end
        if (unsure) begin
          set_unsure(g, now);
          continue;
        end
        if (!(any_done && all_done)) continue;

        active_bank[g] = 1 - active_bank[g];
        add_epoch(g, now, 1'b1, 1'b1);
        for (int s = 0; s < GROUP_CHANNELS; s++) begin
          c = g * GROUP_CHANNELS + s;
          epochs[g][$].valid[s] = done[c];
          done[c] = 1'b0;
          unsure_until[c] = now + DONE_CLEAR_SETTLE;
        end
        swap_tick[g] = now;
        cleared_until[g] = now + DONE_CLEAR_SETTLE;
        bank_unsure_until[g] = now + SWAP_SETTLE;
        swap_log.push_back(now);
        swaps++;
      end
    endfunction

    // ------------------------------------------------------------------
    // APB

    static function bit owns(logic [11:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      if (addr == ADDR_CALIB_ENABLE || addr == ADDR_CALIB_ENABLE + ACTIVE_OFFSET) return 1'b1;
      return addr >= ADDR_CALIB_HITS && addr <= ADDR_CALIB_DATA;
    endfunction

    static function apb_data_t merge(apb_data_t old, apb_data_t data, logic [3:0] strobe);
      apb_data_t merged;
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
      return merged;
    endfunction

    // One completed access; the model has checked the address owns() claims
    function void apb(logic write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                      logic [31:0] rdata, logic slverr, longint now);
      apb_data_t merged;
      apb_data_t expected;
      apb_data_t mask;
      bit expect_error;
      bit either;
      int word;

      shadow_written = 1'b0;
      either = 1'b0;
      expect_error = 1'b0;
      expected = '0;
      mask = '1;
      word = (addr >> 2) & 3;

      // a refused write changes nothing
      if (write) begin
        if (addr == ADDR_CALIB_ENABLE) begin
          merged = merge(apb_data_t'(enable_shadow), wdata, strobe);
          either = merged[31:1] != 0;
          if (!slverr) begin
            enable_shadow = merged[0];
            shadow_written = 1'b1;
          end
        end else if (addr == ADDR_CALIB_HITS) begin
          merged = merge(apb_data_t'(hits_shadow), wdata, strobe);
          either = merged[31:CALIB_LOG2_W] != 0;
          merged &= (1 << CALIB_LOG2_W) - 1;
          expect_error = merged < CALIB_LOG2_MIN || merged > CALIB_LOG2_MAX;
          if (!slverr && !expect_error) hits_shadow = merged;
        end else if (addr >= ADDR_CALIB_START && addr < ADDR_CALIB_ABORT) begin
          merged = merge('0, wdata, strobe);
          if (!slverr) for (int i = 0; i < 32; i++) if (merged[i]) start(32 * word + i, now);
        end else if (addr >= ADDR_CALIB_ABORT && addr < ADDR_CALIB_RUNNING) begin
          merged = merge('0, wdata, strobe);
          if (!slverr) for (int i = 0; i < 32; i++) if (merged[i]) stop(32 * word + i, now);
        end else if (addr == ADDR_CALIB_ADDR) begin
          merged = merge(apb_data_t'(window_address), wdata, strobe);
          if (!slverr) window_address = merged[13:0];
        end else if (addr == ADDR_CALIB_DATA) begin
          load(wdata, strobe, slverr, now, expect_error, either);
        end else begin
          expect_error = 1'b1;
        end
        if (!either && slverr != expect_error)
          fail($sformatf("APB write 0x%03h data 0x%08h: pslverr expected %0d, seen %0d", addr,
                         wdata, expect_error, slverr));
        return;
      end

      // reads
      if (slverr) begin
        fail($sformatf("APB read 0x%03h refused", addr));
        return;
      end
      if (addr == ADDR_CALIB_ENABLE) expected = apb_data_t'(enable_shadow);
      else if (addr == ADDR_CALIB_ENABLE + ACTIVE_OFFSET) expected = apb_data_t'(enable_active);
      else if (addr == ADDR_CALIB_HITS) expected = apb_data_t'(hits_shadow);
      else if (addr < ADDR_CALIB_RUNNING) expected = '0;
      else if (addr < ADDR_CALIB_BANK) status_word(addr, now, expected, mask, rdata);
      else if (addr == ADDR_CALIB_BANK) bank_word(now, expected, mask);
      else if (addr == ADDR_CALIB_ADDR) expected = apb_data_t'(window_address);
      else window_read(now, expected, mask);
      reads_checked++;
      if ((rdata & mask) != (expected & mask))
        fail($sformatf("APB read 0x%03h: expected 0x%08h under mask 0x%08h, seen 0x%08h", addr,
                       expected, mask, rdata));
    endfunction

    // RUNNING, DONE or SKIPPED word; a set SKIPPED bit tells the model its counts are off
    function void status_word(logic [11:0] addr, longint now, output apb_data_t value,
                              output apb_data_t mask, input apb_data_t seen);
      int word;
      int c;
      word = (addr >> 2) & 3;
      value = '0;
      mask = '0;
      for (int i = 0; i < 32; i++) begin
        c = 32 * word + i;
        if (addr < ADDR_CALIB_DONE) begin
          value[i] = running[c];
          mask[i] = now >= unsure_until[c];
        end else if (addr < ADDR_CALIB_SKIPPED) begin
          value[i] = done[c];
          mask[i] = now >= unsure_until[c];
        end else if (seen[i] && exact[c]) begin
          exact[c] = 1'b0;
          unsure_until[c] = NEVER;
          if (!running[c]) table_known[c/GROUP_CHANNELS][run_bank[c]][c%GROUP_CHANNELS] = 1'b0;
        end
      end
    endfunction

    function void bank_word(longint now, output apb_data_t value, output apb_data_t mask);
      bit any_valid;
      value = '0;
      mask = '1;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        any_valid = 1'b0;
        for (int s = 0; s < GROUP_CHANNELS; s++) any_valid |= epochs[g][$].valid[s];
        value[g] = active_bank[g];
        value[16+g] = any_valid;
        if (now < bank_unsure_until[g]) begin
          mask[g] = 1'b0;
          mask[8+g] = 1'b0;
          mask[16+g] = 1'b0;
        end
      end
    endfunction

    // Selected histogram bin or table entry, then the address moves on
    function void window_read(longint now, output apb_data_t value, output apb_data_t mask);
      int bin;
      int c;
      int g;
      int s;
      int bank;
      bin = window_address[4:0];
      c = window_address[11:5];
      g = c / GROUP_CHANNELS;
      s = c % GROUP_CHANNELS;
      bank = window_address[12];
      value = '0;
      if (window_address[13]) begin
        mask = '1 << CALIB_COUNT_W;
        if (exact[c] && !running[c] && now >= unsure_until[c]) begin
          value = apb_data_t'(counts[c][bin]);
          mask = '1;
        end
      end else begin
        mask = '1 << FINE_W;
        if ((table_known[g][bank][s] || loaded[g][bank][s][bin]) && now >= table_ready[g][bank][s]) begin
          value = apb_data_t'(tables[g][bank][s][bin]);
          mask = '1;
        end
      end
      window_address[11:0] = window_address[11:0] + 1;
    endfunction

    // Table load into the inactive bank; entry 31 marks the channel done
    function void load(logic [31:0] wdata, logic [3:0] strobe, logic slverr, longint now,
                       output bit expect_error, output bit either);
      int bin;
      int c;
      int g;
      int s;
      int bank;
      bin = window_address[4:0];
      c = window_address[11:5];
      g = c / GROUP_CHANNELS;
      s = c % GROUP_CHANNELS;
      bank = window_address[12];
      expect_error = window_address[13] || bank == active_bank[g];
      either = !window_address[13] && (!group_certain[g] || now < swap_tick[g] + SWAP_SETTLE);
      if (slverr) return;
      if (expect_error && !either) return;
      if (strobe[0]) tables[g][bank][s][bin][7:0] = wdata[7:0];
      if (strobe[1]) tables[g][bank][s][bin][8] = wdata[8];
      loaded[g][bank][s][bin] = 1'b1;
      table_ready[g][bank][s] = now + STATE_SETTLE;
      loads++;
      if (bin == CODES - 1) begin
        if (loaded[g][bank][s] == '1) table_known[g][bank][s] = 1'b1;
        done[c] = 1'b1;
        unsure_until[c] = now + STATE_SETTLE;
        if (!group_certain[g]) unsure_until[c] = NEVER;
      end
      window_address[11:0] = window_address[11:0] + 1;
    endfunction

    // ------------------------------------------------------------------
    // Counters

    // Bounds of CALIB_SWAPS since a clear; false when a group's swaps cannot be told
    function bit swap_bounds(longint cleared, longint now, output longint low, output longint high);
      low = 0;
      high = 0;
      foreach (group_certain[g]) if (!group_certain[g]) return 1'b0;
      foreach (swap_log[i]) begin
        if (swap_log[i] > cleared + STATE_SETTLE && swap_log[i] <= now - SWAP_SETTLE) low++;
        if (swap_log[i] >= cleared - STATE_SETTLE) high++;
      end
      return 1'b1;
    endfunction

    function void fold_bounds(longint cleared, longint now, output longint low, output longint high);
      low = 0;
      high = 0;
      foreach (fold_log[i]) begin
        if (fold_log_sure[i] && fold_log[i] > cleared + STATE_SETTLE && fold_log[i] <= now - STATE_SETTLE)
          low++;
        if (fold_log[i] >= cleared - STATE_SETTLE) high++;
      end
    endfunction

    // ------------------------------------------------------------------
    // Results

    function void report();
      $display("checker: calibration: %0d swaps, %0d centers computed, %0d hits calibrated, %0d uncertain, %0d window reads and status reads checked, %0d entries loaded",
               swaps, centers_checked, hits_calibrated, hits_uncertain, reads_checked, loads);
      if (folds_sure + folds_maybe > 0)
        $display("checker: calibration: %0d configuration copies folded, %0d more may have",
                 folds_sure, folds_maybe);
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
