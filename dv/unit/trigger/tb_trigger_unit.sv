// Trigger unit testbench

`timescale 1ps / 1ps

module tb_trigger_unit;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned Consumers = NUM_GROUPS + 1;
  localparam int unsigned Depth = TRIG_FIFO_DEPTH;
  localparam int unsigned WatchdogCycles = 400_000;

  // A message sampled at edge k is decided at edge k + 3, the unit's pipeline latency.
  localparam int unsigned DecideDelay = 3;

  // A consumer's entry reaches its head register within this many cycles of being written
  // or of the previous pop, counting a burst of writes that keeps the RAM port busy.
  localparam int unsigned MaxWait = 3 * Depth;
  // edges after which the age-out export shows an engine's read position
  localparam int unsigned ExportLag = 3;

  // The sweep visits every entry within Depth cycles, plus its own pipeline.
  localparam int unsigned SweepLagTicks = 2 * (Depth + 4);

  // An export start older than this is moved up to now minus it, the expiry floor of age-out.
  localparam int unsigned StaleTicks = EXPIRY_TICKS + 2 * Depth + 8;

  logic                         clk;
  logic                         rst_n;
  logic                         timing_valid;
  timing_msg_t                  timing_msg;
  coarse_t                      now;
  spill_time_t                  spill_time;
  logic                         time_valid;
  logic                         time_valid_next;
  global_cfg_t                  cfg;
  pack_cfg_t                    pack_cfg;
  logic        [ Consumers-1:0] req_valid;
  request_t                     req                     [ Consumers];
  logic        [ Consumers-1:0] req_pop;
  logic                         restart;
  logic        [NUM_GROUPS-1:0] req_stale;
  logic        [NUM_GROUPS-1:0] oldest_valid;
  coarse_t                      oldest_start            [NUM_GROUPS];
  fill_t                        fill;
  request_tag_t                 commit_tag;
  event_count_t                 commit_count;
  logic                         bos;
  logic                         spill_open;
  logic                         count_trigger;
  logic                         count_malformed;
  logic                         count_number_jump;
  logic                         count_resync_error;
  logic                         count_lost;
  logic                         count_dropped;
  logic                         count_expired;
  logic                         count_ecc_corrected;
  logic                         count_ecc_uncorrectable;
  logic                         count_frame;
  logic                         count_short_frame;
  logic                         count_ignored;
  logic                         tmr_error;
  run_cfg_t                     run_cfg;
  frame_mark_t                  frame_mark;
  logic                         frame_open;
  coarse_t                      frame_open_start;

  rbt_trigger_unit dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .timing_valid_i           (timing_valid),
      .timing_msg_i             (timing_msg),
      .now_i                    (now),
      .spill_time_i             (spill_time),
      .time_valid_i             (time_valid),
      .restart_i                (restart),
      .cfg_i                    (cfg),
      .run_cfg_i                (run_cfg),
      .pack_cfg_i               (pack_cfg),
      .frame_mark_i             (frame_mark),
      .frame_open_i             (frame_open),
      .frame_open_start_i       (frame_open_start),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop),
      .req_stale_o              (req_stale),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .fill_o                   (fill),
      .commit_tag_o             (commit_tag),
      .commit_count_o           (commit_count),
      .bos_o                    (bos),
      .spill_open_o             (spill_open),
      .count_trigger_o          (count_trigger),
      .count_malformed_o        (count_malformed),
      .count_number_jump_o      (count_number_jump),
      .count_resync_error_o     (count_resync_error),
      .count_lost_o             (count_lost),
      .count_dropped_o          (count_dropped),
      .count_expired_o          (count_expired),
      .count_ecc_corrected_o    (count_ecc_corrected),
      .count_ecc_uncorrectable_o(count_ecc_uncorrectable),
      .count_frame_o            (count_frame),
      .count_short_frame_o      (count_short_frame),
      .count_ignored_o          (count_ignored),
      .tmr_error_o              (tmr_error)
  );

  assign restart = 1'b0;

  // Clock and time base model
  initial begin
    clk = 1'b0;
    forever begin
      #1608 clk = 1'b1;
      #1607 clk = 1'b0;
    end
  end

  int unsigned edges;
  int unsigned errors;

  // Every output must be known from the first reset on. A run from X (DUT module '-') shows
  // a register that the reset misses; a two-state start cannot.
  bit          reset_seen;
  int unsigned unknown_edges;
  int unsigned known_checks;

  always @(negedge clk) begin
    if (reset_seen) begin
      logic unknown;
      unknown = $isunknown(
          {req_valid, req_stale, oldest_valid, fill, commit_tag, commit_count, bos, spill_open}
      ) || $isunknown(
          {count_trigger, count_malformed, count_number_jump, count_resync_error, count_lost,
           count_dropped, count_expired, count_ecc_corrected, count_ecc_uncorrectable,
           count_frame, count_short_frame, count_ignored, tmr_error}
      );
      for (int c = 0; c < Consumers; c++) unknown |= $isunknown(req[c]);
      for (int g = 0; g < NUM_GROUPS; g++) unknown |= $isunknown(oldest_start[g]);
      known_checks++;
      if (unknown) begin
        if (unknown_edges < 5) begin
          $error("[%0d] output unknown: valid %b stale %b oldest %b fill %0d tag %0d count %0d",
                 edges, req_valid, req_stale, oldest_valid, fill, commit_tag, commit_count);
          for (int c = 0; c < Consumers; c++) begin
            if ($isunknown(req[c])) $display("  request %0d: %p", c, req[c]);
          end
          for (int g = 0; g < NUM_GROUPS; g++) begin
            if ($isunknown(oldest_start[g])) $display("  oldest start %0d: %h", g,
                                                       oldest_start[g]);
          end
        end
        unknown_edges++;
        errors++;
      end
    end
    if (rst_n === 1'b0) reset_seen = 1'b1;
  end

  // time since the start of the test in ticks, to order message and frame times
  longint      ticks;

  always @(posedge clk) begin
    edges <= edges + 1;
    now <= now + coarse_t'(2);
    ticks <= ticks + 2;
    time_valid <= time_valid_next;
    if (timing_valid && timing_msg.kind == MSG_BOS) begin
      spill_time <= '0;
    end else begin
      spill_time <= spill_time + 2;
    end
  end

  initial begin
    int unsigned limit;
    limit = WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

  // ---------------------------------------------------------------------------------------
  // Reference model, written from the interface specification
  // ---------------------------------------------------------------------------------------

  typedef struct {
    int unsigned due;
    bit          seal;
    request_t    entry;
    int unsigned sample_edge;
    int unsigned start_age;
  } decision_t;

  // An entry that reads no hits orders as the last one pushed that does. An entry whose start
  // lies before that order is out of order, which a latency increase causes.
  typedef struct {
    request_t    entry;
    int unsigned sample_edge;
    int unsigned start_age;
    int unsigned push_edge;
    coarse_t     order;
    int unsigned order_age;
    bit          out_of_order;
  } slot_t;

  // sent triggers, for the final invariant
  typedef struct {
    request_t entry;
    bit       dropped;
  } sent_t;

  decision_t   m_pending     [        $];
  slot_t       m_fifo        [        $];
  request_t    m_queue       [        $];
  bit          m_open_valid;
  bit          m_open_sealed;
  request_t    m_open;
  event_num_t  m_open_next;
  int unsigned m_open_sample;
  int unsigned m_wr;
  int unsigned m_tail;
  int unsigned m_rd          [Consumers];
  coarse_t     m_last_order;
  int unsigned m_queued_out_of_order;
  int unsigned queued_checks;
  sent_t       m_sent        [        $];

  event_num_t  m_expected;
  bit          m_have_count;
  bit          m_seen_bos;
  bit          m_armed;
  bit          m_bad;
  bit          m_last_tv;
  bit          m_spill_open;

  int unsigned m_triggers, m_malformed, m_jumps, m_resync, m_lost, m_dropped, m_bos;
  int unsigned seen_triggers, seen_malformed, seen_jumps, seen_resync, seen_lost, seen_dropped;
  int unsigned seen_expired, seen_bos;
  bit          expired_seen         [int unsigned];
  int unsigned lost_events          [event_num_t];
  int unsigned last_lost_edge;
  int unsigned wait_cycles          [  Consumers];
  int unsigned worst_wait;
  int          export_key           [ NUM_GROUPS];
  int unsigned export_age           [ NUM_GROUPS];
  int unsigned exports_checked;
  int unsigned seen_ecc;
  int unsigned seen_tmr;
  int unsigned expired_before_reset;
  int unsigned entries_before_reset;
  int unsigned upsets;
  int unsigned expected_ecc;
  int unsigned seen_ecc_double;
  int unsigned expected_ecc_double;
  request_t    double_errors        [int unsigned];

  // streaming: active run configuration as the registers copy it, and the frame counts
  run_cfg_t    shadow_run;
  hit_limit_t  shadow_hit_limit;
  run_cfg_t    copy_run;
  hit_limit_t  copy_hit_limit;
  bit          latency_shadowed;
  latency_t    shadow_latency;
  latency_t    copy_latency;
  int unsigned copy_due;
  pack_cfg_t   shadow_pack;
  pack_cfg_t   copy_pack;
  pack_cfg_t   apply_pack_value;
  int unsigned apply_due;
  bit          m_streaming;
  bit bad_lag1, bad_lag2, bad_lag3;

  // Resync state after every message checked, by its trigger time. A frame carries the state
  // left by the last message checked before its end, as a trigger at that time would.
  typedef struct {
    longint time_tick;
    bit     bad;
  } checked_t;
  checked_t    m_checked     [        $];
  bit          m_checked_base;
  longint      mark_end;
  int unsigned late_frames, late_flag_changed;

  // entries and events committed to the FIFO or the run queue, as the trigger unit counts them
  int unsigned  m_committed;
  event_count_t m_events_committed;
  int unsigned  short_alone;
  int unsigned m_frames, m_short, m_ignored, m_frames_lost, m_frames_dropped;
  int unsigned m_short_dropped;
  int unsigned m_full_runs;
  int unsigned seen_frames, seen_short, seen_ignored;
  int unsigned last_mark_edge;
  int unsigned hold_checks;
  int unsigned tight_holds;

  // time base stand-in: the open frame, and the spill and hit limit that go with each mark
  bit          gen_open;
  coarse_t     gen_start = '0;
  int unsigned gen_length;
  event_num_t  gen_number;
  spill_time_t gen_start_spill;
  spill_num_t  gen_spill;
  hit_limit_t  gen_hit_limit;
  bit          gen_bos_q;
  bit          gen_eos_q;
  run_cfg_t    gen_bos_cfg;
  hit_limit_t  gen_bos_hit_limit;
  pack_cfg_t   gen_pack;
  pack_cfg_t   gen_bos_pack;
  pack_cfg_t   mark_pack;
  spill_num_t  gen_bos_spill;
  bit          gen_kill;
  spill_num_t  mark_spill;
  hit_limit_t  mark_hit_limit;

  // packing checks: requests taken by the builder by kind with PACK set, requests pending at a
  // change, triggers taken at the edge of a change, runs joined under other settings
  int unsigned packed_triggers, packed_frames, packed_runs;
  int unsigned unpacked_requests;
  bit          tot_bits_seen        [int unsigned];
  int unsigned pending_triggers_at_change, pending_frames_at_change;
  int unsigned triggers_at_apply, triggers_at_copy;
  int unsigned runs_kept_pack;

  // active packing in force after the given edge, as the decode takes it; an apply at the
  // edge of a copy is written last
  function automatic pack_cfg_t pack_at(int unsigned at_edge);
    if (apply_due == at_edge) return apply_pack_value;
    if (copy_due == at_edge) return copy_pack;
    return pack_cfg;
  endfunction

  // count the requests queued or still decided behind a change of the active packing
  function automatic void note_pack_change(pack_cfg_t value);
    bit trigger_waits, frame_waits;
    if (value == pack_cfg) return;
    trigger_waits = 0;
    frame_waits = 0;
    for (int unsigned i = m_rd[Consumers-1]; i < m_wr; i++) begin
      if (m_fifo[i].entry.frame) frame_waits = 1;
      else if (!m_fifo[i].entry.is_run) trigger_waits = 1;
    end
    foreach (m_pending[i]) begin
      if (m_pending[i].seal) continue;
      if (m_pending[i].entry.frame) frame_waits = 1;
      else trigger_waits = 1;
    end
    pending_triggers_at_change += int'(trigger_waits);
    pending_frames_at_change += int'(frame_waits);
  endfunction

  // tally a request as the builder takes it
  function automatic void note_pack_taken(request_t e);
    if (!e.pack.enable) begin
      unpacked_requests++;
      return;
    end
    tot_bits_seen[e.pack.tot_bits] = 1;
    if (e.is_run) packed_runs++;
    else if (e.frame) packed_frames++;
    else packed_triggers++;
  endfunction

  // time of a message sampled at the coming edge
  function automatic coarse_t now_at_edge();
    return now + coarse_t'(2);
  endfunction

  function automatic spill_time_t spill_at_edge();
    return spill_time + 2;
  endfunction

  // message decode and checks of the specification
  task automatic model_message(timing_msg_t msg, int unsigned at_edge);
    bit is_trigger, is_bos, is_eos, checked, pass;
    spill_time_t st;
    ref_tick_t   expected_ref;
    request_t    e;
    bit          tv;
    tv = time_valid_next;
    is_trigger = msg.kind == MSG_TRIGGER;
    is_bos = msg.kind == MSG_BOS;
    is_eos = msg.kind == MSG_EOS;
    if (!(is_trigger || is_bos || is_eos)) begin
      m_malformed++;
      return;
    end
    if (m_last_tv && !tv) m_armed = 0;
    m_last_tv = tv;
    st = is_bos ? '0 : spill_at_edge();
    expected_ref = st[19:4] - cfg.resync_offset;
    checked = is_bos || m_armed;
    pass = msg.ref_tick == expected_ref;
    if (is_trigger) begin
      latency_t latency;
      latency = copy_due == at_edge ? copy_latency : cfg.latency;
      m_triggers++;
      e = '0;
      e.event_num = msg.event_num;
      e.run_count = 1;
      e.event_type = msg.event_type;
      e.spill_num = msg.spill_num;
      e.spill_time = st;
      e.window_start = now_at_edge() - coarse_t'(latency);
      e.window_len = cfg.window;
      e.hit_limit = copy_due == at_edge ? copy_hit_limit : cfg.hit_limit;
      e.pack = pack_at(at_edge);
      if (copy_due == at_edge && copy_pack != pack_cfg) triggers_at_copy++;
      if (apply_due == at_edge && apply_pack_value != pack_cfg) triggers_at_apply++;
      e.arrival = now_at_edge();
      e.flags.number_jump = m_have_count && (msg.event_num != m_expected);
      e.flags.time_invalid = !tv;
      e.flags.resync_error = m_bad;
      e.flags.no_spill = !m_seen_bos;
      if (e.flags.number_jump) m_jumps++;
      m_expected   = msg.event_num + 1;
      m_have_count = 1;
      if (m_streaming) begin
        m_ignored++;
      end else begin
        m_pending.push_back('{due: at_edge + DecideDelay, seal: 0, entry: e,
                            sample_edge: at_edge, start_age: latency});
      end
    end
    if (is_bos) begin
      m_have_count = 0;
      m_seen_bos = 1;
      m_armed = 1;
      m_bos++;
      m_pending.push_back('{due: at_edge + DecideDelay, seal: 1, entry: '0,
                          sample_edge: at_edge, start_age: 0});
      copy_due = at_edge + 1;
      copy_run = shadow_run;
      copy_hit_limit = shadow_hit_limit;
      copy_pack = shadow_pack;
      copy_latency = latency_shadowed ? shadow_latency : cfg.latency;
    end
    if (checked) begin
      if (!pass) m_resync++;
      m_bad = !pass;
      m_checked.push_back('{time_tick: ticks + 2, bad: m_bad});
      if (m_checked.size() > 64) m_checked_base = m_checked.pop_front().bad;
    end
  endtask

  // resync state as a trigger at the given time would see it
  function automatic bit bad_before(longint time_tick);
    for (int i = m_checked.size() - 1; i >= 0; i--) begin
      if (m_checked[i].time_tick < time_tick) return m_checked[i].bad;
    end
    return m_checked_base;
  endfunction

  // Enter one request into the model FIFO with its order start
  function automatic void push_slot(request_t e, int unsigned sample_edge, int unsigned start_age,
                                    int unsigned at_edge);
    slot_t s;
    bit reads;
    s.entry = e;
    s.sample_edge = sample_edge;
    s.start_age = start_age;
    s.push_edge = at_edge;
    reads = !e.is_run && !e.flags.time_invalid;
    s.order = reads ? e.window_start : m_last_order;
    s.order_age = int'(coarse_t'(now - s.order));
    s.out_of_order = reads && earlier(e.window_start, m_last_order);
    m_last_order = s.order;
    // count the windows that start before one queued for engine 0
    if (reads) begin
      for (int unsigned i = m_rd[0]; i < m_wr; i++) begin
        if (!m_fifo[i].entry.is_run && earlier(e.window_start, m_fifo[i].entry.window_start)) begin
          m_queued_out_of_order++;
          break;
        end
      end
    end
    m_fifo.push_back(s);
  endfunction

  // one edge of the FIFO and lost-run rules
  task automatic model_edge(int unsigned at_edge, logic [Consumers-1:0] pops);
    bit trig, seal, full, free, push_queued, push_open, push_trigger, lost, stays;
    bit follows, new_run, drop, queue_full;
    request_t t;
    int unsigned t_sample;
    int unsigned t_age;
    trig = 0;
    seal = 0;
    t = '0;
    t_sample = 0;
    t_age = 0;
    // Move the last order start up every edge, since no window starts more than the largest
    // latency and the margin behind now. Moving it only at a push would let it turn stale
    // while the FIFO stays full across a turn of the counter.
    if (coarse_t'(now - m_last_order) > coarse_t'(LATENCY_MAX + TRIGGER_MARGIN)) begin
      m_last_order = now - coarse_t'(LATENCY_MAX + TRIGGER_MARGIN);
    end
    // frames are decided sooner after their mark than triggers after their message
    for (int i = 0; i < m_pending.size(); i++) begin
      if (m_pending[i].due == at_edge) begin
        if (m_pending[i].seal) seal = 1;
        else begin
          if (trig) begin
            $error("edge %0d: two requests decided at once", at_edge);
            errors++;
          end
          trig = 1;
          t = m_pending[i].entry;
          t_sample = m_pending[i].sample_edge;
          t_age = m_pending[i].start_age;
        end
        m_pending.delete(i);
        i--;
      end
    end
    full = (m_wr - m_tail) == Depth;
    free = m_tail != m_wr;
    for (int c = 0; c < Consumers; c++) if (m_rd[c] == m_tail) free = 0;

    // the run queue is full for this cycle even if its head leaves in it
    queue_full = m_queue.size() == RUN_QUEUE_DEPTH;
    push_queued = !full && m_queue.size() > 0;
    push_open = !full && m_queue.size() == 0 && m_open_valid;
    push_trigger = !full && m_queue.size() == 0 && !m_open_valid && trig;
    if (push_queued) begin
      push_slot(m_queue.pop_front(), at_edge, 0, at_edge);
    end else if (push_open) begin
      push_slot(m_open, m_open_sample, 0, at_edge);
    end else if (push_trigger) begin
      push_slot(t, t_sample, t_age, at_edge);
    end
    // entries are numbered when they are committed: pushed, or queued as a run
    if (push_open || push_trigger) begin
      m_fifo[m_fifo.size()-1].entry.event_index = m_events_committed;
      m_events_committed += event_count_t'(m_fifo[m_fifo.size()-1].entry.run_count);
      m_committed++;
    end

    lost = trig && !push_trigger;
    stays = m_open_valid && !push_open;
    // a run takes the next number in its spill with its request flags, whatever the type
    follows = stays && !m_open_sealed && !t.flags.number_jump && t.event_num == m_open_next
        && t.spill_num == m_open.spill_num
        && t.flags.time_invalid == m_open.flags.time_invalid
        && t.flags.resync_error == m_open.flags.resync_error
        && t.flags.no_spill == m_open.flags.no_spill && m_open.run_count != 16'hFFFF
        && t.flags.short_frame == m_open.flags.short_frame && !t.flags.short_frame;
    new_run = lost && !follows;
    if (lost && stays && !m_open_sealed && m_open.run_count == 16'hFFFF
        && t.event_num == m_open_next && !t.flags.number_jump)
      m_full_runs++;
    // a lost short frame that would have joined the open run but for its flag
    if (lost && stays && !m_open_sealed && t.flags.short_frame && t.event_num == m_open_next
        && t.spill_num == m_open.spill_num && !m_open.flags.short_frame
        && t.flags.resync_error == m_open.flags.resync_error
        && t.flags.time_invalid == m_open.flags.time_invalid)
      short_alone++;
    drop = new_run && stays && queue_full;
    if (push_open) m_open_valid = 0;
    if (seal) m_open_sealed = 1;
    if (lost && follows) begin
      if (t.pack != m_open.pack) runs_kept_pack++;
      m_open.run_count++;
      m_open_next++;
    end
    if (new_run && !drop) begin
      if (stays) begin
        m_open.event_index = m_events_committed;
        m_events_committed += event_count_t'(m_open.run_count);
        m_committed++;
        m_queue.push_back(m_open);
      end
      m_open = t;
      m_open.is_run = 1;
      m_open.run_count = 1;
      m_open.spill_time = '0;
      m_open.window_len = '0;
      m_open.flags.lost = 1;
      m_open_next = t.event_num + 1;
      m_open_valid = 1;
      m_open_sealed = 0;
      m_open_sample = at_edge;
    end
    if (lost && t.frame) begin
      if (drop && t.flags.short_frame) m_short_dropped++;
      if (drop) m_frames_dropped++;
      else m_frames_lost++;
    end
    if (lost && !drop) begin
      m_lost++;
      lost_events[t.event_num] = at_edge;
      last_lost_edge = at_edge;
    end
    if (drop) m_dropped++;
    // requests in the order they are decided, for the final check
    if (trig) m_sent.push_back('{entry: t, dropped: drop});

    m_wr += int'(push_queued || push_open || push_trigger);
    if (free) m_tail++;
    for (int c = 0; c < Consumers; c++) if (pops[c]) m_rd[c]++;
  endtask

  // a frame mark taken at this edge becomes a request decided at the next one
  task automatic model_frame(int unsigned at_edge);
    request_t e;
    e = '0;
    e.frame = 1'b1;
    e.event_num = frame_mark.number;
    e.run_count = 1;
    e.spill_num = mark_spill;
    e.spill_time = frame_mark.start_spill_time;
    e.window_start = frame_mark.start;
    e.window_len = frame_mark.length;
    e.hit_limit = mark_hit_limit;
    e.pack = mark_pack;
    e.arrival = now;
    e.flags.short_frame = frame_mark.short_frame;
    e.flags.time_invalid = frame_mark.time_invalid;
    // the resync state a trigger at the frame end would carry
    e.flags.resync_error = bad_before(mark_end);
    if (mark_end != ticks - 2) begin
      late_frames++;
      if (e.flags.resync_error != bad_lag3) late_flag_changed++;
    end
    m_frames++;
    m_short += int'(frame_mark.short_frame);
    last_mark_edge = at_edge;
    m_pending.push_back('{due: at_edge + 1, seal: 0, entry: e, sample_edge: at_edge - 1,
                        start_age: 32'(coarse_t'(now - frame_mark.start))});
  endtask

  // modular time order of the specification: a is before b
  function automatic bit earlier(coarse_t a, coarse_t b);
    coarse_t d;
    d = b - a;
    return d != 0 && d < coarse_t'(1 << (COARSE_W - 1));
  endfunction

  // oldest frame start that engine g may still read: a frame it has not popped, a frame
  // mark still being decided or taken now, then the open frame
  function automatic bit frame_needed(int g, output coarse_t start);
    for (int unsigned i = m_rd[g]; i < m_wr; i++) begin
      if (m_fifo[i].entry.frame && !m_fifo[i].entry.is_run && !m_fifo[i].entry.flags.time_invalid)
      begin
        start = m_fifo[i].entry.window_start;
        return 1;
      end
    end
    foreach (m_pending[i]) begin
      if (!m_pending[i].seal && m_pending[i].entry.frame && !m_pending[i].entry.flags.time_invalid)
      begin
        start = m_pending[i].entry.window_start;
        return 1;
      end
    end
    if (frame_mark.valid && !frame_mark.time_invalid) begin
      start = frame_mark.start;
      return 1;
    end
    if (frame_open) begin
      start = frame_open_start;
      return 1;
    end
    return 0;
  endfunction

  // compare a consumer's entry with the model
  // flip one stored data bit of an entry and note it for the model
  task automatic flip_entry(int unsigned index, int unsigned bit_index);
    request_t mask;
    dut.u_fifo.u_ram.flip_bit(index % Depth, bit_index);
    mask = '0;
    mask[bit_index] = 1'b1;
    if (!double_errors.exists(index)) double_errors[index] = '0;
    double_errors[index] = double_errors[index] ^ mask;
  endtask

  function automatic bit same_entry(request_t got, request_t exp);
    got.expired = 1'b0;
    exp.expired = 1'b0;
    return got == exp;
  endfunction

  // Check every consumer against the model at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned at_edge;
      logic [Consumers-1:0] pops;
      at_edge = edges + 1;
      pops = req_pop & req_valid;

      // the registers copy the shadow run configuration at the edge after a begin-of-spill
      if (copy_due == at_edge) begin
        m_streaming = copy_run.mode == RUN_STREAMING;
        run_cfg <= copy_run;
        cfg.hit_limit <= copy_hit_limit;
        cfg.latency <= copy_latency;
        pack_cfg <= copy_pack;
        note_pack_change(copy_pack);
      end
      if (apply_due == at_edge) begin
        pack_cfg <= apply_pack_value;
        note_pack_change(apply_pack_value);
      end
      bad_lag3 = bad_lag2;
      bad_lag2 = bad_lag1;
      bad_lag1 = m_bad;

      if (timing_valid) model_message(timing_msg, at_edge);
      if (frame_mark.valid === 1'b1) model_frame(at_edge);

      for (int c = 0; c < Consumers; c++) begin
        bit exp_valid;
        exp_valid = m_rd[c] < m_wr;
        if (req_valid[c] === 1'b1 && !exp_valid) begin
          $error("edge %0d consumer %0d: valid without an entry", at_edge, c);
          errors++;
        end
        if (exp_valid && req_valid[c] !== 1'b1) begin
          wait_cycles[c]++;
          if (wait_cycles[c] > MaxWait) begin
            $error("edge %0d consumer %0d: entry %0d not shown after %0d cycles", at_edge, c,
                   m_rd[c], wait_cycles[c]);
            errors++;
          end
        end else begin
          if (wait_cycles[c] > worst_wait) worst_wait = wait_cycles[c];
          wait_cycles[c] = 0;
        end
        if (req_valid[c] && exp_valid) begin
          slot_t s;
          int unsigned age;
          s = m_fifo[m_rd[c]];
          // an entry with a double-bit error comes as read and marked
          if (double_errors.exists(m_rd[c])) begin
            s.entry = s.entry ^ double_errors[m_rd[c]];
            s.entry.uncorrectable = 1'b1;
          end
          if (!same_entry(req[c], s.entry)) begin
            $error("edge %0d consumer %0d entry %0d: got %p, model %p", at_edge, c, m_rd[c],
                   req[c], s.entry);
            errors++;
          end

          // expired must follow the age of the window start
          age = s.start_age + 2 * (at_edge - 1 - s.sample_edge);
          if (!s.entry.is_run && s.start_age != 0) begin
            if (req[c].expired && age <= EXPIRY_TICKS) begin
              $error("edge %0d consumer %0d: entry %0d expired at age %0d", at_edge, c, m_rd[c],
                     age);
              errors++;
            end
            if (!req[c].expired && age > EXPIRY_TICKS + SweepLagTicks) begin
              $error("edge %0d consumer %0d: entry %0d not expired at age %0d", at_edge, c,
                     m_rd[c], age);
              errors++;
            end
          end
          if (s.entry.is_run && req[c].expired) begin
            $error("edge %0d consumer %0d: lost run marked expired", at_edge, c);
            errors++;
          end
          if (req[c].expired) expired_seen[m_rd[c]] = 1;
        end
      end
      // The age-out export follows each engine's read position, and its oldest out-of-order
      // start while such an entry is queued
      for (int c = 0; c < NUM_GROUPS; c++) begin
        int key;
        bit in_order;
        key = m_rd[c] < m_wr ? int'(m_rd[c]) : -1;
        if (key == export_key[c]) export_age[c]++;
        else begin
          export_key[c] = key;
          export_age[c] = 1;
        end
        in_order = 1;
        for (int unsigned i = m_rd[c]; i < m_wr; i++) if (m_fifo[i].out_of_order) in_order = 0;
        // Settled: the older of the engine's entry and the open frame, or nothing
        if (export_age[c] >= ExportLag && in_order &&
            (last_mark_edge == 0 || at_edge > last_mark_edge + 5)) begin
          bit          want_valid;
          coarse_t     want_start;
          coarse_t     entry_start;
          coarse_t     stale_start;
          int unsigned order_age;
          bit          sweep_pending;
          want_valid = key >= 0 || frame_open;
          // An entry start older than StaleTicks shows as moved up once the sweep finds it.
          // The export is registered, so it was moved up from now at the edge before.
          sweep_pending = 0;
          entry_start = '0;
          stale_start = now - coarse_t'(StaleTicks + 2);
          if (key >= 0) begin
            entry_start = m_fifo[key].order;
            order_age = m_fifo[key].order_age + 2 * (at_edge - m_fifo[key].push_edge);
            if (order_age > StaleTicks + SweepLagTicks + 4) entry_start = stale_start;
            else if (order_age > StaleTicks) sweep_pending = 1;
          end
          if (key >= 0 && (!frame_open || earlier(entry_start, frame_open_start)))
            want_start = entry_start;
          else want_start = frame_open_start;
          if (sweep_pending && want_start == entry_start && oldest_start[c] === stale_start)
            want_start = stale_start;
          if (oldest_valid[c] !== want_valid || (want_valid && oldest_start[c] !== want_start))
          begin
            $error("edge %0d engine %0d: export %b/%0d, model %b/%0d (entry %0d, open %b from %0d)",
                   at_edge, c, oldest_valid[c], oldest_start[c], want_valid, want_start, key,
                   frame_open, frame_open_start);
            errors++;
          end
          exports_checked++;
        end

        // Every cycle: no live window queued for the engine starts before its export
        for (int unsigned i = m_rd[c]; i < m_wr; i++) begin
          slot_t s;
          int unsigned age;
          s = m_fifo[i];
          age = s.start_age + 2 * (at_edge - 1 - s.sample_edge);
          if (s.entry.is_run || s.entry.flags.time_invalid || s.start_age == 0) continue;
          if (at_edge < s.push_edge + ExportLag || age > EXPIRY_TICKS) continue;
          queued_checks++;
          if (oldest_valid[c] !== 1'b1 || earlier(s.entry.window_start, oldest_start[c])) begin
            $error("edge %0d engine %0d: export %b/%0d leaves queued entry %0d from %0d unheld",
                   at_edge, c, oldest_valid[c], oldest_start[c], i, s.entry.window_start);
            errors++;
          end
        end

        // Every cycle: no frame start the engine can still read is left unheld
        begin
          coarse_t need;
          if (frame_needed(c, need)) begin
            hold_checks++;
            if (oldest_valid[c] !== 1'b1 || earlier(need, oldest_start[c])) begin
              $error("edge %0d engine %0d: export %b/%0d leaves frame start %0d unheld", at_edge,
                     c, oldest_valid[c], oldest_start[c], need);
              errors++;
            end
            if (oldest_start[c] == need && frame_open && need != frame_open_start) tight_holds++;
          end
        end
      end

      if (fill !== fill_t'(m_wr - m_tail)) begin
        $error("edge %0d: fill %0d, model %0d", at_edge, fill, m_wr - m_tail);
        errors++;
      end
      if (commit_tag !== request_tag_t'(m_committed - 1) || commit_count !== m_events_committed)
      begin
        $error("edge %0d: committed tag %0d count %0d, model %0d and %0d", at_edge, commit_tag,
               commit_count, request_tag_t'(m_committed - 1), m_events_committed);
        errors++;
      end
      seen_tmr += int'(tmr_error);
      // no fast-domain reset here, so no entry is stale
      if (req_stale !== '0) begin
        $error("edge %0d: stale entries %b with no reset", at_edge, req_stale);
        errors++;
      end

      if (pops[Consumers-1] && m_rd[Consumers-1] < m_wr) begin
        note_pack_taken(m_fifo[m_rd[Consumers-1]].entry);
      end
      model_edge(at_edge, pops);

      seen_triggers += int'(count_trigger);
      seen_malformed += int'(count_malformed);
      seen_jumps += int'(count_number_jump);
      seen_resync += int'(count_resync_error);
      seen_lost += int'(count_lost);
      seen_dropped += int'(count_dropped);
      seen_expired += int'(count_expired);
      seen_ecc += int'(count_ecc_corrected);
      seen_ecc_double += int'(count_ecc_uncorrectable);
      seen_bos += int'(bos);
      seen_frames += int'(count_frame);
      seen_short += int'(count_short_frame);
      seen_ignored += int'(count_ignored);
    end
  end

  // Time base stand-in: frames tile time from each begin-of-spill in streaming mode, a
  // boundary cuts the open frame, and a frame's mark is shown in the cycle after the one in
  // which it ends. Each edge settles the cycle that it closes.
  always @(posedge clk) begin
    frame_mark_t mark;
    int unsigned to_end;
    bit          boundary;
    longint      end_tick;
    mark = '0;
    end_tick = ticks;
    if (!rst_n) begin
      gen_open  = 0;
      gen_bos_q = 0;
      gen_eos_q = 0;
      gen_kill  = 0;
      run_cfg <= RUN_CFG_RESET;
    end else begin
      boundary = gen_bos_q || gen_eos_q;
      mark.number = gen_number;
      mark.start = gen_start;
      mark.start_spill_time = gen_start_spill;
      mark_spill <= gen_spill;
      mark_hit_limit <= gen_hit_limit;
      mark_pack <= gen_pack;
      if (gen_kill) begin
        // a fast reset seen by the core ends the frame with no time
        mark.valid = gen_open;
        mark.short_frame = 1;
        mark.time_invalid = 1;
        gen_open = 0;
        gen_kill = 0;
      end else begin
        if (gen_open) begin
          to_end = 32'(coarse_t'(gen_start + coarse_t'(gen_length) - now));
          if (to_end == 0 || (to_end == 1 && !boundary)) begin
            mark.valid  = 1;
            mark.length = window_t'(gen_length);
            end_tick = ticks + to_end;
            gen_start += coarse_t'(gen_length);
            gen_number++;
            gen_start_spill += gen_length;
          end else if (boundary) begin
            mark.valid = 1;
            mark.short_frame = 1;
            mark.length = window_t'(now - gen_start);
          end
        end
        if (gen_eos_q) gen_open = 0;
        if (gen_bos_q) begin
          gen_open = gen_bos_cfg.mode == RUN_STREAMING;
          gen_start = now;
          gen_length = gen_bos_cfg.frame_length;
          gen_number = 0;
          gen_start_spill = 0;
          gen_spill = gen_bos_spill;
          gen_hit_limit = gen_bos_hit_limit;
          gen_pack = gen_bos_pack;
        end
      end
      frame_mark <= mark;
      mark_end <= end_tick;
      frame_open <= gen_open;
      frame_open_start <= gen_start;
    end
    gen_bos_q = rst_n && timing_valid && timing_msg.kind == MSG_BOS;
    gen_eos_q = rst_n && timing_valid && timing_msg.kind == MSG_EOS;
    if (gen_bos_q) begin
      gen_bos_cfg = shadow_run;
      gen_bos_hit_limit = shadow_hit_limit;
      gen_bos_pack = shadow_pack;
      gen_bos_spill = timing_msg.spill_num;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------

  int unsigned pop_percent[Consumers];
  event_num_t  next_num;
  spill_num_t  spill_num;
  event_type_t event_type;
  int unsigned ref_error;

  // consumers pop at random with their own rates
  always @(negedge clk) begin
    for (int c = 0; c < Consumers; c++) begin
      req_pop[c] <= req_valid[c] && rst_n && ($urandom_range(99) < pop_percent[c]);
    end
  end

  task automatic set_pop(int unsigned percent);
    for (int c = 0; c < Consumers; c++) pop_percent[c] = percent;
  endtask

  // send one message on the next edge
  task automatic send(logic [2:0] kind, event_num_t number, bit good_ref = 1);
    timing_msg_t msg;
    spill_time_t st;
    @(negedge clk);
    st = (kind == MSG_BOS) ? '0 : spill_time + 2;
    msg.kind = kind;
    msg.event_type = event_type;
    msg.event_num = number;
    msg.spill_num = spill_num;
    msg.ref_tick = st[19:4] - cfg.resync_offset + (good_ref ? 16'd0 : 16'd3);
    timing_valid = 1'b1;
    timing_msg = msg;
    @(negedge clk);
    timing_valid = 1'b0;
    timing_msg   = '0;
  endtask

  task automatic trigger(bit good_ref = 1);
    send(MSG_TRIGGER, next_num, good_ref);
    next_num++;
  endtask

  task automatic begin_spill();
    spill_num++;
    send(MSG_BOS, '0);
    next_num = $urandom_range(1000);
  endtask

  // send messages on consecutive edges; each begin-of-spill takes the next spill number
  task automatic send_burst(logic [2:0] kinds[]);
    @(negedge clk);
    foreach (kinds[i]) begin
      timing_msg_t msg;
      spill_time_t st;
      if (kinds[i] == MSG_BOS) spill_num++;
      st = (kinds[i] == MSG_BOS) ? '0 : spill_time + 2;
      msg.kind = kinds[i];
      msg.event_type = event_type;
      msg.event_num = next_num;
      msg.spill_num = spill_num;
      msg.ref_tick = st[19:4] - cfg.resync_offset;
      if (kinds[i] == MSG_TRIGGER) next_num++;
      timing_valid = 1'b1;
      timing_msg   = msg;
      @(negedge clk);
    end
    timing_valid = 1'b0;
    timing_msg   = '0;
  endtask

  // shadow run configuration, copied at the next begin-of-spill
  task automatic set_run(run_mode_e mode, int unsigned length, hit_limit_t limit);
    shadow_run.mode = mode;
    shadow_run.frame_length = window_t'(length);
    shadow_hit_limit = limit;
  endtask

  // shadow packing, copied at the next begin-of-spill
  task automatic set_pack(bit enable, int unsigned tot_bits);
    shadow_pack.enable = enable;
    shadow_pack.tot_bits = pack_tot_t'(tot_bits);
  endtask

  // change the active packing at the coming edge, as an APPLY does
  task automatic apply_pack(bit enable, int unsigned tot_bits);
    @(negedge clk);
    apply_pack_value.enable = enable;
    apply_pack_value.tot_bits = pack_tot_t'(tot_bits);
    apply_due = edges + 1;
  endtask

  // send a message whose trigger time is the given number of ticks before the end of the open
  // frame, waiting for a frame that ends at the right tick
  task automatic send_before_frame_end(logic [2:0] kind, int unsigned ahead, bit good_ref);
    timing_msg_t msg;
    spill_time_t st;
    coarse_t     to_end;
    do begin
      @(negedge clk);
      to_end = gen_start + coarse_t'(gen_length) - now;
    end while (!(gen_open && to_end == coarse_t'(ahead + 2)));
    st = spill_time + 2;
    msg.kind = kind;
    msg.event_type = event_type;
    msg.event_num = next_num;
    msg.spill_num = spill_num;
    msg.ref_tick = st[19:4] - cfg.resync_offset + (good_ref ? 16'd0 : 16'd5);
    if (kind == MSG_TRIGGER) next_num++;
    timing_valid = 1'b1;
    timing_msg = msg;
    @(negedge clk);
    timing_valid = 1'b0;
    timing_msg   = '0;
  endtask

  // the core sees a fast-domain reset: the open frame ends with no time
  task automatic fast_reset_seen();
    @(negedge clk);
    gen_kill = 1'b1;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // start the model over, as a core reset does to the unit
  task automatic model_reset();
    foreach (export_key[c]) begin
      export_key[c] = -2;
      export_age[c] = 0;
    end
    expired_before_reset += expired_seen.num();
    entries_before_reset += m_wr;
    m_pending = {};
    m_fifo = {};
    double_errors.delete();
    m_queue = {};
    m_sent = {};
    m_open_valid = 0;
    m_open_sealed = 0;
    m_last_order = '0;
    m_wr = 0;
    m_tail = 0;
    foreach (m_rd[c]) m_rd[c] = 0;
    foreach (wait_cycles[c]) wait_cycles[c] = 0;
    m_expected = '0;
    m_have_count = 0;
    m_seen_bos = 0;
    m_armed = 0;
    m_bad = 0;
    m_last_tv = 0;
    expired_seen.delete();
    m_streaming = 0;
    copy_due = 0;
    apply_due = 0;
    shadow_pack = PACK_CFG_RESET;
    shadow_run = RUN_CFG_RESET;
    shadow_hit_limit = HIT_LIMIT_RESET;
    latency_shadowed = 0;
    bad_lag1 = 0;
    bad_lag2 = 0;
    bad_lag3 = 0;
    m_checked = {};
    m_checked_base = 0;
    m_committed = 0;
    m_events_committed = '0;
  endtask

  task automatic drain();
    set_pop(70);
    idle(10);
    while (m_rd[Consumers-1] != m_wr || m_queue.size() != 0 || m_open_valid
           || m_pending.size() != 0) begin
      idle(1);
    end
    for (int c = 0; c < Consumers; c++) begin
      while (m_rd[c] != m_wr) idle(1);
    end
    idle(5);
  endtask

  // Latency 16 raised to 15,926 while engine 0 is slow, lowered and raised again, at
  // begin-of-spill and by an apply with no spill open. Windows that start before ones already
  // queued must stay covered by every engine's export.
  task automatic trigger_gap(int unsigned count);
    repeat (count) begin
      trigger();
      idle($urandom_range(10, 40));
    end
  endtask

  task automatic apply_latency(latency_t latency);
    // no message is decoded across the change
    idle(3);
    cfg.latency = latency;
    idle(3);
  endtask

  task automatic bos_latency(latency_t latency);
    shadow_latency = latency;
    latency_shadowed = 1;
    begin_spill();
    latency_shadowed = 0;
  endtask

  task automatic latency_steps();
    int unsigned out_of_order_before;
    $display("[%0d] phase 13: latency raised behind a slow engine, lowered and raised again",
             edges);
    out_of_order_before = m_queued_out_of_order;
    cfg.window = 11'd40;
    set_pop(100);
    pop_percent[0] = 0;
    pop_percent[5] = 4;
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    apply_latency(14'd16);
    begin_spill();
    trigger_gap(6);

    // raised at begin-of-spill behind six requests
    bos_latency(14'd15926);
    trigger_gap(6);
    pop_percent[0] = 3;
    trigger_gap(6);

    // lowered and raised again by apply while no spill is open
    send(MSG_EOS, '0);
    apply_latency(14'd16);
    trigger_gap(5);
    apply_latency(14'd15926);
    trigger_gap(5);
    pop_percent[0] = 100;
    idle(200);
    pop_percent[0] = 0;

    // lowered and raised again at begin-of-spill
    trigger_gap(4);
    bos_latency(14'd16);
    trigger_gap(4);
    bos_latency(14'd15926);
    trigger_gap(4);
    bos_latency(14'd200);
    trigger_gap(4);
    idle(500);
    drain();
    $display("  %0d windows start before one queued for engine 0, %0d queued entries checked",
             m_queued_out_of_order - out_of_order_before, queued_checks);
    if (m_queued_out_of_order - out_of_order_before < 10) begin
      $error("phase 13: too few requests out of order");
      errors++;
    end
  endtask

  // Every request carries the packing in force when it was taken: triggers at their sampling
  // edge, frames from their begin-of-spill, lost runs from their first request
  task automatic pack_steps();
    $display("[%0d] phase 17: packing settings of triggers, frames and lost runs", edges);

    // changes at random edges around triggers, with no spill open
    set_pop(100);
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    send(MSG_EOS, '0);
    fork
      repeat (80) begin
        trigger();
        idle($urandom_range(0, 2));
      end
      repeat (120) begin
        apply_pack($urandom_range(0, 1), $urandom_range(PACK_TOT_MIN, PACK_TOT_MAX));
        idle($urandom_range(0, 3));
      end
    join
    drain();

    // begin-of-spill copies with triggers pending, right before and after each copy
    set_pop(0);
    set_pack(1, PACK_TOT_MIN);
    begin_spill();
    repeat (10) trigger();
    set_pack(0, PACK_TOT_MAX);
    send_burst('{MSG_TRIGGER, MSG_TRIGGER, MSG_BOS, MSG_TRIGGER, MSG_TRIGGER});
    set_pack(1, 13);
    send_burst('{MSG_TRIGGER, MSG_BOS, MSG_TRIGGER});
    idle(20);
    set_pop(30);
    idle(200);
    drain();

    // a lost run keeps its first trigger's packing through an apply, a new spill opens another
    set_pop(0);
    set_pack(1, 17);
    begin_spill();
    repeat (34) trigger();
    send(MSG_EOS, '0);
    apply_pack(1, 9);
    repeat (3) trigger();
    set_pack(0, 12);
    begin_spill();
    repeat (3) trigger();
    idle(20);
    drain();

    // frames take the packing of their spill, also when pending or lost at a change
    set_pop(20);
    set_run(RUN_STREAMING, 128, 11'd600);
    set_pack(1, 10);
    begin_spill();
    idle(64 * 10);
    set_pack(0, 16);
    begin_spill();
    idle(64 * 6);
    set_pop(0);
    set_pack(1, PACK_TOT_MAX);
    begin_spill();
    idle(64 * 40);
    set_pack(1, 11);
    begin_spill();
    idle(64 * 3);
    set_pop(100);
    drain();
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    set_pack(0, 12);
    begin_spill();
    repeat (3) trigger();
    drain();

    $display("  packed triggers %0d, frames %0d, runs %0d, unpacked requests %0d", packed_triggers,
             packed_frames, packed_runs, unpacked_requests);
    $display("  %0d short ToT widths, changes with triggers pending %0d, with frames pending %0d",
             tot_bits_seen.num(), pending_triggers_at_change, pending_frames_at_change);
    $display("  triggers taken at an apply %0d, at a copy %0d, joined runs of other packing %0d",
             triggers_at_apply, triggers_at_copy, runs_kept_pack);
    if (packed_triggers == 0 || packed_frames == 0 || packed_runs == 0 || unpacked_requests == 0 ||
        tot_bits_seen.num() < 8 || pending_triggers_at_change == 0 ||
        pending_frames_at_change == 0 || triggers_at_apply == 0 || triggers_at_copy == 0 ||
        runs_kept_pack == 0) begin
      $error("phase 17: a packing case was not reached");
      errors++;
    end
  endtask

  // Mixed types, request-flag changes, begin-of-spill messages and number jumps against a full
  // FIFO. The specification holds the open run and four closed ones, so four run breaks in a
  // stall keep every event and a fifth drops its trigger and every later one. A type change is
  // no break.
  localparam int unsigned RunsHeld = 5;

  typedef struct {
    event_num_t  number;
    event_type_t event_type;
    spill_num_t  spill;
    bit          lost;
    bit          dropped;
    event_type_t run_type;
  } stall_trigger_t;

  stall_trigger_t stall_sent[$];
  request_t       stall_taken[$];
  bit             stall_watch;
  int unsigned    stall_count;
  int unsigned    stall_runs;
  bit             stall_break;
  bit             stall_full;
  event_type_t    stall_run_type;
  int unsigned    stall_lost_start;
  int unsigned    stall_dropped_start;

  // entries as the builder takes them
  always @(posedge clk) begin
    if (rst_n && stall_watch && req_pop[Consumers-1] && req_valid[Consumers-1]) begin
      stall_taken.push_back(req[Consumers-1]);
    end
  end

  // start a round from an empty FIFO with the consumers held
  task automatic stall_round(string name);
    set_pop(0);
    idle(2 * Depth + 10);
    if (fill !== '0) begin
      $error("%s: FIFO holds %0d entries at the start", name, fill);
      errors++;
    end
    $display("[%0d]   %s", edges, name);
    stall_lost_start = seen_lost;
    stall_dropped_start = seen_dropped;
    stall_count = 0;
    stall_runs = 0;
    stall_break = 0;
    stall_full = 0;
  endtask

  // drive one message for one edge, then wait out the gap
  task automatic stall_message(logic [2:0] kind, event_type_t kind_type, event_num_t number,
                               int unsigned gap, bit good_ref);
    timing_msg_t msg;
    spill_time_t st;
    st = (kind == MSG_BOS) ? '0 : spill_time + 2;
    msg.kind = kind;
    msg.event_type = kind_type;
    msg.event_num = number;
    msg.spill_num = spill_num;
    msg.ref_tick = st[19:4] - cfg.resync_offset + (good_ref ? 16'd0 : 16'd3);
    timing_valid = 1'b1;
    timing_msg = msg;
    @(negedge clk);
    timing_valid = 1'b0;
    timing_msg = '0;
    repeat (gap - 1) @(negedge clk);
  endtask

  // Let every consumer take what is left. The wait is bounded so that a unit which lost
  // entries still reaches the event check instead of the watchdog.
  task automatic stall_drain();
    int unsigned waited;
    set_pop(70);
    idle(10);
    waited = 0;
    while ((fill !== '0 || m_rd[Consumers-1] != m_wr || m_queue.size() != 0 || m_open_valid
            || m_pending.size() != 0) && waited < 4000) begin
      idle(1);
      waited++;
    end
    if (waited >= 4000) begin
      $error("stall: unit and model not drained after %0d cycles", waited);
      errors++;
    end
    $display("    %0d triggers, %0d lost, %0d dropped", stall_count, seen_lost - stall_lost_start,
             seen_dropped - stall_dropped_start);
  endtask

  // send a trigger and note the event the specification expects of it
  task automatic stall_trigger(event_type_t kind_type, int unsigned gap, bit good_ref = 1);
    stall_trigger_t t;
    t.number = next_num;
    t.event_type = kind_type;
    t.spill = spill_num;
    t.lost = stall_count >= Depth;
    t.dropped = 0;
    if (t.lost) begin
      if (stall_runs == 0) begin
        stall_runs = 1;
        stall_run_type = kind_type;
      end else if (stall_break && !stall_full) begin
        if (stall_runs == RunsHeld) stall_full = 1;
        else begin
          stall_runs++;
          stall_run_type = kind_type;
        end
      end
      t.dropped = stall_full;
    end
    t.run_type = stall_run_type;
    stall_sent.push_back(t);
    stall_count++;
    stall_break = 0;
    stall_message(MSG_TRIGGER, kind_type, next_num, gap, good_ref);
    next_num++;
  endtask

  task automatic stall_bos(int unsigned gap);
    spill_num++;
    stall_message(MSG_BOS, event_type, '0, gap, 1);
    next_num = $urandom_range(1000);
    stall_break = 1;
  endtask

  task automatic stall_jump();
    next_num += 24'($urandom_range(2, 300));
    stall_break = 1;
  endtask

  // a new spill number without a begin-of-spill, the numbers running on
  task automatic stall_spill();
    spill_num++;
    stall_break = 1;
  endtask

  // triggers whose type alternates between two values every one or two triggers
  task automatic stall_mixed(int unsigned count, int unsigned max_gap, bit good_ref = 1);
    event_type_t kind_type;
    int unsigned left;
    kind_type = 5'd9;
    left = 0;
    repeat (count) begin
      if (left == 0) begin
        kind_type = kind_type == 5'd9 ? 5'd14 : 5'd9;
        left = $urandom_range(1, 2);
      end
      left--;
      stall_trigger(kind_type, $urandom_range(1, max_gap), good_ref);
    end
  endtask

  task automatic stall_plain(int unsigned count, int unsigned max_gap);
    repeat (count) stall_trigger(event_type, $urandom_range(1, max_gap));
  endtask

  // Every trigger leaves once in trigger order with its own number and spill, lost exactly when
  // it found the FIFO full, with its own type or else its run's first type, unless the bound
  // drops it
  task automatic stall_check(int unsigned dropped_seen, int unsigned dropped_expected);
    stall_trigger_t events[$];
    int unsigned k;
    int unsigned bad;
    foreach (stall_taken[i]) begin
      for (int n = 0; n < int'(stall_taken[i].run_count); n++) begin
        stall_trigger_t e;
        e.number = stall_taken[i].event_num + event_num_t'(n);
        e.event_type = stall_taken[i].event_type;
        e.spill = stall_taken[i].spill_num;
        e.lost = stall_taken[i].is_run && stall_taken[i].flags.lost;
        events.push_back(e);
      end
    end
    k = 0;
    bad = 0;
    foreach (stall_sent[i]) begin
      stall_trigger_t want;
      want = stall_sent[i];
      if (want.dropped) continue;
      if (k >= events.size()) begin
        if (bad < 5) $error("stall: trigger %0d (number %0d) left no event", i, want.number);
        bad++;
        continue;
      end
      if (events[k].number != want.number || events[k].spill != want.spill ||
          events[k].lost != want.lost ||
          events[k].event_type != (want.lost ? want.run_type : want.event_type)) begin
        if (bad < 5)
          $error("stall: trigger %0d left as number %0d spill %0d lost %0b type %0d, expected number %0d spill %0d lost %0b type %0d",
                 i, events[k].number, events[k].spill, events[k].lost, events[k].event_type,
                 want.number, want.spill, want.lost, want.lost ? want.run_type : want.event_type);
        bad++;
      end
      k++;
    end
    if (k != events.size()) begin
      $error("stall: %0d events beyond the triggers sent", events.size() - k);
      bad++;
    end
    errors += bad;
    $display("  stall: %0d triggers, %0d events checked, %0d mismatches", stall_sent.size(),
             events.size(), bad);
    check_count("stall DROPPED_EVENTS", dropped_seen, dropped_expected);
  endtask

  task automatic stall_steps();
    int unsigned dropped_before;
    int unsigned lost_before;
    int unsigned lost_expected;
    $display("[%0d] phase 18: mixed types, flags, spills and jumps against a full FIFO", edges);
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    idle(3);
    cfg.latency = 14'd16;
    cfg.window  = 11'd1991;
    idle(3);
    begin_spill();
    drain();
    stall_sent = {};
    stall_taken = {};
    stall_watch = 1;
    dropped_before = seen_dropped;
    lost_before = seen_lost;

    // 36 triggers fill the FIFO, then 24 of two types
    stall_round("mixed types");
    stall_plain(36, 2);
    stall_mixed(24, 3);
    stall_drain();

    // four begin-of-spill messages among them
    stall_round("begin-of-spill messages");
    begin_spill();
    stall_plain(34, 2);
    for (int i = 0; i < 4; i++) begin
      stall_bos($urandom_range(1, 3));
      stall_mixed(3, 3);
    end
    stall_drain();

    // A failing reference tick flags the triggers after it until one passes, then time turns
    // invalid and valid again: four flag changes, each a break
    stall_round("request-flag changes");
    begin_spill();
    stall_plain(33, 2);
    stall_mixed(3, 3);
    stall_trigger(5'd9, 2, 0);
    stall_break = 1;
    stall_trigger(5'd14, 1);
    stall_break = 1;
    stall_mixed(3, 3);
    time_valid_next = 1'b0;
    idle(3);
    stall_break = 1;
    stall_mixed(4, 3);
    time_valid_next = 1'b1;
    idle(3);
    stall_break = 1;
    stall_mixed(4, 3);
    stall_drain();

    // two number jumps, a new spill number and a begin-of-spill, within the bound
    stall_round("number jumps");
    begin_spill();
    stall_plain(35, 2);
    stall_jump();
    stall_mixed(3, 2);
    stall_spill();
    stall_mixed(2, 2);
    stall_bos(1);
    stall_mixed(3, 3);
    stall_jump();
    stall_mixed(4, 3);
    stall_drain();
    check_count("stall drops within the bound", seen_dropped - dropped_before, 0);

    // a fifth run break drops its trigger and those after it until a run enters the FIFO
    stall_round("one break beyond the bound");
    begin_spill();
    stall_plain(33, 2);
    repeat (5) begin
      stall_jump();
      stall_mixed(2, 2);
    end
    stall_drain();
    stall_watch = 0;

    lost_expected = 0;
    foreach (stall_sent[i]) lost_expected += int'(stall_sent[i].lost && !stall_sent[i].dropped);
    check_count("stall LOST_TRIGGERS", seen_lost - lost_before, lost_expected);
    stall_check(seen_dropped - dropped_before, 2);
  endtask

  task automatic check_count(string name, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $error("%s: %0d pulses, model %0d", name, seen, expected);
      errors++;
    end else begin
      $display("  %-16s %0d", name, seen);
    end
  endtask

  initial begin
    timing_valid = 1'b0;
    timing_msg = '0;
    run_cfg = RUN_CFG_RESET;
    frame_mark = '0;
    frame_open = 1'b0;
    frame_open_start = '0;
    now = coarse_t'($urandom());
    spill_time = $urandom();
    time_valid_next = 1'b1;
    cfg = '0;
    cfg.latency = 14'd200;
    cfg.window = 11'd62;
    cfg.hit_limit = 11'd2047;
    cfg.resync_offset = 16'($urandom());
    pack_cfg = PACK_CFG_RESET;
    shadow_pack = PACK_CFG_RESET;
    apply_due = 0;
    shadow_run = RUN_CFG_RESET;
    shadow_hit_limit = cfg.hit_limit;
    m_committed = 0;
    m_events_committed = '0;
    m_checked_base = 0;
    spill_num = 16'($urandom());
    event_type = 5'd3;
    next_num = 24'hFFFFF0;
    set_pop(0);
    m_last_order = '0;
    latency_shadowed = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    // +LATENCY_ONLY runs the latency changes alone
    if ($test$plusargs("LATENCY_ONLY")) begin
      latency_steps();
      check_count("triggers", seen_triggers, m_triggers);
      check_count("lost triggers", seen_lost, m_lost);
      check_count("TMR disagreements", seen_tmr, upsets);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("PASS: trigger unit latency changes, %0d FIFO entries checked", m_wr);
      $finish;
    end

    // +STALL_ONLY runs the full-FIFO cases alone
    if ($test$plusargs("STALL_ONLY")) begin
      stall_steps();
      check_count("triggers", seen_triggers, m_triggers);
      check_count("lost triggers", seen_lost, m_lost);
      check_count("dropped events", seen_dropped, m_dropped);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("PASS: trigger unit against a full FIFO, %0d FIFO entries checked", m_wr);
      $finish;
    end

    // Triggers before any begin-of-spill carry no_spill and set the count
    $display("[%0d] phase 1: triggers before begin-of-spill, number rollover", edges);
    set_pop(60);
    repeat (30) begin
      trigger();
      idle($urandom_range(0, 6));
    end
    drain();

    // Normal operation with a jump and random consumers
    $display("[%0d] phase 2: spill with random consumers and a number jump", edges);
    begin_spill();
    for (int i = 0; i < 200; i++) begin
      for (int c = 0; c < Consumers; c++) pop_percent[c] = $urandom_range(10, 100);
      if (i == 77) next_num += 5;

      // upset one copy of engine 3's read position and of the check state under traffic
      if (i == 120) begin
        dut.u_fifo.u_pointers.upset(1, 3 * (TRIG_PTR_W + 1));
        dut.u_decode.u_state.upset(2, 5);
        upsets += 1;  // both disagree in the same single cycle
      end
      if (i % 50 == 49) begin
        idle(2);
        cfg.latency = 14'($urandom_range(LATENCY_MIN, LATENCY_MAX));
      end
      idle(1);
      trigger();
      idle($urandom_range(0, 12));
    end
    drain();

    // Overflow burst: a run, a number jump inside it and a begin-of-spill while runs wait
    $display("[%0d] phase 3: overflow burst across a number jump and a begin-of-spill", edges);
    set_pop(0);
    repeat (40) trigger();

    // upset two stored entries that no consumer has read yet
    dut.u_fifo.u_ram.flip_bit((m_tail + 5) % Depth, 37);
    dut.u_fifo.u_ram.flip_bit((m_tail + 7) % Depth, $bits(request_t) + 1);
    dut.u_fifo.u_ram.flip_bit((m_tail + 7) % Depth, $bits(request_t) + 3);
    double_errors[m_tail+7] = '0;
    expected_ecc += Consumers;
    expected_ecc_double += Consumers;

    // and two bits of the event number of another, which reaches every consumer unmended
    flip_entry(m_tail + 9, $bits(request_t) - 27);
    flip_entry(m_tail + 9, $bits(request_t) - 18);
    expected_ecc_double += Consumers;

    // a resync failure in the burst: later triggers carry the flag, so they start a new run
    trigger(0);
    repeat (3) trigger();
    next_num += 9;
    repeat (4) trigger();
    begin_spill();
    repeat (6) trigger();

    // a type change joins the open run
    event_type = 5'd7;
    repeat (3) trigger();

    // a begin-of-spill that keeps the spill number and the numbering still closes the run
    send(MSG_BOS, '0);
    repeat (3) trigger();
    idle(20);
    drain();

    // Run queue overflow: number jumps force new runs until the queue is full
    $display("[%0d] phase 4: run queue full, triggers dropped", edges);
    set_pop(0);
    repeat (34) trigger();
    for (int i = 0; i < 10; i++) begin
      event_type = 5'(i);
      next_num += 2;
      trigger();
      idle($urandom_range(0, 3));
    end
    idle(30);
    pop_percent[Consumers-1] = 100;
    idle(4);
    for (int i = 0; i < 8; i++) begin
      event_type = 5'(i + 10);
      next_num += 2;
      trigger();
    end
    drain();

    // Triggers at 2 MHz into a slow consumer, then the FIFO drains
    $display("[%0d] phase 5: 2 MHz triggers, full FIFO, later triggers enter again", edges);
    cfg.latency = 14'd15926;
    cfg.window  = 11'd1991;
    begin_spill();
    event_type = 5'd1;
    set_pop(100);
    pop_percent[Consumers-1] = 0;
    for (int i = 0; i < 70; i++) begin
      fork
        trigger();
        begin
          idle(150);
          if (i % 6 == 5) pop_percent[Consumers-1] = 100;
          idle(1);
          pop_percent[Consumers-1] = 0;
        end
      join
      idle(3);
    end
    if (m_lost == 0) begin
      $error("phase 5: the FIFO never overflowed");
      errors++;
    end
    set_pop(100);
    idle(300);
    begin
      int unsigned lost_before;
      lost_before = m_lost;
      repeat (60) begin
        trigger();
        idle(153);
      end
      if (m_lost > lost_before) begin
        $error("phase 5: %0d triggers lost after the FIFO drained", m_lost - lost_before);
        errors++;
      end
    end
    drain();

    // Expiry while one engine stalls, through a counter rollover
    $display("[%0d] phase 6: expiry sweep through a rollover", edges);
    set_pop(100);
    pop_percent[3] = 0;
    repeat (3) begin
      trigger();
      idle(500);
    end
    idle(36_000);
    pop_percent[3] = 100;
    drain();

    // Malformed kinds, resync errors and a fast-domain reset
    $display("[%0d] phase 7: malformed kinds, resync errors, time invalid", edges);
    cfg.latency = 14'd16;
    cfg.window  = 11'd1;
    set_pop(80);
    trigger();
    send(3'b000, 24'd5);
    trigger();
    send(3'b011, 24'd5);
    send(3'b111, 24'd5);
    trigger();
    trigger(0);
    trigger();
    trigger();
    send(MSG_EOS, '0, 0);
    trigger();
    send(MSG_EOS, '0);
    trigger();
    trigger();
    send(3'b110, 24'd1);
    send(3'b101, 24'd1);
    idle(5);
    time_valid_next = 1'b0;
    idle(3);
    trigger(0);
    trigger(0);
    trigger();
    idle(3);
    begin_spill();
    time_valid_next = 1'b1;
    trigger();
    trigger(0);
    trigger();
    drain();

    // Core reset with a full FIFO and an open run: nothing is offered in reset and the
    // unit starts empty, without a count or a spill, after it
    $display("[%0d] phase 8: core reset in mid-traffic", edges);
    cfg.latency = 14'd200;
    set_pop(0);
    repeat (40) trigger();
    idle(10);
    set_pop(50);
    idle(5);
    rst_n = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (req_valid !== '0 || fill !== '0) begin
        $error("in reset: valid %b fill %0d", req_valid, fill);
        errors++;
      end
    end
    model_reset();
    rst_n = 1'b1;
    trigger();
    trigger();
    begin_spill();
    repeat (10) trigger();
    drain();

    // Streaming: marks become requests, triggers are only counted and checked
    $display("[%0d] phase 9: streaming frames, triggers ignored, export holds the open frame",
             edges);
    set_pop(100);
    set_run(RUN_STREAMING, 128, 11'd700);
    begin_spill();
    for (int i = 0; i < 250; i++) begin
      if (i >= 100) begin
        for (int c = 0; c < Consumers; c++) pop_percent[c] = $urandom_range(20, 100);
      end
      idle($urandom_range(20, 90));
      if (i % 7 == 3) trigger(i % 21 != 3);
      if (i == 150) next_num += 3;
    end
    drain();

    // Lost frames: a full FIFO, runs split by the resync flag and by spills, then a full run
    // queue drops frames
    $display("[%0d] phase 10: frames into a full FIFO, lost runs and dropped frames", edges);
    set_pop(0);
    idle(64 * 36);
    trigger(0);
    idle(64 * 3);
    trigger();
    idle(64 * 3);
    begin_spill();
    idle(64 * 3);
    send_burst('{MSG_BOS, MSG_BOS, MSG_BOS, MSG_BOS});
    idle(64 * 2);
    set_pop(100);
    drain();

    // Mode changes with requests pending in the FIFO
    $display("[%0d] phase 11: mode changes with requests pending", edges);
    set_pop(40);
    pop_percent[Consumers-1] = 3;
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    begin_spill();
    repeat (20) begin
      trigger();
      idle($urandom_range(0, 10));
    end
    set_run(RUN_STREAMING, 1991, 11'd300);
    send_burst('{MSG_TRIGGER, MSG_BOS, MSG_TRIGGER});
    idle(5000);
    set_run(RUN_STREAMING, 257, 11'd5);
    send_burst('{MSG_BOS, MSG_TRIGGER});
    idle(2000);
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    send_burst('{MSG_BOS, MSG_TRIGGER});
    repeat (20) begin
      trigger();
      idle($urandom_range(0, 10));
    end
    drain();

    // A fast-domain reset and an end-of-spill end frames early
    $display("[%0d] phase 12: fast reset and end-of-spill in a frame", edges);
    set_pop(100);
    set_run(RUN_STREAMING, 200, 11'd2047);
    begin_spill();
    idle(1000);
    fast_reset_seen();
    idle(500);
    begin_spill();
    idle(700);
    send(MSG_EOS, '0);
    idle(600);
    begin_spill();
    idle(300);
    drain();

    // Frames of odd length end on either side of a core edge. A message one tick before a
    // frame end counts for that frame, one at the end only for the next, whether it fails or
    // passes the resync check.
    $display("[%0d] phase 13: resync checks next to frame ends", edges);
    set_pop(100);
    set_run(RUN_STREAMING, 129, 11'd2047);
    begin_spill();
    for (int i = 0; i < 16; i++) begin
      send_before_frame_end(MSG_TRIGGER, i % 4 < 2 ? 1 : 0, i % 2 == 1);
      idle($urandom_range(0, 40));
    end
    send_before_frame_end(MSG_EOS, 1, 0);
    idle(200);
    begin_spill();
    send_before_frame_end(MSG_EOS, 1, 1);
    idle(100);
    drain();

    // A begin-of-spill and an end-of-spill cut a frame that the full FIFO makes lost, right
    // behind a run of lost frames with the next number: the short frame opens a run of its own
    $display("[%0d] phase 14: lost short frames after a run of lost frames", edges);
    set_pop(0);
    set_run(RUN_STREAMING, 128, 11'd2047);
    begin_spill();
    idle(64 * 36);
    begin_spill();
    idle(64 * 3 + 17);
    send(MSG_EOS, '0);
    idle(100);
    set_pop(100);
    drain();
    set_run(RUN_TRIGGERED, 128, 11'd2047);
    begin_spill();
    repeat (3) trigger();
    drain();

    // Begin-of-spill messages cut frames while the FIFO and the run queue are full. A cut frame
    // that finds the queue full is dropped, and it still counts as a frame and a short frame.
    $display("[%0d] phase 15: short frames dropped at a full run queue", edges);
    begin
      int unsigned frames_before, short_before, dropped_before, lost_before, cut_before;
      int unsigned model_frames, model_short, model_dropped, model_lost;
      set_pop(0);
      set_run(RUN_STREAMING, 128, 11'd2047);
      begin_spill();
      idle(64 * 36 + 20);
      frames_before = seen_frames;
      short_before = seen_short;
      dropped_before = seen_dropped;
      lost_before = seen_lost;
      cut_before = m_short_dropped;
      model_frames = m_frames;
      model_short = m_short;
      model_dropped = m_dropped;
      model_lost = m_lost;
      send_burst('{MSG_BOS, MSG_BOS, MSG_BOS, MSG_BOS, MSG_BOS, MSG_BOS, MSG_BOS});
      idle(20);
      check_count("phase 15 frames", seen_frames - frames_before, m_frames - model_frames);
      check_count("phase 15 short", seen_short - short_before, m_short - model_short);
      check_count("phase 15 dropped", seen_dropped - dropped_before, m_dropped - model_dropped);
      check_count("phase 15 lost", seen_lost - lost_before, m_lost - model_lost);
      if (m_short_dropped - cut_before < 2) begin
        $error("phase 15: %0d short frames dropped, expected at least 2",
               m_short_dropped - cut_before);
        errors++;
      end
      set_pop(100);
      drain();
      set_run(RUN_TRIGGERED, 128, 11'd2047);
      begin_spill();
      repeat (3) trigger();
      drain();
    end

    // A run closes when it holds 65,535 triggers, and the next trigger opens a run of its own
    $display("[%0d] phase 16: a lost run of 65,535 triggers closes", edges);
    begin
      logic [2:0] kinds[];
      int unsigned full_before;
      full_before = m_full_runs;
      set_pop(0);
      set_run(RUN_TRIGGERED, 128, 11'd2047);
      begin_spill();
      idle(5);
      kinds = new[32 + 65_535 + 3];
      foreach (kinds[i]) kinds[i] = MSG_TRIGGER;
      send_burst(kinds);
      idle(5);
      if (m_full_runs - full_before != 1) begin
        $error("phase 16: %0d full runs closed, expected 1", m_full_runs - full_before);
        errors++;
      end
      set_pop(100);
      drain();
    end

    pack_steps();

    latency_steps();

    stall_steps();

    // Model self-check: every sent trigger appears in order, unless dropped
    $display("[%0d] final checks", edges);
    begin
      int unsigned k;
      k = 0;
      foreach (m_fifo[i]) begin
        for (int n = 0; n < m_fifo[i].entry.run_count; n++) begin
          while (k < m_sent.size() && m_sent[k].dropped) k++;
          if (k >= m_sent.size() || m_sent[k].entry.event_num != m_fifo[i].entry.event_num + n) begin
            $error("model order check failed at entry %0d", i);
            errors++;
          end
          k++;
        end
      end
      while (k < m_sent.size() && m_sent[k].dropped) k++;
      if (k != m_sent.size()) begin
        $error("model lost %0d triggers", m_sent.size() - k);
        errors++;
      end
    end
    check_count("triggers", seen_triggers, m_triggers);
    check_count("malformed", seen_malformed, m_malformed);
    check_count("number jumps", seen_jumps, m_jumps);
    check_count("resync errors", seen_resync, m_resync);
    check_count("lost triggers", seen_lost, m_lost);
    check_count("dropped events", seen_dropped, m_dropped);
    check_count("begin-of-spill", seen_bos, m_bos);
    check_count("expired", seen_expired, expired_before_reset + expired_seen.num());
    check_count("ECC corrected", seen_ecc, expected_ecc);
    check_count("TMR disagreements", seen_tmr, upsets);
    check_count("ECC detected", seen_ecc_double, expected_ecc_double);
    check_count("frames", seen_frames, m_frames);
    check_count("short frames", seen_short, m_short);
    check_count("ignored triggers", seen_ignored, m_ignored);
    $display("  frames lost %0d, dropped %0d", m_frames_lost, m_frames_dropped);
    $display("  lost short frames kept apart from a run %0d", short_alone);
    $display("  frames ending after a core edge %0d, %0d flagged otherwise than at the edge",
             late_frames, late_flag_changed);
    $display("  frame holds checked on %0d engine edges, %0d on a queued frame", hold_checks,
             tight_holds);
    if (m_frames_lost == 0 || m_frames_dropped == 0 || m_short < 4 || m_ignored == 0 ||
        tight_holds == 0 || short_alone < 2 || late_flag_changed < 4) begin
      $error("a streaming case was not reached");
      errors++;
    end
    $display("  longest wait for a head entry: %0d cycles", worst_wait);
    $display("  age-out export checked on %0d engine edges", exports_checked);
    $display("  outputs known on %0d of %0d edges from the first reset", known_checks -
             unknown_edges, known_checks);
    if (exports_checked == 0) begin
      $error("age-out export never checked");
      errors++;
    end
    if (m_dropped == 0 || m_lost == 0 || seen_expired == 0 || m_jumps < 2) begin
      $error("a scenario did not reach its case");
      errors++;
    end
    if (!spill_open) begin
      $error("spill_open low after begin-of-spill");
      errors++;
    end

    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: trigger unit, %0d FIFO entries checked", entries_before_reset + m_wr);
    $finish;
  end

endmodule
