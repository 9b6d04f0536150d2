// Requests ended by a fast-domain reset

`timescale 1ps / 1ps

module tb_rbt_reset_requests;
  import rbt_pkg::*;

  localparam int unsigned CLOCK_PS = 3215;
  localparam int unsigned PTR_W = RING_ADDR_W + 1;
  localparam int unsigned CONSUMERS = 2;
  localparam int unsigned BUILDER = 1;
  localparam latency_t LATENCY = 14'd100;
  // windows longer than the latency keep the engine waiting, so the requests behind it queue
  localparam window_t QUEUED_WINDOW = 11'd1991;
  localparam int unsigned QUEUED = 4;
  // Time of the queued triggers. Their windows start about 35,600 ticks behind the count
  // that restarts at 0, older than the expiry age.
  localparam coarse_t QUEUED_AT = 16'd30_000;

  typedef logic [PTR_W-1:0] ptr_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush;
  logic restart;
  coarse_t now;
  walk_stream_t stream;
  logic push;
  request_t push_entry;
  logic full;
  fill_t fill;
  logic [CONSUMERS-1:0] req_valid;
  request_t req[CONSUMERS];
  logic [CONSUMERS-1:0] req_pop;
  logic req_stale;
  logic oldest_valid;
  coarse_t oldest_start[1];
  logic count_expired;
  logic count_corrected;
  logic count_uncorrectable;
  logic fifo_tmr_error;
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
  coarse_t freed_key;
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
  fill_t frag_fill;
  logic engine_tmr_error;

  always #(CLOCK_PS / 2) clk = ~clk;

  rbt_trigger_fifo #(
      .CONSUMERS(CONSUMERS)
  ) u_fifo (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .now_i                    (now),
      .restart_i                (restart),
      .push_i                   (push),
      .push_entry_i             (push_entry),
      .full_o                   (full),
      .fill_o                   (fill),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop),
      .req_stale_o              (req_stale),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .count_expired_o          (count_expired),
      .count_ecc_corrected_o    (count_corrected),
      .count_ecc_uncorrectable_o(count_uncorrectable),
      .tmr_error_o              (fifo_tmr_error)
  );

  rbt_l1_buffer u_buffer (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .now_i              (now),
      .latency_i          (LATENCY),
      .stream_i           (stream),
      .hold_valid_i       (hold_valid),
      .hold_start_i       (hold_start),
      .oldest_valid_i     (oldest_valid),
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
      .tmr_error_o        (buffer_tmr_error)
  );

  rbt_match_engine #(
      .GROUP('0)
  ) u_engine (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .flush_i               (flush),
      .req_valid_i           (req_valid[0]),
      .req_i                 (req[0]),
      .req_pop_o             (req_pop[0]),
      .req_stale_i           (req_stale),
      .hold_valid_o          (hold_valid),
      .hold_start_o          (hold_start),
      .ring_rd_req_o         (ring_rd_req),
      .ring_rd_ptr_o         (ring_rd_ptr),
      .ring_rd_gnt_i         (ring_rd_gnt),
      .ring_rd_valid_i       (ring_rd_valid),
      .ring_rd_hit_i         (ring_rd_hit),
      .ring_rd_error_i       (ring_rd_error),
      .index_rd_req_o        (index_rd_req),
      .index_rd_bucket_o     (index_rd_bucket),
      .index_rd_gnt_i        (index_rd_gnt),
      .index_rd_valid_i      (index_rd_valid),
      .index_rd_ptr_i        (index_rd_ptr),
      .index_rd_error_i      (index_rd_error),
      .loss_bucket_o         (loss_bucket),
      .loss_bit_i            (loss_bit),
      .started_i             (started),
      .ring_wm_i             (ring_wm),
      .fill_bucket_i         (fill_bucket),
      .freed_key_i           (freed_key),
      .head_i                (head),
      .tail_i                (tail),
      .status_valid_o        (status_valid),
      .status_o              (status),
      .status_pop_i          (status_pop),
      .status_corrected_o    (status_corrected),
      .status_uncorrectable_o(status_uncorrectable),
      .frag_valid_o          (frag_valid),
      .frag_o                (frag),
      .frag_pop_i            (1'b0),
      .frag_fill_o           (frag_fill),
      .tmr_error_o           (engine_tmr_error)
  );

  // Expected outcome of each request, in trigger order
  typedef struct {
    event_num_t number;
    bit         incomplete;
    bit         expired;
  } expect_t;

  expect_t engine_expect[$];
  expect_t builder_expect[$];
  event_num_t next_event;
  int unsigned errors;
  int unsigned cycle;
  int unsigned expired_counted;
  int unsigned statuses;
  int unsigned builder_pops;
  bit builder_hold;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Count time; the watermark trails now as capture shows it, and no hit comes
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now <= now + coarse_t'(2);
    if (rst_n && count_expired) expired_counted++;
    if (rst_n && (fifo_tmr_error || buffer_tmr_error || engine_tmr_error)) begin
      fail("triplicated state disagrees");
    end
  end

  always @(negedge clk) begin
    stream = '0;
    stream.watermark = now - coarse_t'(CAPTURE_BOUND);
  end

  // Engine statuses, checked in order
  always @(negedge clk) begin
    status_pop = 1'b0;
    if (rst_n && status_valid) begin
      status_pop = 1'b1;
      statuses++;
      if (engine_expect.size() == 0) begin
        fail("engine status with no request");
      end else begin
        expect_t e;
        e = engine_expect.pop_front();
        if (status.incomplete != e.incomplete || status.expired != e.expired) begin
          fail($sformatf("event %0d: engine incomplete %0b expired %0b, expected %0b %0b",
                         e.number, status.incomplete, status.expired, e.incomplete,
                         e.expired));
        end
      end
    end
  end

  // The builder's copy of each request, taken when the builder is let go
  always @(negedge clk) begin
    req_pop[BUILDER] = 1'b0;
    if (rst_n && req_valid[BUILDER] && !builder_hold) begin
      req_pop[BUILDER] = 1'b1;
      builder_pops++;
      if (builder_expect.size() == 0) begin
        fail("builder request with no trigger");
      end else begin
        expect_t e;
        e = builder_expect.pop_front();
        if (req[BUILDER].event_num != e.number) begin
          fail($sformatf("builder took event %0d, expected %0d", req[BUILDER].event_num,
                         e.number));
        end else if (req[BUILDER].expired != e.expired) begin
          fail($sformatf("event %0d: builder's copy expired %0b, expected %0b", e.number,
                         req[BUILDER].expired, e.expired));
        end
      end
    end
  end

  // Push one request taken now, with what the engine and the builder must see of it. The
  // engine reads every request before it could expire.
  task automatic trigger(window_t len, bit engine_incomplete, bit builder_expired);
    expect_t e;
    @(negedge clk);
    push_entry = '0;
    push_entry.event_num = next_event;
    push_entry.run_count = run_count_t'(1);
    push_entry.window_start = now - coarse_t'(LATENCY);
    push_entry.window_len = len;
    push_entry.hit_limit = '1;
    push_entry.arrival = now;
    push = 1'b1;
    @(negedge clk);
    push = 1'b0;
    e.number = next_event;
    e.incomplete = engine_incomplete;
    e.expired = 1'b0;
    engine_expect.push_back(e);
    e.expired = builder_expired;
    builder_expect.push_back(e);
    next_event++;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Fast-domain reset: the ring is flushed, the FIFO marks what it holds, and time restarts
  task automatic fast_reset(coarse_t restart_at);
    @(negedge clk);
    flush = 1'b1;
    restart = 1'b1;
    wait_cycles(8);
    now = restart_at;
    flush = 1'b0;
    restart = 1'b0;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    expired_counted = 0;
    statuses = 0;
    builder_pops = 0;
    builder_hold = 1'b1;
    next_event = event_num_t'(1000);
    now = coarse_t'(1000);
    flush = 1'b0;
    restart = 1'b0;
    push = 1'b0;
    push_entry = '0;
    stream = '0;
    stream.watermark = now - coarse_t'(CAPTURE_BOUND);
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait_cycles(200);

    // A request the builder holds past the expiry age is marked once
    $display("[reset] request aged past expiry without a reset");
    trigger(window_t'(50), 1'b0, 1'b1);
    wait_cycles((EXPIRY_TICKS + 4 * TRIG_FIFO_DEPTH + 16) / 2);
    if (expired_counted != 1) fail($sformatf("%0d expiries counted, expected 1", expired_counted));
    builder_hold = 1'b0;
    wait_cycles(50);
    builder_hold = 1'b1;

    // Requests queued behind a waiting window, whose starts look expired against the count
    // that restarts after the reset
    $display("[reset] %0d requests pending across a fast-domain reset", QUEUED);
    while (now != QUEUED_AT) @(negedge clk);
    for (int i = 0; i < QUEUED; i++) trigger(QUEUED_WINDOW, 1'b1, 1'b0);
    wait_cycles(20);
    if (expired_counted != 1) fail("a queued request expired before the reset");
    fast_reset(coarse_t'(0));
    // let the sweep visit every slot a few times against the restarted count
    wait_cycles(8 * TRIG_FIFO_DEPTH);
    builder_hold = 1'b0;
    wait_cycles(50);
    if (expired_counted != 1) begin
      fail($sformatf("%0d requests from before the reset counted as expired",
                     expired_counted - 1));
    end

    // A request taken after the reset is read as usual
    $display("[reset] request after the reset");
    wait_cycles(200);
    trigger(window_t'(50), 1'b0, 1'b0);
    wait_cycles(400);

    if (engine_expect.size() != 0 || builder_expect.size() != 0) begin
      fail($sformatf("%0d engine statuses and %0d builder requests missing",
                     engine_expect.size(), builder_expect.size()));
    end
    $display("[reset] %0d engine statuses, %0d builder requests, %0d expiries counted", statuses,
             builder_pops, expired_counted);
    if (errors != 0) $fatal(1, "[reset] FAILED with %0d errors", errors);
    $display("[reset] PASSED after %0d cycles", cycle);
    $finish;
  end

endmodule
