// Packed hit format scenarios

  localparam int PackRatedLatency = 7963;
  localparam int PackRatedWindow = 62;
  localparam int PackRatedTotBits = 12;
  localparam int PackPayload = PACK_PAYLOAD_W;
  localparam int PackFullTot = TOT_W;
  localparam int PackTotMax = (1 << TOT_W) - 1;
  localparam int PackShapes = 5;
  localparam int PackShapeFull = 4;
  localparam int PackWalkChannels = 2 * GROUP_CHANNELS;
  localparam int PackLimitHits = 24;
  localparam int PackDecideCycles = 4096;
  localparam int PackShown = 8;
  localparam int PackProbeLatency = 1300;
  localparam int PackProbeWindow = 200;
  localparam int PackProbeChannels = 8;
  localparam int PackBoundaryLatency = 300;
  localparam int PackLimitLatency = 600;
  localparam int PackLimitWindow = 300;
  localparam int PackLimitTotBits = 10;
  localparam int PackWalkLatency = 400;
  localparam int PackWalkWindow = 300;
  localparam int PackWalkTotBits = 12;
  localparam int PackPressureLatency = 2000;
  localparam int PackPressureWindow = 200;
  localparam int PackPressureTotBits = 11;
  localparam int PackPressureChannels = 5 * GROUP_CHANNELS;

  // record as decoded from the sink's words
  typedef struct {
    int     channel;
    int     kind;
    bit     walk;
    bit     full;
    longint relative;
    int     tot;
    int     bits;
  } pack_seen_record_t;

  // event as received, with its records in pack_records
  typedef struct {
    int unsigned number;
    bit          frame;
    int          window;
    bit          packed_hits;
    int          tot_bits;
    logic [7:0]  request_flags;
    logic [7:0]  data_flags;
    int          word_count;
    int          words;
    int          packed_words;
    int          hit_words;
    int          stream_bits;
    int          first_record;
    int          records;
    int          shapes[PackShapes];
    bit          faulty;
  } pack_seen_event_t;

  // tally over a range of events
  typedef struct {
    int     events;
    int     packed_events;
    int     with_hit_words;
    int     faulty;
    longint words;
    longint unpacked_words;
    longint records;
    longint shapes[PackShapes];
  } pack_tally_t;

  // directed ToT probe: a PAIRED pulse whose edges land on chosen calibrated fine values
  typedef struct {
    int     channel;
    longint tick;
    int     tot;
    real    rise;
    real    fall;
    string  label;
  } pack_probe_t;

  // directed hit of a boundary or hit-limit case
  typedef struct {
    int     channel;
    int     kind;
    bit     full;
    longint tick;
  } pack_plan_hit_t;

  bit                pack_collecting;
  pack_seen_event_t  pack_events       [$];
  pack_seen_record_t pack_records      [$];
  longint            pack_stall_cycles;
  longint            pack_partial;
  int                pack_faults_shown;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // bits of a value, 0 for 0
  function automatic int pack_bits_of(int value);
    int count;
    count = 0;
    while (value > 0) begin
      count++;
      value >>= 1;
    end
    return count;
  endfunction

  // width W of a record's time field for a window
  function automatic int pack_time_bits(int window);
    return FINE_W + pack_bits_of(window - 1);
  endfunction

  function automatic int pack_record_bits(int kind, bit full, int window, int tot_bits);
    if (kind != KIND_PAIRED) return 10 + pack_time_bits(window);
    return 12 + pack_time_bits(window) + (full ? PackFullTot : tot_bits);
  endfunction

  // record shapes in the scenario's own tally: the hit kind, and PAIRED with a full ToT apart
  function automatic int pack_shape(int kind, bit full);
    return (kind == KIND_PAIRED && full) ? PackShapeFull : kind;
  endfunction

  function automatic string pack_shape_name(int shape);
    case (shape)
      KIND_LEADING: return "LEADING";
      KIND_TRAILING: return "TRAILING";
      KIND_PAIRED: return "PAIRED short";
      KIND_ORPHAN: return "ORPHAN";
      default: return "PAIRED full";
    endcase
  endfunction

  function automatic longint pack_stream_field(ref bit stream[$], input int at, input int count);
    longint value;
    value = 0;
    for (int i = 0; i < count; i++) if (stream[at+i]) value |= longint'(1) << i;
    return value;
  endfunction

  function automatic void pack_fault(ref pack_seen_event_t seen, input string text);
    if (!seen.faulty && pack_faults_shown < PackShown) begin
      pack_faults_shown++;
      $display("  event %0d: %s", seen.number, text);
    end
    seen.faulty = 1'b1;
  endfunction

  // Decode one event's stream as doc/interface.rst describes, independently of the model
  function automatic void pack_decode_event(ref pack_seen_event_t seen, ref bit stream[$]);
    pack_seen_record_t record;
    int width;
    int at;
    int size;
    seen.first_record = pack_records.size();
    if (seen.word_count != seen.words)
      pack_fault(seen, $sformatf("word count %0d, %0d words seen", seen.word_count, seen.words));
    if (seen.words != 3 + seen.packed_words + seen.hit_words)
      pack_fault(seen, $sformatf("%0d words, not headers, trailer and %0d hit and %0d packed words",
                                 seen.words, seen.hit_words, seen.packed_words));
    if (!seen.packed_hits) begin
      if (seen.packed_words != 0 || seen.tot_bits != 0)
        pack_fault(seen, $sformatf("unpacked event with %0d packed words and ToT bits %0d",
                                   seen.packed_words, seen.tot_bits));
      seen.records = seen.hit_words;
      return;
    end
    if (seen.hit_words != 0) pack_fault(seen, $sformatf("packed event with %0d hit words", seen.hit_words));
    if (seen.tot_bits < PACK_TOT_MIN || seen.tot_bits > PACK_TOT_MAX)
      pack_fault(seen, $sformatf("ToT bits %0d out of range", seen.tot_bits));
    width = pack_time_bits(seen.window);
    size = stream.size();
    at = 0;
    while (at < size && stream[at]) begin
      if (at + 10 + width > size) begin
        pack_fault(seen, $sformatf("record at bit %0d cut in its time field", at));
        break;
      end
      record.channel = int'(pack_stream_field(stream, at + 1, CHANNEL_W));
      record.kind = int'(pack_stream_field(stream, at + 8, 2));
      record.relative = pack_stream_field(stream, at + 10, width);
      record.walk = 1'b0;
      record.full = 1'b0;
      record.tot = 0;
      record.bits = 10 + width;
      if (record.kind == KIND_PAIRED) begin
        if (at + 12 + width > size) begin
          pack_fault(seen, $sformatf("PAIRED record at bit %0d cut before its ToT", at));
          break;
        end
        record.walk = stream[at+10+width];
        record.full = stream[at+11+width];
        record.bits = 12 + width + (record.full ? PackFullTot : seen.tot_bits);
        if (at + record.bits > size) begin
          pack_fault(seen, $sformatf("PAIRED record at bit %0d cut in its ToT", at));
          break;
        end
        record.tot = int'(pack_stream_field(stream, at + 12 + width, record.bits - 12 - width));
        if (record.full && record.tot < (1 << seen.tot_bits))
          pack_fault(seen, $sformatf("full ToT %0d below 2^%0d at bit %0d", record.tot,
                                     seen.tot_bits, at));
      end
      if ((record.relative >> FINE_W) >= seen.window)
        pack_fault(seen, $sformatf("record at bit %0d: time %0d ticks in a %0d-tick window", at,
                                   record.relative >> FINE_W, seen.window));
      pack_records.push_back(record);
      seen.records++;
      seen.shapes[pack_shape(record.kind, record.full)]++;
      at += record.bits;
    end
    seen.stream_bits = at;

    // zeros after the last record, and no word without a record bit
    for (int i = at; i < size; i++) begin
      if (stream[i]) begin
        pack_fault(seen, $sformatf("stream bit %0d set after the last record (ends at %0d)", i, at));
        break;
      end
    end
    if (seen.packed_words != (at + PackPayload - 1) / PackPayload)
      pack_fault(seen, $sformatf("%0d packed words for %0d record bits", seen.packed_words, at));
  endfunction

  function automatic pack_seen_event_t pack_fresh();
    pack_seen_event_t seen;
    seen.number = 0;
    seen.frame = 0;
    seen.window = 0;
    seen.packed_hits = 0;
    seen.tot_bits = 0;
    seen.request_flags = '0;
    seen.data_flags = '0;
    seen.word_count = 0;
    seen.words = 0;
    seen.packed_words = 0;
    seen.hit_words = 0;
    seen.stream_bits = 0;
    seen.first_record = 0;
    seen.records = 0;
    foreach (seen.shapes[s]) seen.shapes[s] = 0;
    seen.faulty = 0;
    return seen;
  endfunction

  // Collect every event from the port. This runs as a forked thread, not an always block, so
  // the other scenarios' random streams stay as they were.
  task automatic pack_collect();
    logic [63:0] data;
    bit stream[$];
    pack_seen_event_t current;
    bit in_event;
    in_event = 0;
    while (pack_collecting) begin
      @(posedge clk_core_i);
      if (rst_core_ni !== 1'b1) begin
        if (in_event) pack_partial++;
        in_event = 0;
        continue;
      end
      if (m_axis_tvalid_o !== 1'b1) continue;
      if (m_axis_tready_i !== 1'b1) begin
        pack_stall_cycles++;
        continue;
      end
      data = m_axis_tdata_o;
      if (data[63:60] == TAG_HEADER0) begin
        if (in_event) pack_partial++;
        in_event = 1;
        current = pack_fresh();
        current.number = data[53:30];
        current.frame = data[59];
        current.window = int'(data[10:0]);
        stream.delete();
      end
      if (!in_event) continue;
      current.words++;
      case (data[63:60])
        TAG_HEADER1: begin
          current.request_flags = data[59:52];
          current.packed_hits = data[51];
          current.tot_bits = int'(data[50:46]);
        end
        TAG_PACKED: begin
          current.packed_words++;
          for (int i = 0; i < PackPayload; i++) stream.push_back(data[i]);
        end
        TAG_HIT: current.hit_words++;
        TAG_TRAILER: begin
          current.data_flags = data[39:32];
          current.word_count = int'(data[59:48]);
          pack_decode_event(current, stream);
          pack_events.push_back(current);
          in_event = 0;
        end
        default: ;
      endcase
    end
  endtask

  task automatic pack_start_collect();
    pack_events.delete();
    pack_records.delete();
    pack_stall_cycles = 0;
    pack_partial = 0;
    pack_faults_shown = 0;
    pack_collecting = 1'b1;
    fork
      pack_collect();
    join_none
  endtask

  // shadow PACK and PACK_TOT_BITS
  task automatic pack_set(bit enable, int tot_bits);
    u_apb.write_ok(ADDR_PACK, apb_data_t'(enable));
    u_apb.write_ok(ADDR_PACK_TOT_BITS, apb_data_t'(tot_bits));
  endtask

  task automatic pack_expect_active(bit enable, int tot_bits);
    apb_data_t pack;
    apb_data_t bits;
    u_apb.read_ok(ADDR_PACK + ACTIVE_OFFSET, pack);
    u_apb.read_ok(ADDR_PACK_TOT_BITS + ACTIVE_OFFSET, bits);
    check(pack == apb_data_t'(enable) && bits == apb_data_t'(tot_bits),
          $sformatf("active PACK %0d and PACK_TOT_BITS %0d, expected %0d and %0d", pack, bits,
                    enable, tot_bits));
  endtask

  // index of the event of a trigger number, -1 when none left
  function automatic int pack_event_of(event_num_t number);
    for (int e = pack_events.size() - 1; e >= 0; e--) begin
      if (pack_events[e].number == number && !pack_events[e].frame) return e;
    end
    return -1;
  endfunction

  task automatic pack_wait_event(event_num_t number, real timeout_us, output int index);
    realtime limit;
    limit = $realtime + timeout_us * 1.0e6;
    index = pack_event_of(number);
    while (index < 0 && $realtime < limit) begin
      wait_core(16);
      index = pack_event_of(number);
    end
    if (index < 0) check(0, $sformatf("event %0d left within %0.1f us", number, timeout_us));
  endtask

  function automatic pack_tally_t pack_tally(int first, int last);
    pack_tally_t tally;
    tally.events = 0;
    tally.packed_events = 0;
    tally.with_hit_words = 0;
    tally.faulty = 0;
    tally.words = 0;
    tally.unpacked_words = 0;
    tally.records = 0;
    foreach (tally.shapes[s]) tally.shapes[s] = 0;
    for (int e = first; e < last; e++) begin
      tally.events++;
      tally.packed_events += pack_events[e].packed_hits;
      tally.with_hit_words += pack_events[e].hit_words != 0;
      tally.faulty += pack_events[e].faulty;
      tally.words += pack_events[e].words;
      tally.unpacked_words += 3 + pack_events[e].records;
      tally.records += pack_events[e].packed_hits ? pack_events[e].records : 0;
      foreach (tally.shapes[s]) tally.shapes[s] += pack_events[e].shapes[s];
    end
    return tally;
  endfunction

  // Words per event sent and unpacked, the records per shape, and the checks that every event
  // left packed and decoded. 'shapes' has a bit for each shape that must be seen.
  task automatic pack_report(string label, int min_events, logic [PackShapes-1:0] shapes);
    pack_tally_t tally;
    string line;
    real sent;
    real unpacked;
    int waited;

    // Wait until the model has compared every event delivered so far, because it decides an
    // event only once every pulse keyed in its window is decided.
    waited = 0;
    while (u_checker.events_undecided() > 0 && waited < PackDecideCycles) begin
      wait_core(1);
      waited++;
    end
    if (waited > 0)
      $display("  %s: the model decided the last events %0d core cycles after the check began",
               label, waited);
    tally = pack_tally(0, pack_events.size());
    sent = tally.events > 0 ? real'(tally.words) / tally.events : 0.0;
    unpacked = tally.events > 0 ? real'(tally.unpacked_words) / tally.events : 0.0;
    $display("TARGET pack_words %s events=%0d packed_events=%0d words_per_event=%0.2f unpacked_words_per_event=%0.2f ratio=%0.3f",
             label, tally.events, tally.packed_events, sent, unpacked,
             unpacked > 0.0 ? sent / unpacked : 0.0);
    line = "";
    foreach (tally.shapes[s]) line = {line, $sformatf(" %s %0d,", pack_shape_name(s), tally.shapes[s])};
    $display("  %s: records%s %0d stall cycles, model: %0d packed events, %0d words, %0d unpacked, %0d failures",
             label, line, pack_stall_cycles, u_checker.pack_events(), u_checker.pack_words_sent(),
             u_checker.pack_words_unpacked(), u_checker.pack_failures());
    check(tally.events >= min_events && tally.packed_events == tally.events,
          $sformatf("%s: %0d of %0d events left packed, %0d wanted", label, tally.packed_events,
                    tally.events, min_events));
    check(tally.with_hit_words == 0 && tally.faulty == 0,
          $sformatf("%s: every event decodes from its packed words (%0d with hit words, %0d faulty)",
                    label, tally.with_hit_words, tally.faulty));
    foreach (tally.shapes[s]) begin
      if (shapes[s])
        check(tally.shapes[s] > 0, $sformatf("%s: %0d %s records", label, tally.shapes[s],
                                             pack_shape_name(s)));
    end
    check(u_checker.pack_events() == longint'(tally.packed_events) && u_checker.pack_failures() == 0 &&
          u_checker.pack_words_sent() == tally.words,
          $sformatf("%s: the model decoded the same %0d packed events of %0d words, %0d failures",
                    label, u_checker.pack_events(), u_checker.pack_words_sent(),
                    u_checker.pack_failures()));
    check(pack_partial == 0, $sformatf("%s: %0d events cut", label, pack_partial));
  endtask

  // Hits missing from or repeated in each decoded event against the delivered rising edges,
  // as count_hits does for hit words
  task automatic pack_count_hits(input int latency, output longint lost, output longint duplicated,
                                 output int counted);
    int trigger;
    longint start;
    int rise;
    int key;
    int expected[int];
    lost = 0;
    duplicated = 0;
    counted = 0;
    foreach (pack_events[e]) begin
      if (pack_events[e].request_flags[0] || pack_events[e].data_flags[2] ||
          pack_events[e].request_flags[2])
        continue;
      trigger = find_trigger(pack_events[e].number);
      if (trigger < 0) continue;
      counted++;
      start = period_at(u_timing.sent[trigger].sampled) - longint'(latency);
      expected.delete();
      for (rise = first_rise(start);
           rise < u_macro.rise_log.size() &&
           u_macro.rise_log[rise].period < start + longint'(pack_events[e].window);
           rise++) begin
        key = int'(u_macro.rise_log[rise].channel) * 4096 +
            int'(u_macro.rise_log[rise].period - start);
        if (expected.exists(key)) expected[key]++;
        else expected[key] = 1;
      end
      for (int r = 0; r < pack_events[e].records; r++) begin
        key = pack_records[pack_events[e].first_record + r].channel * 4096 +
            int'(pack_records[pack_events[e].first_record + r].relative >> FINE_W);
        if (expected.exists(key) && expected[key] > 0) expected[key]--;
        else duplicated++;
      end
      foreach (expected[k]) lost += longint'(expected[k]);
    end
  endtask

  task automatic pack_stop(int first, int count, real drain_us);
    u_timing.source(0.0, 0);
    wait_ns(2000.0);
    u_macro.set_rate(first, count, 0.0);
    drain(drain_us);
    pack_collecting = 1'b0;
  endtask

  // run the background triggers until a number of them were taken
  task automatic pack_triggers(real rate_mhz, int events);
    longint shown;
    u_timing.source(rate_mhz, 1);
    shown = u_timing.triggers_taken;
    while (u_timing.triggers_taken < longint'(events)) begin
      wait_ns(1000.0);
      if (u_timing.triggers_taken >= shown + 250) begin
        shown += 250;
        $display("[%0.0f ns] %0d triggers, %0d events, %0d records, checker errors %0d",
                 $realtime / 1000.0, u_timing.triggers_taken, pack_events.size(),
                 pack_records.size(), checker_errors());
      end
    end
  endtask

  //--------------------------------------------------------------------------------------
  // Rated load packed
  //--------------------------------------------------------------------------------------

  task automatic run_pack_rated();
    longint lost;
    longint duplicated;
    int counted;
    int measured;
    int events;
    real worst_ns;
    real mean_ns;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    if (!$value$plusargs("events=%d", events)) events = 2000;
    bring_up(PackRatedLatency, PackRatedWindow);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    pack_set(1, PackRatedTotBits);
    start_run();
    pack_expect_active(1, PackRatedTotBits);
    clean_traffic();
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    pack_start_collect();
    wait_ns(13_000.0);
    $display("[%0.0f ns] triggers at 1 MHz for %0d events, packed with PACK_TOT_BITS %0d",
             $realtime / 1000.0, events, PackRatedTotBits);
    pack_triggers(1.0, events);
    pack_stop(0, NUM_CHANNELS, 40.0);

    pack_count_hits(PackRatedLatency, lost, duplicated, counted);
    measure_latency(0, u_sink.events.size(), PackRatedLatency, PackRatedWindow, worst_ns, mean_ns,
                    measured);
    $display("TARGET pack_loss events=%0d lost_hits=%0d duplicated_hits=%0d model_lost=%0d model_duplicated=%0d",
             counted, lost, duplicated, u_checker.hits_lost(), u_checker.hits_duplicated());
    $display("TARGET pack_latency worst_ns=%0.1f mean_ns=%0.1f events=%0d", worst_ns, mean_ns,
             measured);
    pack_report("rated", events, 5'b10100);
    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    check(queue_losses == 0 && ring_losses == 0,
          $sformatf("QUEUE_LOSSES %0d, RING_LOSSES %0d", queue_losses, ring_losses));
    check(counted >= events && lost == 0 && duplicated == 0,
          $sformatf("no hit lost or duplicated in %0d packed events (%0d lost, %0d duplicated)",
                    counted, lost, duplicated));
    check(u_checker.hits_lost() == 0 && u_checker.hits_duplicated() == 0,
          "the model finds no hit lost or duplicated");
    check(u_sink.lost_events == 0, $sformatf("%0d events lost", u_sink.lost_events));
    check(measured >= events && worst_ns <= TargetLatencyNs,
          $sformatf("first word within 1 us of window close (worst %0.1f ns over %0d events)",
                    worst_ns, measured));
  endtask

  //--------------------------------------------------------------------------------------
  // Windows of 1, 62 and 1,991 ticks with every hit kind
  //--------------------------------------------------------------------------------------

  task automatic run_pack_windows();
    int window;
    int tot_bits;
    int events;
    real rate;
    real trigger_rate;
    apb_data_t orphans;
    if (!$value$plusargs("window=%d", window)) window = 62;
    if (!$value$plusargs("tot_bits=%d", tot_bits)) tot_bits = 12;
    if (!$value$plusargs("events=%d", events)) events = 60;
    if (!$value$plusargs("rate=%f", rate)) rate = 2.0;
    if (!$value$plusargs("trigger_rate=%f", trigger_rate)) trigger_rate = 1.0;
    $display("pack windows: window %0d, PACK_TOT_BITS %0d, %0d events, %0.1f MHz per channel, triggers at %0.1f MHz",
             window, tot_bits, events, rate, trigger_rate);

    // LEADING, TRAILING, and two PAIRED groups whose long pulses pass the orphan timeout
    bring_up(2500, window, 2047, 40);
    set_channels(0, GROUP_CHANNELS, 1, MODE_LEADING, 2, 0);
    set_channels(GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_TRAILING, 2, 0);
    set_channels(2 * GROUP_CHANNELS, 2 * GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    pack_set(1, tot_bits);
    start_run();
    pack_expect_active(1, tot_bits);
    u_macro.width_min_ns = 0.4;
    u_macro.width_max_ns = 30.0;
    u_macro.long_width_ns = 100.0;
    u_macro.long_width_ppm = 150_000;
    u_macro.set_rate(0, 4 * GROUP_CHANNELS, rate);
    pack_start_collect();
    wait_ns(5000.0);
    pack_triggers(trigger_rate, events);
    pack_stop(0, 4 * GROUP_CHANNELS, 60.0);

    pack_report($sformatf("window %0d", window), events, 5'b11111);
    read_counter(CNT_ORPHANS, orphans);
    check(orphans > 0, $sformatf("ORPHANS %0d", orphans));
    check(u_checker.hits_lost() == 0 && u_checker.hits_duplicated() == 0,
          $sformatf("the model finds no hit lost or duplicated (%0d, %0d)", u_checker.hits_lost(),
                    u_checker.hits_duplicated()));
  endtask

  //--------------------------------------------------------------------------------------
  // Every PACK_TOT_BITS value with ToT on both sides of the short field
  //--------------------------------------------------------------------------------------

  // late fine value of each probe channel's table; entries 0-15 hold 0 and 16-31 this value
  function automatic int pack_probe_late(int channel);
    case (channel)
      0, 1: return 511;
      2: return 1;
      3: return 257;
      5: return 256;
      7: return 255;
      default: return 0;
    endcase
  endfunction

  // Place a probe with a given ToT on a channel. An edge 0.1 tick into its period reads
  // table entry 3 or so (fine 0), one 0.9 tick in reads entry 28 or so (the late value).
  // Leading early and trailing late give n ticks plus the late value; leading late and
  // trailing early give n ticks less the late value.
  function automatic bit pack_probe(int channel, longint tick, int tot, string label,
                                    ref pack_probe_t probes[$]);
    int late;
    int ticks;
    pack_probe_t probe;
    late = pack_probe_late(channel);
    probe.channel = channel;
    probe.tick = tick;
    probe.tot = tot;
    probe.label = label;
    if ((tot & 511) == late) begin
      ticks = tot >> FINE_W;
      probe.rise = real'(tick) + 0.1;
      probe.fall = real'(tick + ticks) + 0.9;
    end else if ((tot & 511) != 0 && 512 - (tot & 511) == late) begin
      ticks = (tot >> FINE_W) + 1;
      probe.rise = real'(tick) + 0.9;
      probe.fall = real'(tick + ticks) + 0.1;
    end else begin
      $error("probe %s: ToT %0d cannot be placed on channel %0d", label, tot, channel);
      return 0;
    end
    probes.push_back(probe);
    return u_macro.add_pulse(channel, probe.rise, probe.fall);
  endfunction

  // Each probe once in the event with its ToT and the field its size calls for
  function automatic int pack_probe_compare(int index, int tot_bits, ref pack_probe_t probes[$]);
    int wrong;
    int found;
    int width;
    pack_seen_record_t record;
    wrong = 0;
    width = pack_time_bits(pack_events[index].window);
    foreach (probes[p]) begin
      found = 0;
      for (int r = 0; r < pack_events[index].records; r++) begin
        record = pack_records[pack_events[index].first_record + r];
        if (record.channel != probes[p].channel) continue;
        found++;
        if (record.kind != KIND_PAIRED || record.tot != probes[p].tot ||
            record.full != (probes[p].tot >= (1 << tot_bits)) || record.walk ||
            record.bits != 12 + width + (record.full ? PackFullTot : tot_bits)) begin
          wrong++;
          $display("    %s on channel %0d: kind %0d, ToT %0d, full %0d, %0d bits; expected ToT %0d",
                   probes[p].label, probes[p].channel, record.kind, record.tot, record.full,
                   record.bits, probes[p].tot);
        end
      end
      if (found != 1) begin
        wrong++;
        $display("    %s on channel %0d: %0d records", probes[p].label, probes[p].channel, found);
      end
    end
    return wrong;
  endfunction

  task automatic run_pack_tot_bits();
    calib_addr_reg_t address;
    pack_probe_t probes[$];
    apb_data_t value;
    event_num_t number;
    longint start;
    int index;
    int wrong;
    int refusals;
    int short_seen;
    int full_seen;
    bit error;
    bit on_time;
    bit placed;

    // probe channels in group 0 with two-valued calibration tables
    bring_up(PackProbeLatency, PackProbeWindow, 2047, 1023);
    set_channels(0, PackProbeChannels, 1, MODE_PAIRED, 2, 0);
    set_channels(GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    set_channels(2 * GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_LEADING, 2, 0);
    u_apb.write_ok(ADDR_CALIB_ENABLE, 32'd1);
    address = '0;
    address.bank = 1'b1;
    u_apb.write_ok(ADDR_CALIB_ADDR, apb_data_t'(address));
    refusals = 0;
    for (int c = 0; c < PackProbeChannels; c++) begin
      for (int i = 0; i < TAPS; i++) begin
        u_apb.write(ADDR_CALIB_DATA, apb_data_t'(i < TAPS / 2 ? 0 : pack_probe_late(c)), 4'b1111,
                    error);
        refusals += error;
      end
    end
    check(refusals == 0, $sformatf("tables of %0d probe channels loaded (%0d refused)", PackProbeChannels,
                                   refusals));
    pack_set(1, PACK_TOT_MIN);

    // The model takes CALIB_DONE as settled 32 ticks after entry 31, so wait before the swap
    // to keep every probe hit compared exactly.
    wait_ns(200.0);
    start_run();
    wait_ns(500.0);
    u_apb.read_ok(ADDR_CALIB_BANK, value);
    check(value[0] && value[16], $sformatf("CALIB_BANK 0x%08h: group 0 calibrated", value));

    // background on groups 1 and 2, uncalibrated
    u_macro.set_rate(GROUP_CHANNELS, 2 * GROUP_CHANNELS, 2.0);
    pack_start_collect();
    wait_ns(2000.0);
    short_seen = 0;
    full_seen = 0;
    for (int tot_bits = PACK_TOT_MIN; tot_bits <= PACK_TOT_MAX; tot_bits++) begin
      if (tot_bits != PACK_TOT_MIN) begin
        u_apb.write_ok(ADDR_PACK_TOT_BITS, apb_data_t'(tot_bits));
        begin_spill();
      end
      pack_expect_active(1, tot_bits);

      // the largest ToT, 0, and both sides of 2^P
      probes.delete();
      start = walk_start_from(u_macro.period + 60, PackProbeLatency);
      placed = pack_probe(0, start + 10, PackTotMax, "19-bit maximum", probes);
      placed &= pack_probe(6, start + 20, 0, "ToT 0", probes);
      if (tot_bits == 8) begin
        placed &= pack_probe(3, start + 40, 255, "2^P - 1 across a period", probes);
        placed &= pack_probe(7, start + 50, 255, "2^P - 1 in one period", probes);
        placed &= pack_probe(5, start + 60, 256, "2^P", probes);
      end else begin
        placed &= pack_probe(1, start + 40, (1 << tot_bits) - 1, "2^P - 1", probes);
        placed &= pack_probe(4, start + 60, 1 << tot_bits, "2^P", probes);
        if (tot_bits == 9) placed &= pack_probe(2, start + 50, 511, "2^P - 1 across a period", probes);
      end
      check(placed, $sformatf("PACK_TOT_BITS %0d: %0d probes placed", tot_bits, probes.size()));
      walk_message_at(start + PackProbeLatency, 0, number, on_time);
      check(on_time, $sformatf("PACK_TOT_BITS %0d: trigger %0d on its planned edge", tot_bits, number));
      pack_wait_event(number, 40.0, index);
      if (index < 0) continue;

      // check the settings and each probe
      check(pack_events[index].packed_hits && pack_events[index].tot_bits == tot_bits &&
            pack_events[index].window == PackProbeWindow,
            $sformatf("PACK_TOT_BITS %0d: event %0d packed %0d with ToT bits %0d, window %0d",
                      tot_bits, number, pack_events[index].packed_hits,
                      pack_events[index].tot_bits, pack_events[index].window));
      wrong = pack_probe_compare(index, tot_bits, probes);
      check(wrong == 0, $sformatf("PACK_TOT_BITS %0d: %0d probes, each once with its ToT in the right field (%0d wrong)",
                                  tot_bits, probes.size(), wrong));
      short_seen += pack_events[index].shapes[KIND_PAIRED];
      full_seen += pack_events[index].shapes[PackShapeFull];
    end
    $display("  probe events: %0d short and %0d full ToT records", short_seen, full_seen);
    pack_report("ToT bits", PACK_TOT_MAX - PACK_TOT_MIN + 1, 5'b10101);

    // clear PACK at the next spill: the probes leave as hit words, header bits 51:46 clear
    u_apb.write_ok(ADDR_PACK, 32'd0);
    begin_spill();
    pack_expect_active(0, PACK_TOT_MAX);
    probes.delete();
    start = walk_start_from(u_macro.period + 60, PackProbeLatency);
    placed = pack_probe(0, start + 10, PackTotMax, "19-bit maximum", probes);
    placed &= pack_probe(6, start + 20, 0, "ToT 0", probes);
    placed &= pack_probe(1, start + 40, (1 << PACK_TOT_MAX) - 1, "2^18 - 1", probes);
    placed &= pack_probe(4, start + 60, 1 << PACK_TOT_MAX, "2^18", probes);
    check(placed, $sformatf("PACK 0: %0d probes placed", probes.size()));
    walk_message_at(start + PackProbeLatency, 0, number, on_time);
    check(on_time, $sformatf("PACK 0: trigger %0d on its planned edge", number));
    pack_wait_event(number, 40.0, index);
    if (index >= 0) begin
      check(!pack_events[index].packed_hits && pack_events[index].tot_bits == 0 &&
            !pack_events[index].faulty && pack_events[index].packed_words == 0 &&
            pack_events[index].hit_words >= probes.size(),
            $sformatf("PACK 0: event %0d unpacked, ToT bits %0d, %0d hit words and %0d packed words",
                      number, pack_events[index].tot_bits, pack_events[index].hit_words,
                      pack_events[index].packed_words));
    end
    u_macro.set_rate(GROUP_CHANNELS, 2 * GROUP_CHANNELS, 0.0);
    drain(40.0);
    pack_collecting = 1'b0;
    check(u_checker.model.calib.swaps == 1 && u_checker.model.calib.hits_uncertain == 0,
          $sformatf("the model swapped group 0 (%0d swaps) and compared every calibrated hit (%0d uncertain)",
                    u_checker.model.calib.swaps, u_checker.model.calib.hits_uncertain));
  endtask

  //--------------------------------------------------------------------------------------
  // Records that end on a word boundary, one bit short of it and one bit over
  //--------------------------------------------------------------------------------------

  // Hits on separate channels: LEADING 0-5, TRAILING 8-10, PAIRED 16-27. Record lengths are
  // 10 + W for LEADING and TRAILING, 12 + W + P or 31 + W for PAIRED.
  function automatic void pack_plan_case(int window, int leading, int trailing, int short_count,
                                         int full_count, longint start,
                                         ref pack_plan_hit_t plan[$]);
    int slot;
    slot = 0;
    plan.delete();
    for (int k = 0; k < leading; k++) begin
      plan.push_back('{k, KIND_LEADING, 1'b0, start + (window == 1 ? 0 : slot % window)});
      slot += window > 2 ? 5 : 1;
    end
    for (int k = 0; k < trailing; k++) begin
      plan.push_back('{8 + k, KIND_TRAILING, 1'b0, start + (window == 1 ? 0 : slot % window)});
      slot += window > 2 ? 5 : 1;
    end
    for (int k = 0; k < short_count + full_count; k++) begin
      plan.push_back('{16 + k, KIND_PAIRED, k >= short_count, start + (window == 1 ? 0 : slot % window)});
      slot += window > 2 ? 5 : 1;
    end
  endfunction

  // pulses for a plan: PAIRED short 0.3 tick wide, full 4 ticks longer than 2^P
  function automatic bit pack_place_plan(ref pack_plan_hit_t plan[$], input int tot_bits);
    bit placed;
    real width;
    placed = 1'b1;
    foreach (plan[h]) begin
      case (plan[h].kind)
        KIND_LEADING: placed &= u_macro.add_pulse(plan[h].channel, real'(plan[h].tick) + 0.5,
                                                  real'(plan[h].tick) + 3.5);
        KIND_TRAILING: placed &= u_macro.add_pulse(plan[h].channel, real'(plan[h].tick) - 2.5,
                                                   real'(plan[h].tick) + 0.5);
        default: begin
          width = plan[h].full ? real'(((1 << tot_bits) >> FINE_W) + 4) : 0.3;
          placed &= u_macro.add_pulse(plan[h].channel, real'(plan[h].tick) + 0.3,
                                      real'(plan[h].tick) + 0.3 + width);
        end
      endcase
    end
    return placed;
  endfunction

  function automatic int pack_plan_bits(ref pack_plan_hit_t plan[$], input int count,
                                        input int window, input int tot_bits);
    int bits;
    bits = 0;
    for (int h = 0; h < count && h < plan.size(); h++)
      bits += pack_record_bits(plan[h].kind, plan[h].full, window, tot_bits);
    return bits;
  endfunction

  // one spill: settings, hits in one window, one trigger, then the event against the plan
  task automatic pack_boundary_case(int latency, int window, int tot_bits, int leading,
                                    int trailing, int short_count, int full_count, int remainder);
    pack_plan_hit_t plan[$];
    event_num_t number;
    longint start;
    string label;
    int bits;
    int words;
    int index;
    int shapes[PackShapes];
    bit on_time;
    bit ok;
    u_apb.write_ok(ADDR_WINDOW, apb_data_t'(window));
    u_apb.write_ok(ADDR_PACK_TOT_BITS, apb_data_t'(tot_bits));
    begin_spill();
    start = walk_start_from(u_macro.period + 40, latency);
    pack_plan_case(window, leading, trailing, short_count, full_count, start, plan);
    bits = pack_plan_bits(plan, plan.size(), window, tot_bits);
    words = (bits + PackPayload - 1) / PackPayload;
    label = $sformatf("window %0d, P %0d, %0d LEADING, %0d TRAILING, %0d short and %0d full PAIRED",
                      window, tot_bits, leading, trailing, short_count, full_count);
    check(bits % PackPayload == remainder,
          $sformatf("%s: plan of %0d bits, %0d past a word boundary", label, bits, bits % PackPayload));
    check(pack_place_plan(plan, tot_bits), $sformatf("%s: pulses placed", label));
    walk_message_at(start + latency, 0, number, on_time);
    check(on_time, $sformatf("%s: trigger %0d on its planned edge", label, number));
    pack_wait_event(number, 20.0, index);
    if (index < 0) return;

    foreach (shapes[s]) shapes[s] = 0;
    foreach (plan[h]) shapes[pack_shape(plan[h].kind, plan[h].full)]++;
    ok = pack_events[index].packed_hits && pack_events[index].tot_bits == tot_bits &&
        pack_events[index].window == window && !pack_events[index].faulty &&
        pack_events[index].records == plan.size() && pack_events[index].stream_bits == bits &&
        pack_events[index].packed_words == words && pack_events[index].words == words + 3;
    foreach (shapes[s]) ok &= pack_events[index].shapes[s] == shapes[s];
    check(ok, $sformatf("%s: %0d records in %0d bits and %0d packed words, seen %0d records in %0d bits and %0d words",
                        label, plan.size(), bits, words, pack_events[index].records,
                        pack_events[index].stream_bits, pack_events[index].packed_words));
  endtask

  task automatic run_pack_boundary();
    bring_up(PackBoundaryLatency, 1);
    set_channels(0, 6, 1, MODE_LEADING, 2, 0);
    set_channels(8, 3, 1, MODE_TRAILING, 2, 0);
    set_channels(GROUP_CHANNELS, 12, 1, MODE_PAIRED, 2, 0);
    pack_set(1, 9);
    start_run();
    pack_start_collect();
    wait_ns(1000.0);

    // window 1 (W 9): LEADING 19 bits, PAIRED 30 short at P 9, 31 at P 10, 40 full
    pack_boundary_case(PackBoundaryLatency, 1, 9, 0, 0, 2, 0, 0);
    pack_boundary_case(PackBoundaryLatency, 1, 9, 1, 0, 0, 1, 59);
    pack_boundary_case(PackBoundaryLatency, 1, 8, 0, 0, 0, 3, 0);
    pack_boundary_case(PackBoundaryLatency, 1, 10, 1, 0, 2, 1, 1);

    // window 2 (W 10): LEADING and TRAILING 20 bits, PAIRED 39 short at P 17, 41 full
    pack_boundary_case(PackBoundaryLatency, 2, 12, 2, 1, 0, 0, 0);
    pack_boundary_case(PackBoundaryLatency, 2, 12, 4, 2, 0, 0, 0);
    pack_boundary_case(PackBoundaryLatency, 2, 12, 1, 0, 0, 1, 1);
    pack_boundary_case(PackBoundaryLatency, 2, 17, 0, 1, 1, 0, 59);

    // window 62 (W 15): LEADING 25 bits, PAIRED 35 short at P 8, 44 at P 17, 46 full
    pack_boundary_case(PackBoundaryLatency, 62, 8, 1, 0, 1, 0, 0);
    pack_boundary_case(PackBoundaryLatency, 62, 8, 1, 1, 2, 0, 0);
    pack_boundary_case(PackBoundaryLatency, 62, 8, 2, 1, 0, 1, 1);
    pack_boundary_case(PackBoundaryLatency, 62, 17, 2, 1, 1, 0, 59);

    drain(20.0);
    pack_collecting = 1'b0;
    pack_report("boundary", 12, 5'b10111);
    check(u_checker.pack_records(rbt_ref_model_pkg::PACK_SHAPE_WORD_END) > 0 &&
          u_checker.pack_records(rbt_ref_model_pkg::PACK_SHAPE_CROSSING) > 0,
          $sformatf("the model saw %0d records end on a word boundary and %0d cross one",
                    u_checker.pack_records(rbt_ref_model_pkg::PACK_SHAPE_WORD_END),
                    u_checker.pack_records(rbt_ref_model_pkg::PACK_SHAPE_CROSSING)));
  endtask

  //--------------------------------------------------------------------------------------
  // Hit limit truncation packed
  //--------------------------------------------------------------------------------------

  task automatic run_pack_hit_limit();
    int limits[$] = '{0, 1, 2, 7, 23, PackLimitHits, 2047};
    pack_plan_hit_t plan[$];
    pack_plan_hit_t order[$];
    pack_seen_record_t record;
    event_num_t number;
    longint start;
    apb_data_t value;
    string label;
    int index;
    int kept;
    int bits;
    int wrong;
    int truncated;
    int slot;
    bit on_time;
    bit ok;

    // LEADING in group 0, PAIRED short and full in group 1, TRAILING in group 2
    bring_up(PackLimitLatency, PackLimitWindow);
    set_channels(0, 8, 1, MODE_LEADING, 2, 0);
    set_channels(GROUP_CHANNELS, 8, 1, MODE_PAIRED, 2, 0);
    set_channels(2 * GROUP_CHANNELS, 8, 1, MODE_TRAILING, 2, 0);
    pack_set(1, PackLimitTotBits);
    start_run();
    pack_start_collect();
    wait_ns(1000.0);
    truncated = 0;
    foreach (limits[l]) begin
      u_apb.write_ok(ADDR_HIT_LIMIT, apb_data_t'(limits[l]));
      begin_spill();
      label = $sformatf("hit limit %0d", limits[l]);

      // 24 hits whose times run against the channel order
      start = walk_start_from(u_macro.period + 40, PackLimitLatency);
      plan.delete();
      for (int k = 0; k < PackLimitHits; k++) begin
        slot = (k * 7) % PackLimitHits;
        plan.push_back('{(k / 8) * GROUP_CHANNELS + k % 8,
                         k < 8 ? KIND_LEADING : (k < 16 ? KIND_PAIRED : KIND_TRAILING),
                         k >= 8 && k < 16 && k % 2 == 1, start + 10 + 11 * slot});
      end
      check(pack_place_plan(plan, PackLimitTotBits), $sformatf("%s: pulses placed", label));
      walk_message_at(start + PackLimitLatency, 0, number, on_time);
      check(on_time, $sformatf("%s: trigger %0d on its planned edge", label, number));
      pack_wait_event(number, 20.0, index);
      if (index < 0) continue;

      // the kept hits are the first in group then time order
      order = plan;
      order.sort() with (item.channel / GROUP_CHANNELS * 65536 + int'(item.tick - start));
      kept = limits[l] < PackLimitHits ? limits[l] : PackLimitHits;
      bits = pack_plan_bits(order, kept, PackLimitWindow, PackLimitTotBits);
      wrong = 0;
      for (int r = 0; r < pack_events[index].records && r < kept; r++) begin
        record = pack_records[pack_events[index].first_record + r];
        if (record.channel != order[r].channel || record.kind != order[r].kind ||
            (record.relative >> FINE_W) != order[r].tick - start || record.full != order[r].full)
          wrong++;
      end
      ok = pack_events[index].packed_hits && !pack_events[index].faulty &&
          pack_events[index].records == kept && pack_events[index].stream_bits == bits &&
          pack_events[index].packed_words == (bits + PackPayload - 1) / PackPayload &&
          pack_events[index].data_flags[0] == (PackLimitHits > limits[l]);
      truncated += pack_events[index].data_flags[0];
      check(ok && wrong == 0,
            $sformatf("%s: %0d records of %0d bits in %0d packed words, truncated %0d (%0d out of order)",
                      label, pack_events[index].records, pack_events[index].stream_bits,
                      pack_events[index].packed_words, pack_events[index].data_flags[0], wrong));
    end
    drain(20.0);
    pack_collecting = 1'b0;
    read_counter(CNT_TRUNCATED, value);
    check(value == apb_data_t'(truncated) && truncated == 5,
          $sformatf("TRUNCATED %0d, %0d events flagged, 5 expected", value, truncated));
    pack_report("hit limit", limits.size(), 5'b10111);
  endtask

  //--------------------------------------------------------------------------------------
  // Walk-corrected hits packed
  //--------------------------------------------------------------------------------------

  task automatic run_pack_walk();
    ref_walk_table_t entries;
    pack_seen_record_t record;
    int events;
    int marked;
    int unmarked;
    int marked_other;
    if (!$value$plusargs("events=%d", events)) events = 100;

    // walk on in groups 0 and 1, PAIRED without walk in group 2, LEADING in group 3
    bring_up(PackWalkLatency, PackWalkWindow);
    walk_channels(0, PackWalkChannels, 1);
    walk_channels(PackWalkChannels, GROUP_CHANNELS, 0);
    set_channels(PackWalkChannels + GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_LEADING, 2, 0);
    walk_set_shift(WalkShift);
    entries = rbt_ref_walk::build_table(u_macro.walk_pulse, WalkShift);
    walk_load_range(0, PackWalkChannels, entries);
    walk_request_swap(8'h03);
    pack_set(1, PackWalkTotBits);
    start_run();
    walk_wait_swaps(8'h03, 20.0);
    walk_expect_status("after the swap", '0, '0, 8'h03, 8'h03);
    pack_expect_active(1, PackWalkTotBits);

    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 4 * GROUP_CHANNELS, 2.0);
    pack_start_collect();
    wait_ns(2000.0);
    pack_triggers(0.5, events);
    pack_stop(0, 4 * GROUP_CHANNELS, 40.0);

    // marks on the walk channels' PAIRED records only
    marked = 0;
    unmarked = 0;
    marked_other = 0;
    foreach (pack_records[r]) begin
      record = pack_records[r];
      if (record.channel < PackWalkChannels && record.kind == KIND_PAIRED) begin
        if (record.walk) marked++;
        else unmarked++;
      end else begin
        marked_other += record.walk;
      end
    end
    pack_report("walk", events, 5'b10101);
    check(marked > 10 * events && unmarked == 0 && marked_other == 0,
          $sformatf("walk marks: %0d marked and %0d unmarked PAIRED records of walk channels, %0d marked elsewhere",
                    marked, unmarked, marked_other));
    check(u_checker.walk_marked_hits() >= longint'(marked),
          $sformatf("the model compared %0d marked hits", u_checker.walk_marked_hits()));
    check(u_checker.hits_lost() == 0 && u_checker.hits_duplicated() == 0,
          $sformatf("the model finds no hit lost or duplicated (%0d, %0d)", u_checker.hits_lost(),
                    u_checker.hits_duplicated()));
  endtask

  //--------------------------------------------------------------------------------------
  // Random backpressure from the sink at a high rate
  //--------------------------------------------------------------------------------------

  task automatic run_pack_backpressure();
    apb_data_t value;
    int events;
    if (!$value$plusargs("events=%d", events)) events = 2000;

    // PAIRED, LEADING and TRAILING groups at 3 MHz, long pulses for orphans
    bring_up(PackPressureLatency, PackPressureWindow, 2047, 60);
    set_channels(0, 2 * GROUP_CHANNELS, 1, MODE_PAIRED, 2, 0);
    set_channels(2 * GROUP_CHANNELS, 2 * GROUP_CHANNELS, 1, MODE_LEADING, 2, 0);
    set_channels(4 * GROUP_CHANNELS, GROUP_CHANNELS, 1, MODE_TRAILING, 2, 0);
    pack_set(1, PackPressureTotBits);
    start_run();
    u_macro.width_min_ns = 1.0;
    u_macro.width_max_ns = 30.0;
    u_macro.long_width_ns = 150.0;
    u_macro.long_width_ppm = 20_000;
    u_macro.set_rate(0, PackPressureChannels, 3.0);
    u_sink.ready_percent = 50;
    u_sink.stall_ppm = 1000;
    u_sink.stall_max_cycles = 2000;
    pack_start_collect();
    wait_ns(4000.0);
    pack_triggers(2.5, events);
    pack_stop(0, PackPressureChannels, 200.0);

    pack_report("backpressure", events, 5'b11111);
    check(pack_stall_cycles > longint'(events) * 10,
          $sformatf("%0d cycles with a word held by the sink", pack_stall_cycles));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == u_sink.lost_events,
          $sformatf("LOST_TRIGGERS %0d matches %0d lost events", value, u_sink.lost_events));
    $display("  %0d lost, %0d expired events under backpressure", u_sink.lost_events,
             u_sink.expired_events);
  endtask

  task automatic dispatch_pack(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pack_rated": run_pack_rated();
      "pack_windows": run_pack_windows();
      "pack_tot_bits": run_pack_tot_bits();
      "pack_boundary": run_pack_boundary();
      "pack_hit_limit": run_pack_hit_limit();
      "pack_walk": run_pack_walk();
      "pack_backpressure": run_pack_backpressure();
      default: found = 1'b0;
    endcase
  endtask
