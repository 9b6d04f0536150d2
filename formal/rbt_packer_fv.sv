// Packer proof harness

module rbt_packer_fv
  import rbt_pkg::*;
#(
    // drain cycles with ready after a flush: stage 1, stage 2 and the partial word
    parameter int unsigned DRAIN_CYCLES = 3
) (
    input logic      clk_i,
    input logic      ready_i,
    input logic      start_i,
    input pack_cfg_t cfg_i,
    input window_t   window_i,
    input logic      hit_valid_i,
    input channel_t  channel_i,
    input hit_kind_e kind_i,
    input logic      walk_i,
    input window_t   rel_coarse_i,
    input fine_t     fine_i,
    input tot_t      tot_i,
    input logic      flush_i
);

  // Record bits not yet sent: the partial word, a record in each of the two stages
  localparam int unsigned STREAM_W = PACK_PAYLOAD_W - 1 + 2 * PACK_RECORD_MAX;
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_W + 1);
  localparam int unsigned RECORD_LENGTH_W = $clog2(PACK_RECORD_MAX + 1);
  localparam int unsigned TIME_MAX_W = FINE_W + WINDOW_W;

  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [STREAM_COUNT_W-1:0] stream_count_t;
  typedef logic [RECORD_LENGTH_W-1:0] record_length_t;

  typedef struct packed {
    record_length_t length;
    logic [PACK_RECORD_MAX-1:0] bits;
  } record_t;

  logic                       rst_ni;
  logic                       boot_q = 1'b0;
  logic                       enable;
  logic                       busy;
  logic                       word_valid;
  logic          [DATA_W-1:0] word;
  logic                       tmr_error;
  packed_word_t               word_fields;

  logic                       enable_q;
  pack_tot_t                  tot_bits_q;
  window_t                    window_q;
  logic                       flushing_q;
  logic          [       1:0] drain_q;
  stream_t                    stream_q;
  stream_count_t              count_q;
  stream_t                    stream_d;
  stream_count_t              count_d;
  stream_t                    sent;
  stream_count_t              sent_count;
  record_t                    record;

  // Bits of window - 1, 0 for a one-tick window
  function automatic int unsigned extra_bits(window_t window);
    extra_bits = 0;
    for (int unsigned i = 0; i < WINDOW_W; i++) begin
      if (((window - 1'b1) >> i) != '0) extra_bits = i + 1;
    end
  endfunction

  // Build a record bit by bit from its fields
  function automatic record_t build_record(channel_t channel, hit_kind_e kind, logic walk,
                                           window_t rel_coarse, fine_t fine, tot_t tot,
                                           window_t window, pack_tot_t tot_bits);
    logic        [TIME_MAX_W-1:0] hit_time;
    int unsigned                  time_w;
    int unsigned                  tot_w;
    int unsigned                  tail;
    logic                         short_tot;

    hit_time = {rel_coarse, fine};
    time_w = FINE_W + extra_bits(window);
    short_tot = tot < (tot_t'(1) << tot_bits);
    tot_w = short_tot ? tot_bits : TOT_W;
    tail = 10 + time_w;
    build_record = '0;
    for (int unsigned i = 0; i < PACK_RECORD_MAX; i++) begin
      if (i == 0) build_record.bits[i] = 1'b1;
      else if (i <= 7) build_record.bits[i] = channel[i-1];
      else if (i <= 9) build_record.bits[i] = kind[i-8];
      else if (i < tail) build_record.bits[i] = hit_time[i-10];
      else if (kind != KIND_PAIRED) build_record.bits[i] = 1'b0;
      else if (i == tail) build_record.bits[i] = walk;
      else if (i == tail + 1) build_record.bits[i] = !short_tot;
      else if (i < tail + 2 + tot_w) build_record.bits[i] = tot[i-tail-2];
    end
    build_record.length = record_length_t'(kind == KIND_PAIRED ? tail + 2 + tot_w : tail);
  endfunction

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  // Drive the packer as the event builder does: settings loaded while idle, hits only with
  // ready and before the flush, the flush held until the packer is idle
  always_comb begin
    if (!rst_ni) assume (!start_i && !hit_valid_i);
    if (start_i) begin
      assume (!busy && !hit_valid_i);
      assume (window_i >= window_t'(WINDOW_MIN) && window_i <= window_t'(WINDOW_MAX));
      if (cfg_i.enable) begin
        assume (cfg_i.tot_bits >= pack_tot_t'(PACK_TOT_MIN));
        assume (cfg_i.tot_bits <= pack_tot_t'(PACK_TOT_MAX));
      end
    end
    if (hit_valid_i) begin
      assume (ready_i && enable && !flushing_q && !flush_i);
      assume (rel_coarse_i < window_q);
    end
    if (flushing_q && busy) assume (flush_i);
  end

  rbt_packer u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_i     (ready_i),
      .start_i     (start_i),
      .cfg_i       (cfg_i),
      .window_i    (window_i),
      .hit_valid_i (hit_valid_i),
      .channel_i   (channel_i),
      .kind_i      (kind_i),
      .walk_i      (walk_i),
      .rel_coarse_i(rel_coarse_i),
      .fine_i      (fine_i),
      .tot_i       (tot_i),
      .flush_i     (flush_i),
      .enable_o    (enable),
      .busy_o      (busy),
      .word_valid_o(word_valid),
      .word_o      (word),
      .tmr_error_o (tmr_error)
  );

  assign word_fields = packed_word_t'(word);

  // Keep the event's settings and whether its flush has begun
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= 1'b0;
      tot_bits_q <= '0;
      window_q   <= '0;
      flushing_q <= 1'b0;
      drain_q    <= '0;
    end else begin
      if (start_i) begin
        enable_q   <= cfg_i.enable;
        tot_bits_q <= cfg_i.tot_bits;
        window_q   <= window_i;
      end
      flushing_q <= flush_i || (flushing_q && !start_i);
      if (!(flush_i || flushing_q) || start_i) begin
        drain_q <= '0;
      end else if (ready_i && drain_q != '1) begin
        drain_q <= drain_q + 1'b1;
      end
    end
  end

  // Track the record bits owed: take a word off the front, then append the accepted record
  assign record = build_record(
      channel_i, kind_i, walk_i, rel_coarse_i, fine_i, tot_i, window_q, tot_bits_q
  );

  always_comb begin
    sent = stream_q;
    sent_count = count_q;
    if (word_valid) begin
      sent = stream_q >> PACK_PAYLOAD_W;
      sent_count = count_q > stream_count_t'(PACK_PAYLOAD_W) ?
          count_q - stream_count_t'(PACK_PAYLOAD_W) : '0;
    end
    stream_d = sent;
    count_d  = sent_count;
    if (hit_valid_i) begin
      stream_d = sent | (stream_t'(record.bits) << sent_count);
      count_d  = sent_count + stream_count_t'(record.length);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= '0;
      count_q  <= '0;
    end else begin
      stream_q <= stream_d;
      count_q  <= count_d;
    end
  end

  // Every word carries the next 60 bits of the records, zero past the last record, and a
  // word short of 60 record bits leaves only in the flush
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      WordOnlyReady : assert (!word_valid || ready_i);
      WordTagged : assert (!word_valid || word_fields.tag == TAG_PACKED);
      WordInStream : assert (!word_valid || word_fields.payload == stream_q[PACK_PAYLOAD_W-1:0]);
      WordHasRecord : assert (!word_valid || count_q != '0);
      PartialInFlush :
      assert (!word_valid || count_q >= stream_count_t'(PACK_PAYLOAD_W) || flush_i);
      StreamFits : assert (count_d <= stream_count_t'(STREAM_W));
    end
  end

  // An idle packer owes no record bit, and a flush with ready ends within the drain cycles
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      IdleOwesNothing : assert (busy || count_q == '0);
      FlushDrains : assert (drain_q < 2'(DRAIN_CYCLES) || !busy);
    end
  end

  // The fill of the partial word stays below a word between steps
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FillBelowWord : assert (u_dut.state_q.fill < PACK_PAYLOAD_W);
    end
  end

  // Tie the owed bits to the packer's partial word, stage 2 record and stage 1 hit, in that
  // order. These invariants name the packer's registers, so that induction closes at depth 2.
  record_t       staged;
  stream_count_t staged_at;

  assign staged = build_record(u_dut.hit_q.channel, u_dut.hit_q.kind, u_dut.hit_q.walk,
                               u_dut.hit_q.rel_coarse, u_dut.hit_q.fine, u_dut.hit_q.tot,
                               window_q, tot_bits_q);
  assign staged_at = stream_count_t'(u_dut.state_q.fill) +
      (u_dut.state_q.record_valid ? stream_count_t'(u_dut.length_q) : '0);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SettingsLoaded :
      assert (u_dut.state_q.enable == enable_q &&
              (!enable_q || (u_dut.state_q.tot_bits == tot_bits_q &&
                             int unsigned'(u_dut.state_q.extra) == extra_bits(window_q))));
      SettingsInRange :
      assert (!enable_q || (tot_bits_q >= pack_tot_t'(PACK_TOT_MIN) &&
                            tot_bits_q <= pack_tot_t'(PACK_TOT_MAX) &&
                            window_q >= window_t'(WINDOW_MIN) &&
                            window_q <= window_t'(WINDOW_MAX)));
      StagesOnlyPacked :
      assert (enable_q || (!u_dut.state_q.hit_valid && !u_dut.state_q.record_valid &&
                           u_dut.state_q.fill == '0));
      DrainSteps :
      assert ((drain_q < 2'd1 || !u_dut.state_q.hit_valid) &&
              (drain_q < 2'd2 || !u_dut.state_q.record_valid) &&
              (drain_q < 2'd3 || u_dut.state_q.fill == '0));
      HitInWindow : assert (!u_dut.state_q.hit_valid || u_dut.hit_q.rel_coarse < window_q);
      PartialClean : assert ((u_dut.partial_q >> u_dut.state_q.fill) == '0);
      RecordClean :
      assert (!u_dut.state_q.record_valid ||
              (u_dut.length_q <= PACK_RECORD_MAX &&
               (u_dut.record_q >> u_dut.length_q) == '0));
      OwedCount :
      assert (count_q == staged_at +
              (u_dut.state_q.hit_valid ? stream_count_t'(staged.length) : '0));
      OwedBits :
      assert (stream_q == (stream_t'(u_dut.partial_q) |
              (u_dut.state_q.record_valid ? stream_t'(u_dut.record_q) << u_dut.state_q.fill : '0) |
              (u_dut.state_q.hit_valid ? stream_t'(staged.bits) << staged_at : '0)));
      StreamClean : assert ((stream_q >> count_q) == '0);
      NoFalseError : assert (!tmr_error);
    end
  end

  // Check the record builder on the two records of the format's example
  record_t example_paired;
  record_t example_leading;

  assign example_paired = build_record(channel_t'(5), KIND_PAIRED, 1'b0, window_t'(3),
                                       fine_t'(100), tot_t'(2500), window_t'(62),
                                       pack_tot_t'(12));
  assign example_leading = build_record(channel_t'(70), KIND_LEADING, 1'b0, window_t'(61),
                                        fine_t'(511), tot_t'(0), window_t'(62), pack_tot_t'(12));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      BuilderExample :
      assert (example_paired.length == record_length_t'(39) &&
              example_paired.bits == PACK_RECORD_MAX'(39'h4E2019920B) &&
              example_leading.length == record_length_t'(25) &&
              example_leading.bits == PACK_RECORD_MAX'(25'h1EFFC8D));
    end
  end

  // Count the words of the current event for the covers
  logic [1:0] words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
    end else if (start_i) begin
      words_q <= '0;
    end else if (word_valid && words_q != '1) begin
      words_q <= words_q + 1'b1;
    end
  end

  // Reach the record shapes, a record across and at the word boundary, a flush after two full
  // words, and a packed event without hits
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      CrossesWord :
      cover (word_valid && u_dut.state_q.record_valid &&
             staged_at > stream_count_t'(PACK_PAYLOAD_W));
      EndsOnWord : cover (word_valid && count_q == stream_count_t'(PACK_PAYLOAD_W));
      ThirdWordFlushed : cover (word_valid && flush_i && words_q == 2'd2);
      LongestRecord : cover (hit_valid_i && record.length == record_length_t'(PACK_RECORD_MAX));
      ShortestRecord : cover (hit_valid_i && record.length == record_length_t'(10 + FINE_W));
      ShortTotAtLimit :
      cover (hit_valid_i && kind_i == KIND_PAIRED && tot_i == (tot_t'(1) << tot_bits_q) - 1'b1);
      FullTotAtLimit :
      cover (hit_valid_i && kind_i == KIND_PAIRED && tot_i == (tot_t'(1) << tot_bits_q));
      EmptyPackedEvent : cover (enable_q && flushing_q && !busy && words_q == '0 && drain_q == '1);
      StalledFlush : cover (flush_i && !ready_i && u_dut.state_q.fill != '0 && drain_q != '0);
    end
  end

endmodule
