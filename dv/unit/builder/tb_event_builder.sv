// Event builder, readout and throttle testbench

`timescale 1ps / 1ps

module tb_event_builder;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned WrapWatchdogCycles = 8_000_000;
  localparam int unsigned RandomRequests = 400;
  // core cycles per event of an unreadable run once the builder has taken every request
  localparam int unsigned DrainCycles = 6;
  // triggers of a full lost run, and the modulus of the events owed by a row of unreadable
  // requests
  localparam int unsigned FullRun = 65_535;
  localparam int unsigned OwedModulus = 131_072;
  // cycles without an output word, while words are expected, after which a wait gives up
  localparam int unsigned StallCycles = 10_000;
  // hit word bit of the walk mark, from the interface specification
  localparam int unsigned SPEC_WALK_BIT = 50;
  // packed hit format, from the interface specification: header word 1 bits, payload bits
  // per packed word, the tag of a packed word and the width of a full ToT
  localparam int unsigned SPEC_PACKED_BIT = 51;
  localparam int unsigned SPEC_TOT_BITS_LSB = 46;
  localparam int unsigned SPEC_PAYLOAD = 60;
  localparam logic [3:0] SPEC_PACKED_TAG = 4'h1;
  localparam int unsigned SPEC_FULL_TOT = 19;
  localparam int unsigned PackedRequests = 300;

  logic                       clk;
  logic                       rst_n;
  logic                       req_valid;
  request_t                   req;
  logic                       req_pop;
  request_tag_t               commit_tag;
  event_count_t               commit_count;
  logic      [NUM_GROUPS-1:0] status_valid;
  status_t                    status             [NUM_GROUPS];
  logic      [NUM_GROUPS-1:0] status_pop;
  logic      [NUM_GROUPS-1:0] frag_valid;
  walk_fragment_t             frag               [NUM_GROUPS];
  logic      [NUM_GROUPS-1:0] frag_pop;
  logic                       ready;
  logic                       word_valid;
  logic      [    DATA_W-1:0] word_data;
  logic                       word_last;
  logic                       count_event;
  logic                       count_truncated;
  logic                       count_status_error;
  logic                       builder_tmr_error;
  logic      [    DATA_W-1:0] tdata;
  logic                       tvalid;
  logic                       tready;
  logic                       tlast;
  fill_t                      readout_fill;
  logic                       ecc_corrected;
  logic                       ecc_uncorrectable;
  logic                       readout_tmr_error;

  fill_t                      trigger_fill;
  fill_t                      frag_fill          [NUM_GROUPS];
  fill_t                      test_readout_fill;
  busy_reg_t                  busy_trigger;
  busy_reg_t                  busy_fragment;
  busy_reg_t                  busy_readout;
  logic                       busy;
  logic                       throttle_tmr_error;

  rbt_event_builder dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .req_valid_i         (req_valid),
      .req_i               (req),
      .req_pop_o           (req_pop),
      .commit_tag_i        (commit_tag),
      .commit_count_i      (commit_count),
      .status_valid_i      (status_valid),
      .status_i            (status),
      .status_pop_o        (status_pop),
      .frag_valid_i        (frag_valid),
      .frag_i              (frag),
      .frag_pop_o          (frag_pop),
      .out_ready_i         (ready),
      .out_valid_o         (word_valid),
      .out_data_o          (word_data),
      .out_last_o          (word_last),
      .count_event_o       (count_event),
      .count_truncated_o   (count_truncated),
      .count_status_error_o(count_status_error),
      .tmr_error_o         (builder_tmr_error)
  );

  rbt_readout u_readout (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .in_valid_i               (word_valid),
      .in_data_i                (word_data),
      .in_last_i                (word_last),
      .ready_o                  (ready),
      .m_axis_tdata_o           (tdata),
      .m_axis_tvalid_o          (tvalid),
      .m_axis_tready_i          (tready),
      .m_axis_tlast_o           (tlast),
      .fill_o                   (readout_fill),
      .count_ecc_corrected_o    (ecc_corrected),
      .count_ecc_uncorrectable_o(ecc_uncorrectable),
      .tmr_error_o              (readout_tmr_error)
  );

  rbt_throttle u_throttle (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .trigger_fill_i (trigger_fill),
      .frag_fill_i    (frag_fill),
      .readout_fill_i (test_readout_fill),
      .busy_trigger_i (busy_trigger),
      .busy_fragment_i(busy_fragment),
      .busy_readout_i (busy_readout),
      .busy_o         (busy),
      .tmr_error_o    (throttle_tmr_error)
  );

  initial begin
    clk = 1'b0;
    forever begin
      #1608 clk = 1'b1;
      #1607 clk = 1'b0;
    end
  end

  int unsigned cycle;
  int unsigned errors;

  initial begin
    int unsigned limit;
    limit = $test$plusargs("WRAP_ONLY") ? WrapWatchdogCycles : WatchdogCycles;
    repeat (limit) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", limit);
  end

  // ---------------------------------------------------------------------------------------
  // Scripted matching-engine side and expected output, from the interface specification
  // ---------------------------------------------------------------------------------------

  typedef struct {
    bit        is_status;
    status_t   status;
    walk_fragment_t frag;
    int        gate;
  } item_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit                last;
  } word_t;

  request_t    req_script     [         $];
  int unsigned events_script  [         $];
  request_t    req_shown      [         $];
  item_t       stream         [NUM_GROUPS] [$];
  walk_fragment_t frag_shown     [NUM_GROUPS] [$];
  status_t     status_shown   [NUM_GROUPS] [$];
  int unsigned status_popped  [NUM_GROUPS];
  int unsigned status_scripted[NUM_GROUPS];
  word_t       expected       [         $];
  int unsigned show_percent;
  bit          hold_requests;
  int unsigned ready_percent;

  int unsigned m_events, m_truncated, m_status_errors;

  // Numbering state of the model: the last event sent, and the fields an unreadable request
  // takes from it
  bit             m_counted;
  event_num_t     m_last;
  logic           m_last_frame;
  event_type_t    m_last_type;
  spill_num_t     m_last_spill;
  request_flags_t m_last_flags;
  pack_cfg_t      m_last_pack;
  // records and packed events of the expected stream by shape
  int unsigned    shapes          [string];
  string shape_names[] = '{
      "LEADING",
      "TRAILING",
      "ORPHAN",
      "PAIRED short",
      "PAIRED full",
      "record crossing a word",
      "record ending a word",
      "partial word flushed",
      "packed event without hits",
      "packed event truncated"
  };
  // events owed after the first event of each request in the current row of unreadable
  // requests, not yet scripted
  int unsigned    m_owed;
  int unsigned seen_events, seen_truncated, seen_status_errors, seen_corrected, seen_uncorrectable;
  int unsigned words_out, events_out;
  int unsigned last_word_cycle, mismatches;
  int unsigned seen_tmr, upsets;
  int unsigned words_before_reset;
  bit          in_reset;

  // Tag of the request being scripted: the engines count the requests they take since the
  // reset, whatever their event numbers
  request_tag_t script_tag;

  // Events of the requests scripted so far, as the trigger unit counts them, and
  // the trailer times of the sink for the drain bound
  event_count_t script_events;
  request_tag_t m_commit_tag;
  event_count_t m_commit_count;
  int unsigned  trailer_cycles[$];

  // Reference CRC-32, one byte at a time, least significant byte of each word first
  function automatic logic [31:0] crc_of(logic [DATA_W-1:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int b = 0; b < 8; b++) begin
        crc ^= {24'h0, words[i][8*b+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Bits needed for a value, 0 for 0
  function automatic int unsigned bit_length(int unsigned value);
    int unsigned n;
    n = 0;
    while (value != 0) begin
      n++;
      value >>= 1;
    end
    return n;
  endfunction

  // Append a field to a record stream, bit 0 first
  function automatic void put_bits(ref bit records[$], input longint unsigned value,
                                   input int unsigned width);
    for (int unsigned i = 0; i < width; i++) records.push_back(value[i]);
  endfunction

  // Record of one hit in a window of the given length with the given short ToT width
  function automatic void put_record(ref bit records[$], input walk_fragment_t h,
                                     input int unsigned window, input int unsigned tot_bits);
    int unsigned time_bits;
    bit full;
    time_bits = 9 + bit_length(window - 1);
    put_bits(records, 1, 1);
    put_bits(records, h.channel, 7);
    put_bits(records, h.kind, 2);
    put_bits(records, longint'(h.rel_coarse) * 512 + h.fine, time_bits);
    if (h.kind == KIND_PAIRED) begin
      full = longint'(h.tot) >= (longint'(1) << tot_bits);
      put_bits(records, h.walk, 1);
      put_bits(records, full, 1);
      put_bits(records, h.tot, full ? SPEC_FULL_TOT : tot_bits);
    end
  endfunction

  // Cut a record stream into packed words, the bits after the last record 0
  function automatic void put_words(ref logic [DATA_W-1:0] words[$], input bit records[$]);
    for (int unsigned k = 0; k * SPEC_PAYLOAD < records.size(); k++) begin
      logic [DATA_W-1:0] w;
      w = '0;
      w[63:60] = SPEC_PACKED_TAG;
      for (int unsigned i = 0; i < SPEC_PAYLOAD; i++) begin
        if (k * SPEC_PAYLOAD + i < records.size()) w[i] = records[k*SPEC_PAYLOAD+i];
      end
      words.push_back(w);
    end
  endfunction

  function automatic walk_fragment_t random_hit(int unsigned group, request_tag_t tag);
    walk_fragment_t f;
    f.request_tag = tag;
    f.channel = channel_t'(group * GROUP_CHANNELS + $urandom_range(15));
    f.kind = hit_kind_e'($urandom_range(3));
    f.walk = 1'($urandom);
    f.rel_coarse = window_t'($urandom());
    f.fine = fine_t'($urandom());
    f.tot = tot_t'($urandom());
    return f;
  endfunction

  // One group's share of one request
  typedef struct {
    walk_fragment_t hits[$];
    status_t      status;
    int           stale;
    request_tag_t stale_tag;
  } share_t;

  function automatic share_t plain_share(request_t r, int unsigned group, int unsigned hits);
    share_t s;
    s.hits = {};
    for (int unsigned i = 0; i < hits; i++) s.hits.push_back(random_hit(group, script_tag));
    s.status = '0;
    s.status.request_tag = script_tag;
    s.status.hit_count = hit_limit_t'(hits);
    s.stale = 0;
    s.stale_tag = '0;
    return s;
  endfunction

  // Header word 1 bits of an event's packing
  function automatic logic [DATA_W-1:0] pack_bits(pack_cfg_t pack);
    if (!pack.enable) return '0;
    return (DATA_W'(1) << SPEC_PACKED_BIT) | (DATA_W'(pack.tot_bits) << SPEC_TOT_BITS_LSB);
  endfunction

  // Expected words of one event with no hits
  task automatic expect_empty(header0_word_t h0, header1_word_t h1, data_flags_t flags);
    logic [DATA_W-1:0] words[$];
    trailer_word_t t;
    words = {h0, h1};
    t = '0;
    t.tag = TAG_TRAILER;
    t.word_count = word_count_t'(3);
    t.flags = flags;
    words.push_back(t);
    t.crc = crc_of(words);
    words[2] = t;
    foreach (words[i]) expected.push_back('{data: words[i], last: i == 2});
    m_events++;
  endtask

  // The other events an unreadable request stood for, numbered on from the last one. The
  // builder sends them before the next readable request, or as soon as it has taken every
  // request pushed.
  task automatic expect_fill(int unsigned count);
    header0_word_t h0;
    header1_word_t h1;
    data_flags_t flags;
    for (int unsigned k = 0; k < count; k++) begin
      m_last++;
      h0 = '0;
      h0.tag = TAG_HEADER0;
      h0.frame = m_last_frame;
      h0.event_type = m_last_type;
      h0.event_num = m_last;
      h0.spill_num = m_last_spill;
      h1 = '0;
      h1.tag = TAG_HEADER1;
      h1.flags = m_last_flags;
      h1 = h1 | pack_bits(m_last_pack);
      flags = '0;
      flags.ecc_error = 1'b1;
      expect_empty(h0, h1, flags);
    end
  endtask

  // Script the events owed by the row of unreadable requests just ended. A row owes the
  // events after the first of each request, counted modulo 2^17, and they follow the first
  // events of the whole row.
  task automatic flush_owed();
    expect_fill(m_owed % OwedModulus);
    m_owed = 0;
  endtask

  // Script the engine streams and the expected words of one request. An unreadable request
  // gives the number of events it stood for in pushed, as its fields read wrong.
  task automatic add_request(request_t r, share_t shares[NUM_GROUPS], int unsigned pushed = 0);
    logic [DATA_W-1:0] words[$];
    request_tag_t tag;
    data_flags_t flags;
    logic [NUM_GROUPS-1:0] loss;
    int unsigned kept;
    int unsigned events;
    bit renumbered;
    pack_cfg_t pack;
    bit records[$];

    if (pushed == 0) pushed = r.run_count;
    if (!(r.uncorrectable && m_counted)) flush_owed();
    if (!r.uncorrectable) r.event_index = script_events;
    script_events += event_count_t'(pushed);
    req_script.push_back(r);
    events_script.push_back(pushed);
    tag = script_tag;
    script_tag++;
    renumbered = r.uncorrectable && m_counted;

    // engine streams: stale words first, then the hits, then the status entry
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < shares[g].stale; i++) begin
        item_t it;
        it.is_status = 0;
        it.frag = random_hit(g, shares[g].stale_tag);
        it.status = '0;
        it.gate = status_scripted[g];
        stream[g].push_back(it);
      end
      foreach (shares[g].hits[i]) begin
        item_t it;
        it.is_status = 0;
        it.frag = shares[g].hits[i];
        it.status = '0;
        it.gate = 0;
        stream[g].push_back(it);
      end
      begin
        item_t it;
        it.is_status = 1;
        it.status = shares[g].status;
        it.frag = '0;
        it.gate = 0;
        stream[g].push_back(it);
        status_scripted[g]++;
      end
    end

    // data flags from every status entry, taken in order
    flags = '0;
    loss = '0;
    flags.expired = r.expired && !r.is_run && !r.uncorrectable;
    flags.ecc_error = r.uncorrectable;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      status_t s;
      s = shares[g].status;
      // an unreadable status entry is dropped and flags its event
      if (s.uncorrectable) begin
        flags.fragment_error = 1;
      end else begin
        loss[g] = s.loss;
        flags.truncated |= s.truncated;
        flags.incomplete |= s.incomplete;
        flags.expired |= s.expired;
        flags.ecc_error |= s.ecc_error;
        if (s.request_tag != tag) flags.status_mismatch = 1;
        if (s.request_tag == tag && s.hit_count != hit_limit_t'(r.is_run ? 0 : shares[g].hits.size()))
          flags.fragment_error = 1;
      end
      if (shares[g].stale != 0) flags.fragment_error = 1;
      if (r.is_run && shares[g].hits.size() != 0) flags.fragment_error = 1;
    end

    // an unreadable request leaves as one event whatever its run count reads
    events = (r.is_run && !r.uncorrectable) ? r.run_count : 1;
    for (int unsigned n = 0; n < events; n++) begin
      header0_word_t h0;
      header1_word_t h1;
      trailer_word_t t;
      data_flags_t   event_flags;
      words = {};
      event_flags = flags;
      h0 = '0;
      h0.tag = TAG_HEADER0;
      h0.frame = r.frame;
      h0.event_type = r.event_type;
      h0.event_num = r.event_num + event_num_t'(n);
      h0.spill_num = r.spill_num;
      h0.window_len = r.is_run ? '0 : r.window_len;
      h1 = '0;
      h1.tag = TAG_HEADER1;
      h1.flags = r.flags;
      h1.flags.lost = r.is_run;
      h1.flags.number_jump = r.flags.number_jump && (n == 0);
      h1.spill_time = r.is_run ? '0 : r.spill_time;
      // an unreadable request is numbered on from the last event and takes its fields
      if (r.uncorrectable && m_counted) begin
        h0.frame = m_last_frame;
        h0.event_type = m_last_type;
        h0.event_num = m_last + 1'b1;
        h0.spill_num = m_last_spill;
        h0.window_len = '0;
        h1.flags = m_last_flags;
        h1.spill_time = '0;
        pack = m_last_pack;
      end else begin
        pack = r.pack;
        m_last_pack = r.pack;
        m_last_frame = r.frame;
        m_last_type = r.event_type;
        m_last_spill = r.spill_num;
        m_last_flags = r.flags;
        m_last_flags.lost = 1'b1;
        m_last_flags.number_jump = 1'b0;
      end
      m_counted = 1'b1;
      m_last = h0.event_num;
      h1 = h1 | pack_bits(pack);
      words.push_back(h0);
      words.push_back(h1);
      kept = 0;
      records = {};
      if (!r.is_run) begin
        for (int g = 0; g < NUM_GROUPS; g++) begin
          foreach (shares[g].hits[i]) begin
            if (kept < r.hit_limit && pack.enable) begin
              walk_fragment_t h;
              int unsigned start;
              h = shares[g].hits[i];
              start = records.size();
              put_record(records, h, h0.window_len, pack.tot_bits);
              case (h.kind)
                KIND_LEADING: shapes["LEADING"]++;
                KIND_TRAILING: shapes["TRAILING"]++;
                KIND_ORPHAN: shapes["ORPHAN"]++;
                default: begin
                  if (longint'(h.tot) < (longint'(1) << pack.tot_bits)) shapes["PAIRED short"]++;
                  else shapes["PAIRED full"]++;
                end
              endcase
              if (start / SPEC_PAYLOAD != (records.size() - 1) / SPEC_PAYLOAD)
                shapes["record crossing a word"]++;
              if (records.size() % SPEC_PAYLOAD == 0) shapes["record ending a word"]++;
              kept++;
            end else if (kept < r.hit_limit) begin
              hit_word_t w;
              w = '0;
              w.tag = TAG_HIT;
              w.channel = shares[g].hits[i].channel;
              w.kind = shares[g].hits[i].kind;
              w.rel_coarse = shares[g].hits[i].rel_coarse;
              w.fine = shares[g].hits[i].fine;
              w.tot = shares[g].hits[i].tot;
              words.push_back(w | (DATA_W'(shares[g].hits[i].walk) << SPEC_WALK_BIT));
              kept++;
            end else begin
              event_flags.truncated = 1;
            end
          end
        end
      end
      if (pack.enable) begin
        put_words(words, records);
        if (records.size() == 0) shapes["packed event without hits"]++;
        else if (records.size() % SPEC_PAYLOAD != 0) shapes["partial word flushed"]++;
        if (event_flags.truncated) shapes["packed event truncated"]++;
      end
      t = '0;
      t.tag = TAG_TRAILER;
      t.word_count = word_count_t'(words.size() + 1);
      t.loss_mask = loss;
      t.flags = event_flags;
      words.push_back(t);
      t.crc = crc_of(words);
      words[words.size()-1] = t;
      foreach (words[i]) expected.push_back('{data: words[i], last: i == words.size() - 1});
      m_events++;
      if (event_flags.truncated) m_truncated++;
      if (event_flags.status_mismatch || event_flags.fragment_error) m_status_errors++;
    end
    if (renumbered) m_owed += pushed - 1;
  endtask

  function automatic request_t base_request(event_num_t number);
    request_t r;
    r = '0;
    r.event_num = number;
    r.run_count = 1;
    r.event_type = event_type_t'($urandom());
    r.spill_num = spill_num_t'($urandom());
    r.spill_time = $urandom();
    r.window_start = coarse_t'($urandom());
    r.window_len = window_t'($urandom_range(WINDOW_MIN, WINDOW_MAX));
    r.hit_limit = 11'd2047;
    r.arrival = coarse_t'($urandom());
    r.flags.time_invalid = ($urandom_range(19) == 0);
    r.flags.resync_error = ($urandom_range(19) == 0);
    r.flags.no_spill = ($urandom_range(19) == 0);
    r.flags.number_jump = ($urandom_range(19) == 0);
    return r;
  endfunction

  // A hit as the engines send it in a window of the given length. Only a PAIRED hit carries a
  // walk mark and a ToT, which often sits on a bound of the short field.
  function automatic walk_fragment_t window_hit(int unsigned group, request_tag_t tag,
                                                int unsigned window, int unsigned tot_bits);
    walk_fragment_t f;
    f = '0;
    f.request_tag = tag;
    f.channel = channel_t'(group * GROUP_CHANNELS + $urandom_range(15));
    f.kind = hit_kind_e'($urandom_range(3));
    f.rel_coarse = window_t'($urandom_range(window - 1));
    f.fine = fine_t'($urandom());
    if ($urandom_range(7) == 0) begin
      f.rel_coarse = window_t'(window - 1);
      f.fine = '1;
    end
    if (f.kind == KIND_PAIRED) begin
      f.walk = 1'($urandom);
      case ($urandom_range(5))
        0: f.tot = tot_t'((1 << tot_bits) - 1);
        1: f.tot = tot_t'(1 << tot_bits);
        2: f.tot = '1;
        3: f.tot = tot_t'($urandom_range((1 << tot_bits) - 1));
        4: f.tot = '0;
        default: f.tot = tot_t'($urandom());
      endcase
    end
    return f;
  endfunction

  function automatic share_t window_share(request_t r, int unsigned group, int unsigned hits);
    share_t s;
    s = plain_share(r, group, 0);
    for (int unsigned i = 0; i < hits; i++) begin
      s.hits.push_back(window_hit(group, script_tag, r.window_len, r.pack.tot_bits));
    end
    s.status.hit_count = hit_limit_t'(hits);
    return s;
  endfunction

  function automatic request_t packed_request(event_num_t number, int unsigned window,
                                              int unsigned tot_bits);
    request_t r;
    r = base_request(number);
    r.window_len = window_t'(window);
    r.pack.enable = 1'b1;
    r.pack.tot_bits = pack_tot_t'(tot_bits);
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drive the engine side and the sink; check the stream
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // take what the builder popped
      if (req_pop) void'(req_shown.pop_front());
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (frag_pop[g]) void'(frag_shown[g].pop_front());
        if (status_pop[g]) begin
          void'(status_shown[g].pop_front());
          status_popped[g]++;
        end
      end

      // show requests at once, engine words one at a time per group, at random
      while (!hold_requests && req_script.size() > 0 && req_shown.size() < 4) begin
        req_shown.push_back(req_script.pop_front());
        m_commit_tag++;
        m_commit_count += event_count_t'(events_script.pop_front());
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (stream[g].size() > 0 && $urandom_range(
                99
            ) < show_percent && status_popped[g] >= stream[g][0].gate) begin
          item_t it;
          it = stream[g].pop_front();
          if (it.is_status) status_shown[g].push_back(it.status);
          else frag_shown[g].push_back(it.frag);
        end
      end

      // sink
      if (tvalid && tready) begin
        // report the first mismatches only, as a lost or extra event shifts every later word
        if (expected.size() == 0) begin
          if (mismatches < 20) $error("cycle %0d: unexpected word %h", cycle, tdata);
          mismatches++;
          errors++;
        end else begin
          word_t w;
          w = expected.pop_front();
          if (tdata !== w.data || tlast !== w.last) begin
            if (mismatches < 20) begin
              $error("cycle %0d word %0d: got %h last %b, expected %h last %b", cycle, words_out,
                     tdata, tlast, w.data, w.last);
            end
            mismatches++;
            errors++;
          end
        end
        words_out++;
        last_word_cycle = cycle;
        if (tlast) begin
          events_out++;
          trailer_cycles.push_back(cycle);
        end
      end
      seen_events += int'(count_event);
      seen_truncated += int'(count_truncated);
      seen_status_errors += int'(count_status_error);
      seen_corrected += int'(ecc_corrected);
      seen_uncorrectable += int'(ecc_uncorrectable);
      seen_tmr += int'(builder_tmr_error) + int'(readout_tmr_error) + int'(throttle_tmr_error);
    end

    req_valid <= req_shown.size() > 0;
    req <= req_shown.size() > 0 ? req_shown[0] : '0;
    commit_tag <= m_commit_tag;
    commit_count <= m_commit_count;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      frag_valid[g] <= frag_shown[g].size() > 0;
      frag[g] <= frag_shown[g].size() > 0 ? frag_shown[g][0] : '0;
      status_valid[g] <= status_shown[g].size() > 0;
      status[g] <= status_shown[g].size() > 0 ? status_shown[g][0] : '0;
    end
    tready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  // Busy must rise within three cycles of a fill above its high threshold, fall within
  // three cycles of every fill at or below its low threshold, and change at no other time.
  logic [3:0] any_high_history;
  logic [3:0] all_low_history;
  logic       busy_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      any_high_history <= '0;
      all_low_history  <= '0;
    end else begin
      logic any_high, all_low;
      any_high = trigger_fill > busy_trigger.high || test_readout_fill > busy_readout.high;
      all_low  = trigger_fill <= busy_trigger.low && test_readout_fill <= busy_readout.low;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        any_high |= frag_fill[g] > busy_fragment.high;
        all_low &= frag_fill[g] <= busy_fragment.low;
      end
      any_high_history <= {any_high_history[2:0], any_high};
      all_low_history  <= {all_low_history[2:0], all_low};
      if (&any_high_history[2:0] && !busy) begin
        $error("cycle %0d: busy low with a fill above its high threshold", cycle);
        errors++;
      end
      if (&all_low_history[2:0] && busy && cycle > 10) begin
        $error("cycle %0d: busy high with every fill at or below its low threshold", cycle);
        errors++;
      end
      if (busy && !busy_prev && !(|any_high_history[2:0])) begin
        $error("cycle %0d: busy rose without a fill above its high threshold", cycle);
        errors++;
      end
      if (!busy && busy_prev && !(|all_low_history[2:0])) begin
        $error("cycle %0d: busy fell with a fill above its low threshold", cycle);
        errors++;
      end
    end
    busy_prev <= busy;
  end

  // ---------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------

  task automatic wait_drained();
    int unsigned quiet;
    flush_owed();
    quiet = 0;
    last_word_cycle = cycle;
    while (quiet < 50) begin
      @(negedge clk);
      if (expected.size() == 0 && req_script.size() == 0 && req_shown.size() == 0 &&
          cycle - last_word_cycle > 2)
        quiet++;
      else quiet = 0;

      // give up on words that do not come, and drop them so the next phase starts clean
      if (expected.size() != 0 && cycle - last_word_cycle > StallCycles) begin
        $error("cycle %0d: no word for %0d cycles, %0d words expected", cycle, StallCycles,
               expected.size());
        errors++;
        expected = {};
      end
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (stream[g].size() != 0 || frag_shown[g].size() != 0 || status_shown[g].size() != 0) begin
        $error("group %0d: %0d engine words left over", g,
               stream[g].size() + frag_shown[g].size() + status_shown[g].size());
        errors++;
      end
    end
  endtask

  // The builder sends the owed events of a row as soon as it has taken every request, so
  // they are scripted before any pause.
  task automatic idle_cycles(int unsigned cycles);
    flush_owed();
    repeat (cycles) @(negedge clk);
  endtask

  task automatic random_fills();
    trigger_fill = fill_t'($urandom_range(32));
    test_readout_fill = fill_t'($urandom_range(256));
    for (int g = 0; g < NUM_GROUPS; g++) frag_fill[g] = fill_t'($urandom_range(64));
  endtask

  event_num_t number;

  // Event numbers that the sink's header words carry, the last one of each event
  event_num_t last_number_out;
  always @(posedge clk) begin
    if (rst_n && tvalid && tready && tdata[63:60] == TAG_HEADER0) begin
      header0_word_t h0;
      h0 = tdata;
      last_number_out <= h0.event_num;
    end
  end

  // One row of unreadable lost runs with the given trigger counts after a readable event P,
  // then two readable requests. The row leaves r + ((E - r) mod 2^17) events numbered on from
  // P, either before the next request or, when drained is set, from the count of the events
  // committed before any later request arrives.
  task automatic wrap_row(int unsigned counts[$], bit drained);
    share_t      shares[NUM_GROUPS];
    request_t    r;
    event_num_t  first;
    int unsigned total;
    int unsigned left;
    int unsigned events_before;
    int unsigned counted_before;
    int unsigned truncated_before;
    int unsigned status_before;

    // compute the events the row leaves
    total = 0;
    foreach (counts[i]) total += counts[i];
    left = counts.size() + ((total - counts.size()) % OwedModulus);
    $display("[%0d] row of %0d unreadable runs, %0d triggers, %0d events expected%s", cycle,
             counts.size(), total, left, drained ? ", drained" : "");

    // send event P, whose fields the row takes
    r = base_request(number++);
    r.flags.number_jump = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 1);
    add_request(r, shares);
    wait_drained();
    first = number;
    events_before = events_out;
    counted_before = seen_events;
    truncated_before = seen_truncated;
    status_before = seen_status_errors;

    // queue the runs, each read with a double-bit error
    foreach (counts[i]) begin
      r = base_request(number);
      number += event_num_t'(counts[i]);
      r.is_run = 1'b1;
      r.run_count = run_count_t'(counts[i]);
      r.spill_time = '0;
      r.window_len = '0;
      r.uncorrectable = 1'b1;
      r.event_num = event_num_t'($urandom());
      r.run_count = run_count_t'($urandom());
      r.event_type = event_type_t'($urandom());
      r.spill_num = spill_num_t'($urandom());
      r.is_run = 1'($urandom());
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
      add_request(r, shares, counts[i]);
    end

    // check the row alone when it drains, and the pace of its events
    if (drained) begin
      int unsigned span;
      wait_drained();
      check_row("drained row", events_before, counted_before, left);
      if (last_number_out != first + event_num_t'(left - 1)) begin
        $error("drained row: last event %0d, expected %0d", last_number_out,
               first + event_num_t'(left - 1));
        errors++;
      end
      if (trailer_cycles.size() >= events_before + left) begin
        span = trailer_cycles[events_before+left-1] - trailer_cycles[events_before];
        $display("  drained row: last event %0d cycles after the first", span);
        if (span > DrainCycles * (left - 1)) begin
          $error("drained row: %0d events took %0d cycles after the first, bound %0d", left,
                 span, DrainCycles * (left - 1));
          errors++;
        end
      end
    end

    // follow with readable requests that carry their own numbers
    for (int n = 0; n < 2; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 2);
      add_request(r, shares);
    end
    wait_drained();
    check_row("row and two requests", events_before, counted_before, left + 2);
    if (last_number_out != number - 1'b1) begin
      $error("last event %0d, expected %0d", last_number_out, number - 1'b1);
      errors++;
    end
    if (seen_truncated != truncated_before || seen_status_errors != status_before) begin
      $error("row counted %0d truncated and %0d status errors, expected none",
             seen_truncated - truncated_before, seen_status_errors - status_before);
      errors++;
    end
  endtask

  // Compare the events sent and counted since a mark with the number the rule gives
  task automatic check_row(string what, int unsigned events_before, int unsigned counted_before,
                           int unsigned expected_events);
    $display("  %s: %0d events sent, %0d counted, %0d expected", what,
             events_out - events_before, seen_events - counted_before, expected_events);
    if (events_out - events_before != expected_events ||
        seen_events - counted_before != expected_events) begin
      $error("%s: %0d events sent and %0d counted, expected %0d", what,
             events_out - events_before, seen_events - counted_before, expected_events);
      errors++;
    end
  endtask

  // Rows of unreadable full runs around the 2^17 wrap of the owed events
  task automatic wrap_rows();
    $display("[%0d] unreadable full runs and the wrap of the owed events", cycle);

    // one and two full runs leave all their events
    wrap_row('{FullRun}, 0);
    wrap_row('{FullRun, FullRun}, 0);

    // three full runs leave 131,072 fewer, across the wrap of the event number
    number = event_num_t'(24'hFF_FFFF - 40_000);
    wrap_row('{FullRun, FullRun, FullRun}, 0);
    wrap_row('{FullRun, FullRun, FullRun}, 1);

    // two full runs and a run of 4 owe 131,071 and leave all, a run of 5 wraps to none owed
    wrap_row('{FullRun, FullRun, 4}, 0);
    wrap_row('{FullRun, FullRun, 5}, 0);
  endtask

  // Core reset: the event in progress is cut off, nothing is offered in reset, and the
  // model forgets every request and engine word
  task automatic core_reset();
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (tvalid !== 1'b0 || word_valid !== 1'b0) begin
        $error("cycle %0d: transfer offered in reset", cycle);
        errors++;
      end
    end
    req_script = {};
    events_script = {};
    req_shown  = {};
    expected   = {};
    for (int g = 0; g < NUM_GROUPS; g++) begin
      stream[g] = {};
      frag_shown[g] = {};
      status_shown[g] = {};
      status_popped[g] = 0;
      status_scripted[g] = 0;
    end
    m_events = seen_events;
    m_truncated = seen_truncated;
    m_status_errors = seen_status_errors;
    m_counted = 1'b0;
    m_owed = 0;
    script_tag = '0;
    script_events = '0;
    m_commit_tag = '1;
    m_commit_count = '0;
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Packed events: the worked example, every record shape, windows 1, 62 and 1991, both ends
  // of the short ToT field, word boundaries, hit limits, unreadable requests and lost runs,
  // then a random mix with unpacked events under backpressure
  task automatic packed_phases();
    share_t shares[NUM_GROUPS];
    request_t r;
    walk_fragment_t a;
    walk_fragment_t b;
    bit records[$];
    logic [DATA_W-1:0] words[$];
    int unsigned windows[3] = '{1, 62, 1991};
    int unsigned widths[3] = '{8, 12, 18};

    // check the packing routine against the worked example of the specification
    $display("[%0d] phase 10: packed events, worked example", cycle);
    a = '0;
    a.channel = 7'd5;
    a.kind = KIND_PAIRED;
    a.rel_coarse = 11'd3;
    a.fine = 9'd100;
    a.tot = 19'd2500;
    b = '0;
    b.channel = 7'd70;
    b.kind = KIND_LEADING;
    b.rel_coarse = 11'd61;
    b.fine = 9'd511;
    put_record(records, a, 62, 12);
    put_record(records, b, 62, 12);
    put_words(words, records);
    if (records.size() != 64 || words.size() != 2 || words[0] !== 64'h17FE_46CE_2019_920B ||
        words[1] !== 64'h1000_0000_0000_000F) begin
      $error("packing routine: %0d bits, words %p differ from the worked example",
             records.size(), words);
      errors++;
    end
    r = packed_request(number++, 62, 12);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    a.request_tag = script_tag;
    b.request_tag = script_tag;
    shares[0].hits.push_back(a);
    shares[0].status.hit_count = 1;
    shares[4].hits.push_back(b);
    shares[4].status.hit_count = 1;
    add_request(r, shares);
    wait_drained();

    // every record shape in every window with the short field at both ends
    $display("[%0d] phase 11: record shapes, windows and ToT widths", cycle);
    foreach (windows[w]) begin
      foreach (widths[t]) begin
        r = packed_request(number++, windows[w], widths[t]);
        for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, $urandom_range(0, 6));

        // the ToT just below and at the short field's end, and the largest ToT
        for (int k = 0; k < 3; k++) begin
          a = window_hit(7, script_tag, windows[w], widths[t]);
          a.kind = KIND_PAIRED;
          case (k)
            0: a.tot = tot_t'((1 << widths[t]) - 1);
            1: a.tot = tot_t'(1 << widths[t]);
            default: a.tot = '1;
          endcase
          shares[7].hits.push_back(a);
        end
        shares[7].status.hit_count += 3;
        add_request(r, shares);
        r = packed_request(number++, windows[w], widths[t]);
        r.frame = 1'b1;
        for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 1);
        add_request(r, shares);
      end
    end
    wait_drained();

    // Records that end exactly on a word: a LEADING and a short PAIRED record in 62 ticks with
    // 8 ToT bits take 25 + 35 bits, and a record without ToT in 1991 ticks takes 30.
    $display("[%0d] phase 12: records ending on a word", cycle);
    r = packed_request(number++, 62, 8);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    for (int n = 0; n < 4; n++) begin
      a = window_hit(1, script_tag, 62, 8);
      a.kind = KIND_LEADING;
      a.walk = 1'b0;
      a.tot = '0;
      b = window_hit(1, script_tag, 62, 8);
      b.kind = KIND_PAIRED;
      b.walk = 1'($urandom);
      b.tot = tot_t'(n == 0 ? 255 : $urandom_range(255));
      shares[1].hits.push_back(a);
      shares[1].hits.push_back(b);
    end
    shares[1].status.hit_count = 8;
    add_request(r, shares);
    r = packed_request(number++, 1991, 18);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    for (int n = 0; n < 5; n++) begin
      a = window_hit(6, script_tag, 1991, 18);
      a.kind = (n % 2 == 0) ? KIND_TRAILING : KIND_ORPHAN;
      a.walk = 1'b0;
      a.tot = '0;
      shares[6].hits.push_back(a);
    end
    shares[6].status.hit_count = 5;
    add_request(r, shares);
    wait_drained();

    // hit limits across groups, zero included, and events with no hit
    $display("[%0d] phase 13: packed hit limits and empty events", cycle);
    foreach (windows[w]) begin
      r = packed_request(number++, windows[w], 12);
      r.hit_limit = 11'd5;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, g == 1 ? 3 : (g == 4 ? 4 : 0));
      add_request(r, shares);
      r = packed_request(number++, windows[w], 12);
      r.hit_limit = 11'd0;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 2);
      add_request(r, shares);
      r = packed_request(number++, windows[w], 12);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 0);
      add_request(r, shares);
      r = packed_request(number++, windows[w], 17);
      r.hit_limit = 11'd3;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 1);
      add_request(r, shares);
    end
    wait_drained();

    // Unreadable requests after packed and unpacked events take the packing of the event
    // before them, whatever they read, and so do the events they owe. A lost run carries its
    // own packing.
    $display("[%0d] phase 14: packing of unreadable requests and lost runs", cycle);
    for (int n = 0; n < 4; n++) begin
      int unsigned count;
      count = (n >= 2) ? 3 : 1;
      r = (n % 2 == 0) ? packed_request(number, 62, 17) : base_request(number);
      number++;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shares[g] = (n % 2 == 0) ? window_share(r, g, 2) : plain_share(r, g, 2);
      end
      add_request(r, shares);
      r = base_request(event_num_t'($urandom()));
      r.uncorrectable = 1'b1;
      r.pack.enable = (n % 2 == 1);
      r.pack.tot_bits = pack_tot_t'($urandom());
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
      add_request(r, shares, count);
      number += count;
      wait_drained();
    end
    r = packed_request(number, 0, 9);
    r.is_run = 1'b1;
    r.run_count = 16'd3;
    r.spill_time = '0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    add_request(r, shares);
    number += 3;
    r = packed_request(number++, 1, 8);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 2);
    add_request(r, shares);
    wait_drained();

    // packed and unpacked events mixed at random, engine timing and backpressure at random
    $display("[%0d] phase 15: packed and unpacked events at random", cycle);
    for (int n = 0; n < PackedRequests; n++) begin
      int unsigned window;
      case ($urandom_range(3))
        0: window = 1;
        1: window = 62;
        2: window = 1991;
        default: window = $urandom_range(WINDOW_MIN, WINDOW_MAX);
      endcase
      r = packed_request(number, window, $urandom_range(PACK_TOT_MIN, PACK_TOT_MAX));
      r.pack.enable = $urandom_range(2) != 0;
      if ($urandom_range(9) == 0) begin
        r.is_run = 1'b1;
        r.run_count = run_count_t'($urandom_range(1, 4));
        r.spill_time = '0;
        r.window_len = '0;
        r.flags.time_invalid = 1'b0;
      end
      if ($urandom_range(4) == 0) r.hit_limit = hit_limit_t'($urandom_range(0, 12));
      r.expired = !r.is_run && ($urandom_range(29) == 0);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        int unsigned hits;
        hits = (r.is_run || $urandom_range(1)) ? 0 : $urandom_range(1, 8);
        shares[g] = r.pack.enable ? window_share(r, g, hits) : plain_share(r, g, hits);
        shares[g].status.loss = ($urandom_range(19) == 0);
        shares[g].status.truncated = ($urandom_range(29) == 0);
      end
      add_request(r, shares);
      number += r.is_run ? r.run_count : 1;
      if (n % 50 == 0) begin
        show_percent  = $urandom_range(20, 100);
        ready_percent = $urandom_range(5, 100);
      end

      // upset one copy of the packer's state while it packs
      if (n == PackedRequests / 2) begin
        while (!dut.u_packer.busy_o) @(negedge clk);
        dut.u_packer.u_state.upset($urandom_range(2), $urandom_range($bits(dut.u_packer.state_q) - 1));
        upsets++;
      end
      while (req_script.size() > 8) @(negedge clk);
    end
    wait_drained();
    ready_percent = 100;
    show_percent  = 100;

    // Core reset while the packer holds records, then an unreadable first request, which
    // takes the packing as read, an unreadable request after it and packed events
    $display("[%0d] phase 16: core reset while packing", cycle);
    words_before_reset = words_out;
    ready_percent = 60;
    for (int n = 0; n < 10; n++) begin
      r = packed_request(number++, 62, 12);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, 4);
      add_request(r, shares);
    end
    while (words_out < words_before_reset + 23) @(negedge clk);
    while (!dut.u_packer.busy_o) @(negedge clk);
    core_reset();
    ready_percent = 100;
    for (int n = 0; n < 2; n++) begin
      r = base_request(event_num_t'($urandom()));
      r.uncorrectable = 1'b1;
      r.pack.enable = n == 0;
      r.pack.tot_bits = pack_tot_t'(n == 0 ? 15 : 9);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
      add_request(r, shares, 1);
    end
    for (int n = 0; n < 4; n++) begin
      r = packed_request(number++, 1991, 15);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = window_share(r, g, n);
      add_request(r, shares);
    end
    wait_drained();

    // every shape must have come up
    foreach (shapes[name]) $display("  %-28s %0d", name, shapes[name]);
    foreach (shape_names[i]) begin
      if (!shapes.exists(shape_names[i])) begin
        $error("no %s in the packed events", shape_names[i]);
        errors++;
      end
    end
  endtask

  initial begin
    share_t   shares[NUM_GROUPS];
    request_t r;

    show_percent = 100;
    ready_percent = 100;
    busy_trigger = '{high: 10'd24, low: 10'd8, default: '0};
    busy_fragment = '{high: 10'd48, low: 10'd16, default: '0};
    busy_readout = '{high: 10'd192, low: 10'd64, default: '0};
    trigger_fill = '0;
    test_readout_fill = '0;
    for (int g = 0; g < NUM_GROUPS; g++) frag_fill[g] = '0;
    number = event_num_t'($urandom());
    script_tag = '0;
    script_events = '0;
    m_commit_tag = '1;
    m_commit_count = '0;
    rst_n  = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (tvalid !== 1'b0 || busy !== 1'b1) begin
      $error("during reset: tvalid %b busy %b", tvalid, busy);
      errors++;
    end
    rst_n = 1'b1;

    // +WRAP_ONLY runs the rows of unreadable full runs alone
    if ($test$plusargs("WRAP_ONLY")) begin
      wrap_rows();
      $display("[%0d] final checks", cycle);
      if (seen_events != m_events || seen_truncated != 0 || seen_status_errors != 0) begin
        $error("counters: events %0d/%0d truncated %0d status errors %0d", seen_events,
               m_events, seen_truncated, seen_status_errors);
        errors++;
      end
      if (seen_tmr != 0 || seen_corrected != 0 || seen_uncorrectable != 0) begin
        $error("%0d TMR disagreements, readout ECC %0d corrected %0d uncorrectable", seen_tmr,
               seen_corrected, seen_uncorrectable);
        errors++;
      end
      $display("  %0d events, %0d words, %0d words wrong or unexpected", events_out, words_out,
               mismatches);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("PASS: event builder, unreadable full runs");
      $finish;
    end

    // +PACK_ONLY runs the packed events alone
    if ($test$plusargs("PACK_ONLY")) begin
      packed_phases();
      $display("[%0d] final checks", cycle);
      if (seen_events != m_events || seen_truncated != m_truncated
          || seen_status_errors != m_status_errors) begin
        $error("counters: events %0d/%0d truncated %0d/%0d status errors %0d/%0d", seen_events,
               m_events, seen_truncated, m_truncated, seen_status_errors, m_status_errors);
        errors++;
      end
      if (seen_tmr != upsets || seen_corrected != 0 || seen_uncorrectable != 0) begin
        $error("%0d cycles with a TMR disagreement, %0d upsets, readout ECC %0d corrected %0d uncorrectable",
               seen_tmr, upsets, seen_corrected, seen_uncorrectable);
        errors++;
      end
      $display("  %0d events, %0d words, %0d words wrong or unexpected", events_out, words_out,
               mismatches);
      if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
      $display("PASS: event builder, packed events");
      $finish;
    end

    // Groups in order, empty groups, and a window holding no hit at all
    $display("[%0d] phase 1: group order and empty groups", cycle);
    r = base_request(number++);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, (g == 2 || g == 5) ? 3 : 0);
    add_request(r, shares);
    r = base_request(number++);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    add_request(r, shares);
    r = base_request(number++);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, NUM_GROUPS - g);
    add_request(r, shares);
    wait_drained();

    // The event hit limit across groups, zero included
    $display("[%0d] phase 2: hit limit across groups", cycle);
    r = base_request(number++);
    r.hit_limit = 11'd5;
    for (int g = 0; g < NUM_GROUPS; g++)
    shares[g] = plain_share(r, g, g == 1 ? 3 : (g == 4 ? 4 : 0));
    add_request(r, shares);
    r = base_request(number++);
    r.hit_limit = 11'd0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 2);
    add_request(r, shares);
    r = base_request(number++);
    r.hit_limit = 11'd16;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 2);
    add_request(r, shares);
    wait_drained();

    // Lost runs expand into flagged empty events with consecutive numbers
    $display("[%0d] phase 3: lost-run expansion", cycle);
    r = base_request(number);
    r.is_run = 1'b1;
    r.run_count = 16'd4;
    r.flags.number_jump = 1'b1;
    r.spill_time = '0;
    r.window_len = '0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    add_request(r, shares);
    number += 4;
    r = base_request(number++);
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 1);
    add_request(r, shares);
    r = base_request(number);
    r.is_run = 1'b1;
    r.run_count = 16'd1;
    r.spill_time = '0;
    r.window_len = '0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
    add_request(r, shares);
    number += 1;

    // a stray word carrying a run's number is discarded and flagged
    r = base_request(number);
    r.is_run = 1'b1;
    r.run_count = 16'd2;
    r.spill_time = '0;
    r.window_len = '0;
    for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, g == 2 ? 1 : 0);
    shares[2].status.hit_count = '0;
    add_request(r, shares);
    number += 2;
    wait_drained();

    // A status entry with the wrong tag flags only its own event
    $display("[%0d] phase 4: status tag mismatch", cycle);
    for (int n = 0; n < 3; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 2);
      if (n == 1) shares[6].status.request_tag += 8'd1;
      add_request(r, shares);
    end
    wait_drained();

    // A status entry destroyed by an upset, then stale hits left behind by an earlier event
    $display("[%0d] phase 5: bad status entry and stale hits", cycle);
    show_percent = 40;
    for (int n = 0; n < 6; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++)
      shares[g] = plain_share(r, g, g == 3 ? (n == 0 ? 10 : 8) : 1);
      if (n == 0) begin
        shares[3].status.request_tag ^= 8'h5A;
        shares[3].status.hit_count = 11'd1234;
        shares[3].status.ecc_error = 1'b1;
      end
      if (n == 3) begin
        shares[3].stale = 3;
        shares[3].stale_tag = script_tag - 8'd1;
      end
      add_request(r, shares);
    end
    wait_drained();

    // Entries with double-bit errors: an unreadable status flags only its own event, and an
    // unreadable request leaves as one event with no hits
    $display("[%0d] phase 5b: unreadable status entries and requests", cycle);
    for (int n = 0; n < 5; n++) begin
      r = base_request(number++);
      if (n == 2) r.run_count = 16'd3;
      if (n == 3) begin
        r.is_run = 1'b1;
        r.run_count = 16'd4;
        r.spill_time = '0;
        r.window_len = '0;
      end
      r.uncorrectable = n == 2 || n == 3;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shares[g] = plain_share(r, g, r.uncorrectable ? 0 : 3);
        // the builder flags the event even when no engine saw the error
        shares[g].status.ecc_error = n == 3;
      end
      if (n == 1 || n == 4) begin
        shares[n + 2].status.uncorrectable = 1'b1;
        shares[n + 2].status.request_tag ^= 8'h21;
        shares[n + 2].status.hit_count = 11'd7;
        shares[n + 2].status.loss = 1'b1;
        shares[n + 2].status.truncated = 1'b1;
      end
      // a plain request stands for one event whatever its run count reads
      add_request(r, shares, r.is_run ? r.run_count : 1);
    end
    wait_drained();

    // Unreadable lost runs: all their events leave, numbered on from the last event, whatever
    // the unreadable entry's own fields read and whatever number the next request has
    $display("[%0d] phase 5c: unreadable lost runs", cycle);
    for (int n = 0; n < 9; n++) begin
      int unsigned count;
      bit bad;
      bad = n inside {1, 3, 4, 6};
      count = (n == 1) ? 5 : (n == 4) ? 3 : (n == 6) ? 2 : 1;
      // a jump past the run limit
      if (n == 7) number += (1 << 17) + 77;
      r = base_request(number);
      number += count;
      if (count > 1) begin
        r.is_run = 1'b1;
        r.run_count = 16'(count);
        r.spill_time = '0;
        r.window_len = '0;
      end
      if (bad) begin
        // fields as read after a double-bit error
        r.uncorrectable = 1'b1;
        r.event_num = event_num_t'($urandom());
        r.run_count = 16'($urandom());
        r.event_type = event_type_t'($urandom());
        r.spill_num = spill_num_t'($urandom());
        r.is_run = 1'($urandom());
      end
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, bad ? 0 : 2);
      add_request(r, shares, count);
    end
    wait_drained();

    // An unreadable lost run is the last request of a spill and no trigger follows: its events
    // leave all the same, within the bound of the specification. Then the same with a request
    // that comes a few cycles after the run, before or after the builder drained.
    $display("[%0d] phase 5e: unreadable lost run as the last request", cycle);
    for (int n = 0; n < 12; n++) begin
      int unsigned count;
      int unsigned first_trailer;
      int unsigned earlier;
      count = (n < 4) ? 6 + 37 * n : $urandom_range(1, 9);
      if (n >= 4) ready_percent = (n % 2 == 0) ? 100 : $urandom_range(40, 90);
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 1);
      add_request(r, shares);
      wait_drained();
      earlier = trailer_cycles.size();
      r = base_request(number);
      number += count;
      r.is_run = 1'b1;
      r.run_count = 16'(count);
      r.uncorrectable = 1'b1;
      r.event_num = event_num_t'($urandom());
      r.run_count = 16'($urandom());
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
      add_request(r, shares, count);
      if (n >= 8) begin
        idle_cycles($urandom_range(0, 30));
        r = base_request(number++);
        for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 2);
        add_request(r, shares);
      end
      wait_drained();
      if (trailer_cycles.size() < earlier + count) begin
        $error("phase 5e: %0d of %0d events left", trailer_cycles.size() - earlier, count);
        errors++;
      end else if (ready_percent == 100 && n < 8) begin
        first_trailer = trailer_cycles[earlier];
        $display("  run of %0d: last event %0d cycles after the first", count,
                 trailer_cycles[earlier+count-1] - first_trailer);
        if (trailer_cycles[earlier+count-1] - first_trailer > DrainCycles * (count - 1)) begin
          $error("phase 5e: %0d events took %0d cycles after the first, bound %0d", count,
                 trailer_cycles[earlier+count-1] - first_trailer, DrainCycles * (count - 1));
          errors++;
        end
      end
    end
    ready_percent = 100;

    // A trigger request read with a double-bit error right after a short frame, and a frame
    // request after a trigger: the replacement event takes the frame bit, type, spill number
    // and request flags of the event before it, whatever the entry reads
    $display("[%0d] phase 5f: unreadable request after a frame and after a trigger", cycle);
    for (int n = 0; n < 4; n++) begin
      bit after_frame;
      after_frame = n % 2 == 0;
      r = base_request(412);
      r.frame = after_frame;
      if (after_frame) begin
        r.event_type = '0;
        r.window_len = 11'd6;
        r.flags = '0;
        r.flags.short_frame = 1'b1;
        r.flags.resync_error = n == 2;
      end
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 1);
      add_request(r, shares);
      r = base_request(event_num_t'($urandom()));
      r.uncorrectable = 1'b1;
      r.frame = n < 2 ? !after_frame : 1'($urandom());
      r.spill_num = r.spill_num + 1'b1;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 0);
      add_request(r, shares, n == 3 ? 3 : 1);
      wait_drained();
    end

    // Event numbers that jump by 128, 200 and 2^23 between requests with hits in every group.
    // The next request's words arrive while the builder still reads the one before.
    $display("[%0d] phase 5d: event-number jumps", cycle);
    for (int n = 0; n < 24; n++) begin
      case (n % 3)
        0: number += 128;
        1: number += 200;
        default: number += 1 << 23;
      endcase
      r = base_request(number++);
      r.flags.number_jump = 1'b1;
      r.flags.time_invalid = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, $urandom_range(0, 4));
      add_request(r, shares);
      r = base_request(number++);
      r.flags.number_jump = 1'b0;
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, $urandom_range(1, 3));
      add_request(r, shares);
      if (n % 8 == 0) ready_percent = $urandom_range(30, 100);
    end
    wait_drained();
    ready_percent = 100;

    // Status flags, loss mask and hit-count checks with everything random
    $display("[%0d] phase 6: random requests, engine timing and backpressure", cycle);
    for (int n = 0; n < RandomRequests; n++) begin
      r = base_request(number);
      if ($urandom_range(9) == 0) begin
        r.is_run = 1'b1;
        r.run_count = run_count_t'($urandom_range(1, 5));
        r.spill_time = '0;
        r.window_len = '0;
        r.flags.time_invalid = 1'b0;
      end
      if ($urandom_range(4) == 0) r.hit_limit = hit_limit_t'($urandom_range(0, 12));
      r.expired = !r.is_run && ($urandom_range(29) == 0);
      for (int g = 0; g < NUM_GROUPS; g++) begin
        shares[g] = plain_share(r, g, (r.is_run || $urandom_range(1)) ? 0 : $urandom_range(1, 8));
        shares[g].status.loss = ($urandom_range(19) == 0);
        shares[g].status.truncated = ($urandom_range(29) == 0);
        shares[g].status.incomplete = ($urandom_range(29) == 0);
        shares[g].status.expired = ($urandom_range(29) == 0);
        shares[g].status.ecc_error = ($urandom_range(29) == 0);
      end
      add_request(r, shares);
      number += r.is_run ? r.run_count : 1;
      if (n % 100 == 0) begin
        show_percent  = $urandom_range(20, 100);
        ready_percent = $urandom_range(10, 100);
      end
      if (n % 4 == 0) random_fills();

      // upset one copy of the builder's sequencing state and the readout pointers
      if (n == 200) begin
        dut.u_control.upset(0, 3);
        u_readout.u_pointers.upset(2, 1);
        upsets += 2;
      end
      while (req_script.size() > 8) @(negedge clk);
    end
    wait_drained();
    ready_percent = 100;
    show_percent  = 100;

    // Readout RAM errors: one corrected, one detected and sent as read
    $display("[%0d] phase 7: readout FIFO single- and double-bit errors", cycle);
    ready_percent = 0;
    for (int n = 0; n < 20; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 1);
      add_request(r, shares);
    end
    repeat (300) @(negedge clk);
    begin
      int unsigned rd, at;
      rd = u_readout.pointers_q.read;
      at = rd + 20;
      if (at[0]) u_readout.gen_bank[1].u_ram.flip_bit(at[7:1], 5);
      else u_readout.gen_bank[0].u_ram.flip_bit(at[7:1], 5);
      at = rd + 40;
      if (at[0]) begin
        u_readout.gen_bank[1].u_ram.flip_bit(at[7:1], DATA_W + 1);
        u_readout.gen_bank[1].u_ram.flip_bit(at[7:1], DATA_W + 3);
      end else begin
        u_readout.gen_bank[0].u_ram.flip_bit(at[7:1], DATA_W + 1);
        u_readout.gen_bank[0].u_ram.flip_bit(at[7:1], DATA_W + 3);
      end
    end
    ready_percent = 100;
    wait_drained();

    // Throughput with all engine words already present: one bubble per event at most
    $display("[%0d] phase 8: throughput", cycle);
    hold_requests = 1;
    begin
      int unsigned words_expected, start, busy_cycles;
      words_expected = 0;
      for (int n = 0; n < 40; n++) begin
        r = base_request(number++);
        for (int g = 0; g < NUM_GROUPS; g++)
        shares[g] = plain_share(r, g, $urandom_range(1) ? 0 : 3);
        add_request(r, shares);
      end
      words_expected = expected.size();
      repeat (300) @(negedge clk);
      hold_requests = 0;
      start = cycle;
      busy_cycles = 0;
      while (expected.size() != 0) begin
        @(negedge clk);
        busy_cycles++;
      end
      $display("  %0d words in %0d cycles", words_expected, busy_cycles);
      if (busy_cycles > words_expected + 40 + 20) begin
        $error("throughput: %0d words took %0d cycles", words_expected, busy_cycles);
        errors++;
      end
    end
    wait_drained();

    // Core reset in mid-traffic: the event in progress is cut off, nothing is offered in
    // reset, and the first request after it is built normally
    $display("[%0d] phase 9: reset in mid-traffic", cycle);
    words_before_reset = words_out;
    ready_percent = 50;
    for (int n = 0; n < 10; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, 4);
      add_request(r, shares);
    end
    while (words_out < words_before_reset + 30) @(negedge clk);
    core_reset();
    ready_percent = 100;
    for (int n = 0; n < 5; n++) begin
      r = base_request(number++);
      for (int g = 0; g < NUM_GROUPS; g++) shares[g] = plain_share(r, g, n);
      add_request(r, shares);
    end
    wait_drained();

    packed_phases();

    $display("[%0d] final checks", cycle);
    if (seen_events != m_events || seen_truncated != m_truncated
        || seen_status_errors != m_status_errors) begin
      $error("counters: events %0d/%0d truncated %0d/%0d status errors %0d/%0d", seen_events,
             m_events, seen_truncated, m_truncated, seen_status_errors, m_status_errors);
      errors++;
    end
    if (seen_tmr != upsets) begin
      $error("%0d cycles with a TMR disagreement, %0d upsets", seen_tmr, upsets);
      errors++;
    end
    if (seen_corrected != 1 || seen_uncorrectable != 1) begin
      $error("readout ECC: %0d corrected, %0d uncorrectable, expected 1 and 1", seen_corrected,
             seen_uncorrectable);
      errors++;
    end
    $display("  %0d events, %0d words, %0d truncated, %0d status errors", events_out, words_out,
             seen_truncated, seen_status_errors);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: event builder and readout");
    $finish;
  end

endmodule
