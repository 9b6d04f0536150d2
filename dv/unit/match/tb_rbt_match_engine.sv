// Matching engine testbench, with the level-1 buffer

`timescale 1ps / 1ps

module tb_rbt_match_engine;
  import rbt_pkg::*;
  import rbt_ref_walk_pkg::*;

  localparam int unsigned CLOCK_PS = 3215;
  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  localparam group_t GROUP = 3'd5;
  // hits older than this are out of reach of any request still checked
  localparam int unsigned PRUNE_TICKS = 30_000;
  // cycles from a request's trigger time to the trigger FIFO's export of its start
  localparam int unsigned EXPORT_DELAY = 4;
  // The trigger FIFO's sweep visits each entry once per TRIG_FIFO_DEPTH cycles and shows the
  // expired bit two cycles after the visit, so an entry can still look live 2 * depth + 1
  // ticks past the expiry age. The model marks entries that late.
  localparam int unsigned SWEEP_LAG_TICKS = 2 * TRIG_FIFO_DEPTH + 1;
  // reads the engine issues after the read of the hit that stops a request
  localparam int unsigned STOP_READS = 4;

  typedef logic [PTR_W-1:0] ptr_t;

  // Reference request with the time it was made and its place in the pop order
  typedef struct {
    request_t     req;
    request_tag_t tag;
    coarse_t      made_at;
    bit           must_be_incomplete;
    bit           may_be_incomplete;
    bit           before_ring;
    bit           before_reset;
    bit           after_reset;
    bit           check_reads;
    int unsigned  expected_reads;
    int unsigned  reads;
    bit           looked_up;
    coarse_t      wm_at_lookup;
  } pending_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush;
  coarse_t now;
  latency_t latency;
  walk_stream_t stream;
  logic req_valid;
  request_t req;
  logic req_pop;
  logic req_stale;
  logic hold_valid;
  coarse_t hold_start;
  logic oldest_valid;
  coarse_t oldest_start;
  logic ring_rd_req;
  ptr_t ring_rd_ptr;
  logic ring_rd_gnt;
  logic ring_rd_valid;
  walk_hit_t ring_rd_hit;
  logic ring_rd_error;
  logic index_rd_req;
  bucket_t index_rd_bucket;
  logic index_rd_gnt;
  logic index_rd_valid;
  ptr_t index_rd_ptr;
  logic index_rd_error;
  bucket_t loss_bucket;
  logic loss_bit;
  logic started;
  coarse_t ring_wm;
  bucket_t fill_bucket;
  bucket_t freed_bucket;
  coarse_t freed_key;
  assign freed_bucket = bucket_t'(freed_key >> BUCKET_SHIFT);
  ptr_t head;
  ptr_t tail;
  logic [1:0] ecc_corrected;
  logic [1:0] ecc_uncorrectable;
  logic [GROUP_CHANNELS-1:0] ring_loss;
  logic buffer_tmr_error;
  logic status_valid;
  status_t status;
  logic status_pop;
  logic status_corrected;
  logic status_uncorrectable;
  logic frag_valid;
  walk_fragment_t frag;
  logic frag_pop;
  fill_t frag_fill;
  logic engine_tmr_error;

  always #(CLOCK_PS / 2) clk = ~clk;

  rbt_l1_buffer u_buffer (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .now_i              (now),
      .latency_i          (latency),
      .stream_i           (stream),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid),
      .oldest_start_i     (oldest_start),
      .ring_rd_req_i      (ring_rd_req),
      .ring_rd_ptr_i      (ring_rd_ptr),
      .ring_rd_gnt_o      (ring_rd_gnt),
      .ring_rd_valid_o    (ring_rd_valid),
      .ring_rd_hit_o      (ring_rd_hit),
      .ring_rd_error_o    (ring_rd_error),
      .index_rd_req_i     (index_rd_req),
      .index_rd_bucket_i  (index_rd_bucket),
      .index_rd_gnt_o     (index_rd_gnt),
      .index_rd_valid_o   (index_rd_valid),
      .index_rd_ptr_o     (index_rd_ptr),
      .index_rd_error_o   (index_rd_error),
      .loss_bucket_i      (loss_bucket),
      .loss_bit_o         (loss_bit),
      .started_o          (started),
      .ring_wm_o          (ring_wm),
      .fill_bucket_o      (fill_bucket),
      .freed_key_o        (freed_key),
      .head_o             (head),
      .tail_o             (tail),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .ring_loss_o        (ring_loss),
      .tmr_error_o        (buffer_tmr_error)
  );

  rbt_match_engine #(
      .GROUP(GROUP)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .flush_i          (flush),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_pop_o        (req_pop),
      .req_stale_i      (req_stale),
      .hold_valid_o     (hold_valid),
      .hold_start_o     (hold_start),
      .ring_rd_req_o    (ring_rd_req),
      .ring_rd_ptr_o    (ring_rd_ptr),
      .ring_rd_gnt_i    (ring_rd_gnt),
      .ring_rd_valid_i  (ring_rd_valid),
      .ring_rd_hit_i    (ring_rd_hit),
      .ring_rd_error_i  (ring_rd_error),
      .index_rd_req_o   (index_rd_req),
      .index_rd_bucket_o(index_rd_bucket),
      .index_rd_gnt_i   (index_rd_gnt),
      .index_rd_valid_i (index_rd_valid),
      .index_rd_ptr_i   (index_rd_ptr),
      .index_rd_error_i (index_rd_error),
      .loss_bucket_o    (loss_bucket),
      .loss_bit_i       (loss_bit),
      .started_i        (started),
      .ring_wm_i        (ring_wm),
      .fill_bucket_i    (fill_bucket),
      .freed_key_i      (freed_key),
      .head_i           (head),
      .tail_i           (tail),
      .status_valid_o   (status_valid),
      .status_o         (status),
      .status_pop_i     (status_pop),
      .status_corrected_o    (status_corrected),
      .status_uncorrectable_o(status_uncorrectable),
      .frag_valid_o     (frag_valid),
      .frag_o           (frag),
      .frag_pop_i       (frag_pop),
      .frag_fill_o      (frag_fill),
      .tmr_error_o      (engine_tmr_error)
  );

  // Reference state: the hits sent, the loss marks sent and the requests in order
  walk_hit_t sent[$];
  int unsigned sent_index[$];
  int unsigned sent_count;
  int unsigned ecc_expected;
  bit ecc_injected;
  int unsigned upsets_done;
  int unsigned tmr_seen;
  coarse_t loss_keys[$];
  pending_t fifo[$];
  pending_t issued[$];
  walk_fragment_t got_frags[$];
  coarse_t gen_wm;
  coarse_t last_key_coarse;
  pos_t last_key_pos;
  slice_t last_slice;
  event_num_t next_event;
  int unsigned errors;
  int unsigned cycle;
  int unsigned watchdog_cycles;
  int unsigned events_checked;
  int unsigned hits_checked;
  int unsigned truncated_seen;
  int unsigned incomplete_seen;
  int unsigned incomplete_required;
  int unsigned expired_seen;
  int unsigned runs_seen;
  int unsigned loss_seen;
  int unsigned overlaps;
  coarse_t last_end;
  int unsigned rollovers;
  int unsigned hit_permille;
  int unsigned loss_permille;
  int unsigned frag_pop_permille;
  bit frag_hold;
  bit latency_stepped;
  int unsigned refill_max;
  int unsigned refill_wait;
  logic [EXPORT_DELAY-1:0] export_valid;
  coarse_t export_start[EXPORT_DELAY];
  string scenario;
  bit checking;
  // status entries with injected errors: data bits left as read, by event number
  localparam int unsigned StatusDataW = $bits(status_t) - 1;
  bit status_hold;
  bit status_injected;
  int unsigned status_corrected_seen;
  int unsigned status_uncorrectable_seen;
  logic [$bits(status_t)-1:0] status_flipped[event_num_t];
  // fragment words with injected errors: SECDED code width and the words dropped, by event.
  // The engine stores a word without the group bits of its channel, request tag on top.
  localparam int unsigned FragDataW = $bits(walk_fragment_t) - GROUP_W;
  localparam int unsigned FragCodeW = FragDataW + secded_check_w(FragDataW);
  int unsigned frag_dropped[request_tag_t];
  // requests popped since the reset, and the event-number jumps made
  request_tag_t pop_count;
  int unsigned jumps_made;
  bit stale_valid;
  coarse_t stale_before;
  // hits sent before the last fast-domain reset, and the hold check that follows it
  bit reset_done;
  int unsigned reset_sent;
  bit restart_hold_check;
  int unsigned restart_hold_cycles;
  // hits planned at chosen keys, corrections of every hit off, and the read counts
  walk_hit_t planned[$];
  bit walk_off;
  int unsigned reads_since_pop;
  bit looked_up;
  coarse_t wm_at_lookup;
  int unsigned waits_checked;
  // hits of a window keyed at or after its end
  int unsigned late_keys;
  int unsigned reads_checked;
  // watermark the ring starts from after a reset, while windows can still reach behind it
  bit ring_fresh;
  coarse_t ring_first;
  // beats after a reset or flush that keep the watermark at the ring's start
  int unsigned start_beats;
  int unsigned before_ring_seen;

  function automatic bucket_t bucket_of(coarse_t t);
    return t[COARSE_W-1:BUCKET_SHIFT];
  endfunction

  function automatic bit is_before(coarse_t a, coarse_t b);
    coarse_t d = b - a;
    return d != 0 && d < coarse_t'(1 << (COARSE_W - 1));
  endfunction

  // Corrected time of a hit in fine units, in the key's own count
  function automatic longint corrected_of(walk_hit_t h);
    return longint'(h.hit.key.coarse) * 512 + longint'(h.hit.fine) - longint'(h.correction);
  endfunction

  function automatic bit hit_in_window(walk_hit_t h, coarse_t start, window_t len);
    return rbt_ref_walk::in_window(corrected_of(h), longint'(start), longint'(len));
  endfunction

  // Raw key in [from, to) modulo the counter
  function automatic bit key_in(coarse_t key, coarse_t from, coarse_t to);
    return coarse_t'(key - from) < coarse_t'(to - from);
  endfunction

  // Ring reads of a request whose hits are all in the ring and that no write disturbs. The
  // engine reads from the first hit of the start bucket up to the first hit keyed at or after
  // end + REACH, which stops it, and issues STOP_READS more reads (as far as the ring holds
  // hits) before the stop takes effect.
  function automatic int unsigned reads_for(coarse_t start, window_t len);
    coarse_t first;
    coarse_t reach_end;
    int unsigned scanned;
    int unsigned after;
    first = {bucket_of(start), BUCKET_SHIFT'(0)};
    reach_end = start + coarse_t'(len) + coarse_t'(WALK_REACH);
    scanned = 0;
    after = 0;
    foreach (sent[i]) begin
      if (key_in(sent[i].hit.key.coarse, first, reach_end)) scanned++;
      else if (!is_before(sent[i].hit.key.coarse, reach_end)) after++;
    end
    if (after == 0) return scanned;
    return scanned + 1 + ((after - 1 < STOP_READS) ? after - 1 : STOP_READS);
  endfunction

  function automatic bit has_stop(coarse_t start, window_t len);
    coarse_t reach_end;
    reach_end = start + coarse_t'(len) + coarse_t'(WALK_REACH);
    foreach (sent[i]) if (!is_before(sent[i].hit.key.coarse, reach_end)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Time, trigger FIFO read side with its expiry sweep, and the consumer
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + coarse_t'(2);
    if (now > coarse_t'(16'hfffd)) rollovers++;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: cycle %0d", cycle);
    if (rst_n) begin
      if (buffer_tmr_error || engine_tmr_error) begin
        tmr_seen++;
        if (upsets_done == 0) fail("triplicated state disagrees");
      end
      if (ecc_uncorrectable != 0 && !ecc_injected) fail("unexpected uncorrectable error");
      if ((status_corrected || status_uncorrectable) && !status_injected) begin
        fail("status FIFO error with none injected");
      end
      status_corrected_seen += int'(status_corrected);
      status_uncorrectable_seen += int'(status_uncorrectable);
      if (ring_loss != 0) fail("ring overflow in a test that sizes traffic to avoid it");
      if (req_pop) begin
        if (fifo.size() == 0) fail("pop of an empty trigger FIFO");
        else begin
          pending_t popped;
          popped = fifo.pop_front();
          popped.tag = pop_count;
          popped.reads = reads_since_pop;
          popped.looked_up = looked_up;
          popped.wm_at_lookup = wm_at_lookup;
          pop_count++;
          issued.push_back(popped);
        end
        if (refill_max != 0) begin
          refill_wait <= $urandom_range(3, refill_max);
        end
      end else if (refill_wait != 0) begin
        refill_wait <= refill_wait - 1;
      end
      foreach (fifo[i]) begin
        if (is_before(
                fifo[i].req.window_start, now - coarse_t'(EXPIRY_TICKS + SWEEP_LAG_TICKS)
            )) begin
          fifo[i].req.expired = 1'b1;
        end
      end
      if (frag_pop) got_frags.push_back(frag);
      if (req_pop) reads_since_pop <= 0;
      else if (ring_rd_gnt) reads_since_pop <= reads_since_pop + 1;
      // ring watermark when the request first asks for its index entry
      if (req_pop) begin
        looked_up <= 1'b0;
      end else if (index_rd_req && !looked_up) begin
        looked_up <= 1'b1;
        wm_at_lookup <= ring_wm;
      end
    end
  end

  // Export of the request at the engine's read position, as the trigger FIFO presents it
  // Entries queued across a reset are stale and are passed over.
  always @(posedge clk) begin
    int unsigned first;
    first = fifo.size();
    for (int unsigned i = 0; i < fifo.size(); i++) begin
      if (!fifo[i].before_reset) begin
        first = i;
        break;
      end
    end
    export_valid <= {export_valid[EXPORT_DELAY-2:0], first < fifo.size()};
    export_start[0] <= first < fifo.size() ? fifo[first].req.window_start : '0;
    for (int i = 1; i < EXPORT_DELAY; i++) export_start[i] <= export_start[i-1];
  end

  assign oldest_valid = rst_n && export_valid[EXPORT_DELAY-1];
  assign oldest_start = export_start[EXPORT_DELAY-1];

  // Hold across a head refill. After the engine pops a request that reads hits, the
  // trigger FIFO can show its next entry only a few cycles later. The engine must not take
  // that gap for an empty FIFO, so its hold stays on the popped request's window start until
  // the next request is shown. Checked only where the scenario sets hold_gap_check.
  bit hold_gap_check;
  bit popped_reads;
  coarse_t popped_start;
  int unsigned hold_gap_cycles;

  always @(negedge clk) begin
    req_valid = fifo.size() > 0 && refill_wait == 0;
    req = req_valid ? fifo[0].req : '0;
    req_stale = req_valid && fifo[0].before_reset;
    frag_pop = frag_valid && !frag_hold && $urandom_range(0, 999) < frag_pop_permille;
  end

  // Walk mark and correction of a random hit: none with walk off, else a mix that holds
  // both extremes of the correction
  function automatic walk_hit_t with_walk(hit_t h);
    walk_hit_t w;
    w.hit = h;
    w.walk = !walk_off && $urandom_range(0, 1) == 1;
    w.correction = '0;
    if (w.walk) begin
      case ($urandom_range(0, 3))
        0: w.correction = '0;
        1: w.correction = walk_corr_t'(WALK_CORR_MAX);
        default: w.correction = walk_corr_t'($urandom);
      endcase
    end
    return w;
  endfunction

  // Note a hit sent into the ring
  task automatic note_sent(walk_hit_t w);
    stream.hit = w;
    stream.hit_valid = 1'b1;
    sent.push_back(w);
    sent_index.push_back(sent_count);
    sent_count++;
    last_key_coarse = w.hit.key.coarse;
    last_key_pos = w.hit.key.pos;
    last_slice = w.hit.slice;
  endtask

  // Hit stream: random keys in order, watermark at now - CAPTURE_BOUND. Planned hits go
  // first, each once time has reached its key, and hold the watermark at the next of them.
  task automatic beat();
    hit_t h;
    coarse_t lo;
    coarse_t target;
    bit want_hit;
    bit want_loss;
    @(negedge clk);
    stream.hit_valid  = 1'b0;
    stream.loss_valid = 1'b0;
    if (planned.size() > 0) begin
      if (!is_before(now, planned[0].hit.key.coarse)) note_sent(planned.pop_front());
      target = now - coarse_t'(CAPTURE_BOUND);
      if (planned.size() > 0 && is_before(planned[0].hit.key.coarse, target)) begin
        target = planned[0].hit.key.coarse;
      end
      if (start_beats == 0 && is_before(gen_wm, target)) gen_wm = target;
    end else begin
      if (start_beats == 0 && is_before(gen_wm, now - coarse_t'(CAPTURE_BOUND))) begin
        gen_wm = now - coarse_t'(CAPTURE_BOUND);
      end
      want_hit  = $urandom_range(0, 999) < hit_permille;
      want_loss = !want_hit && $urandom_range(0, 999) < loss_permille;
      if (want_hit || want_loss) begin
        lo = is_before(last_key_coarse, gen_wm) ? gen_wm : last_key_coarse;
        h = '0;
        h.key.coarse = lo + coarse_t'($urandom_range(0, 8));
        if (is_before(now, h.key.coarse)) h.key.coarse = now;
        h.key.pos = (h.key.coarse == last_key_coarse) ? pos_t'($urandom_range(last_key_pos, 31)) :
            pos_t'($urandom_range(0, 31));
        h.fine = fine_t'({h.key.pos, 4'($urandom)});
        h.slice = slice_t'($urandom_range(0, 15));
        h.kind = hit_kind_e'($urandom_range(0, 3));
        h.tot = tot_t'($urandom);
        // Hits of one key take rising slices, so no channel repeats a key
        if (h.key.coarse == last_key_coarse && h.key.pos == last_key_pos) begin
          if (last_slice == slice_t'(GROUP_CHANNELS - 1)) want_hit = 1'b0;
          else h.slice = slice_t'($urandom_range(int'(last_slice) + 1, GROUP_CHANNELS - 1));
        end
        if (want_hit) begin
          note_sent(with_walk(h));
        end else begin
          stream.hit = with_walk(h);
          stream.loss_valid = 1'b1;
          loss_keys.push_back(h.key.coarse);
          last_key_coarse = h.key.coarse;
          last_key_pos = h.key.pos;
          last_slice = h.slice;
        end
      end
    end
    stream.watermark = gen_wm;
    if (start_beats > 0) start_beats--;
    if (ring_fresh && coarse_t'(now - ring_first) > coarse_t'(LATENCY_MAX + 2 * BUCKET_TICKS)) begin
      ring_fresh = 1'b0;
    end
    // forget what no live request can reach
    while (sent.size() > 0 && is_before(
        sent[0].hit.key.coarse, now - coarse_t'(PRUNE_TICKS)
    )) begin
      void'(sent.pop_front());
      void'(sent_index.pop_front());
    end
    while (loss_keys.size() > 0 && is_before(
        loss_keys[0], now - coarse_t'(PRUNE_TICKS)
    ))
      void'(loss_keys.pop_front());
  endtask

  // Make a request at the current time
  task automatic trigger(window_t len, hit_limit_t limit, bit run, bit time_invalid,
                         bit must_be_incomplete);
    pending_t p;
    p.req = '0;
    p.req.is_run = run;
    p.req.event_num = next_event;
    p.req.run_count = run ? run_count_t'(3) : '0;
    p.req.window_start = now - coarse_t'(latency);
    p.req.window_len = len;
    p.req.hit_limit = limit;
    p.req.arrival = now;
    p.req.flags.time_invalid = time_invalid;
    p.made_at = now;
    if (!run && !time_invalid && is_before(p.req.window_start, last_end)) overlaps++;
    if (!run && !time_invalid) last_end = p.req.window_start + coarse_t'(len);
    p.must_be_incomplete = must_be_incomplete;
    p.before_reset = 1'b0;
    p.after_reset = reset_done;
    p.check_reads = 1'b0;
    p.expected_reads = 0;
    p.reads = 0;
    p.before_ring = 1'b0;
    p = placed(p);
    next_event = next_event + event_num_t'(run ? 3 : 1);
    fifo.push_back(p);
  endtask

  // Flags of a window from its start. A ring starts at the watermark of its first beat after a
  // reset and counts every earlier key as freed, so a window that starts before that key is
  // incomplete and still carries every hit the ring holds.
  function automatic pending_t placed(pending_t p);
    bit run;
    bit time_invalid;
    run = p.req.is_run;
    time_invalid = p.req.flags.time_invalid;
    if (ring_fresh && !run && !time_invalid && is_before(p.req.window_start, ring_first)) begin
      p.must_be_incomplete = 1'b1;
      p.before_ring = 1'b1;
    end
    // otherwise only windows that start after a latency step may miss hits
    p.may_be_incomplete = p.must_be_incomplete || latency_stepped;
    // after a latency increase, windows that start behind the old latency may find their
    // first buckets freed
    if (stale_valid && !run && !time_invalid) begin
      if (is_before(p.req.window_start, stale_before)) p.may_be_incomplete = 1'b1;
      else stale_valid = 1'b0;
    end
    return p;
  endfunction

  // Flip one stored bit of the status of issued[position], noting data bits for the check
  task automatic flip_status(int unsigned base, int unsigned position, int unsigned bit_index);
    event_num_t number;
    number = issued[position].req.event_num;
    dut.u_status_fifo.flip_bit((base + position) % STATUS_FIFO_DEPTH, bit_index);
    if (!status_flipped.exists(number)) status_flipped[number] = '0;
    if (bit_index < $bits(status_t) - 1) status_flipped[number][bit_index] ^= 1'b1;
  endtask

  // Check one status entry and its fragment words against the reference
  task automatic check_event(status_t st);
    pending_t p;
    walk_hit_t expected[$];
    walk_fragment_t words[$];
    bit loss_required;
    bit loss_allowed;
    int unsigned n;
    int unsigned k;
    int unsigned drops;
    if (issued.size() == 0) begin
      fail("status entry with no request");
      return;
    end
    p = issued.pop_front();
    if ($isunknown(st)) fail("status entry holds unknown bits");
    if (st.uncorrectable != status_flipped.exists(p.req.event_num)) begin
      fail($sformatf("event %0d: status uncorrectable %0b", p.req.event_num, st.uncorrectable));
    end
    if (status_flipped.exists(p.req.event_num)) begin
      st = st ^ status_flipped[p.req.event_num];
      st.uncorrectable = 1'b0;
    end
    if (st.request_tag != p.tag) begin
      fail($sformatf("event %0d: status tag %0d, expected %0d", p.req.event_num, st.request_tag,
                     p.tag));
    end
    // words with a double-bit error never reach the builder
    drops = frag_dropped.exists(st.request_tag) ? frag_dropped[st.request_tag] : 0;
    if (drops != 0) frag_dropped.delete(st.request_tag);
    while (got_frags.size() < st.hit_count - drops) @(posedge clk);
    for (int i = 0; i < st.hit_count - drops; i++) words.push_back(got_frags.pop_front());
    foreach (words[i]) if ($isunknown(words[i])) fail("fragment word holds unknown bits");
    foreach (words[i]) begin
      if (words[i].request_tag != st.request_tag) fail("fragment word of another request");
    end
    events_checked++;
    if (st.truncated) truncated_seen++;
    if (st.incomplete) incomplete_seen++;
    if (p.must_be_incomplete) incomplete_required++;
    if (p.before_ring) begin
      before_ring_seen++;
      $display("[match] event %0d from %0d, before the ring's start %0d: incomplete %0b, %0d hits",
               p.req.event_num, p.req.window_start, ring_first, st.incomplete, st.hit_count);
    end
    if (st.expired) expired_seen++;
    if (st.loss) loss_seen++;

    // run entries and requests without time read nothing
    if (p.req.is_run || p.req.flags.time_invalid) begin
      runs_seen += p.req.is_run;
      if (st.hit_count != 0 || st.truncated || st.incomplete || st.expired || st.ecc_error) begin
        fail("run or time-invalid entry returned hits or flags");
      end
      return;
    end

    // window arithmetic on the list of hits sent in the request's own time base
    foreach (sent[i]) begin
      if (p.before_reset && sent_index[i] >= reset_sent) continue;
      if (p.after_reset && sent_index[i] < reset_sent) continue;
      if (hit_in_window(sent[i], p.req.window_start, p.req.window_len)) begin
        expected.push_back(sent[i]);
      end
    end
    // A loss keyed in [start, end + REACH) must set the loss bit, and one in the buckets that
    // range touches may, because a mark keyed after the reach end can come after the read.
    loss_required = 1'b0;
    loss_allowed  = 1'b0;
    foreach (loss_keys[i]) begin
      if (rbt_ref_walk::scanned(
              longint'(loss_keys[i]), longint'(p.req.window_start), longint'(p.req.window_len)
          )) begin
        loss_required = 1'b1;
      end
      if (rbt_ref_walk::loss_flags(
              longint'(loss_keys[i]), longint'(p.req.window_start), longint'(p.req.window_len)
          )) begin
        loss_allowed = 1'b1;
      end
    end

    // the engine locates a window only once every hit keyed before end + REACH is in the ring
    if (p.looked_up && !p.before_reset) begin
      waits_checked++;
      if (is_before(p.wm_at_lookup, p.req.window_start + coarse_t'(p.req.window_len) +
                                    coarse_t'(WALK_REACH))) begin
        fail($sformatf("event %0d: index read at ring watermark %0d, before end + REACH",
                       p.req.event_num, p.wm_at_lookup));
      end
    end

    if (p.check_reads) begin
      reads_checked++;
      if (p.reads != p.expected_reads) begin
        fail($sformatf("event %0d: %0d ring reads, expected %0d", p.req.event_num, p.reads,
                       p.expected_reads));
      end
    end

    if (p.must_be_incomplete && !st.incomplete) fail("window behind the freed point not flagged");
    if (!p.may_be_incomplete && st.incomplete) begin
      fail($sformatf(
           "event %0d flagged incomplete with its hits held (start %0d, made at %0d)",
           p.req.event_num,
           p.req.window_start,
           p.made_at
           ));
    end
    if (st.ecc_error != (ecc_expected == p.req.event_num)) fail("ECC error flag wrong");
    if (!st.expired && !st.incomplete) begin
      if (loss_required && !st.loss) fail("loss in the window not flagged");
      if (st.loss && !loss_allowed) fail("loss flagged with no loss near the window");
    end

    // every word must be an expected hit in order: exactly the list, its head, or a subset
    k = 0;
    foreach (words[i]) begin
      walk_fragment_t w = words[i];
      bit found = 1'b0;
      while (k < expected.size()) begin
        walk_hit_t h = expected[k];
        longint relative;
        k++;
        relative = rbt_ref_walk::relative(corrected_of(h), longint'(p.req.window_start));
        if (w.channel == {GROUP, h.hit.slice} && w.kind == h.hit.kind && w.walk == h.walk &&
            w.fine == fine_t'(relative % 512) && w.tot == h.hit.tot &&
            w.rel_coarse == window_t'(relative / 512)) begin
          found = 1'b1;
          break;
        end
        if ((!st.incomplete || p.before_ring) && !st.ecc_error && drops == 0) break;
      end
      if (!found) begin
        fail($sformatf(
             "event %0d word %0d (channel %0d, rel %0d) is not the expected hit",
             p.req.event_num,
             i,
             w.channel,
             w.rel_coarse
             ));
        break;
      end
    end
    hits_checked += words.size();
    foreach (expected[i]) begin
      if (coarse_t'(expected[i].hit.key.coarse - p.req.window_start) >= coarse_t'(p.req.window_len))
        late_keys++;
    end
    n = expected.size();
    if (st.ecc_error) begin
      // the corrupted hit is dropped and every other hit of the window is sent
      // the victim is no longer in the reference, so every hit left in the window is expected
      if (st.hit_count != n || st.truncated) begin
        fail(
            $sformatf(
            "event %0d with a dropped hit: %0d hits, expected %0d", p.req.event_num, st.hit_count, n
            ));
      end
      return;
    end
    if (st.expired || st.incomplete && !p.before_ring) return;
    if (n > p.req.hit_limit) begin
      if (!st.truncated || st.hit_count != p.req.hit_limit) begin
        fail($sformatf(
             "event %0d: %0d hits in window, limit %0d, got %0d truncated %0b",
             p.req.event_num,
             n,
             p.req.hit_limit,
             st.hit_count,
             st.truncated
             ));
      end
    end else if (st.truncated || st.hit_count != n) begin
      fail($sformatf(
           "event %0d: expected %0d hits, got %0d truncated %0b",
           p.req.event_num,
           n,
           st.hit_count,
           st.truncated
           ));
    end
  endtask

  // Status consumer
  initial begin
    status_t st;
    status_pop = 1'b0;
    forever begin
      @(negedge clk);
      status_pop = 1'b0;
      if (status_valid && !status_hold && $urandom_range(0, 3) != 0) begin
        st = status;
        status_pop = 1'b1;
        checking = 1'b1;
        @(negedge clk);
        status_pop = 1'b0;
        check_event(st);
        checking = 1'b0;
      end
    end
  end

  // Plan hits keyed around the edges of [start, end) with corrections of 0 and 4,095 fine
  // and fine times at both ends of a tick, then tail hits keyed at or after end + REACH
  task automatic plan_edges(coarse_t start, window_t len, int unsigned tail);
    coarse_t window_end;
    coarse_t reach_end;
    coarse_t key;
    int unsigned count;
    window_end = start + coarse_t'(len);
    reach_end = window_end + coarse_t'(WALK_REACH);
    key = start - coarse_t'(4);
    while (key != reach_end) begin
      if (key_in(key, start - coarse_t'(2), start + coarse_t'(WALK_REACH + 1)) ||
          key_in(key, window_end - coarse_t'(2), reach_end)) begin
        count = $urandom_range(0, 2);
      end else begin
        count = ($urandom_range(0, 9) == 0);
      end
      plan_key(key, count);
      key++;
    end
    while (tail > 0) begin
      count = $urandom_range(1, (tail < 3) ? tail : 3);
      plan_key(key, count);
      tail -= count;
      key++;
    end
  endtask

  // Plan count hits at one key, in order of their fine times
  task automatic plan_key(coarse_t key, int unsigned count);
    int unsigned fines[$];
    walk_hit_t w;
    for (int unsigned i = 0; i < count; i++) begin
      case ($urandom_range(0, 4))
        0: fines.push_back(0);
        1: fines.push_back(1);
        2: fines.push_back(510);
        3: fines.push_back(511);
        default: fines.push_back($urandom_range(0, 511));
      endcase
    end
    fines.sort();
    // rising slices, so no channel repeats a key
    foreach (fines[i]) begin
      w = '0;
      w.hit.slice = slice_t'(5 * i + $urandom_range(0, 4));
      w.hit.key.coarse = key;
      w.hit.fine = fine_t'(fines[i]);
      w.hit.key.pos = pos_t'(fines[i] >> 4);
      w.hit.kind = hit_kind_e'($urandom_range(0, 3));
      w.hit.tot = tot_t'($urandom);
      w.correction = ($urandom_range(0, 1) == 1) ? walk_corr_t'(WALK_CORR_MAX) : '0;
      w.walk = w.correction != '0 || $urandom_range(0, 1) == 1;
      planned.push_back(w);
    end
  endtask

  task automatic run(int unsigned cycles, int unsigned trigger_permille, int unsigned max_len,
                     int unsigned max_limit);
    for (int unsigned c = 0; c < cycles; c++) begin
      beat();
      if ($urandom_range(0, 999) < trigger_permille && fifo.size() < TRIG_FIFO_DEPTH - 2) begin
        if ($urandom_range(0, 19) == 0) trigger(window_t'(1), '0, 1'b1, 1'b0, 1'b0);
        else if ($urandom_range(0, 49) == 0) trigger(window_t'(10), '1, 1'b0, 1'b1, 1'b0);
        else
          trigger(window_t'($urandom_range(1, max_len)), hit_limit_t'($urandom_range(0, max_limit)),
                  1'b0, 1'b0, 1'b0);
      end
    end
  endtask

  // Change the latency and note how far back the freed point may already be
  task automatic raise_latency(latency_t value);
    if (value > latency) begin
      stale_valid  = 1'b1;
      stale_before = now - coarse_t'(latency);
    end
    latency = value;
  endtask

  // New latency for a round. After an increase no trigger comes until the windows start
  // past the bound the old latency may have reached, so that none of them can be incomplete.
  task automatic round_latency(latency_t value);
    latency_t old;
    old = latency;
    raise_latency(value);
    if (value > old) repeat ((int'(value) - int'(old) + 2 * BUCKET_TICKS) / 2) beat();
  endtask

  // Fast-domain reset: the hit path is flushed and time restarts at 0. Every queued request
  // is stale, and all but the one the engine may be reading must leave incomplete.
  task automatic fast_reset();
    @(negedge clk);
    stream.hit_valid = 1'b0;
    stream.loss_valid = 1'b0;
    flush = 1'b1;
    reset_done = 1'b1;
    reset_sent = sent_count;
    foreach (fifo[i]) begin
      fifo[i].before_reset = 1'b1;
      fifo[i].may_be_incomplete = 1'b1;
      if (i > 0) fifo[i].must_be_incomplete = 1'b1;
    end
    repeat (8) @(negedge clk);
    now = '0;
    gen_wm = now - coarse_t'(CAPTURE_BOUND);
    last_key_coarse = gen_wm;
    ring_fresh = 1'b1;
    ring_first = gen_wm;
    start_beats = 2;
    // the first beat after the flush already carries the restarted watermark
    stream.watermark = gen_wm;
    flush = 1'b0;
  endtask

  task automatic drain();
    int unsigned c = 0;
    // An event still being checked waits for its fragment words, so wait for it too
    while ((fifo.size() != 0 || issued.size() != 0 || status_valid || checking) && c < 200_000) begin
      beat();
      c++;
    end
    if (c >= 200_000) fail("requests did not drain");
  endtask

  task automatic report(string phase);
    $display(
        "[match] %s: %0d sent, %0d events, %0d hits, %0d truncated, %0d incomplete, %0d expired, %0d runs, %0d with loss, %0d rollovers",
        phase, sent.size(), events_checked, hits_checked, truncated_seen, incomplete_seen,
        expired_seen, runs_seen, loss_seen, rollovers);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    pop_count = '0;
    jumps_made = 0;
    checking = 1'b0;
    status_hold = 1'b0;
    status_injected = 1'b0;
    status_corrected_seen = 0;
    status_uncorrectable_seen = 0;
    stale_valid = 1'b0;
    stale_before = '0;
    reset_done = 1'b0;
    reset_sent = 0;
    restart_hold_check = 1'b0;
    restart_hold_cycles = 0;
    events_checked = 0;
    hits_checked = 0;
    truncated_seen = 0;
    incomplete_seen = 0;
    incomplete_required = 0;
    expired_seen = 0;
    runs_seen = 0;
    loss_seen = 0;
    rollovers = 0;
    overlaps = 0;
    sent_count = 0;
    upsets_done = 0;
    tmr_seen = 0;
    ecc_expected = '1;
    ecc_injected = 1'b0;
    last_end = '0;
    watchdog_cycles = 400_000;
    now = 16'hc000;
    latency = 14'd300;
    flush = 1'b0;
    stream = '0;
    next_event = event_num_t'($urandom);
    hit_permille = 250;
    loss_permille = 5;
    frag_pop_permille = 700;
    frag_hold = 1'b0;
    latency_stepped = 1'b0;
    refill_max = 0;
    refill_wait = 0;
    hold_gap_check = 1'b0;
    hold_gap_cycles = 0;
    export_valid = '0;
    gen_wm = now - coarse_t'(CAPTURE_BOUND);
    last_key_coarse = gen_wm;
    last_key_pos = '0;
    last_slice = '0;
    stream.watermark = gen_wm;
    ring_fresh = 1'b1;
    ring_first = gen_wm;
    start_beats = 0;
    before_ring_seen = 0;
    planned.delete();
    walk_off = $test$plusargs("WALK_OFF");
    reads_since_pop = 0;
    reads_checked = 0;
    looked_up = 1'b0;
    waits_checked = 0;
    late_keys = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "overlap";
    if (walk_off) $display("[match] walk correction off in every hit");
    // a falling edge resets every flop before the first clock edge. The reset ends at a falling
    // edge with the watermark the ring starts from, and holds it for the first beats.
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    gen_wm = now - coarse_t'(CAPTURE_BOUND);
    last_key_coarse = gen_wm;
    stream.watermark = gen_wm;
    ring_first = gen_wm;
    start_beats = 2;
    rst_n = 1'b1;
    $display("[match] ring starts at %0d, %0d ticks into bucket %0d", ring_first,
             ring_first[BUCKET_SHIFT-1:0], bucket_of(ring_first));

    case (scenario)
      // Overlapping windows and run entries over several counter rollovers
      "overlap": begin
        $display("[match] overlapping windows across rollovers");
        for (int round = 0; round < 6; round++) begin
          raise_latency(latency_t'($urandom_range(LATENCY_MIN, 600)));
          run(20_000, 40, 400, 2047);
          drain();
          report($sformatf("round %0d latency %0d", round, latency));
        end
        if (rollovers < 3) fail("fewer than three rollovers crossed");
        if (overlaps < 100) fail("too few overlapping windows");
        $display("[match] %0d windows overlapped the one before", overlaps);
        if (runs_seen == 0) fail("no run entry seen");
      end

      // Requests wait behind the current one and the head takes up to 24 cycles to refill
      // after each pop, so only the trigger FIFO's export holds age-out for them. Only the
      // windows that start before the ring's start key may be incomplete.
      "queued": begin
        $display("[match] queued requests with slow head refill");
        refill_max = 24;
        for (int round = 0; round < 3; round++) begin
          round_latency(14'($urandom_range(LATENCY_MIN, 120)));
          run(15_000, 60, 300, 2047);
          drain();
          report($sformatf("round %0d latency %0d", round, latency));
        end
        $display("[match] %0d windows started before the ring's start key", incomplete_required);
        if (incomplete_seen != incomplete_required) begin
          fail("windows flagged incomplete with their hits held");
        end
      end

      // Queued requests whose head refills three cycles after each pop, with the hold
      // checked across every refill
      "hold_gap": begin
        $display("[match] hold across three-cycle head refills");
        refill_max = 3;
        hold_gap_check = 1'b1;
        for (int round = 0; round < 3; round++) begin
          round_latency(14'($urandom_range(LATENCY_MIN, 400)));
          run(8_000, 80, 200, 2047);
          drain();
          report($sformatf("round %0d latency %0d", round, latency));
        end
        $display("[match] hold checked in %0d refill cycles", hold_gap_cycles);
        if (hold_gap_cycles < 200) fail("too few refill cycles checked");
      end

      // Hit limit and truncation, with long windows and small limits
      "limit": begin
        $display("[match] hit limit");
        hit_permille = 400;
        run(20_000, 20, 1000, 20);
        drain();
        report("limit");
        if (truncated_seen == 0) fail("no event truncated");
      end

      // A request expires while the engine waits on a full fragment FIFO
      "expiry": begin
        $display("[match] expiry while waiting on a full fragment FIFO");
        latency = 14'd200;
        hit_permille = 300;
        run(2_000, 20, 300, 2047);
        drain();
        hit_permille = 150;
        frag_hold = 1'b1;
        trigger(window_t'(1991), '1, 1'b0, 1'b0, 1'b0);
        run(1_200, 0, 1, 0);
        hit_permille = 50;
        if (frag_fill != fill_t'(FRAG_FIFO_DEPTH)) fail("fragment FIFO did not fill");
        trigger(window_t'(100), '1, 1'b0, 1'b0, 1'b0);
        trigger(window_t'(1), '0, 1'b1, 1'b0, 1'b0);
        run(EXPIRY_TICKS / 2, 0, 1, 0);
        frag_hold = 1'b0;
        drain();
        report("expiry");
        if (expired_seen < 2) fail("requests did not expire");
        hit_permille = 250;
        run(3_000, 30, 300, 2047);
        drain();
        report("after expiry");
      end

      // A request waiting on a full fragment FIFO, with its window start in the last ticks of a
      // bucket, passes the expiry age. Its expired bit comes as late as the sweep allows, and
      // age-out must not free its start bucket before that, or the event reads as incomplete.
      "expiry_late": begin
        int unsigned incomplete_before;
        $display("[match] late expiry mark, window start at the end of a bucket");
        latency = 14'd200;
        hit_permille = 300;
        run(2_000, 20, 300, 2047);
        drain();
        incomplete_before = incomplete_seen;
        frag_hold = 1'b1;
        trigger(window_t'(1991), '1, 1'b0, 1'b0, 1'b0);
        run(1_200, 0, 1, 0);
        if (frag_fill != fill_t'(FRAG_FIFO_DEPTH)) fail("fragment FIFO did not fill");
        for (int i = 0; i < 3; i++) begin
          while (((now - coarse_t'(latency)) & coarse_t'(BUCKET_TICKS - 1)) !=
                 coarse_t'(BUCKET_TICKS - 2))
          beat();
          trigger(window_t'(100), '1, 1'b0, 1'b0, 1'b0);
          run(40, 0, 1, 0);
        end
        hit_permille = 50;
        run(EXPIRY_TICKS / 2 + 200, 0, 1, 0);
        frag_hold = 1'b0;
        drain();
        report("late expiry");
        if (expired_seen < 4) fail("requests did not expire");
        if (incomplete_seen != incomplete_before) fail("expired requests flagged incomplete");
        hit_permille = 250;
        run(3_000, 30, 300, 2047);
        drain();
        report("after late expiry");
      end

      // Latency increase: requests behind the freed point are served and flagged
      "latency": begin
        $display("[match] incomplete windows after a latency increase");
        latency = 14'd100;
        run(3_000, 30, 200, 2047);
        drain();
        // let age-out catch up with the requests just served
        repeat (64) beat();
        if (is_before(
                {
                  freed_bucket, BUCKET_SHIFT'(0)
                },
                now - coarse_t'(latency) - coarse_t'(TRIGGER_MARGIN + 2 * BUCKET_TICKS)
            ))
          fail("age-out did not catch up after the requests drained");
        latency = 14'd1500;
        latency_stepped = 1'b1;
        for (int i = 0; i < 3; i++) begin
          // the start lies over 1,300 ticks behind a point freed at latency 100
          trigger(window_t'(1400), '1, 1'b0, 1'b0, 1'b1);
          repeat (10) beat();
        end
        run(3_000, 0, 1, 0);
        drain();
        report("latency step");
        if (incomplete_seen == 0) fail("no incomplete window");
        run(3_000, 30, 300, 2047);
        drain();
        report("after latency step");
      end

      // Flush after a fast-domain reset: time restarts and pending requests are flagged
      "flush": begin
        $display("[match] flush with requests pending");
        latency = 14'd400;
        run(3_000, 30, 600, 2047);
        for (int i = 0; i < 4; i++) trigger(window_t'(300), '1, 1'b0, 1'b0, 1'b0);
        fast_reset();
        // triggers while time is invalid carry their flag and read nothing
        for (int i = 0; i < 200; i++) begin
          beat();
          if (i % 40 == 0) trigger(window_t'(50), '1, 1'b0, 1'b1, 1'b0);
        end
        drain();
        report("flush");
        if (incomplete_seen < 3) fail("pending requests not flagged after the flush");
        latency_stepped = 1'b0;
        run(4_000, 30, 400, 2047);
        drain();
        report("after flush");
      end

      // Requests pending across a fast-domain reset, with window ends ahead of the restarted
      // count and the head refilled some cycles after each pop, as the trigger FIFO does.
      // Hits keyed inside their windows arrive after the reset and must not be sent.
      "restart": begin
        $display("[match] requests pending across a fast-domain reset");
        refill_max = 4;
        latency = 14'(LATENCY_MIN);
        run(2_000, 30, 300, 2047);
        drain();
        report("before reset");
        while (now != coarse_t'(300)) beat();
        // the first window is [284, 2275)
        for (int i = 0; i < 4; i++) begin
          trigger(window_t'(1991), '1, 1'b0, 1'b0, 1'b0);
          beat();
        end
        while (now != coarse_t'(310)) beat();
        fast_reset();
        @(negedge clk);
        restart_hold_check = 1'b1;
        // time stays invalid until begin-of-spill, so only time-invalid triggers come
        for (int i = 0; i < 3_000; i++) begin
          beat();
          if (i % 500 == 0) trigger(window_t'(50), '1, 1'b0, 1'b1, 1'b0);
        end
        drain();
        restart_hold_check = 1'b0;
        report("restart");
        if (incomplete_seen < 4) fail("requests pending across the reset not flagged");
        if (restart_hold_cycles < 1_000) fail("too few cycles of the hold checked after the reset");
        run(4_000, 30, 400, 2047);
        drain();
        report("after restart");
      end

      // After a fast-domain reset the ring starts in the middle of a bucket. A window that
      // starts one tick before that key is incomplete and carries every hit of the ring in it,
      // and one that starts at the key is complete.
      "ring_start": begin
        int unsigned before_count;
        $display("[match] windows at the ring's start key after a fast-domain reset");
        latency = 14'd200;
        run(2_000, 30, 300, 2047);
        drain();
        report("before reset");
        before_count = before_ring_seen;
        fast_reset();
        $display("[match] ring restarts at %0d, %0d ticks into bucket %0d", ring_first,
                 ring_first[BUCKET_SHIFT-1:0], bucket_of(ring_first));
        if (ring_first[BUCKET_SHIFT-1:0] == '0) fail("ring restarts at a bucket start");
        while (is_before(now - coarse_t'(latency), ring_first + coarse_t'(1))) beat();
        for (int i = -1; i <= 0; i++) begin
          trigger(window_t'(120), '1, 1'b0, 1'b0, 1'b0);
          fifo[$].req.window_start = ring_first + coarse_t'(i);
          fifo[$].must_be_incomplete = 1'b0;
          fifo[$] = placed(fifo[$]);
          $display("[match] window from %0d: incomplete %s", fifo[$].req.window_start,
                   fifo[$].must_be_incomplete ? "required" :
                   fifo[$].may_be_incomplete ? "allowed" : "refused");
        end
        if (!fifo[$-1].before_ring || fifo[$].may_be_incomplete) fail("windows placed wrongly");
        drain();
        report("ring start");
        if (before_ring_seen != before_count + 1) fail("window before the ring's start not checked");
        run(3_000, 30, 300, 2047);
        drain();
        report("after ring start");
      end

      // A double-bit error in a ring entry drops that hit and flags its event
      "ecc": begin
        int unsigned victim;
        int unsigned written;
        $display("[match] double-bit ring error under a pending window");
        latency = 14'd100;
        run(2_000, 30, 200, 2047);
        drain();
        trigger(window_t'(400), '1, 1'b0, 1'b0, 1'b0);
        repeat (12) beat();
        // Take the victim from hits sent eight beats ago, so that its ring write is done and
        // does not overwrite the flipped bits
        written = sent.size();
        repeat (8) beat();
        victim = written - 1;
        while (!hit_in_window(sent[victim], fifo[0].req.window_start, 400)) victim--;
        ecc_expected = fifo[0].req.event_num;
        ecc_injected = 1'b1;
        u_buffer.u_ring.flip_bit(sent_index[victim] % RING_DEPTH, 5);
        u_buffer.u_ring.flip_bit(sent_index[victim] % RING_DEPTH, 33);
        sent.delete(victim);
        sent_index.delete(victim);
        drain();
        report("ecc");
        // later windows over the same entry see the error too, so stop injecting here
        if (events_checked == 0) fail("no event");
      end

      // Errors in stored status entries: one bit is corrected, two are passed on marked
      "status_ecc": begin
        int unsigned base;
        $display("[match] single- and double-bit errors in the status FIFO");
        latency = 14'd100;
        run(2_000, 30, 200, 2047);
        drain();
        status_hold = 1'b1;
        while (checking) beat();
        while (issued.size() < 8) begin
          beat();
          if ($urandom_range(0, 99) < 5 && fifo.size() + issued.size() < 10) begin
            trigger(window_t'($urandom_range(1, 200)), '1, 1'b0, 1'b0, 1'b0);
          end
        end
        while (fifo.size() != 0) beat();
        @(negedge clk);
        if (!status_valid || int'(dut.u_status_fifo.fill_o) != issued.size() - 1) begin
          fail($sformatf("status FIFO holds %0d entries behind the head, %0d issued",
                         dut.u_status_fifo.fill_o, issued.size()));
        end
        // the head register holds issued[0], the FIFO issued[1] onwards
        base = int'(dut.u_status_fifo.read_ptr_q) - 1;
        status_injected = 1'b1;
        dut.u_status_fifo.flip_bit((base + 2) % STATUS_FIFO_DEPTH, $urandom_range(0, StatusDataW - 1));
        flip_status(base, 3, StatusDataW + 1);
        flip_status(base, 3, StatusDataW + 4);
        flip_status(base, 5, $urandom_range(0, StatusDataW - 1));
        flip_status(base, 5, StatusDataW + 2);
        status_hold = 1'b0;
        drain();
        report("status_ecc");
        if (status_corrected_seen != 1 || status_uncorrectable_seen != 2) begin
          fail($sformatf("status errors counted: %0d corrected, %0d uncorrectable",
                         status_corrected_seen, status_uncorrectable_seen));
        end
      end

      // Errors in stored fragment words: one bit is corrected, a word with two is dropped. One
      // copy of each decoded head register is upset as well and voted out.
      "frag_ecc": begin
        int unsigned singles;
        int unsigned doubles;
        int unsigned held;
        int unsigned base;
        int unsigned address;
        int unsigned first;
        int unsigned waited;
        logic [FragDataW-1:0] victim;
        request_tag_t victim_tag;
        $display("[match] single- and double-bit errors in the fragment FIFO, head upsets");
        latency = 14'd100;
        run(2_000, 30, 200, 2047);
        drain();
        singles = 0;
        doubles = 0;
        repeat (8) begin
          // let words collect behind a held head, with no event being checked
          status_hold = 1'b1;
          while (checking) beat();
          frag_hold = 1'b1;
          waited = 0;
          while (int'(dut.u_frag_fifo.fill_o) < 24 && waited < 20_000) begin
            beat();
            waited++;
            if ($urandom_range(0, 99) < 5 && fifo.size() < TRIG_FIFO_DEPTH - 2) begin
              trigger(window_t'($urandom_range(20, 200)), '1, 1'b0, 1'b0, 1'b0);
            end
          end
          // still at the falling edge of the last beat, so the hit stream stays as it left it
          status_injected = 1'b1;
          held = int'(dut.u_frag_fifo.fill_o);
          base = int'(dut.u_frag_fifo.read_ptr_q);
          for (int unsigned k = 0; k < held; k += $urandom_range(2, 4)) begin
            address = (base + k) % FRAG_FIFO_DEPTH;
            first = $urandom_range(0, FragCodeW - 1);
            dut.u_frag_fifo.flip_bit(address, first);
            if ($urandom_range(0, 1) == 0) begin
              singles++;
            end else begin
              victim = dut.u_frag_fifo.mem_q[address][FragDataW-1:0];
              if (first < FragDataW) victim[first] = !victim[first];
              victim_tag = victim[FragDataW-1-:REQUEST_TAG_W];
              if (!frag_dropped.exists(victim_tag)) frag_dropped[victim_tag] = 0;
              frag_dropped[victim_tag]++;
              dut.u_frag_fifo.flip_bit(address, (first + $urandom_range(1, FragCodeW - 1)) % FragCodeW);
              doubles++;
            end
          end
          upsets_done += 2;
          dut.u_frag_head.upset($urandom_range(0, 2), $urandom_range(0, FragDataW + 1));
          dut.u_status_data.upset($urandom_range(0, 2), $urandom_range(0, $bits(status_t) - 1));
          frag_hold = 1'b0;
          status_hold = 1'b0;
          repeat (200) beat();
        end
        drain();
        report("frag_ecc");
        $display("[match] %0d single-bit and %0d double-bit fragment errors, %0d and %0d counted",
                 singles, doubles, status_corrected_seen, status_uncorrectable_seen);
        if (singles == 0 || doubles == 0) fail("no fragment error injected");
        if (status_corrected_seen != singles || status_uncorrectable_seen != doubles) begin
          fail("fragment errors miscounted");
        end
        if (frag_dropped.num() != 0) fail("a dropped word was never missed by its event");
        if (tmr_seen == 0) fail("head register upsets not reported");
      end

      // Upsets in one copy of the triplicated state under traffic are voted out and counted
      "upset": begin
        $display("[match] upsets of triplicated state under traffic");
        latency = 14'd300;
        fork
          run(30_000, 40, 400, 2047);
          repeat (200) begin
            repeat ($urandom_range(50, 150)) @(negedge clk);
            #1;
            case ($urandom_range(
                0, 3
            ))
              0: u_buffer.u_state_q.upset($urandom_range(0, 2), $urandom_range(0, 60));
              1: u_buffer.u_index.u_fill_q.upset($urandom_range(0, 2), $urandom_range(0, 10));
              2: u_buffer.u_ageout.u_ctrl_q.upset($urandom_range(0, 2), $urandom_range(0, 11));
              default: dut.u_ctrl_q.upset($urandom_range(0, 2), $urandom_range(0, $bits(dut.ctrl_q) - 1));
            endcase
            upsets_done++;
          end
        join
        drain();
        report("upset");
        $display("[match] %0d upsets, %0d cycles with a disagreement", upsets_done, tmr_seen);
        if (tmr_seen < upsets_done) fail("an upset was not reported");
      end

      // Event numbers jump by 128, 200 and 2^23 between requests that read hits. The tags
      // follow the pop order, which the check above compares.
      "jump": begin
        $display("[match] event-number jumps between requests");
        latency = 14'd300;
        for (int round = 0; round < 30; round++) begin
          run(800, 40, 300, 2047);
          case (round % 3)
            0: next_event = next_event + event_num_t'(128);
            1: next_event = next_event + event_num_t'(200);
            default: next_event = next_event + event_num_t'(1 << 23);
          endcase
          jumps_made++;
        end
        drain();
        report("jump");
        $display("[match] %0d event-number jumps", jumps_made);
        if (hits_checked < 1000) fail("too few hits across the jumps");
      end

      // Ring reads per request over hits with corrections of 0 and 4,095 fine keyed around the
      // window edges (design review DR-15). A request's hits are all in the ring before it is
      // read and no hit is written while it is read, so its read count is exact.
      "walk_reads": begin
        int unsigned rounds;
        int unsigned edge_in;
        int unsigned edge_out;
        int unsigned no_stop;
        coarse_t start;
        window_t len;
        $display("[match] ring reads per request, corrections of 0 and 4,095 fine");
        watchdog_cycles = 2_000_000;
        latency = 14'd2100;
        hit_permille = 0;
        loss_permille = 0;
        frag_pop_permille = 1000;
        rounds = 300;
        edge_in = 0;
        edge_out = 0;
        no_stop = 0;
        run(400, 0, 1, 0);
        for (int unsigned round = 0; round < rounds; round++) begin
          case ($urandom_range(0, 9))
            0: len = window_t'(1);
            1: len = window_t'(2);
            2: len = window_t'($urandom_range(7, 9));
            3: len = window_t'($urandom_range(63, 65));
            4: len = window_t'(WINDOW_MAX);
            default: len = window_t'($urandom_range(3, 200));
          endcase
          start = now + coarse_t'($urandom_range(40, 140));
          plan_edges(start, len, $urandom_range(0, 6));
          foreach (planned[i]) begin
            if (key_in(planned[i].hit.key.coarse, start + coarse_t'(len),
                       start + coarse_t'(len) + coarse_t'(WALK_REACH)) &&
                hit_in_window(planned[i], start, len)) begin
              edge_in++;
            end
            if (key_in(planned[i].hit.key.coarse, start, start + coarse_t'(WALK_REACH)) &&
                !hit_in_window(planned[i], start, len)) begin
              edge_out++;
            end
          end
          while (is_before(now - coarse_t'(latency), start)) beat();
          if (planned.size() != 0) fail("planned hits not sent before the trigger");
          trigger(len, '1, 1'b0, 1'b0, 1'b0);
          fifo[$].req.window_start = start;
          fifo[$].check_reads = 1'b1;
          fifo[$].expected_reads = reads_for(start, len);
          if (!has_stop(start, len)) no_stop++;
          drain();
        end
        report("walk reads");
        $display("[match] %0d requests with read counts checked, %0d without a stopping hit",
                 reads_checked, no_stop);
        $display("[match] %0d hits keyed at or after the end corrected into the window, %0d keyed in the window corrected before it",
                 edge_in, edge_out);
        if (reads_checked != rounds) fail("read counts not checked for every request");
        if (edge_in == 0 || edge_out == 0 || no_stop == 0) fail("edge cases not reached");
      end

      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    $display("[match] %0d index reads checked against the ring watermark", waits_checked);
    $display("[match] %0d windows started before the ring's start key", before_ring_seen);
    $display("[match] %0d hits of a window keyed at or after its end", late_keys);
    if (events_checked == 0) fail("no event checked");
    if (waits_checked == 0) fail("no index read checked");
    if (errors != 0) $fatal(1, "[match] FAILED with %0d errors", errors);
    $display("[match] PASSED after %0d cycles", cycle);
    $finish;
  end

  // Check the hold, after the stimulus process so that its seed is unchanged
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      popped_reads <= 1'b0;
    end else if (req_pop) begin
      popped_reads <= !req.is_run && !req.flags.time_invalid && !req.expired && !req.uncorrectable;
      popped_start <= req.window_start;
    end else if (req_valid) begin
      popped_reads <= 1'b0;
    end
  end

  // Hold after a fast-domain reset: no request left that reads hits, so no hold
  always @(negedge clk) begin
    if (restart_hold_check) begin
      restart_hold_cycles++;
      if (hold_valid !== 1'b0) begin
        fail($sformatf("hold at %0d after the reset, with no request that reads hits",
                       hold_start));
      end
    end
  end

  always @(negedge clk) begin
    if (hold_gap_check && rst_n && popped_reads && !req_valid && fifo.size() > 0 &&
        refill_wait != 0) begin
      hold_gap_cycles++;
      if (hold_valid !== 1'b1 || hold_start !== popped_start)
        fail($sformatf("hold %b at %0d during the head refill, expected 1 at %0d", hold_valid,
                       hold_start, popped_start));
    end
  end

endmodule
