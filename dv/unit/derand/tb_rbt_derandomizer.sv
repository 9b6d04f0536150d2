// Derandomizer and fine-time stage testbench

`timescale 1ps / 1ps

module tb_rbt_derandomizer;
  import rbt_pkg::*;

  localparam int CHANNELS = GROUP_CHANNELS;
  localparam longint BOUND = longint'(CAPTURE_BOUND);
  localparam longint WRAP = longint'(1) << COARSE_W;
  localparam int MAX_CYCLES = 200000;
  localparam int LATEST = -2;
  // core cycles from the merge's restart to the fine-time stage's output
  localparam int RESTART_LAG = 3;
  // the unit flushes itself for two core cycles after a reset
  localparam int WARM_CYCLES = 2;

  // one edge as the stimulus knows it, in absolute bins
  typedef struct {
    longint stamp;
    bit     rising;
    longint ready;
    bit     lost;
    bit     loss_after;
  } stim_edge_t;

  // one expected hit, keyed by absolute key and slice
  typedef struct {
    hit_kind_e kind;
    longint    tot;
    int        fine;
  } expect_t;

  // DUT ports
  logic                              clk;
  logic                              rst_n;
  logic                              flush;
  logic                              restart;
  edge_lane_t    [CHANNELS-1:0][1:0] lanes;
  chan_cfg_t     [CHANNELS-1:0]      cfg;
  orphan_t                           timeout;
  coarse_t                           now;
  logic                              raw_hit_valid;
  logic                              raw_loss_valid;
  raw_hit_t                          raw_hit;
  coarse_t                           raw_watermark;
  logic          [CHANNELS-1:0]      orphan_pulse;
  logic          [CHANNELS-1:0]      unpaired_pulse;
  logic          [CHANNELS-1:0]      loss_pulse;
  logic                              tmr_error;
  logic                              lookup_valid;
  slice_t                            lookup_slice;
  pos_t                              lookup_lead_pos;
  pos_t                              lookup_trail_pos;
  group_stream_t                     stream;

  // stimulus and model state
  stim_edge_t                        edges            [CHANNELS] [$];
  int                                next_edge        [CHANNELS];
  expect_t                           expected         [longint];
  longint                            marks            [longint];
  longint                            mark_spans       [longint];
  int                                min_crossings;
  int                                model_orphans    [CHANNELS];
  int                                model_unpaired   [CHANNELS];
  int                                seen_orphans     [CHANNELS];
  int                                seen_unpaired    [CHANNELS];
  int                                seen_losses      [CHANNELS];
  longint                            now_abs;
  longint                            start_tick;
  longint                            last_tick;
  longint                            last_item;
  longint                            watermark_abs;
  bit                                watermark_seen;
  bit                                allow_loss;
  bit                                capture_loss;
  int                                capture_lost_edges;
  int                                cycle;
  int                                hits_seen;
  int                                marks_seen;
  int                                errors;
  string                             scenario;
  int                                timeout_ticks;
  longint                            burst_first;
  longint                            burst_last;
  int                                burst_hits;
  longint                            burst_key_limit;
  int                                watermark_ahead;
  longint                            flush_tick;
  int                                flush_block;
  int                                flush_tail;
  longint                            flush_jump;
  int                                flush_state;
  int                                flush_left;
  longint                            split_tick;
  bit                                first_phase      [longint];
  int                                flushed_hits;
  int                                flush_restarts;
  chan_cfg_t                         start_cfg        [CHANNELS];
  longint                            change_tick      [CHANNELS] [$];
  chan_cfg_t                         change_cfg       [CHANNELS] [$];
  int                                next_change      [CHANNELS];
  int                                changes_made;
  int                                split_pulses;
  bit                                restart_flush;
  int                                reset_flush;
  longint                            floor_tick;
  coarse_t                           floor_key;
  int                                reset_starts;
  int                                flushed_edges;
  int                                floor_starts;
  int                                flush_beats;

  rbt_derandomizer u_derandomizer (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .restart_i          (restart),
      .lanes_i            (lanes),
      .cfg_i              (cfg),
      .orphan_timeout_i   (timeout),
      .now_i              (now),
      .hit_valid_o        (raw_hit_valid),
      .loss_valid_o       (raw_loss_valid),
      .hit_o              (raw_hit),
      .watermark_o        (raw_watermark),
      .orphan_o           (orphan_pulse),
      .unpaired_trailing_o(unpaired_pulse),
      .queue_loss_o       (loss_pulse),
      .tmr_error_o        (tmr_error)
  );

  rbt_fine_time u_fine_time (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .hit_valid_i        (raw_hit_valid),
      .loss_valid_i       (raw_loss_valid),
      .hit_i              (raw_hit),
      .watermark_i        (raw_watermark),
      .lookup_valid_o     (lookup_valid),
      .lookup_slice_o     (lookup_slice),
      .lookup_lead_pos_o  (lookup_lead_pos),
      .lookup_trail_pos_o (lookup_trail_pos),
      .lookup_lead_fine_i ('0),
      .lookup_trail_fine_i('0),
      .stream_o           (stream)
  );

  // flush, now and the floor of the stream as sampled at the last RESTART_LAG + 1 core edges
  logic   [RESTART_LAG:0] flush_history;
  longint                 now_history   [RESTART_LAG+1];
  coarse_t                floor_history [RESTART_LAG+1];

  initial clk = 1'b0;
  always #1607.5 clk = ~clk;

  // ---------------------------------------------------------------- stimulus

  // Add one edge with a delivery delay of 2 to CAPTURE_BOUND - 6 ticks, or with
  // LATEST at the last cycle the bound allows (now is always even)
  function automatic void add_edge(int c, longint stamp, bit rising, int delay = -1);
    stim_edge_t e;
    if (delay == LATEST) delay = CAPTURE_BOUND - int'((stamp / 32) % 2);
    if (delay < 0) delay = int'($urandom_range(2, CAPTURE_BOUND - 6));
    e.stamp  = stamp;
    e.rising = rising;
    e.ready  = stamp / 32 + delay;
    e.lost   = 1'b0;
    e.loss_after = 1'b0;
    if (edges[c].size() != 0 && edges[c][$].stamp >= stamp) begin
      $fatal(1, "stimulus: channel %0d edges out of order", c);
    end
    edges[c].push_back(e);
    if (stamp / 32 > last_tick) last_tick = stamp / 32;
  endfunction

  // Add a pulse; rising and falling stamp are absolute
  function automatic void add_pulse(int c, longint rise, longint fall, int delay = -1);
    add_edge(c, rise, 1'b1, delay);
    add_edge(c, fall, 1'b0, delay);
  endfunction

  // Add a train of pulses obeying the minimum dead time, returns the last tick
  function automatic longint add_train(int c, longint tick, int count, int gap_min, int gap_max,
                                       int width_min, int width_max);
    longint rise;
    longint fall;
    for (int k = 0; k < count; k++) begin
      rise = tick * 32 + $urandom_range(0, 31);
      fall = rise + $urandom_range(width_min, width_max);
      add_pulse(c, rise, fall);
      tick = fall / 32 + 1;
      if (tick < rise / 32 + 2) tick = rise / 32 + 2;
      tick += $urandom_range(gap_min, gap_max);
    end
    return tick;
  endfunction

  function automatic void set_channel(int c, edge_mode_e mode, bit enable = 1'b1);
    cfg[c]           = '0;
    cfg[c].mode      = mode;
    cfg[c].enable    = enable;
    cfg[c].dead_time = 6'd2;
  endfunction

  // Change a channel's configuration from the cycle in which now reaches the tick
  function automatic void add_change(int c, longint tick, edge_mode_e mode, bit enable = 1'b1);
    chan_cfg_t next;
    if (change_tick[c].size() != 0 && change_tick[c][$] >= tick) begin
      $fatal(1, "stimulus: channel %0d configuration changes out of order", c);
    end
    next           = '0;
    next.mode      = mode;
    next.enable    = enable;
    next.dead_time = 6'd2;
    change_tick[c].push_back(tick);
    change_cfg[c].push_back(next);
  endfunction

  // Configuration in force in the cycle in which now is the tick
  function automatic chan_cfg_t cfg_at(int c, longint tick);
    chan_cfg_t value;
    value = start_cfg[c];
    for (int k = 0; k < change_tick[c].size(); k++) begin
      if (change_tick[c][k] <= tick) value = change_cfg[c][k];
    end
    return value;
  endfunction

  function automatic edge_mode_e random_mode();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return MODE_LEADING;
      3, 4:    return MODE_TRAILING;
      9:       return MODE_OFF;
      default: return MODE_PAIRED;
    endcase
  endfunction

  // Scenario: random modes and pulses on every channel
  task automatic build_random();
    timeout_ticks = $urandom_range(8, 300);
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, random_mode(), $urandom_range(0, 15) != 0);
      void'(add_train(
          c,
          start_tick + $urandom_range(
              0, 40
          ),
          $urandom_range(
              20, 50
          ),
          0,
          60,
          1,
          (timeout_ticks + 40) * 32
      ));
    end
  endtask

  // Scenario: all channels fire eight pulses at once at the shortest dead time
  task automatic build_burst();
    timeout_ticks = 200;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, (c % 3 == 0) ? MODE_PAIRED : MODE_LEADING);
      void'(add_train(c, start_tick, CHAN_QUEUE_DEPTH, 0, 0, 1, 24));
    end
    burst_key_limit = last_tick + 4;
  endtask

  // Scenario: coincident pulses on every channel, delivered at once, so that
  // keys ahead of now - CAPTURE_BOUND leave while other channels are idle
  task automatic build_coincident();
    longint tick;
    longint rise;
    timeout_ticks = 20;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, (c % 3 == 0) ? MODE_PAIRED : (c % 3 == 1) ? MODE_LEADING : MODE_TRAILING);
    end
    tick = start_tick;
    for (int k = 0; k < 40; k++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if ($urandom_range(0, 3) != 0) begin
          rise = tick * 32 + $urandom_range(0, 31);
          add_pulse(c, rise, rise + $urandom_range(1, 40), 2);
        end
      end
      tick += $urandom_range(4, 60);
    end
  endtask

  // First trains, delivered before the flush begins
  task automatic build_first_phase();
    longint last_ready;
    timeout_ticks = $urandom_range(8, 200);
    last_ready = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, random_mode(), $urandom_range(0, 15) != 0);
      void'(add_train(c, start_tick + $urandom_range(0, 20), $urandom_range(3, 8), 0, 20, 1, 64));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < edges[c].size(); k++) begin
        if (edges[c][k].ready > last_ready) last_ready = edges[c][k].ready;
      end
    end
    flush_tick = last_ready + $urandom_range(1, 8);
  endtask

  // Scenario: the hit path is flushed with restart_i low, a stale now for some cycles, then a
  // jump of now and a tail, while the first hits are still in the pipeline. Every first hit
  // that has not left by then is dropped. The second hits are delivered after the flush and
  // must all leave.
  task automatic build_flush();
    build_first_phase();
    flush_block = $urandom_range(1, 12);
    flush_tail  = 6;
    flush_jump  = $urandom_range(0, 3000);
    split_tick  = flush_tick + 1 + flush_jump + 2 * flush_tail + 12;
    add_second_phase();
  endtask

  // Scenario: a fast-domain reset as rbt_group passes it on. restart_i and flush are up while
  // the fast domain is blocked and now is stale, then now restarts at a small value of a count
  // that began at 0, and the flush goes on for a tail. The first watermark after the flush is
  // the later of now - CAPTURE_BOUND and 0, so a short tail starts the stream from 0.
  task automatic build_restart();
    longint stale;
    longint zero;
    build_first_phase();
    restart_flush = 1'b1;
    flush_block   = $urandom_range(1, 12);
    flush_tail    = $urandom_range(2, 12);
    // now stops at the first even value from the flush tick on, and the count's 0 lies at
    // the next multiple of its turn
    stale      = flush_tick + (flush_tick - now_abs) % 2;
    zero       = (stale / WRAP + 1) * WRAP;
    flush_jump = zero + 2 * $urandom_range(0, 12) - stale;
    split_tick = flush_tick + 1 + flush_jump + 2 * flush_tail + 12;
    add_second_phase();
  endtask

  // Second trains, delivered after the flush
  task automatic add_second_phase();
    for (int c = 0; c < CHANNELS; c++) begin
      void'(add_train(
          c,
          split_tick + $urandom_range(
              0, 40
          ),
          $urandom_range(
              10, 30
          ),
          0,
          60,
          1,
          (timeout_ticks + 40) * 32
      ));
    end
  endtask

  // Scenario: trailing edges exactly at the timeout and one tick past it
  task automatic build_orphan();
    longint rise;
    longint tick;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, MODE_PAIRED);
      tick = start_tick + c;
      for (int k = 0; k < 6; k++) begin
        rise = tick * 32 + $urandom_range(0, 31);
        case ((c + k) % 4)
          // at the timeout, delivered as late as allowed: paired
          0: begin
            add_edge(c, rise, 1'b1);
            add_edge(c, (rise / 32 + timeout_ticks) * 32 + $urandom_range(0, 31), 1'b0, LATEST);
          end
          // one tick past: orphan and an unpaired trailing edge, delivered late
          1:
          add_pulse(c, rise, (rise / 32 + timeout_ticks + 1) * 32 + $urandom_range(0, 31),
                    CAPTURE_BOUND - 6);
          // one tick past, delivered at once
          2: add_pulse(c, rise, (rise / 32 + timeout_ticks + 1) * 32 + $urandom_range(0, 31), 2);
          // at the timeout, first bin to last bin
          default: add_pulse(c, rise / 32 * 32, (rise / 32 + timeout_ticks) * 32 + 31);
        endcase
        tick = edges[c][$].stamp / 32 + 2 + $urandom_range(0, 5);
      end
      // a last leading edge with no trailing edge leaves on the timer
      add_edge(c, (tick + 3) * 32 + $urandom_range(0, 31), 1'b1);
    end
  endtask

  // Scenario: trailing edges with no leading edge, and channels that ignore edges
  task automatic build_unpaired();
    longint tick;
    timeout_ticks = 50;
    for (int c = 0; c < CHANNELS; c++) begin
      case (c % 4)
        0: set_channel(c, MODE_PAIRED);
        1: set_channel(c, MODE_OFF);
        2: set_channel(c, MODE_PAIRED, 1'b0);
        default: set_channel(c, MODE_PAIRED);
      endcase
      tick = start_tick + c;
      // the channel starts high, as after a reset inside a pulse, so its first falling edge
      // ends no pulse and is neither a hit nor an unpaired trailing edge
      add_edge(c, tick * 32 + $urandom_range(0, 31), 1'b0);
      tick = add_train(c, tick + 2, 4, 0, 10, 1, 20 * 32);
      // a long pulse: orphan, then its trailing edge counts as unpaired
      add_pulse(c, tick * 32 + 3, (tick + timeout_ticks + 20) * 32 + 9);
      void'(add_train(c, tick + timeout_ticks + 23, 3, 0, 10, 1, 20 * 32));
    end
  endtask

  // Scenario: sixteen channels at the highest rate overflow their queues
  task automatic build_overflow();
    timeout_ticks = 100;
    allow_loss = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, (c % 4 == 3) ? MODE_TRAILING : MODE_LEADING);
      void'(add_train(c, start_tick, 40, 0, 0, 1, 20));
    end
  endtask

  // Scenario: a paired channel holds the merge at its open edge for many buckets
  // while the other channels fire at the highest rate, so each of their queues
  // stays full and loses hits across several bucket boundaries in one run
  task automatic build_lossrun();
    longint hold;
    timeout_ticks = 1000;
    allow_loss = 1'b1;
    min_crossings = 4;
    hold = start_tick + 6;
    set_channel(0, MODE_PAIRED);
    add_edge(0, hold * 32 + 11, 1'b1);
    add_edge(0, (hold + 8 * BUCKET_TICKS) * 32 + 3, 1'b0, LATEST);
    for (int c = 1; c < CHANNELS - 1; c++) begin
      set_channel(c, (c % 3 == 0) ? MODE_TRAILING : MODE_LEADING);
      void'(add_train(c, start_tick, 300, 0, 1, 1, 24));
    end
    // The last channel shows two leading edges in a row and delivers the second
    // pulse whole in one cycle, so a full queue loses two hits in that cycle.
    set_channel(CHANNELS - 1, MODE_PAIRED);
    for (longint tick = start_tick; tick < start_tick + 600; tick += 6) begin
      add_edge(CHANNELS - 1, tick * 32 + $urandom_range(0, 31), 1'b1, 2);
      add_edge(CHANNELS - 1, (tick + 2) * 32 + $urandom_range(0, 15), 1'b1, 5);
      add_edge(CHANNELS - 1, (tick + 3) * 32 + $urandom_range(16, 31), 1'b0, 4);
    end
  endtask

  // Scenario: a paired channel holds the watermark at its open edge while a
  // sixteen-channel burst is in the merge, then its trailing edge arrives late
  task automatic build_dr1();
    longint hold;
    timeout_ticks = 200;
    hold = start_tick + 10;
    set_channel(0, MODE_PAIRED);
    add_edge(0, hold * 32 + 5, 1'b1);
    add_edge(0, (hold + 40) * 32 + 17, 1'b0, LATEST);
    void'(add_train(0, hold + 44, 3, 0, 4, 1, 40));
    for (int c = 1; c < CHANNELS; c++) begin
      set_channel(c, (c % 2 == 0) ? MODE_PAIRED : MODE_LEADING);
      void'(add_train(c, hold - 6, CHAN_QUEUE_DEPTH - 1, 0, 0, 1, 30));
      void'(add_train(c, hold + 38, 2, 0, 2, 1, 30));
    end
  endtask

  // Scenario: capture loses runs of edges at a full hand-off queue and flags the edge before
  // each run. Every lost edge lies within the capture bound of the flagged one. Four channels
  // fire, slowly enough for the merge, so that every loss comes from capture.
  task automatic build_capture_loss();
    int     flagged;
    int     run;
    longint limit;
    timeout_ticks = 100;
    allow_loss = 1'b1;
    capture_loss = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      set_channel(c, (c % 3 == 0) ? MODE_PAIRED : (c % 3 == 1) ? MODE_LEADING : MODE_TRAILING);
    end
    for (int c = 0; c < 4; c++) begin
      void'(add_train(c, start_tick + $urandom_range(0, 10), 80, 3, 10, 1, 40));
      flagged = 2 + $urandom_range(0, 5);
      while (flagged < edges[c].size() - 8) begin
        run = $urandom_range(1, 6);
        limit = edges[c][flagged].stamp / 32 + BOUND - 2;
        edges[c][flagged].loss_after = 1'b1;
        for (int k = flagged + 1; k <= flagged + run; k++) begin
          if (edges[c][k].stamp / 32 <= limit) begin
            edges[c][k].lost  = 1'b1;
            edges[c][k].ready = 0;
            capture_lost_edges++;
          end
        end
        flagged += run + 2 + $urandom_range(0, 12);
      end
    end
  endtask

  // Add a pulse whose edges are delivered two ticks after them, change the configuration
  // between its edges, then add a short pulse in the new configuration
  function automatic void add_changed_pulse(int c, longint rise_tick, int width, int change_after,
                                            edge_mode_e mode_before, bit enable_before,
                                            edge_mode_e mode_after, bit enable_after);
    longint fall_tick;
    set_channel(c, mode_before, enable_before);
    fall_tick = rise_tick + width;
    add_pulse(c, rise_tick * 32 + $urandom_range(0, 31), fall_tick * 32 + $urandom_range(0, 31),
              2);
    add_change(c, rise_tick + 2 + change_after, mode_after, enable_after);
    add_pulse(c, (fall_tick + 12) * 32 + $urandom_range(0, 31),
              (fall_tick + 15) * 32 + $urandom_range(0, 31), 2);
  endfunction

  // Scenario: the configuration changes between a pulse's edges, one case a channel, then
  // random changes between and inside the pulses of random trains
  task automatic build_reconfig();
    localparam int MARGIN = 8;
    longint tick;
    longint rise;
    longint fall;
    longint gap;
    int     first;
    int     delay;
    timeout_ticks = 40;
    tick          = start_tick + 10;

    // TRAILING pulses whose falling edge meets another configuration
    add_changed_pulse(0, tick, 40, 20, MODE_TRAILING, 1'b1, MODE_TRAILING, 1'b0);
    add_changed_pulse(1, tick, 40, 20, MODE_TRAILING, 1'b1, MODE_LEADING, 1'b1);
    add_changed_pulse(2, tick, 40, 20, MODE_TRAILING, 1'b1, MODE_PAIRED, 1'b1);
    add_changed_pulse(14, tick, 40, 20, MODE_TRAILING, 1'b1, MODE_OFF, 1'b1);

    // LEADING pulses, whose falling edge is ignored whatever comes after
    add_changed_pulse(3, tick, 40, 20, MODE_LEADING, 1'b1, MODE_TRAILING, 1'b1);
    add_changed_pulse(4, tick, 40, 20, MODE_LEADING, 1'b1, MODE_PAIRED, 1'b1);
    add_changed_pulse(13, tick, 40, 20, MODE_LEADING, 1'b1, MODE_OFF, 1'b1);

    // orphaned PAIRED pulses, changed after and before the timer takes the open edge
    add_changed_pulse(5, tick, 100, 88, MODE_PAIRED, 1'b1, MODE_TRAILING, 1'b1);
    add_changed_pulse(6, tick, 100, 18, MODE_PAIRED, 1'b1, MODE_TRAILING, 1'b1);
    add_changed_pulse(7, tick, 100, 88, MODE_PAIRED, 1'b1, MODE_PAIRED, 1'b0);

    // pulses that start while the channel is disabled
    add_changed_pulse(8, tick, 40, 20, MODE_TRAILING, 1'b0, MODE_TRAILING, 1'b1);
    add_changed_pulse(9, tick, 40, 20, MODE_OFF, 1'b1, MODE_TRAILING, 1'b1);
    add_changed_pulse(10, tick, 40, 20, MODE_PAIRED, 1'b0, MODE_PAIRED, 1'b1);

    // PAIRED pulses within the timeout
    add_changed_pulse(11, tick, 30, 15, MODE_PAIRED, 1'b1, MODE_TRAILING, 1'b1);
    add_changed_pulse(12, tick, 30, 15, MODE_PAIRED, 1'b1, MODE_LEADING, 1'b0);

    // a falling edge with no rising edge before it, as after a reset inside a pulse, then a
    // TRAILING pulse that meets PAIRED mode
    add_edge(15, (tick - 6) * 32 + $urandom_range(0, 31), 1'b0, 2);
    add_changed_pulse(15, tick, 40, 20, MODE_TRAILING, 1'b1, MODE_PAIRED, 1'b1);

    // Add random pulses, each delivered with one delay for both edges. The next pulse rises
    // after the last one is delivered, because the queue takes one hit a cycle and two pulses
    // in one cycle can give two hits once the mode changes between them.
    for (int c = 0; c < CHANNELS; c++) begin
      first = edges[c].size();
      rise  = (tick + 140 + $urandom_range(0, 20)) * 32 + $urandom_range(0, 31);
      for (int k = 0; k < 30; k++) begin
        delay = $urandom_range(2, CAPTURE_BOUND - 6);
        fall  = rise + $urandom_range(1, (timeout_ticks + 20) * 32);
        add_pulse(c, rise, fall, delay);
        rise = (fall / 32 + delay + 2 + $urandom_range(0, 40)) * 32 + $urandom_range(0, 31);
      end

      // Change the configuration where no edge of the channel is due near the change
      for (int k = first; k < edges[c].size() - 1; k++) begin
        gap = edges[c][k+1].ready - edges[c][k].ready;
        if (gap >= 2 * MARGIN + 2 && $urandom_range(0, 1) == 1) begin
          add_change(c, edges[c][k].ready + MARGIN + $urandom_range(0, int'(gap) - 2 * MARGIN),
                     random_mode(), $urandom_range(0, 5) != 0);
        end
      end
    end
  endtask

  // -------------------------------------------------------------------- model

  function automatic longint item_id(longint stamp, int slice);
    return stamp * CHANNELS + slice;
  endfunction

  function automatic void expect_hit(int c, longint stamp, hit_kind_e kind, longint tot);
    expect_t e;
    e.kind = kind;
    e.tot  = tot;
    e.fine = int'(stamp % 32) * 16 + 8;
    if (expected.exists(item_id(stamp, c))) $fatal(1, "model: duplicate key on channel %0d", c);
    expected[item_id(stamp, c)] = e;
  endfunction

  // Pairing rules applied to each channel's edge list. A pulse takes the enable and mode in
  // force in the cycle that delivers its rising edge, and its falling edge follows them.
  function automatic void run_model();
    bit        open;
    longint    open_bins;
    bit        enabled;
    bit        rose_trailing;
    chan_cfg_t edge_cfg;
    chan_cfg_t rise_cfg;
    for (int c = 0; c < CHANNELS; c++) begin
      open          = 1'b0;
      rose_trailing = 1'b0;
      rise_cfg      = start_cfg[c];
      for (int k = 0; k < edges[c].size(); k++) begin
        edge_cfg = cfg_at(c, edges[c][k].ready);
        enabled  = edge_cfg.enable && edge_cfg.mode != MODE_OFF;
        if (!edges[c][k].rising && edge_cfg != rise_cfg) split_pulses++;
        if (edges[c][k].rising) begin
          rise_cfg      = edge_cfg;
          rose_trailing = enabled && edge_cfg.mode == MODE_TRAILING;
          if (enabled && edge_cfg.mode == MODE_LEADING) begin
            expect_hit(c, edges[c][k].stamp, KIND_LEADING, 0);
          end else if (enabled && edge_cfg.mode == MODE_PAIRED) begin
            if (open) begin
              expect_hit(c, open_bins, KIND_ORPHAN, 0);
              model_orphans[c]++;
            end
            open      = 1'b1;
            open_bins = edges[c][k].stamp;
          end
        end else if (open) begin
          if (edges[c][k].stamp / 32 - open_bins / 32 <= timeout_ticks) begin
            expect_hit(c, open_bins, KIND_PAIRED, (edges[c][k].stamp - open_bins) * 16);
          end else begin
            expect_hit(c, open_bins, KIND_ORPHAN, 0);
            model_orphans[c]++;
            model_unpaired[c]++;
          end
          open = 1'b0;
        end else if (rose_trailing) begin
          expect_hit(c, edges[c][k].stamp, KIND_TRAILING, 0);
          rose_trailing = 1'b0;
        end
      end
      if (open) begin
        expect_hit(c, open_bins, KIND_ORPHAN, 0);
        model_orphans[c]++;
      end
    end
  endfunction

  // ----------------------------------------------------------------- checking

  function automatic longint unwrap(coarse_t value);
    return now_abs - ((now_abs - longint'(value)) % WRAP + WRAP) % WRAP;
  endfunction

  function automatic bit is_before(coarse_t a, coarse_t b);
    coarse_t d = b - a;
    return d != 0 && d < coarse_t'(1 << (COARSE_W - 1));
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Check one output beat against the model and the stream rules
  function automatic void check_beat();
    longint  coarse;
    longint  stamp;
    longint  id;
    longint  wm;
    longint  oldest;
    coarse_t restart_key;
    coarse_t bound_key;
    bit      last_load;
    expect_t e;
    if (stream.hit_valid && stream.loss_valid) fail("hit and loss mark in one beat");
    // Nothing leaves while a flush is held in the fine-time stage or the merge output
    if (flush_history != '0 && (stream.hit_valid || stream.loss_valid)) begin
      fail($sformatf(
           "%s beat slice %0d during a flush (flush history %b)",
           stream.hit_valid ? "hit" : "loss",
           stream.hit.slice,
           flush_history
           ));
    end
    if (stream.hit_valid || stream.loss_valid) begin
      coarse = unwrap(stream.hit.key.coarse);
      stamp  = coarse * 32 + longint'(stream.hit.key.pos);
      id     = item_id(stamp, int'(stream.hit.slice));
      if (id <= last_item) begin
        fail($sformatf(
             "order: slice %0d key %0d after key %0d slice %0d",
             stream.hit.slice,
             stamp,
             last_item / CHANNELS,
             last_item % CHANNELS
             ));
      end
      last_item = id;
      if (watermark_seen && coarse < watermark_abs) begin
        fail($sformatf(
             "slice %0d coarse %0d behind watermark %0d", stream.hit.slice, coarse, watermark_abs));
      end
      if (!expected.exists(id) && !(capture_loss && stream.loss_valid)) begin
        fail($sformatf(
             "unexpected %s slice %0d key %0d",
             stream.hit_valid ? "hit" : "mark",
             stream.hit.slice,
             stamp
             ));
      end else if (stream.hit_valid) begin
        e = expected[id];
        if (e.kind != stream.hit.kind || e.tot != longint'(stream.hit.tot)
            || e.fine != int'(stream.hit.fine)) begin
          fail($sformatf(
               "slice %0d key %0d: kind %0d tot %0d fine %0d, expected %0d %0d %0d",
               stream.hit.slice,
               stamp,
               stream.hit.kind,
               stream.hit.tot,
               stream.hit.fine,
               e.kind,
               e.tot,
               e.fine
               ));
        end
        expected.delete(id);
        hits_seen++;
        if (coarse <= burst_key_limit) begin
          if (burst_hits == 0) burst_first = cycle;
          burst_last = cycle;
          burst_hits++;
        end
        if (stream.loss_span != '0) fail($sformatf("hit key %0d with a loss span", stamp));
      end else begin
        if (!allow_loss) fail($sformatf("loss mark slice %0d key %0d", stream.hit.slice, stamp));
        marks[id] = stamp;
        mark_spans[id] = longint'(stream.loss_span);
        expected.delete(id);
        marks_seen++;
      end
    end
    wm = unwrap(stream.watermark);
    // A flushed merge restarts the watermark from the later of now - CAPTURE_BOUND and the
    // floor, in the count's own order, and the fine-time stage passes it on with its fixed
    // latency. The last load of a flush is the stream's first watermark. A load in the unit's
    // own flushed cycles after a reset is not checked unless it is the last, because the floor
    // takes C only in the last of them and a flush held longer loads the merge again. The
    // merge takes the floor noted at the same edge.
    last_load = flush_history[RESTART_LAG-1] && !flush_history[RESTART_LAG-2];
    if (flush_history[RESTART_LAG-1] && (last_load || cycle - RESTART_LAG + 1 > WARM_CYCLES)) begin
      bound_key   = coarse_t'(now_history[RESTART_LAG] - BOUND);
      restart_key = bound_key;
      if (is_before(bound_key, floor_history[RESTART_LAG-1])) begin
        restart_key = floor_history[RESTART_LAG-1];
      end
      if (last_load) begin
        $display("cycle %0d: first watermark %0d after the %s, expected the later of %0d and %0d",
                 cycle, stream.watermark, flush_state == 0 ? "reset" : "flush", bound_key,
                 floor_history[RESTART_LAG-1]);
        if (restart_key != bound_key) floor_starts++;
        if (flush_state == 0) reset_starts++;
        else flush_restarts++;
      end
      if (stream.watermark != restart_key) begin
        fail($sformatf("watermark %0d %s the %s, expected %0d", stream.watermark,
                       last_load ? "after" : "during", flush_state == 0 ? "reset" : "flush",
                       restart_key));
      end
      flush_beats++;
    end else if (!flush_history[RESTART_LAG-1] && watermark_seen && wm < watermark_abs) begin
      fail($sformatf("watermark back from %0d to %0d", watermark_abs, wm));
    end
    // The watermark may pass now - CAPTURE_BOUND when every channel holds a queued hit, since
    // a channel's later hits follow its queued one. It never passes a hit still to come.
    if (wm > now_abs) fail($sformatf("watermark %0d ahead of now %0d", wm, now_abs));
    if (wm > now_abs - BOUND) watermark_ahead++;
    if (!allow_loss && expected.first(oldest) && oldest / CHANNELS / 32 < wm) begin
      fail($sformatf(
           "watermark %0d passes slice %0d key %0d still to come",
           wm,
           oldest % CHANNELS,
           oldest / CHANNELS
           ));
    end
    watermark_abs  = wm;
    watermark_seen = 1'b1;
  endfunction

  // Losses: every mark names a lost hit, the first loss of a channel is marked
  function automatic void check_losses();
    int     lost;
    longint first_lost  [CHANNELS];
    bit     first_marked[CHANNELS];
    int     pulses;
    lost = 0;
    for (int c = 0; c < CHANNELS; c++) first_lost[c] = -1;
    foreach (expected[id]) begin
      lost++;
      if (first_lost[id%CHANNELS] < 0 || id < first_lost[id%CHANNELS]) begin
        first_lost[id%CHANNELS]   = id;
        first_marked[id%CHANNELS] = 1'b0;
      end
    end
    foreach (marks[id]) begin
      lost++;
      if (first_lost[id%CHANNELS] < 0 || id < first_lost[id%CHANNELS]) begin
        first_lost[id%CHANNELS]   = id;
        first_marked[id%CHANNELS] = 1'b1;
      end
    end
    pulses = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      pulses += seen_losses[c];
      if (first_lost[c] >= 0 && !first_marked[c]) begin
        fail($sformatf(
             "channel %0d: first lost hit key %0d has no loss mark", c, first_lost[c] / CHANNELS));
      end
    end
    // A run lost in capture counts once, with the hits of its cycle
    if (capture_loss) begin
      if (pulses < marks_seen || pulses > lost) begin
        fail($sformatf("%0d queue loss pulses for %0d marks and %0d lost hits", pulses,
                       marks_seen, lost));
      end
    end else if (pulses != lost) begin
      fail($sformatf("%0d queue loss pulses for %0d lost hits", pulses, lost));
    end
    if (!allow_loss && lost != 0) fail($sformatf("%0d hits missing", lost));
    if (allow_loss && lost == 0) fail("overflow scenario lost no hit");
    $display("losses: %0d hits lost, %0d loss marks", lost, marks_seen);
    check_spans();
  endfunction

  // Spans: every lost hit lies inside the span of a mark of its channel, from the
  // mark's key to its key's tick plus the span, and every span ends on a lost hit
  function automatic void check_spans();
    longint lost_ids       [CHANNELS][$];
    longint mark_ids       [CHANNELS][$];
    longint first;
    longint last;
    longint lost_tick;
    longint crossings;
    longint most_crossings;
    int     longest;
    int     runs_crossing;
    bit     covered;
    bit     ends_on_loss;
    foreach (expected[id]) lost_ids[int'(id%CHANNELS)].push_back(id / CHANNELS);
    foreach (marks[id]) begin
      lost_ids[int'(id%CHANNELS)].push_back(id / CHANNELS);
      mark_ids[int'(id%CHANNELS)].push_back(id);
    end
    most_crossings = 0;
    longest        = 0;
    runs_crossing  = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < lost_ids[c].size(); k++) begin
        lost_tick = lost_ids[c][k] / 32;
        covered   = 1'b0;
        for (int m = 0; m < mark_ids[c].size(); m++) begin
          first = marks[mark_ids[c][m]];
          last  = first / 32 + mark_spans[mark_ids[c][m]];
          if (first <= lost_ids[c][k] && lost_tick <= last) covered = 1'b1;
        end
        if (!covered) begin
          fail($sformatf(
               "channel %0d: lost hit key %0d (bucket %0d) is in no mark's span",
               c,
               lost_ids[c][k],
               lost_tick / BUCKET_TICKS
               ));
        end
      end
      for (int m = 0; m < mark_ids[c].size(); m++) begin
        first        = marks[mark_ids[c][m]];
        last         = first / 32 + mark_spans[mark_ids[c][m]];
        ends_on_loss = 1'b0;
        for (int k = 0; k < lost_ids[c].size(); k++) begin
          if (lost_ids[c][k] >= first && lost_ids[c][k] / 32 == last) ends_on_loss = 1'b1;
        end
        if (!ends_on_loss && !capture_loss) begin
          fail($sformatf(
               "channel %0d: mark key %0d span %0d ends on no lost hit",
               c,
               first,
               mark_spans[mark_ids[c][m]]
               ));
        end
        crossings = last / BUCKET_TICKS - first / 32 / BUCKET_TICKS;
        if (crossings > 0) runs_crossing++;
        if (crossings > most_crossings) most_crossings = crossings;
        if (mark_spans[mark_ids[c][m]] > longest) longest = int'(mark_spans[mark_ids[c][m]]);
      end
    end
    $display("spans: %0d marks cross a bucket boundary, longest %0d ticks across %0d boundaries",
             runs_crossing, longest, most_crossings);
    if (most_crossings < min_crossings) begin
      fail($sformatf(
           "no loss run crossed %0d bucket boundaries (most %0d)", min_crossings, most_crossings));
    end
  endfunction

  // Count the counter pulses
  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        seen_orphans[c] += int'(orphan_pulse[c]);
        seen_unpaired[c] += int'(unpaired_pulse[c]);
        seen_losses[c] += int'(loss_pulse[c]);
      end
      if (tmr_error) fail("voter mismatch without an upset");
    end
  end

  // ------------------------------------------------------------------- driver

  // Present up to two due edges per channel for the coming cycle
  task automatic drive_lanes();
    stim_edge_t e;
    int         lane;
    lanes = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      lane = 0;
      while (lane < 2 && next_edge[c] < edges[c].size() && edges[c][next_edge[c]].ready <= now_abs)
      begin
        e = edges[c][next_edge[c]];
        if (e.lost) begin
          next_edge[c]++;
          continue;
        end
        // Drop a first edge still queued when the flush begins, as a reset of capture does
        if (flush && e.stamp / 32 < split_tick) begin
          next_edge[c]++;
          flushed_edges++;
          continue;
        end
        if (e.stamp / 32 < now_abs - BOUND) begin
          $fatal(1, "stimulus: channel %0d edge at tick %0d delivered past the bound at %0d", c,
                 e.stamp / 32, now_abs);
        end
        if (flush) begin
          $fatal(1, "stimulus: channel %0d edge at tick %0d delivered during a flush", c,
                 e.stamp / 32);
        end
        if (e.stamp / 32 < floor_tick) begin
          $fatal(1, "stimulus: channel %0d edge at tick %0d before the floor at %0d", c,
                 e.stamp / 32, floor_tick);
        end
        if (cfg_at(c, now_abs) != cfg_at(c, e.ready)) begin
          $fatal(1, "stimulus: channel %0d edge due at %0d delivered at %0d after a change", c,
                 e.ready, now_abs);
        end
        lanes[c][lane].valid            = 1'b1;
        lanes[c][lane].edge_data.rising = e.rising;
        lanes[c][lane].edge_data.coarse = coarse_t'(e.stamp / 32);
        lanes[c][lane].edge_data.pos    = pos_t'(e.stamp % 32);
        lanes[c][lane].loss_after       = e.loss_after;
        next_edge[c]++;
        lane++;
      end
    end
  endtask

  // Change the configuration of every channel whose next change is due
  function automatic void apply_changes();
    for (int c = 0; c < CHANNELS; c++) begin
      while (next_change[c] < change_tick[c].size() && change_tick[c][next_change[c]] <= now_abs)
      begin
        cfg[c] = change_cfg[c][next_change[c]];
        next_change[c]++;
        changes_made++;
      end
    end
  endfunction

  // Note the earliest key the lanes can still carry after the coming core edge: C at the edge
  // that ends a core reset, and 0 of the restarted count from an edge with restart_i up
  function automatic void note_floor();
    if (cycle == 1) begin
      floor_tick = now_abs;
      floor_key  = coarse_t'(now_abs);
    end
    if (restart) begin
      floor_tick = (now_abs / WRAP + 1) * WRAP;
      floor_key  = '0;
    end
  endfunction

  // Drop the first hits still expected when the flush starts
  function automatic void drop_first_phase();
    foreach (first_phase[id]) begin
      if (expected.exists(id)) begin
        expected.delete(id);
        flushed_hits++;
      end
    end
  endfunction

  // Advance now, and in the flush scenarios hold the flush with now stale for the blocked
  // cycles, with restart_i up in the restart scenario, then jump now and hold the flush for
  // the tail. The first core cycles after the reset are flushed as the group flushes them.
  function automatic void step_time();
    if (cycle == reset_flush) flush = 1'b0;
    case (flush_state)
      0: begin
        now_abs += 2;
        if (flush_tick >= 0 && now_abs >= flush_tick) begin
          $display("cycle %0d: flush for %0d + %0d cycles, now jumps by %0d%s", cycle, flush_block,
                   flush_tail, flush_jump, restart_flush ? ", restart_i up while blocked" : "");
          flush       = 1'b1;
          restart     = restart_flush;
          flush_state = 1;
          flush_left  = flush_block;
          drop_first_phase();
        end
      end
      1: begin
        flush_left--;
        if (flush_left == 0) begin
          now_abs += flush_jump;
          restart     = 1'b0;
          flush_state = 2;
          flush_left  = flush_tail;
          if (restart_flush) begin
            $display("cycle %0d: count restarted, now %0d", cycle, coarse_t'(now_abs));
            if (now_abs % WRAP > 24) $fatal(1, "stimulus: count restarted at %0d", now_abs % WRAP);
          end
        end
      end
      2: begin
        now_abs += 2;
        flush_left--;
        if (flush_left == 0) begin
          flush       = 1'b0;
          flush_state = 3;
        end
      end
      default: now_abs += 2;
    endcase
    now = coarse_t'(now_abs);
  endfunction

  initial begin
    longint end_tick;
    bit     pending;

    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "random";
    if (!$value$plusargs("TIMEOUT=%d", timeout_ticks)) timeout_ticks = 100;
    // +RESET_FLUSH holds flush_i for that many core cycles after the core reset, 9 by default
    // as the group holds it for its flush tail
    if (!$value$plusargs("RESET_FLUSH=%d", reset_flush)) reset_flush = 9;
    errors          = 0;
    allow_loss      = 1'b0;
    capture_loss    = 1'b0;
    capture_lost_edges = 0;
    min_crossings   = 0;
    last_item       = -1;
    watermark_seen  = 1'b0;
    burst_hits      = 0;
    burst_key_limit = -1;
    watermark_ahead = 0;
    flush_tick      = -1;
    flush_state     = 0;
    flush_left      = 0;
    split_tick      = -1;
    flushed_hits    = 0;
    flush_restarts  = 0;
    restart_flush   = 1'b0;
    reset_starts    = 0;
    flushed_edges   = 0;
    floor_starts    = 0;
    flush_beats     = 0;
    flush_history   = '0;
    changes_made    = 0;
    split_pulses    = 0;
    last_tick       = 0;
    cfg             = '0;
    lanes           = '0;
    flush           = reset_flush != 0;
    restart         = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      next_edge[c]      = 0;
      next_change[c]    = 0;
      model_orphans[c]  = 0;
      model_unpaired[c] = 0;
      seen_orphans[c]   = 0;
      seen_unpaired[c]  = 0;
      seen_losses[c]    = 0;
    end

    // Start just before a rollover of the coarse count
    now_abs    = 3 * WRAP - 200 - 2 * longint'($urandom_range(0, 50));
    start_tick = now_abs + 60;
    now        = coarse_t'(now_abs);
    floor_tick = now_abs;
    floor_key  = now;
    case (scenario)
      "random":     build_random();
      "burst":      build_burst();
      "orphan":     build_orphan();
      "unpaired":   build_unpaired();
      "overflow":   build_overflow();
      "dr1":        build_dr1();
      "coincident": build_coincident();
      "lossrun":    build_lossrun();
      "flush":      build_flush();
      "restart":    build_restart();
      "capture_loss": build_capture_loss();
      "reconfig":   build_reconfig();
      default:      $fatal(1, "unknown scenario %s", scenario);
    endcase
    foreach (start_cfg[c]) start_cfg[c] = cfg[c];
    timeout = orphan_t'(timeout_ticks);
    run_model();
    if (split_tick >= 0) begin
      foreach (expected[id]) if (id / CHANNELS / 32 < split_tick) first_phase[id] = 1'b1;
    end
    $display("scenario %s: timeout %0d ticks, %0d hits expected", scenario, timeout_ticks,
             expected.size());
    if (split_pulses != 0) $display("%0d pulses change configuration between their edges",
                                    split_pulses);
    foreach (change_tick[c]) begin
      if (change_tick[c].size() != 0) begin
        $display("channel %0d: %0d configuration changes, %0d unpaired trailing edges expected",
                 c, change_tick[c].size(), model_unpaired[c]);
      end
    end
    if (capture_loss) $display("%0d edges lost in capture", capture_lost_edges);

    // Reset
    $display("core reset at C = %0d, flush held for %0d core cycles after it", now, reset_flush);
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Run until every edge is in and every hit has had time to leave
    end_tick = last_tick + timeout_ticks + 2 * BOUND + 2 * 512;
    while (now_abs < end_tick) begin
      @(negedge clk);
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      note_floor();
      flush_history = {flush_history[RESTART_LAG-1:0], flush || cycle <= WARM_CYCLES};
      for (int k = RESTART_LAG; k > 0; k--) begin
        now_history[k]   = now_history[k-1];
        floor_history[k] = floor_history[k-1];
      end
      now_history[0]   = now_abs;
      floor_history[0] = floor_key;
      if (cycle > RESTART_LAG) check_beat();
      step_time();
      apply_changes();
      drive_lanes();
      if (cycle % 2000 == 0) begin
        $display("cycle %0d: %0d hits, %0d marks out, %0d expected left", cycle, hits_seen,
                 marks_seen, expected.size());
      end
    end
    pending = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      pending |= next_edge[c] != edges[c].size() || next_change[c] != change_tick[c].size();
    end
    if (pending) fail("stimulus not fully delivered");
    if (changes_made != 0) $display("%0d configuration changes made", changes_made);

    // Final checks
    for (int c = 0; c < CHANNELS; c++) begin
      if (!capture_loss
          && (seen_orphans[c] != model_orphans[c] || seen_unpaired[c] != model_unpaired[c])) begin
        fail($sformatf(
             "channel %0d: %0d orphans %0d unpaired, expected %0d %0d",
             c,
             seen_orphans[c],
             seen_unpaired[c],
             model_orphans[c],
             model_unpaired[c]
             ));
      end
    end
    check_losses();
    if (watermark_abs < last_tick) fail("watermark never passed the last edge");
    $display("watermark ahead of now - CAPTURE_BOUND in %0d beats", watermark_ahead);
    $display("%0d first watermarks checked after the reset and %0d after a flush, %0d of them from the floor, %0d flushed beats checked",
             reset_starts, flush_restarts, floor_starts, flush_beats);
    if (reset_starts != 1) fail("first watermark after the reset not checked");
    if (flush_tick >= 0) begin
      $display("flush: %0d of %0d first hits dropped, %0d edges not delivered", flushed_hits,
               first_phase.size(), flushed_edges);
      if (flush_state != 3) fail("flush not done");
      if (flushed_hits == 0) fail("flush found no hit in the pipeline");
      if (flushed_hits == first_phase.size()) fail("no first hit left before the flush");
      if (flush_restarts != 1) fail("first watermark after the flush not checked");
    end
    if (burst_key_limit >= 0) begin
      $display("burst: %0d hits left in %0d cycles", burst_hits, burst_last - burst_first + 1);
      if (burst_last - burst_first + 1 > burst_hits + 8) fail("merge below one hit per cycle");
    end
    $display("%0d hits and %0d loss marks checked in %0d cycles", hits_seen, marks_seen, cycle);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_rbt_derandomizer %s", scenario);
    $finish;
  end

endmodule
