// Level-1 buffer testbench

`timescale 1ps / 1ps

module tb_rbt_l1_buffer;
  import rbt_pkg::*;

  localparam int unsigned CLOCK_PS = 3215;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  // The expiry floor trails the expiry age by the trigger FIFO sweep's revisit time, two ticks
  // per entry, and its pipeline, so that a request is marked expired before it loses hits.
  localparam int unsigned FLOOR_TICKS = EXPIRY_TICKS + 2 * TRIG_FIFO_DEPTH + 8;

  typedef logic [PTR_W-1:0] ptr_t;

  typedef struct {
    walk_hit_t hit;
    ptr_t ptr;
  } stored_t;

  // a bucket of a loss span, due once the ring watermark passes the deadline
  typedef struct {
    bucket_t bucket;
    coarse_t deadline;
  } loss_due_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush;
  coarse_t now;
  latency_t latency;
  walk_stream_t stream;
  logic hold_valid;
  coarse_t hold_start;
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
  logic tmr_error;

  // trigger FIFO with one engine and the event builder, exporting to age-out
  logic fifo_push;
  request_t fifo_entry;
  logic fifo_full;
  fill_t fifo_fill;
  logic [1:0] fifo_req_valid;
  request_t fifo_req[2];
  logic [1:0] fifo_pop;
  logic [0:0] oldest_valid;
  coarse_t oldest_start[1];
  logic fifo_expired;
  logic fifo_corrected;
  logic fifo_uncorrectable;
  logic fifo_tmr_error;

  always #(CLOCK_PS / 2) clk = ~clk;

  rbt_trigger_fifo #(
      .CONSUMERS(2)
  ) u_fifo (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .now_i                    (now),
      .restart_i                (1'b0),
      .push_i                   (fifo_push),
      .push_entry_i             (fifo_entry),
      .full_o                   (fifo_full),
      .fill_o                   (fifo_fill),
      .req_valid_o              (fifo_req_valid),
      .req_o                    (fifo_req),
      .req_pop_i                (fifo_pop),
      .req_stale_o              (),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .count_expired_o          (fifo_expired),
      .count_ecc_corrected_o    (fifo_corrected),
      .count_ecc_uncorrectable_o(fifo_uncorrectable),
      .tmr_error_o              (fifo_tmr_error)
  );

  rbt_l1_buffer dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .now_i              (now),
      .latency_i          (latency),
      .stream_i           (stream),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid[0]),
      .oldest_start_i     (oldest_start[0]),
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
      .tmr_error_o        (tmr_error)
  );

  // Reference state: every hit the ring should hold, in write order
  stored_t model[$];
  ptr_t model_head;
  int unsigned model_drops[GROUP_CHANNELS];
  int unsigned seen_drops[GROUP_CHANNELS];
  bit model_loss[int];
  loss_due_t loss_due[$];
  int unsigned max_span;
  int unsigned spans_sent;
  int unsigned span_buckets_checked;
  int unsigned long_spans;
  bit model_full_hold;
  bit wm_held;
  coarse_t last_key_coarse;
  pos_t last_key_pos;
  coarse_t gen_wm;
  int unsigned errors;
  int unsigned corrected_seen;
  int unsigned uncorrectable_seen;
  int unsigned cycle;
  ptr_t head_seen1;
  ptr_t head_seen2;

  function automatic bucket_t bucket_of(coarse_t t);
    return t[COARSE_W-1:BUCKET_SHIFT];
  endfunction

  // a is before b, modulo the counter
  function automatic bit is_before(coarse_t a, coarse_t b);
    coarse_t d = b - a;
    return d != 0 && d < coarse_t'(1 << (COARSE_W - 1));
  endfunction

  function automatic bit bucket_lt(bucket_t a, bucket_t b);
    bucket_t d = b - a;
    return d != 0 && d < bucket_t'(1 << (BUCKET_W - 1));
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Clock, time and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    head_seen1 <= model_head;
    head_seen2 <= head_seen1;
    now <= now + coarse_t'(2);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: cycle %0d", cycle);
    if (rst_n) begin
      for (int s = 0; s < GROUP_CHANNELS; s++) if (ring_loss[s]) seen_drops[s]++;
      if (ecc_corrected != 0) corrected_seen++;
      if (ecc_uncorrectable != 0) uncorrectable_seen++;
      if (tmr_error || fifo_tmr_error) fail("triplicated state disagrees");
    end
  end

  // Engine index reads give one result for each grant and none without one. Checked only
  // where the scenario sets index_port_check.
  bit index_port_check;
  int unsigned index_outstanding;
  int unsigned index_results;

  // The ring watermark never moves back while the ring runs
  coarse_t wm_seen;
  bit wm_seen_valid;

  always @(negedge clk) begin
    if (rst_n && started && wm_seen_valid && is_before(ring_wm, wm_seen)) begin
      fail($sformatf("ring watermark moved back from %0d to %0d", wm_seen, ring_wm));
    end
    wm_seen_valid = rst_n && started;
    wm_seen = ring_wm;
  end

  // The freed key starts at the ring's start key and age-out moves it forward only, to the
  // start of a later bucket
  coarse_t freed_seen;
  bit freed_seen_valid;
  int unsigned freed_moves;
  int unsigned moves_from_start;

  always @(negedge clk) begin
    if (rst_n && started && freed_seen_valid && freed_key != freed_seen) begin
      if (freed_key[BUCKET_SHIFT-1:0] != '0 || !is_before(freed_seen, freed_key)) begin
        fail($sformatf("freed key moved from %0d to %0d, not to a later bucket start", freed_seen,
                       freed_key));
      end
      freed_moves++;
      if (freed_seen[BUCKET_SHIFT-1:0] != '0) moves_from_start++;
    end
    freed_seen_valid = rst_n && started && !flush;
    freed_seen = freed_key;
  end

  // Start from an empty ring
  task automatic reset_model();
    model.delete();
    model_head = '0;
    model_loss.delete();
    loss_due.delete();
    for (int s = 0; s < GROUP_CHANNELS; s++) begin
      model_drops[s] = 0;
      seen_drops[s]  = 0;
    end
    last_key_coarse = now - coarse_t'(CAPTURE_BOUND);
    last_key_pos = '0;
    gen_wm = now - coarse_t'(CAPTURE_BOUND);
  endtask

  task automatic do_flush();
    @(negedge clk);
    stream.hit_valid = 1'b0;
    stream.loss_valid = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    // the first beat after the flush starts the index at its watermark
    reset_model();
    stream.watermark = gen_wm;
    repeat (2) @(posedge clk);
    #1;
    check_start(gen_wm, "flush");
  endtask

  // Mark every bucket from the key to key + span; a bucket is due when the watermark
  // passes the first tick of the span inside it
  function automatic void add_loss(coarse_t key, coarse_t span);
    bucket_t first = bucket_of(key);
    bucket_t last = bucket_of(key + span);
    bucket_t b = first;
    if (last - first >= bucket_t'(4)) long_spans++;
    forever begin
      model_loss[int'(b)] = 1'b1;
      loss_due.push_back('{bucket: b, deadline: (b == first) ? key : {b, BUCKET_SHIFT'(0)}});
      if (b == last) break;
      b++;
    end
  endfunction

  // Walk mark and correction of a hit, the extremes of the correction among them
  function automatic walk_hit_t random_walk(hit_t h);
    walk_hit_t w;
    w.hit = h;
    w.walk = 1'($urandom_range(0, 1));
    case ($urandom_range(0, 3))
      0: w.correction = '0;
      1: w.correction = walk_corr_t'(WALK_CORR_MAX);
      default: w.correction = walk_corr_t'($urandom);
    endcase
    return w;
  endfunction

  // Drive one beat; the model stores or drops a hit as the specification says
  task automatic beat(bit want_hit, bit want_loss, bit hold_wm, coarse_t held_wm);
    hit_t h;
    coarse_t lo;
    coarse_t key;
    coarse_t span;
    coarse_t room;
    @(negedge clk);
    stream.hit_valid  = 1'b0;
    stream.loss_valid = 1'b0;
    // only a mark's span counts, so hits and idle beats carry noise
    if (max_span != 0) stream.loss_span = coarse_t'($urandom);
    if (!hold_wm && is_before(gen_wm, now - coarse_t'(CAPTURE_BOUND))) begin
      gen_wm = now - coarse_t'(CAPTURE_BOUND);
    end else if (hold_wm) begin
      gen_wm = held_wm;
    end
    if (want_hit || want_loss) begin
      lo  = is_before(last_key_coarse, gen_wm) ? gen_wm : last_key_coarse;
      key = lo + coarse_t'($urandom_range(0, 3));
      if (is_before(now, key)) key = now;
      h = '0;
      h.key.coarse = key;
      h.key.pos = (key == last_key_coarse) ? pos_t'($urandom_range(last_key_pos, 31)) :
          pos_t'($urandom_range(0, 31));
      h.fine = fine_t'({h.key.pos, 4'd8});
      h.slice = slice_t'($urandom_range(0, 15));
      h.kind = hit_kind_e'($urandom_range(0, 3));
      h.tot = tot_t'($urandom);
      last_key_coarse = h.key.coarse;
      last_key_pos = h.key.pos;
      stream.hit = random_walk(h);
      if (want_hit) begin
        stream.hit_valid = 1'b1;
        if (model_full_hold && model.size() == RING_DEPTH) begin
          model_drops[h.slice]++;
          add_loss(key, '0);
        end else begin
          model.push_back('{hit: stream.hit, ptr: model_head});
          model_head++;
        end
      end else begin
        stream.loss_valid = 1'b1;
        span = '0;
        if (max_span != 0) begin
          // the run's last lost hit is no later than now
          room = now - key;
          if (room > coarse_t'(max_span)) room = coarse_t'(max_span);
          span = coarse_t'($urandom_range(0, room));
          spans_sent++;
        end
        stream.loss_span = span;
        add_loss(key, span);
      end
    end
    stream.watermark = gen_wm;
  endtask

  // Expected index entry of bucket b: the first stored hit at or after it
  function automatic ptr_t expected_entry(bucket_t b);
    foreach (model[i]) begin
      if (!bucket_lt(bucket_of(model[i].hit.hit.key.coarse), b)) return model[i].ptr;
    end
    return model_head;
  endfunction

  // Drop model entries behind the tail the design reports, after checking the tail
  task automatic check_tail();
    ptr_t want;
    if (!started || !bucket_lt(freed_bucket, fill_bucket) && freed_bucket != fill_bucket) return;
    want = expected_entry(freed_bucket);
    if (tail != want) begin
      fail($sformatf("tail %0d, expected %0d for freed bucket %0d", tail, want, freed_bucket));
    end
    while (model.size() > 0 && model[0].ptr != tail && (tail - model[0].ptr) <= ptr_t'(RING_DEPTH))
      void'(model.pop_front());
    foreach (model_loss[k]) if (bucket_lt(bucket_t'(k), freed_bucket)) model_loss.delete(k);
  endtask

  // Age-out invariants that hold every cycle
  task automatic check_invariants(bit hold_stable);
    if (!started) return;
    if (is_before(ring_wm, freed_key)) fail("freed key past the ring watermark");
    if (bucket_lt(fill_bucket, freed_bucket)) fail("freed bucket past the index");
    if (hold_stable && hold_valid && bucket_lt(bucket_of(hold_start), freed_bucket))
      fail("age-out freed a bucket of the pending request");
    if ((head - tail) > ptr_t'(RING_DEPTH)) fail("occupancy above the ring depth");
    if (head != head_seen2) fail($sformatf("head %0d, expected %0d", head, head_seen2));
  endtask

  // The ring watermark never passes a bucket of a span whose loss bit is not yet set
  task automatic check_loss_due();
    bit due[bucket_t];
    if (!started) return;
    for (int i = loss_due.size() - 1; i >= 0; i--) begin
      if (is_before(loss_due[i].deadline, ring_wm)) begin
        due[loss_due[i].bucket] = 1'b1;
        loss_due.delete(i);
        span_buckets_checked++;
      end
    end
    foreach (due[b]) begin
      loss_bucket = b;
      #1;
      if (loss_bit !== 1'b1) begin
        fail($sformatf(
             "ring watermark %0d passed bucket %0d before its loss bit was set", ring_wm, b));
      end
    end
  endtask

  // Read one ring entry through the read port
  // Idle beat; the watermark keeps up with time unless an orphan holds it
  task automatic idle_stream();
    stream.hit_valid  = 1'b0;
    stream.loss_valid = 1'b0;
    if (!wm_held && is_before(gen_wm, now - coarse_t'(CAPTURE_BOUND))) begin
      gen_wm = now - coarse_t'(CAPTURE_BOUND);
    end
    stream.watermark = gen_wm;
  endtask

  task automatic read_ring(ptr_t p, output walk_hit_t h, output logic err);
    @(negedge clk);
    idle_stream();
    ring_rd_req = 1'b1;
    ring_rd_ptr = p;
    #1;
    while (!ring_rd_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    ring_rd_req = 1'b0;
    @(posedge clk);
    #1;
    if (!ring_rd_valid) fail("ring read returned nothing");
    h   = ring_rd_hit;
    err = ring_rd_error;
  endtask

  task automatic read_index(bucket_t b, output ptr_t p, output logic err);
    @(negedge clk);
    idle_stream();
    index_rd_req = 1'b1;
    index_rd_bucket = b;
    #1;
    while (!index_rd_gnt) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    index_rd_req = 1'b0;
    @(posedge clk);
    #1;
    if (!index_rd_valid) fail("index read returned nothing");
    p   = index_rd_ptr;
    err = index_rd_error;
  endtask

  // Compare every held hit, some index entries and the loss bits with the model
  task automatic check_contents();
    walk_hit_t h;
    logic err;
    ptr_t p;
    bucket_t b;
    int unsigned n;
    bucket_t low;
    logic saved_valid = hold_valid;
    coarse_t saved_start = hold_start;
    // freeze age-out while the port reads the ring
    @(negedge clk);
    idle_stream();
    if (!hold_valid || !bucket_lt(bucket_of(hold_start), freed_bucket)) begin
      hold_valid = 1'b1;
      hold_start = {freed_bucket, BUCKET_SHIFT'(0)};
    end
    repeat (16) @(posedge clk);
    check_tail();
    foreach (model[i]) begin
      // The expiry floor moves with now and no request holds it back, so skip a hit that
      // the floor can free while its read waits
      if (!bucket_lt(
              bucket_of(
                  now - coarse_t'(FLOOR_TICKS)
              ) + bucket_t'(2),
              bucket_of(
                  model[i].hit.hit.key.coarse)
          )) begin
        continue;
      end
      read_ring(model[i].ptr, h, err);
      if (err || h != model[i].hit) begin
        fail($sformatf("ring entry %0d holds %h, expected %h", model[i].ptr, h, model[i].hit));
      end
    end
    low = freed_bucket;
    n   = bucket_t'(fill_bucket - low);
    for (int k = 0; k < 4 && n > 0; k++) begin
      b = low + bucket_t'($urandom_range(0, n - 1));
      read_index(b, p, err);
      if (err || p != expected_entry(b)) begin
        fail($sformatf("index entry of bucket %0d is %0d, expected %0d", b, p, expected_entry(b)));
      end
    end
    for (bucket_t k = freed_bucket; k != fill_bucket; k++) begin
      loss_bucket = k;
      #1;
      if (loss_bit != model_loss.exists(int'(k))) begin
        fail($sformatf("loss bit of bucket %0d is %0b", k, loss_bit));
      end
    end
    @(negedge clk);
    hold_valid = saved_valid;
    hold_start = saved_start;
  endtask

  task automatic run_traffic(int unsigned cycles, int unsigned hit_permille,
                             int unsigned loss_permille, bit hold_stable);
    for (int unsigned c = 0; c < cycles; c++) begin
      beat($urandom_range(0, 999) < hit_permille, $urandom_range(0, 999) < loss_permille, 1'b0, '0);
      check_invariants(hold_stable);
      check_tail();
      check_loss_due();
    end
  endtask

  task automatic settle(int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      beat(1'b0, 1'b0, 1'b0, '0);
      check_invariants(1'b0);
      check_tail();
    end
  endtask

  // Expected freed bucket once the bound has settled
  function automatic bucket_t expected_freed();
    coarse_t bound = now - coarse_t'(latency) - coarse_t'(TRIGGER_MARGIN);
    coarse_t floor_time = now - coarse_t'(FLOOR_TICKS);
    if (hold_valid && is_before(hold_start, bound)) bound = hold_start;
    if (is_before(bound, floor_time)) bound = floor_time;
    if (is_before(ring_wm, bound)) bound = ring_wm;
    return bucket_of(bound);
  endfunction

  task automatic check_freed(string phase);
    bucket_t want = expected_freed();
    // the bound pipeline lags by a few cycles, so one bucket of slack is allowed
    if (freed_bucket != want && freed_bucket != want - bucket_t'(1)) begin
      fail($sformatf("%s: freed bucket %0d, expected %0d", phase, freed_bucket, want));
    end
  endtask

  task automatic check_drops(string phase);
    // drop pulses leave three cycles after their beat
    settle(4);
    for (int s = 0; s < GROUP_CHANNELS; s++) begin
      if (seen_drops[s] != model_drops[s]) begin
        fail($sformatf(
             "%s: slice %0d lost %0d hits, expected %0d", phase, s, seen_drops[s], model_drops[s]));
      end
    end
  endtask

  // The ring starts from the first beat after a flush, never from one shown during it, and
  // every key before that beat's watermark counts as freed
  task automatic check_start(coarse_t start_wm, string phase);
    if (!started) fail($sformatf("%s: ring not started", phase));
    if (ring_wm != start_wm) begin
      fail($sformatf("%s: ring watermark %0d, expected %0d", phase, ring_wm, start_wm));
    end
    if (freed_key != start_wm) begin
      fail($sformatf("%s: freed key %0d, expected the start key %0d", phase, freed_key, start_wm));
    end
    if (head != '0 || tail != '0) fail($sformatf("%s: ring not empty", phase));
  endtask

  // End the flush; the beat after it shows a watermark behind the one shown during it
  task automatic end_flush(string phase, coarse_t shown);
    coarse_t start_wm;
    @(negedge clk);
    flush = 1'b0;
    reset_model();
    start_wm = gen_wm;
    if (!is_before(start_wm, shown))
      fail($sformatf("%s: restart not behind the flush beat", phase));
    stream.watermark = start_wm;
    repeat (2) @(posedge clk);
    #1;
    check_start(start_wm, phase);
  endtask

  task automatic finish_run(string phase);
    run_traffic(600, 300, 20, 1'b0);
    check_freed(phase);
    check_contents();
    check_drops(phase);
    if (errors != 0) $fatal(1, "[l1] FAILED with %0d errors", errors);
    $display("[l1] PASSED after %0d cycles", cycle);
    $finish;
  endtask

  // Requests queued in the trigger FIFO and the one the engine works on, oldest first. A
  // request is guarded when its window started in the bucket that age-out held at its
  // arrival or later, so age-out must keep that bucket while the request is pending.
  typedef struct {
    coarse_t     start;
    bit          guarded;
    int unsigned id;
  } request_seen_t;

  request_seen_t pending[$];
  bit engine_busy;
  int unsigned engine_until;
  int unsigned slow_next;
  int unsigned engine_cycles;
  int unsigned requests_sent;
  int unsigned requests_guarded;
  int unsigned guarded_behind;
  int unsigned requests_lost;
  int unsigned applies_dropped;
  int unsigned checks_queued;
  bucket_t held_bucket;
  bit held_valid;

  // A guarded request keeps its window while it is pending, as the age-out proof states
  logic queued_freed = 1'b0;

  AgeoutSparesQueued :
  assert property (@(posedge clk) disable iff (!rst_n) !queued_freed)
  else fail("age-out freed a bucket of a guarded pending request");

  // count the applies that age-out drops for a start exported after their target was chosen
  always @(posedge clk) begin
    if (rst_n && dut.u_ageout.index_done && dut.u_ageout.export_passed) applies_dropped++;
  end

  // Oldest time that age-out may free up to now: the latency bound and every pending start,
  // not behind the expiry floor, and the newest bucket of it seen so far
  task automatic track_held();
    coarse_t bound = now - coarse_t'(latency) - coarse_t'(TRIGGER_MARGIN);
    coarse_t floor_time = now - coarse_t'(FLOOR_TICKS);
    foreach (pending[i]) if (is_before(pending[i].start, bound)) bound = pending[i].start;
    if (is_before(bound, floor_time)) bound = floor_time;
    if (!held_valid || bucket_lt(held_bucket, bucket_of(bound))) held_bucket = bucket_of(bound);
    held_valid = 1'b1;
  endtask

  // Push one request whose window was computed with the given latency
  task automatic push_request(latency_t used, bit force_guard);
    request_seen_t r;
    request_t e;
    if (fifo_full) begin
      requests_lost++;
      return;
    end
    r.start = now - coarse_t'(used);
    r.guarded = force_guard || (!bucket_lt(bucket_of(r.start), held_bucket) &&
        !bucket_lt(bucket_of(r.start), freed_bucket));
    r.id = requests_sent++;
    if (r.guarded) requests_guarded++;
    // count guarded windows that start before a queued one
    if (r.guarded) begin
      foreach (pending[i]) begin
        if (i > 0 || !engine_busy) begin
          if (is_before(r.start, pending[i].start)) begin
            guarded_behind++;
            break;
          end
        end
      end
    end
    e = '0;
    e.window_start = r.start;
    e.window_len = 11'd40;
    e.arrival = now;
    fifo_entry = e;
    fifo_push = 1'b1;
    pending.push_back(r);
  endtask

  // One cycle of hits, requests and the engine. The engine takes the next request once the
  // previous one is done and holds its start for engine_cycles, or slow_next cycles once.
  task automatic queue_cycle(bit want_push, latency_t used);
    beat($urandom_range(0, 999) < 60, 1'b0, 1'b0, '0);
    fifo_push = 1'b0;
    fifo_pop  = '0;
    track_held();
    if (want_push) push_request(used, 1'b0);
    fifo_pop[1] = fifo_req_valid[1];
    if (engine_busy && cycle >= engine_until) begin
      engine_busy = 1'b0;
      hold_valid = 1'b0;
      void'(pending.pop_front());
    end else if (!engine_busy && fifo_req_valid[0]) begin
      if (pending.size() == 0 || fifo_req[0].window_start != pending[0].start) begin
        fail("engine took a request the model does not hold");
      end
      fifo_pop[0] = 1'b1;
      engine_busy = 1'b1;
      engine_until = cycle + (slow_next != 0 ? slow_next : engine_cycles);
      slow_next = 0;
      hold_valid = 1'b1;
      hold_start = fifo_req[0].window_start;
    end
    queued_freed = 1'b0;
    foreach (pending[i]) begin
      if (!pending[i].guarded || !is_before(now - coarse_t'(EXPIRY_TICKS), pending[i].start))
        continue;
      checks_queued++;
      if (bucket_lt(bucket_of(pending[i].start), freed_bucket)) begin
        queued_freed = 1'b1;
        $display("cycle %0d: age-out freed bucket %0d of pending request %0d (%0d behind the engine)",
                 cycle, bucket_of(pending[i].start), pending[i].id, i);
      end
    end
    check_invariants(1'b0);
    check_tail();
  endtask

  // Raise the latency from 16 to 15,926 behind a slow request and more queued behind it
  task automatic raise_behind_slow(string how);
    $display("[l1] latency 16 raised to 15,926 %s behind a slow request", how);
    latency = 14'd16;
    for (int c = 0; c < 100; c++) queue_cycle(1'b0, latency);
    slow_next = 8500;
    engine_cycles = 120;
    for (int c = 0; c < 3000; c++) queue_cycle(c % 250 == 0, latency);
    latency = 14'd15926;
    for (int c = 3000; c < 12000 || pending.size() != 0; c++) begin
      queue_cycle(c >= 3100 && c < 10000 && c % 400 == 300, latency);
      if (c > 40000) begin
        fail("requests never drained");
        break;
      end
    end
    engine_cycles = 40;
  endtask

  // A request decoded just before a decrease is exported after age-out has seen the lower
  // latency, which age-out holds back until the export has come
  task automatic lower_behind_push(int offset);
    latency = 14'd1000;
    for (int c = 0; c < 900; c++) queue_cycle(1'b0, latency);
    for (int c = -2; c <= 2; c++) begin
      if (c == offset) latency = 14'd16;
      queue_cycle(1'b0, latency);
      if (c == 0) begin
        push_request(14'd1000, 1'b1);
      end
    end
    for (int c = 0; c < 200; c++) queue_cycle(1'b0, latency);
  endtask

  // A request taken right after an increase opens its window behind the target of an apply
  // already under way, which is dropped once the request is exported
  task automatic raise_during_apply(int unsigned phase);
    latency = 14'd16;
    for (int unsigned c = 0; c < 200 + phase; c++) queue_cycle(1'b0, latency);
    latency = 14'd400;
    queue_cycle(1'b1, latency);
    for (int c = 0; c < 260; c++) queue_cycle(1'b0, latency);
  endtask

  initial begin
    walk_hit_t h;
    logic err;
    ptr_t p;
    coarse_t held;
    coarse_t stale;
    bit dr4_only;
    bit span_only;
    bit reset_start;
    bit flush_restart;
    bit index_port;
    bit index_error_ageout;
    bit start_key_only;
    coarse_t start_key;
    coarse_t bound;
    int unsigned before_count;
    bucket_t next;
    ptr_t want;
    ptr_t corrupt;
    ptr_t ahead;
    int unsigned low_bit;
    int unsigned high_bit;

    reset_start = $test$plusargs("RESET_START_ONLY");
    flush_restart = $test$plusargs("FLUSH_RESTART_ONLY");
    index_port = $test$plusargs("INDEX_PORT_ONLY");
    index_error_ageout = $test$plusargs("INDEX_ERROR_AGEOUT_ONLY");
    start_key_only = $test$plusargs("START_KEY_ONLY");
    index_port_check = 1'b0;
    index_outstanding = 0;
    index_results = 0;
    cycle = 0;
    errors = 0;
    corrected_seen = 0;
    uncorrectable_seen = 0;
    now = reset_start ? '0 : flush_restart ? 16'd100 : 16'hf000;
    latency = 14'd200;
    flush = reset_start;
    stream = '0;
    hold_valid = 1'b0;
    hold_start = '0;
    ring_rd_req = 1'b0;
    ring_rd_ptr = '0;
    index_rd_req = 1'b0;
    index_rd_bucket = '0;
    loss_bucket = '0;
    model_full_hold = 1'b0;
    wm_held = 1'b0;
    fifo_push = 1'b0;
    fifo_entry = '0;
    fifo_pop = '0;
    engine_busy = 1'b0;
    slow_next = 0;
    engine_cycles = 40;
    held_valid = 1'b0;
    requests_sent = 0;
    requests_guarded = 0;
    guarded_behind = 0;
    requests_lost = 0;
    applies_dropped = 0;
    checks_queued = 0;
    max_span = 0;
    freed_seen_valid = 1'b0;
    freed_moves = 0;
    moves_from_start = 0;
    spans_sent = 0;
    span_buckets_checked = 0;
    long_spans = 0;
    reset_model();
    stream.watermark = reset_start ? '0 : gen_wm;
    // a falling edge resets every flop before the first clock edge
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // +RESET_START_ONLY: the flush outlasts the reset while the stream still shows a reset
    // beat (watermark 0), and the first watermark after it lies behind that beat
    if (reset_start) begin
      $display("[l1] reset beats during a flush that outlasts the reset");
      repeat (4) @(posedge clk);
      end_flush("reset start", '0);
      finish_run("reset start");
    end

    // +FLUSH_RESTART_ONLY: a flush during which the stream keeps its last watermark, while
    // time restarts far behind it
    if (flush_restart) begin
      $display("[l1] flush with a watermark that restarts far behind");
      do_flush();
      run_traffic(300, 300, 20, 1'b0);
      check_contents();
      @(negedge clk);
      stream.hit_valid = 1'b0;
      stream.loss_valid = 1'b0;
      stale = stream.watermark;
      flush = 1'b1;
      repeat (6) @(negedge clk);
      now = 16'd11;
      repeat (3) @(negedge clk);
      $display("[l1] watermark %0d during the flush, time restarted at %0d", stale, now);
      end_flush("flush restart", stale);
      finish_run("flush restart");
    end

    // +START_KEY_ONLY: the ring restarts from a watermark in the middle of a bucket. The freed
    // key is that watermark, stays there while age-out's bound is in the same bucket, and then
    // moves to bucket starts only.
    if (start_key_only) begin
      $display("[l1] ring start in the middle of a bucket, then age-out");
      do_flush();
      run_traffic(300, 300, 10, 1'b0);
      @(negedge clk);
      stream.hit_valid = 1'b0;
      stream.loss_valid = 1'b0;
      flush = 1'b1;
      repeat (3) @(negedge clk);
      start_key = {bucket_of(now) + bucket_t'(3), BUCKET_SHIFT'(37)};
      now = start_key + coarse_t'(CAPTURE_BOUND);
      flush = 1'b0;
      reset_model();
      stream.watermark = gen_wm;
      $display("[l1] ring restarts at %0d, %0d ticks into bucket %0d", gen_wm,
               gen_wm[BUCKET_SHIFT-1:0], bucket_of(gen_wm));
      repeat (2) @(posedge clk);
      #1;
      check_start(start_key, "start key");
      latency = 14'(LATENCY_MIN);
      before_count = moves_from_start;
      while (moves_from_start == before_count && is_before(now, start_key + coarse_t'(1000))) begin
        run_traffic(1, 300, 10, 1'b0);
        // two buckets of slack for the bound's pipeline
        bound = now - coarse_t'(latency) - coarse_t'(TRIGGER_MARGIN + 2 * BUCKET_TICKS);
        if (freed_key == start_key && bucket_lt(bucket_of(start_key), bucket_of(bound))) begin
          fail($sformatf("freed key still at the start key %0d at now %0d", start_key, now));
        end
      end
      $display("[l1] freed key %0d after age-out at now %0d", freed_key, now);
      if (moves_from_start == before_count) fail("age-out never moved the freed key from the start");
      run_traffic(600, 300, 10, 1'b0);
      check_freed("start key");
      check_contents();
      $display("[l1] freed key moved %0d times", freed_moves);
      finish_run("start key");
    end

    // +INDEX_PORT_ONLY: engine index reads while age-out reads the same index
    if (index_port) begin
      $display("[l1] engine index reads beside age-out");
      do_flush();
      latency = 14'd100;
      index_port_check = 1'b1;
      for (int round = 0; round < 10; round++) begin
        run_traffic(300, 300, 10, 1'b0);
        check_contents();
      end
      settle(8);
      $display("[l1] %0d index results on the engine port", index_results);
      if (index_outstanding != 0) fail($sformatf("%0d engine index reads unanswered", index_outstanding));
      if (index_results < 20) fail("too few engine index reads");
      finish_run("index port");
    end

    // +INDEX_ERROR_AGEOUT_ONLY: the index entry that age-out applies next has a double-bit
    // error whose pointer lies ahead of the true one, inside the ring. The freed bucket moves
    // on, but the tail must never pass the first hit of the freed bucket.
    if (index_error_ageout) begin
      $display("[l1] double-bit error in the index entry age-out applies next");
      do_flush();
      latency = 14'd2000;
      run_traffic(1500, 500, 0, 1'b0);
      hold_start = {freed_bucket, BUCKET_SHIFT'(0)};
      hold_valid = 1'b1;
      settle(300);
      next = freed_bucket + bucket_t'(1);
      want = expected_entry(next);

      // two bits that are clear in the entry, low enough to stay short of the head
      low_bit = PTR_W;
      high_bit = PTR_W;
      for (int i = 0; i < PTR_W && high_bit == PTR_W; i++) begin
        if (want[i]) continue;
        for (int j = i + 1; j < PTR_W; j++) begin
          if (want[j]) continue;
          if ((1 << i) + (1 << j) < int'(head - want)) begin
            low_bit = i;
            high_bit = j;
          end
          break;
        end
      end
      if (high_bit == PTR_W) fail("no two clear bits keep the corrupt entry inside the ring");
      corrupt = want | ptr_t'(1 << low_bit) | ptr_t'(1 << high_bit);
      $display("[l1] bucket %0d: entry %0d reads as %0d, tail %0d, head %0d", next, want, corrupt,
               tail, head);
      dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(next), low_bit);
      dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(next), high_bit);
      before_count = uncorrectable_seen;
      hold_start = {next, BUCKET_SHIFT'(0)};
      for (int c = 0; c < 60; c++) begin
        beat(1'b0, 1'b0, 1'b0, '0);
        ahead = tail - expected_entry(freed_bucket);
        if (ahead != '0 && ahead < ptr_t'(RING_DEPTH))
          fail($sformatf("tail %0d passed entry %0d of freed bucket %0d", tail,
                         expected_entry(freed_bucket), freed_bucket));
      end
      if (freed_bucket != next) fail($sformatf("freed bucket %0d, expected %0d", freed_bucket, next));
      if (uncorrectable_seen == before_count) fail("double-bit index error not counted");

      // restore the entry, and let a clean apply bring the tail in step
      dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(next), low_bit);
      dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(next), high_bit);
      hold_start = {next + bucket_t'(1), BUCKET_SHIFT'(0)};
      for (int c = 0; c < 60; c++) beat(1'b0, 1'b0, 1'b0, '0);
      hold_valid = 1'b0;
      latency = 14'd200;
      settle(20);
      finish_run("index error at age-out");
    end

    // +LATENCY_STEPS_ONLY: latency raised behind a slow request with more queued, lowered and
    // raised again, with the trigger FIFO's export holding age-out
    if ($test$plusargs("LATENCY_STEPS_ONLY")) begin
      do_flush();
      latency = 14'd16;
      run_traffic(300, 60, 0, 1'b0);
      raise_behind_slow("at begin-of-spill");
      $display("[l1] latency lowered by apply just around a push");
      for (int offset = -2; offset <= 1; offset++) lower_behind_push(offset);
      $display("[l1] latency raised by apply while an age-out step is under way");
      for (int unsigned phase = 0; phase < 32; phase++) raise_during_apply(phase);
      raise_behind_slow("again by apply");
      $display("[l1] %0d requests, %0d guarded, %0d of them behind a later window, %0d lost",
               requests_sent, requests_guarded, guarded_behind, requests_lost);
      $display("[l1] %0d pending windows checked, %0d applies dropped", checks_queued,
               applies_dropped);
      if (guarded_behind < 4) fail("too few guarded windows behind a later one");
      if (applies_dropped == 0) fail("no apply dropped for a late export");
      if (requests_lost != 0) fail("trigger FIFO overflowed");
      latency = 14'd200;
      settle(20);
      finish_run("latency steps");
    end

    // +DR4_ONLY runs the design-review case alone
    dr4_only  = $test$plusargs("DR4_ONLY");
    span_only = $test$plusargs("LOSS_SPAN_ONLY");

    // +LOSS_SPAN_ONLY runs loss marks with spans alone
    if (span_only) begin
      $display("[l1] loss marks with spans, free-running watermark");
      do_flush();
      latency  = 14'd3000;
      max_span = 1400;
      while (is_before(now, 16'hff00)) run_traffic(1, 300, 80, 1'b0);

      // hold the watermark as a waiting mark does, then let it jump past the spans;
      // the first round straddles the end of the index and the coarse rollover
      $display("[l1] loss marks with spans behind a held watermark");
      for (int round = 0; round < 8; round++) begin
        held = gen_wm;
        wm_held = 1'b1;
        for (int c = 0; c < 200 + 100 * (round % 4); c++) begin
          beat($urandom_range(0, 2) == 0, $urandom_range(0, 4) == 0, 1'b1, held);
          check_invariants(1'b0);
          check_tail();
          check_loss_due();
        end
        wm_held = 1'b0;
        run_traffic(60, 300, 0, 1'b0);
        if (round % 2 == 1) check_contents();
      end
      max_span = 0;
      settle(40);
      check_loss_due();
      if (loss_due.size() != 0) fail($sformatf("%0d span buckets never checked", loss_due.size()));
      $display("[l1] %0d spans sent, %0d of them over four buckets, %0d span buckets checked",
               spans_sent, long_spans, span_buckets_checked);
      if (long_spans < 50) fail("spans too short to test");
      check_contents();
      check_drops("loss spans");
      if (errors != 0) $fatal(1, "[l1] FAILED with %0d errors", errors);
      $display("[l1] PASSED after %0d cycles", cycle);
      $finish;
    end

    if (!dr4_only) begin
      // Random hits and loss marks across a rollover, no request pending
      $display("[l1] random traffic across rollover, latency %0d", latency);
      for (int round = 0; round < 12; round++) begin
        run_traffic(400, 300, 20, 1'b0);
        check_freed("no request");
        check_contents();
      end
      check_drops("random traffic");

      // Age-out held by a pending request
      $display("[l1] age-out with a request pending");
      hold_start = now - coarse_t'(latency) - coarse_t'(TRIGGER_MARGIN);
      hold_valid = 1'b1;
      run_traffic(600, 300, 10, 1'b1);
      check_freed("request pending");
      if (bucket_lt(bucket_of(hold_start), freed_bucket)) fail("request window freed");
      check_contents();
      hold_start = hold_start + coarse_t'(700);
      run_traffic(100, 300, 10, 1'b1);
      check_freed("request moved");
      hold_valid = 1'b0;
      run_traffic(100, 300, 10, 1'b0);
      check_freed("request gone");
      check_contents();

      // A request older than the expiry floor holds age-out only down to the floor
      $display("[l1] expiry floor");
      do_flush();
      latency = 14'(LATENCY_MAX);
      hold_valid = 1'b1;
      hold_start = gen_wm;
      run_traffic(EXPIRY_TICKS / 2 + 1000, 50, 0, 1'b0);
      check_freed("expiry floor");
      if (!is_before(hold_start, now - coarse_t'(FLOOR_TICKS))) fail("request not past the floor");
      check_contents();
      hold_valid = 1'b0;
      latency = 14'd200;
      run_traffic(200, 300, 0, 1'b0);
      check_freed("after expiry floor");

      // Overflow of a full ring: hold age-out at the first hit and write past the depth
      $display("[l1] overflow of a full ring");
      do_flush();
      hold_valid = 1'b1;
      hold_start = gen_wm - coarse_t'(64);
      latency = 14'(LATENCY_MAX);
      model_full_hold = 1'b1;
      run_traffic(RING_DEPTH + 300, 1000, 0, 1'b0);
      check_drops("overflow");
      if (model.size() != RING_DEPTH) fail("model did not fill");
      if ((head - tail) != ptr_t'(RING_DEPTH)) fail("ring not full");
      check_contents();
      model_full_hold = 1'b0;
      hold_valid = 1'b0;
      latency = 14'd100;
      // age-out keeps the larger latency for 32 cycles after a decrease
      settle(60);
      run_traffic(300, 300, 0, 1'b0);
      check_freed("after overflow");
      check_contents();
      check_drops("after overflow");
    end

    // DR-4: an orphan holds the watermark at latency 16 with no request pending
    $display("[l1] DR-4 orphan-held watermark at latency 16");
    do_flush();
    latency = 14'(LATENCY_MIN);
    run_traffic(300, 300, 0, 1'b0);
    held = gen_wm;
    wm_held = 1'b1;
    before_count = model.size();
    for (int c = 0; c < 500; c++) begin
      beat(c % 2 == 0, 1'b0, 1'b1, held);
      check_invariants(1'b0);
      check_tail();
      if (bucket_lt(bucket_of(held), freed_bucket)) fail("DR-4: freed past the held watermark");
    end
    if (model.size() <= before_count) fail("DR-4: no hits stored at the held watermark");
    check_contents();
    wm_held = 1'b0;
    run_traffic(300, 300, 0, 1'b0);
    check_freed("DR-4 release");
    check_contents();
    check_drops("DR-4");
    if (model_loss.num() != 0) fail("DR-4: loss marked");
    for (bucket_t k = freed_bucket; k != fill_bucket; k++) begin
      loss_bucket = k;
      #1;
      if (loss_bit) fail($sformatf("DR-4: spurious loss in bucket %0d", k));
    end

    // ECC: single errors corrected, double errors flagged
    $display("[l1] ECC errors in ring and index");
    // the 76-bit ring code still takes two 2048 x 39 macros side by side
    if (dut.u_ring.WIDTH != 76 || dut.u_ring.TILE_DEPTH != 2048 || dut.u_ring.TILE_WIDTH != 39 ||
        dut.u_ring.ROWS != 1 || dut.u_ring.COLUMNS != 2) begin
      fail($sformatf("ring RAM of width %0d as %0d x %0d tiles of %0d x %0d", dut.u_ring.WIDTH,
                     dut.u_ring.ROWS, dut.u_ring.COLUMNS, dut.u_ring.TILE_DEPTH,
                     dut.u_ring.TILE_WIDTH));
    end
    latency = 14'd2000;
    run_traffic(200, 500, 0, 1'b0);
    hold_start = {freed_bucket, BUCKET_SHIFT'(0)};
    hold_valid = 1'b1;
    settle(10);
    if (model.size() < 8) fail("too few hits for the ECC test");
    before_count = corrected_seen;
    dut.u_ring.flip_bit(model[2].ptr[RING_ADDR_W-1:0], $urandom_range(0, WALK_HIT_W - 1));
    read_ring(model[2].ptr, h, err);
    if (err || h != model[2].hit) fail("single-bit ring error not corrected");
    @(posedge clk);
    #1;
    if (corrected_seen != before_count + 1) fail("single-bit ring error not counted");
    before_count = uncorrectable_seen;
    dut.u_ring.flip_bit(model[5].ptr[RING_ADDR_W-1:0], 3);
    dut.u_ring.flip_bit(model[5].ptr[RING_ADDR_W-1:0], 40);
    read_ring(model[5].ptr, h, err);
    if (!err) fail("double-bit ring error not flagged");
    @(posedge clk);
    #1;
    if (uncorrectable_seen != before_count + 1) fail("double-bit ring error not counted");
    before_count = corrected_seen;
    dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(freed_bucket + bucket_t'(1)), 4);
    read_index(freed_bucket + bucket_t'(1), p, err);
    if (err || p != expected_entry(freed_bucket + bucket_t'(1))) fail("index error not corrected");
    repeat (2) @(posedge clk);
    #1;
    if (corrected_seen != before_count + 1) fail("single-bit index error not counted");
    dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(freed_bucket + bucket_t'(2)), 1);
    dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(freed_bucket + bucket_t'(2)), 7);
    read_index(freed_bucket + bucket_t'(2), p, err);
    if (!err) fail("double-bit index error not flagged");
    // restore the two entries so the rest of the run is clean
    dut.u_ring.flip_bit(model[5].ptr[RING_ADDR_W-1:0], 3);
    dut.u_ring.flip_bit(model[5].ptr[RING_ADDR_W-1:0], 40);
    dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(freed_bucket + bucket_t'(2)), 1);
    dut.u_index.u_ram.flip_bit(INDEX_ADDR_W'(freed_bucket + bucket_t'(2)), 7);
    hold_valid = 1'b0;
    run_traffic(300, 300, 10, 1'b0);
    check_contents();

    if (errors != 0) $fatal(1, "[l1] FAILED with %0d errors", errors);
    $display("[l1] PASSED after %0d cycles", cycle);
    $finish;
  end

  // Check the engine index port, after the stimulus process so that its seed is unchanged
  always @(posedge clk) begin
    if (rst_n && index_port_check) begin
      if (index_rd_valid) begin
        if (index_outstanding == 0) fail("index result on the engine port without a read");
        else index_outstanding--;
        index_results++;
      end
      if (index_rd_req && index_rd_gnt) index_outstanding++;
    end
  end

endmodule
