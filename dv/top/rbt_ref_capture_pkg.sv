// Reference capture and pairing

// The model counts in int and longint and narrows to port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds the model's classes, which carry their own names
/* verilator lint_off DECLFILENAME */
// Class members are set and read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

package rbt_ref_capture_pkg;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam longint FOREVER = 64'h3fff_ffff_ffff_ffff;

  // Signed copies, so tick arithmetic never turns unsigned
  localparam longint BINS = TAPS;
  localparam longint BUCKET = BUCKET_TICKS;

  // Backlog of filter drops past which the design's counter may drop one. The design carries
  // seven; the model allows for a few core cycles of skew in when a drop is counted.
  localparam longint STORM_BACKLOG = 4;

  // Hit as the model holds it, keyed on the absolute tick of its key edge
  typedef struct {
    longint key;
    int     pos;
    int     channel;
    int     kind;
    int     fine;
    int     tot;
    longint trail_key;
    int     trail_pos;
  } ref_hit_t;

  // Decoded edge of an enabled channel, by the period that holds it
  typedef struct {
    longint period;
    bit     rising;
  } ref_edge_t;

  // Counter increments, stamped in core cycles
  class rbt_ref_tally;
    longint stamps[$];
    bit     maybe[$];
    longint cleared_at;
    longint total;

    function new();
      cleared_at = -FOREVER;
    endfunction

    function void add(longint stamp);
      stamps.push_back(stamp);
      maybe.push_back(1'b0);
      total++;
    endfunction

    // An increment the design may skip
    function void add_maybe(longint stamp);
      stamps.push_back(stamp);
      maybe.push_back(1'b1);
      total++;
    endfunction

    // Keep increments close to the clear, whose fate the clear leaves open
    function void clear(longint stamp, longint settle = 8);
      cleared_at = stamp;
      while (stamps.size() > 0 && stamps[0] <= stamp - settle) begin
        void'(stamps.pop_front());
        void'(maybe.pop_front());
      end
    endfunction

    // Increments surely counted, and every increment that may be
    function void bounds(longint now, longint settle, output longint low, output longint high);
      low  = 0;
      high = 0;
      foreach (stamps[i]) begin
        if (stamps[i] + settle <= now && stamps[i] > cleared_at + settle && !maybe[i]) low++;
        if (stamps[i] > cleared_at - settle && stamps[i] <= now) high++;
      end
    endfunction
  endclass

  // One channel: snapshot decode, pulse filters and edge mode
  class rbt_ref_channel;
    int channel;
    bit level;
    bit doubt;
    longint repairs;

    // pulse waiting for its falling edge
    bit in_pulse;
    bit decided;
    bit accepted;
    longint rise_tick;
    longint fall_rise_tick;
    longint edge_tick;
    int rise_pos;
    chan_cfg_reg_t rise_cfg;
    int rise_timeout;

    // dead time reference
    bit last_valid;
    longint last_rise;

    // keys whose outcome the model cannot know exactly
    bit soft_open;
    longint soft_from;
    longint soft_zone_end;
    longint soft_low[$];
    longint soft_high[$];

    // hits decided and not yet taken by the model, and the edges of the last snapshot
    ref_hit_t out[$];
    ref_edge_t edges[$];

    rbt_ref_tally glitches;
    rbt_ref_tally dead_drops;
    rbt_ref_tally unpaired;
    rbt_ref_tally orphans;
    longint hits_made;
    longint stamp;

    // drops waiting in the design's per-channel counter carry, as far as the model can tell
    longint drop_backlog;
    longint drop_cycle;

    function new(int index, rbt_ref_tally glitch_tally, rbt_ref_tally dead_tally,
                 rbt_ref_tally unpaired_tally, rbt_ref_tally orphan_tally);
      channel    = index;
      glitches   = glitch_tally;
      dead_drops = dead_tally;
      unpaired   = unpaired_tally;
      orphans    = orphan_tally;
      reset_fast();
    endfunction

    function void reset_fast();
      level      = 1'b0;
      doubt      = 1'b0;
      in_pulse   = 1'b0;
      decided    = 1'b0;
      accepted   = 1'b0;
      last_valid = 1'b0;
      drop_backlog = 0;
      edge_tick  = -FOREVER;
    endfunction

    // Mark keys from 'from' on as uncertain until a clean falling edge after zone_end
    function void open_soft(longint from, longint zone_end);
      if (soft_open) begin
        if (from < soft_from) soft_from = from;
        if (zone_end > soft_zone_end) soft_zone_end = zone_end;
      end else begin
        soft_open     = 1'b1;
        soft_from     = from;
        soft_zone_end = zone_end;
      end
    endfunction

    function void add_soft(longint low, longint high);
      soft_low.push_back(low);
      soft_high.push_back(high);
    endfunction

    function void end_zone(longint zone_end);
      if (soft_open && soft_zone_end == FOREVER) soft_zone_end = zone_end;
    endfunction

    function bit is_soft(longint key);
      if (soft_open && key >= soft_from) return 1'b1;
      foreach (soft_low[i]) begin
        if (key >= soft_low[i] && key < soft_high[i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit soft_since(longint tick);
      if (soft_open) return 1'b1;
      foreach (soft_high[i]) if (soft_high[i] > tick) return 1'b1;
      return 1'b0;
    endfunction

    function void prune_soft(longint floor);
      while (soft_high.size() > 0 && soft_high[0] < floor) begin
        void'(soft_low.pop_front());
        void'(soft_high.pop_front());
      end
    endfunction

    // Decode one snapshot of the period at absolute tick 'period'
    function void snapshot(longint period, snapshot_t taps, chan_cfg_reg_t cfg, int timeout);
      bit end_level;
      bit repaired;
      int count;
      int first;
      int last;
      bit saw_fall;

      // a doubtful level meets a snapshot that starts at the other level: edge at 0
      saw_fall = 1'b0;
      repaired = doubt && taps[0] != level && taps[1] != level;
      doubt    = taps[30] != taps[31];
      if (repaired) begin
        repairs++;
        level = !level;
        edge_in(level, period, 0, cfg, timeout);
        saw_fall = !level;
      end

      end_level = (taps[29] & taps[30]) | (taps[29] & taps[31]) | (taps[30] & taps[31]);
      if (end_level != level) begin
        count = 0;
        for (int i = 0; i < TAPS; i++) if (taps[i] == level) count++;
        level = end_level;
        edge_in(end_level, period, count, cfg, timeout);
        if (!end_level) saw_fall = 1'b1;
      end else begin
        first = -1;
        last  = -1;
        for (int i = 0; i < TAPS - 1; i++) begin
          if (taps[i] != level && taps[i+1] != level) begin
            if (first < 0) first = i;
            last = i + 1;
          end
        end
        if (first >= 0) begin
          // after a repair only one more edge is kept, so a pulse or gap is not
          if (!repaired) begin
            edge_in(!level, period, first, cfg, timeout);
            edge_in(level, period, last + 1, cfg, timeout);
            saw_fall = 1'b1;
          end
        end else if (taps[TAPS-1] != level) begin
          // a lone last tap is an edge in the last bin, leading away from the level
          level = taps[TAPS-1];
          edge_in(level, period, TAPS - 1, cfg, timeout);
          if (!level) saw_fall = 1'b1;
        end
      end

      // Close an uncertain span at the first falling edge past it. A pulse that rose past the
      // span is clean, otherwise dead time can still carry the doubt one bucket on. The rise
      // is that of the pulse the falling edge ended, not of one that starts after it in the
      // same snapshot. A pulse that rose before the span covered all of it and follows the
      // enable and mode of its rising edge, so the span held no edge and leaves no range.
      if (soft_open && saw_fall && period > soft_zone_end) begin
        if (fall_rise_tick >= soft_from) begin
          soft_low.push_back(soft_from);
          soft_high.push_back(fall_rise_tick > soft_zone_end ? fall_rise_tick : period + BUCKET);
        end
        soft_open = 1'b0;
      end
    endfunction

    function void edge_in(bit rising, longint tick, int pos, chan_cfg_reg_t cfg, int timeout);
      edge_tick = tick;
      if (cfg.enable) edges.push_back('{period: tick, rising: rising});
      if (rising) begin
        in_pulse     = 1'b1;
        decided      = 1'b0;
        accepted     = 1'b0;
        rise_tick    = tick;
        rise_pos     = pos;
        rise_cfg     = cfg;
        rise_timeout = timeout;

        // enable is taken at the rising edge, and a disabled pulse is dropped uncounted
        if (!cfg.enable || cfg.mode == MODE_OFF) decided = 1'b1;
        return;
      end

      fall_rise_tick = rise_tick;
      if (!in_pulse) return;
      in_pulse = 1'b0;
      if (decided) begin
        if (accepted && rise_cfg.mode == MODE_PAIRED) unpaired.add(stamp);
        return;
      end
      finish_pulse(tick, pos);
    endfunction

    // Filter a whole pulse whose falling edge is known
    function void finish_pulse(longint fall_tick, int fall_pos);
      longint width;
      longint span;

      width = (fall_tick * BINS + fall_pos) - (rise_tick * BINS + rise_pos);
      if (rise_cfg.glitch != 0 && width < longint'(rise_cfg.glitch)) begin
        count_drop(glitches);
        return;
      end
      if (!pass_dead_time()) return;

      case (rise_cfg.mode)
        MODE_LEADING:  emit(rise_tick, rise_pos, KIND_LEADING, 0);
        MODE_TRAILING: emit(fall_tick, fall_pos, KIND_TRAILING, 0);
        default: begin
          span = fall_tick - rise_tick;
          if (span <= rise_timeout) begin
            emit(rise_tick, rise_pos, KIND_PAIRED,
                 int'(span) * 512 + (fall_pos * 16 + 8) - (rise_pos * 16 + 8), fall_tick, fall_pos);
          end else begin
            emit(rise_tick, rise_pos, KIND_ORPHAN, 0);
            orphans.add(stamp);
            unpaired.add(stamp);
          end
        end
      endcase
    endfunction

    function bit pass_dead_time();
      longint gap;

      // elapsed ticks, so a pulse 128 ticks or more on passes even across a rollover
      if (last_valid) begin
        gap = rise_tick - last_rise;
        if (gap < longint'(rise_cfg.dead_time)) begin
          count_drop(dead_drops);
          return 1'b0;
        end
      end
      last_valid = 1'b1;
      last_rise  = rise_tick;
      return 1'b1;
    endfunction

    // Decide a pulse whose falling edge is still missing at tick 'settled'
    function void resolve(longint settled);
      longint min_width;
      bit wide;

      if (!in_pulse || decided) return;
      min_width = (settled + 1) * BINS - (rise_tick * BINS + rise_pos);
      wide      = rise_cfg.glitch == 0 || min_width >= longint'(rise_cfg.glitch);
      if (!wide) return;

      case (rise_cfg.mode)
        MODE_LEADING: begin
          decided = 1'b1;
          if (pass_dead_time()) begin
            accepted = 1'b1;
            emit(rise_tick, rise_pos, KIND_LEADING, 0);
          end
        end
        MODE_PAIRED: begin
          if (settled >= rise_tick + rise_timeout) begin
            decided = 1'b1;
            if (pass_dead_time()) begin
              accepted = 1'b1;
              emit(rise_tick, rise_pos, KIND_ORPHAN, 0);
              orphans.add(stamp);
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Count a filter drop; one in a storm may be lost by the design's counter
    function void count_drop(rbt_ref_tally tally);
      drop_backlog -= stamp - drop_cycle;
      if (drop_backlog < 0) drop_backlog = 0;
      drop_cycle = stamp;
      drop_backlog++;
      if (drop_backlog > STORM_BACKLOG) tally.add_maybe(stamp);
      else tally.add(stamp);
    endfunction

    function void emit(longint key, int pos, int kind, int tot, longint trail_key = -1,
                       int trail_pos = 0);
      ref_hit_t hit;
      hit.key     = key;
      hit.pos     = pos;
      hit.trail_key = trail_key < 0 ? key : trail_key;
      hit.trail_pos = trail_key < 0 ? pos : trail_pos;
      hit.channel = channel;
      hit.kind    = kind;
      hit.fine    = pos * 16 + 8;
      hit.tot     = tot;
      out.push_back(hit);
      hits_made++;
    endfunction
  endclass

  // Capture hand-off queue after a fast reset
  localparam int HANDOFF_REFUSE = 13;
  localparam int HANDOFF_TAKE = 2;
  localparam longint HANDOFF_ENTER = 8;
  localparam longint HANDOFF_REACH = 32;
  localparam int HANDOFF_RECENT = 3;

  // Span of keys, with the tick of C = 0 after its fast reset for the bucket numbers
  typedef struct {
    longint low;
    longint high;
    longint origin;
  } ref_span_t;

  function automatic longint bucket_of(longint key, longint origin);
    longint offset;
    offset = key - origin;
    return offset >= 0 ? offset / BUCKET : -((-offset + BUCKET - 1) / BUCKET);
  endfunction

  // Keys from 'start' for 'length' ticks touch a bucket of the span
  function automatic bit span_touched(ref_span_t span, longint start, longint length);
    if (length <= 0) return 1'b0;
    return bucket_of(start, span.origin) <= bucket_of(span.high, span.origin) &&
        bucket_of(start + length - 1, span.origin) >= bucket_of(span.low, span.origin);
  endfunction

  // One channel's hand-off queue, followed once for every core edge at which the core may
  // start to take hits. The edges of a snapshot enter HANDOFF_ENTER fast edges after it, and
  // the queue refuses them when it held HANDOFF_REFUSE or more edges two edges before that
  // (Resets). Runs that some start loses give the spans a missing hit may fall in. The start
  // that the reset rule names, when the queue's edges are known exactly, gives the span every
  // window touching it must flag.
  class rbt_ref_handoff;
    int        channel;
    longint    origin;
    longint    last_start;
    longint    stepped_to;
    bit        exact;
    longint    starts     [$];
    bit        sure       [$];
    int        fill       [$];
    bit        room       [$];
    bit        in_run     [$];
    int        runs       [$];
    longint    first_low  [$];
    longint    first_high [$];
    longint    recent     [$];
    longint    open_rise  [$];
    longint    lost_edges [$];
    longint    enter_tick [$];
    ref_edge_t entering   [$];
    ref_span_t fresh      [$];

    // Starts are core edges from 'first' to 'last'; 'sure_start' is the one the reset rule
    // names, or none when outside that range
    function new(int index, longint zero, longint first, longint last, longint sure_start,
                 longint now);
      channel    = index;
      origin     = zero;
      last_start = last;
      stepped_to = now;
      exact      = 1'b1;
      for (longint s = first; s <= last; s += 2) begin
        starts.push_back(s);
        sure.push_back(s == sure_start);
        fill.push_back(0);
        room.push_back(1'b1);
        in_run.push_back(1'b0);
        runs.push_back(0);
        first_low.push_back(0);
        first_high.push_back(0);
        for (int r = 0; r < HANDOFF_RECENT; r++) recent.push_back(-FOREVER);
        open_rise.push_back(FOREVER);
        lost_edges.push_back(0);
      end
    endfunction

    // Snapshot taken at 'tick': its edges keyed after C = 0 enter the queue later
    function void arrive(longint tick, ref_edge_t edges[$]);
      step(tick);
      foreach (edges[e]) begin
        if (edges[e].period <= origin) continue;
        enter_tick.push_back(tick + HANDOFF_ENTER);
        entering.push_back(edges[e]);
      end
    endfunction

    // Follow every start's queue edge by edge up to 'upto'
    function void step(longint upto);
      ref_edge_t edges[$];
      for (longint n = stepped_to + 1; n <= upto; n++) begin
        edges.delete();
        while (enter_tick.size() > 0 && enter_tick[0] <= n) begin
          void'(enter_tick.pop_front());
          edges.push_back(entering.pop_front());
        end
        foreach (starts[k]) edge_at(k, n, edges);
      end
      if (upto > stepped_to) stepped_to = upto;
    endfunction

    // One fast edge of one start: the core takes from the fill before the edge, and the
    // room flag comes from the fill one edge earlier
    function void edge_at(int k, longint n, ref_edge_t edges[$]);
      int taken;
      bit fits;
      ref_span_t span;
      longint low;

      taken = 0;
      if (n >= starts[k] && (n - starts[k]) % 2 == 0)
        taken = fill[k] < HANDOFF_TAKE ? fill[k] : HANDOFF_TAKE;
      fits    = room[k];
      room[k] = fill[k] < HANDOFF_REFUSE;
      fill[k] -= taken;
      if (edges.size() == 0) return;

      // refused whole; the hits delivered with the last edge and an open leading edge go
      // with the run
      if (!fits) begin
        lost_edges[k] += edges.size();
        if (in_run[k]) return;
        in_run[k] = 1'b1;
        runs[k]++;
        low = open_rise[k];
        for (int r = 0; r < HANDOFF_RECENT; r++)
          if (recent[k*HANDOFF_RECENT+r] > -FOREVER && recent[k*HANDOFF_RECENT+r] < low)
            low = recent[k*HANDOFF_RECENT+r];
        span.low    = low;
        span.high   = recent[k*HANDOFF_RECENT+HANDOFF_RECENT-1] + HANDOFF_REACH;
        span.origin = origin;
        if (runs[k] == 1) begin
          first_low[k]  = span.low;
          first_high[k] = span.high;
        end
        fresh.push_back(span);
        return;
      end

      // queued
      in_run[k] = 1'b0;
      fill[k] += edges.size();
      foreach (edges[e]) begin
        for (int r = 0; r < HANDOFF_RECENT - 1; r++)
          recent[k*HANDOFF_RECENT+r] = recent[k*HANDOFF_RECENT+r+1];
        recent[k*HANDOFF_RECENT+HANDOFF_RECENT-1] = edges[e].period;
        if (edges[e].rising) open_rise[k] = edges[e].period;
        else open_rise[k] = FOREVER;
      end
    endfunction

    // Every start has begun and every queue is empty
    function bit finished(longint tick);
      step(tick);
      if (tick <= last_start + 2 || enter_tick.size() > 0) return 1'b0;
      foreach (starts[k]) if (fill[k] != 0) return 1'b0;
      return 1'b1;
    endfunction

    // Span that the named start loses with its first run, or low > high when none or when
    // the queue's edges are not known exactly
    function ref_span_t required();
      ref_span_t span;
      span.low    = FOREVER;
      span.high   = -FOREVER;
      span.origin = origin;
      if (!exact) return span;
      foreach (starts[k]) begin
        if (sure[k] && runs[k] > 0) begin
          span.low  = first_low[k];
          span.high = first_high[k];
        end
      end
      return span;
    endfunction

    // Counts of QUEUE_LOSSES and CHAN_LOSSES: one per run of the named start, at most the
    // edges a core cycle delivers per run of any start
    function void counts(output longint low, output longint high, output longint lost_most);
      low       = 0;
      high      = 0;
      lost_most = 0;
      foreach (starts[k]) begin
        if (exact && sure[k]) low = runs[k];
        if (HANDOFF_TAKE * runs[k] > high) high = HANDOFF_TAKE * runs[k];
        if (lost_edges[k] > lost_most) lost_most = lost_edges[k];
      end
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
