// Packed hit format review scenarios

  localparam int PackReviewStreamLength = 128;
  localparam int PackReviewLatency = 400;
  localparam int PackReviewWindow = 62;
  localparam int PackReviewSwitchWindow = 100;
  localparam int PackReviewRatedLatency = 7963;
  localparam int PackReviewPaired = 48;
  localparam int PackReviewLeading = 16;
  localparam int PackReviewTrailing = 16;
  localparam int PackReviewChannels = PackReviewPaired + PackReviewLeading + PackReviewTrailing;
  localparam int PackReviewShowFaults = 20;

  //--------------------------------------------------------------------------------------
  // Output monitor with its own decode of packed events
  //--------------------------------------------------------------------------------------

  typedef struct {
    int channel;
    int kind;
    bit walk;
    int rel_coarse;
    int fine;
    int tot;
  } pack_review_hit_t;

  typedef struct {
    int          epoch;
    bit          frame;
    int unsigned event_type;
    int unsigned number;
    int unsigned spill;
    int          window;
    logic [7:0]  request_flags;
    bit          packing;
    int          tot_bits;
    longint      spill_time;
    logic [7:0]  data_flags;
    logic [7:0]  loss_mask;
    int          words;
    int          hit_words;
    int          packed_words;
    int          word_count;
    int          first_hit;
    int          hit_count;
    int          faults;
    realtime     first_word;
  } pack_review_event_t;

  bit                 pack_review_on = 1'b0;
  bit                 pack_review_in_event = 1'b0;
  bit                 pack_review_in_reset = 1'b0;
  int                 pack_review_epoch = 0;
  pack_review_event_t pack_review_events[$];
  pack_review_hit_t   pack_review_hits[$];
  pack_review_event_t pack_review_current;
  bit                 pack_review_bits[$];
  longint             pack_review_faults = 0;
  longint             pack_review_cut = 0;
  longint             pack_review_cut_packed = 0;
  longint             pack_review_stray = 0;

  // settings of each spill, by epoch (core resets seen) and spill number
  bit                 pack_review_shadow_enable = 1'b0;
  int                 pack_review_shadow_tot = 12;
  int                 pack_review_expected[longint];
  realtime            pack_review_bos_time[longint];

  // tallies of the last settings check, by epoch and spill
  int                 pack_review_tally_events[longint];
  int                 pack_review_tally_hits[longint];
  int                 pack_review_tally_late[longint];
  int                 pack_review_tally_late_words[longint];

  function automatic void pack_review_fault(string text);
    pack_review_current.faults++;
    pack_review_faults++;
    if (pack_review_faults <= PackReviewShowFaults)
      $display("[%0.0f ns] decode fault, event %0d: %s", $realtime / 1000.0,
               pack_review_current.number, text);
  endfunction

  // give the time field width of a record for a window length
  function automatic int pack_review_time_bits(int window);
    int b;
    b = 0;
    while (window - 1 >= (1 << b)) b++;
    return 9 + b;
  endfunction

  function automatic int pack_review_field(int position, int width);
    int value;
    value = 0;
    for (int i = 0; i < width; i++) value |= int'(pack_review_bits[position+i]) << i;
    return value;
  endfunction

  // Decode the joined payload of a packed event into hits
  function automatic void pack_review_decode();
    pack_review_hit_t hit;
    int width;
    int size;
    int position;
    int length;
    int field;
    int stamp;
    width = pack_review_time_bits(pack_review_current.window);
    size = pack_review_bits.size();
    position = 0;
    while (position < size && pack_review_bits[position]) begin
      length = 10 + width;
      if (position + length > size) begin
        pack_review_fault($sformatf("record at bit %0d cut by the end of the stream", position));
        break;
      end
      hit = '{default: 0};
      hit.channel = pack_review_field(position + 1, CHANNEL_W);
      hit.kind = pack_review_field(position + 8, 2);
      stamp = pack_review_field(position + 10, width);
      hit.rel_coarse = stamp >> FINE_W;
      hit.fine = stamp % 512;
      if (hit.kind == KIND_PAIRED) begin
        length = 12 + width;
        if (position + length <= size) begin
          hit.walk = pack_review_bits[position+10+width];
          field = pack_review_bits[position+11+width] ? TOT_W : pack_review_current.tot_bits;
          length += field;
        end
        if (position + length > size) begin
          pack_review_fault($sformatf("paired record at bit %0d cut by the end of the stream",
                                      position));
          break;
        end
        hit.tot = pack_review_field(position + 12 + width, field);
        if (field == TOT_W && hit.tot < (1 << pack_review_current.tot_bits))
          pack_review_fault($sformatf("ToT %0d sent in full, below 2^%0d", hit.tot,
                                      pack_review_current.tot_bits));
      end
      if (hit.rel_coarse >= pack_review_current.window)
        pack_review_fault($sformatf("time %0d ticks in a %0d-tick window", hit.rel_coarse,
                                    pack_review_current.window));
      pack_review_hits.push_back(hit);
      pack_review_current.hit_count++;
      position += length;
    end

    // check the padding and the word count
    for (int i = position; i < size; i++) begin
      if (pack_review_bits[i]) begin
        pack_review_fault($sformatf("bit %0d set after the last record ended at bit %0d", i,
                                    position));
        break;
      end
    end
    if (size / PACK_PAYLOAD_W != (position + PACK_PAYLOAD_W - 1) / PACK_PAYLOAD_W)
      pack_review_fault($sformatf("%0d packed words for %0d record bits", size / PACK_PAYLOAD_W,
                                  position));
  endfunction

  // Take one word of the output port
  function automatic void pack_review_word(logic [63:0] word);
    if (word[63:60] != TAG_HEADER0 && !pack_review_in_event) begin
      pack_review_stray++;
      pack_review_fault($sformatf("word 0x%016h outside an event", word));
      return;
    end
    pack_review_current.words++;
    case (word[63:60])
      TAG_HEADER0: begin
        if (pack_review_in_event) pack_review_fault("header word 0 before the trailer");
        pack_review_current = '{default: 0};
        pack_review_current.epoch = pack_review_epoch;
        pack_review_current.frame = word[59];
        pack_review_current.event_type = word[58:54];
        pack_review_current.number = word[53:30];
        pack_review_current.spill = word[29:14];
        pack_review_current.window = int'(word[10:0]);
        pack_review_current.first_word = $realtime;
        pack_review_current.first_hit = pack_review_hits.size();
        pack_review_current.words = 1;
        pack_review_bits.delete();
        pack_review_in_event = 1'b1;
      end
      TAG_HEADER1: begin
        pack_review_current.request_flags = word[59:52];
        pack_review_current.packing = word[51];
        pack_review_current.tot_bits = int'(word[50:46]);
        pack_review_current.spill_time = longint'(word[31:0]);
        if (!word[51] && word[50:46] != 0)
          pack_review_fault($sformatf("ToT bits %0d in an unpacked event", word[50:46]));
        if (word[51] && (word[50:46] < PACK_TOT_MIN || word[50:46] > PACK_TOT_MAX))
          pack_review_fault($sformatf("ToT bits %0d out of range", word[50:46]));
      end
      TAG_HIT: begin
        pack_review_current.hit_words++;
        if (pack_review_current.packing) pack_review_fault("hit word in a packed event");
        pack_review_hits.push_back('{channel: int'(word[59:53]), kind: int'(word[52:51]),
                                    walk: word[50], rel_coarse: int'(word[38:28]),
                                    fine: int'(word[27:19]), tot: int'(word[18:0])});
        pack_review_current.hit_count++;
      end
      TAG_PACKED: begin
        pack_review_current.packed_words++;
        if (!pack_review_current.packing) pack_review_fault("packed word in an unpacked event");
        for (int i = 0; i < PACK_PAYLOAD_W; i++) pack_review_bits.push_back(word[i]);
      end
      TAG_TRAILER: begin
        pack_review_current.data_flags = word[39:32];
        pack_review_current.loss_mask = word[47:40];
        pack_review_current.word_count = int'(word[59:48]);
        if (pack_review_current.packing) pack_review_decode();
        if (pack_review_current.word_count != pack_review_current.words)
          pack_review_fault($sformatf("word count %0d for %0d words",
                                      pack_review_current.word_count, pack_review_current.words));
        pack_review_events.push_back(pack_review_current);
        pack_review_in_event = 1'b0;
      end
      default: pack_review_fault($sformatf("word with tag 0x%h", word[63:60]));
    endcase
  endfunction

  // Watch the port from a forked thread, because an always block would reseed the random
  // streams of the other scenarios
  task automatic pack_review_monitor();
    while (pack_review_on) begin
      @(posedge clk_core_i);
      if (rst_core_ni !== 1'b1) begin
        if (!pack_review_in_reset) begin
          pack_review_epoch++;
          if (pack_review_in_event) begin
            pack_review_cut++;
            if (pack_review_current.packing && pack_review_current.packed_words > 0)
              pack_review_cut_packed++;
            $display("[%0.0f ns] event %0d cut by the core reset after %0d words (%0d packed)",
                     $realtime / 1000.0, pack_review_current.number, pack_review_current.words,
                     pack_review_current.packed_words);
          end
        end
        pack_review_in_reset = 1'b1;
        pack_review_in_event = 1'b0;
        continue;
      end
      pack_review_in_reset = 1'b0;
      if (m_axis_tvalid_o === 1'b1 && m_axis_tready_i === 1'b1) pack_review_word(m_axis_tdata_o);
    end
  endtask

  task automatic pack_review_start();
    pack_review_on = 1'b1;
    fork
      pack_review_monitor();
    join_none
  endtask

  //--------------------------------------------------------------------------------------
  // Settings and spills
  //--------------------------------------------------------------------------------------

  function automatic longint pack_review_key(int epoch, int spill);
    return longint'(epoch) * 65536 + longint'(spill);
  endfunction

  function automatic string pack_review_name(int code);
    return code < 0 ? "unpacked" : $sformatf("packed, ToT bits %0d", code);
  endfunction

  // write PACK and PACK_TOT_BITS into the shadow configuration
  task automatic pack_review_config(bit enable, int tot_bits);
    u_apb.write_ok(ADDR_PACK, apb_data_t'(enable));
    u_apb.write_ok(ADDR_PACK_TOT_BITS, apb_data_t'(tot_bits));
    pack_review_shadow_enable = enable;
    pack_review_shadow_tot = tot_bits;
  endtask

  function automatic void pack_review_expect(int spill, bit enable, int tot_bits);
    pack_review_expected[pack_review_key(pack_review_epoch, spill)] = enable ? tot_bits : -1;
  endfunction

  // note the settings and trigger time of the begin-of-spill just taken
  task automatic pack_review_note_spill();
    longint key;
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    key = pack_review_key(pack_review_epoch, int'(u_timing.spill));
    pack_review_expect(int'(u_timing.spill), pack_review_shadow_enable, pack_review_shadow_tot);
    pack_review_bos_time[key] = u_timing.bos_sampled;
    $display("[%0.0f ns] spill %0d opened, %s", $realtime / 1000.0, u_timing.spill,
             pack_review_name(pack_review_expected[key]));
  endtask

  task automatic pack_review_spill();
    u_timing.begin_spill();
    pack_review_note_spill();
  endtask

  function automatic bit pack_review_unreadable(int e);
    return pack_review_events[e].request_flags[0] && pack_review_events[e].data_flags[3];
  endfunction

  // Check the header bits of every event from 'first' on against its spill's settings, or
  // against the event before it for an unreadable request, and tally each spill
  task automatic pack_review_check_settings(int first, output int wrong, output int unknown);
    longint key;
    longint next_key;
    int code;
    int seen;
    wrong = 0;
    unknown = 0;
    pack_review_tally_events.delete();
    pack_review_tally_hits.delete();
    pack_review_tally_late.delete();
    pack_review_tally_late_words.delete();
    for (int e = first; e < pack_review_events.size(); e++) begin
      if (pack_review_unreadable(e)) begin
        if (e == 0 || pack_review_events[e-1].epoch != pack_review_events[e].epoch) continue;
        if (pack_review_events[e].packing != pack_review_events[e-1].packing ||
            pack_review_events[e].tot_bits != pack_review_events[e-1].tot_bits) begin
          wrong++;
          $display("unreadable event %0d: packed %0d ToT bits %0d, event %0d before it %0d and %0d",
                   pack_review_events[e].number, pack_review_events[e].packing,
                   pack_review_events[e].tot_bits, pack_review_events[e-1].number,
                   pack_review_events[e-1].packing, pack_review_events[e-1].tot_bits);
        end
        continue;
      end
      key = pack_review_key(pack_review_events[e].epoch, int'(pack_review_events[e].spill));
      if (!pack_review_expected.exists(key)) begin
        unknown++;
        $display("event %0d of spill %0d: no settings noted for its spill",
                 pack_review_events[e].number, pack_review_events[e].spill);
        continue;
      end
      code = pack_review_expected[key];
      seen = pack_review_events[e].packing ? pack_review_events[e].tot_bits : -1;
      if (seen != code ||
          (!pack_review_events[e].packing && pack_review_events[e].tot_bits != 0)) begin
        wrong++;
        if (wrong <= PackReviewShowFaults)
          $display("%s %0d of spill %0d: %s, its spill %s",
                   pack_review_events[e].frame ? "frame" : "event", pack_review_events[e].number,
                   pack_review_events[e].spill, pack_review_name(seen), pack_review_name(code));
      end

      // tally the spill, and what of it left after the next spill began
      if (!pack_review_tally_events.exists(key)) begin
        pack_review_tally_events[key] = 0;
        pack_review_tally_hits[key] = 0;
        pack_review_tally_late[key] = 0;
        pack_review_tally_late_words[key] = 0;
      end
      pack_review_tally_events[key]++;
      if (pack_review_events[e].hit_count > 0) pack_review_tally_hits[key]++;
      next_key = pack_review_key(pack_review_events[e].epoch,
                                 int'(spill_num_t'(pack_review_events[e].spill + 1)));
      if (pack_review_bos_time.exists(next_key) &&
          pack_review_events[e].first_word > pack_review_bos_time[next_key]) begin
        pack_review_tally_late[key]++;
        pack_review_tally_late_words[key] += pack_review_events[e].words;
      end
    end
  endtask

  // Check a change of settings at a begin-of-spill: events of both spills seen, with hits,
  // and several of the older spill sent after the newer began. More words of them than the
  // readout FIFO holds means that some were built after the change.
  task automatic pack_review_check_switch(int spill, string label, int late_min);
    longint old_key;
    longint new_key;
    int old_events;
    int new_events;
    int old_hits;
    int new_hits;
    int late;
    int late_words;
    old_key = pack_review_key(pack_review_epoch, spill);
    new_key = pack_review_key(pack_review_epoch, int'(spill_num_t'(spill + 1)));
    old_events = pack_review_tally_events.exists(old_key) ? pack_review_tally_events[old_key] : 0;
    new_events = pack_review_tally_events.exists(new_key) ? pack_review_tally_events[new_key] : 0;
    old_hits = pack_review_tally_hits.exists(old_key) ? pack_review_tally_hits[old_key] : 0;
    new_hits = pack_review_tally_hits.exists(new_key) ? pack_review_tally_hits[new_key] : 0;
    late = pack_review_tally_late.exists(old_key) ? pack_review_tally_late[old_key] : 0;
    late_words = late > 0 ? pack_review_tally_late_words[old_key] : 0;
    $display("%s: spill %0d %s, %0d events (%0d with hits, %0d of %0d words sent after the next began), spill %0d %s, %0d events (%0d with hits)",
             label, spill, pack_review_name(pack_review_expected[old_key]), old_events, old_hits,
             late, late_words, spill_num_t'(spill + 1), pack_review_name(pack_review_expected[new_key]),
             new_events, new_hits);
    check(old_hits > 0 && new_hits > 0 && late >= late_min && late_words > READOUT_FIFO_DEPTH,
          $sformatf("%s: events with hits under both settings, %0d of the older spill pending at the change (at least %0d) with %0d words, more than the readout FIFO holds",
                    label, late, late_min, late_words));
  endtask

  // count the monitor's events since 'first' that carry packed words
  function automatic int pack_review_packed_with_words(int first);
    int count;
    count = 0;
    for (int e = first; e < pack_review_events.size(); e++) begin
      if (pack_review_events[e].packing && pack_review_events[e].packed_words > 0) count++;
    end
    return count;
  endfunction

  // run the checks every scenario ends with: own decode, settings and the model's tallies
  task automatic pack_review_finish(int packed_min);
    longint packed_events;
    longint sent;
    longint unpacked;
    int wrong;
    int unknown;
    int with_words;
    packed_events = 0;
    sent = 0;
    unpacked = 0;
    foreach (pack_review_events[e]) begin
      if (!pack_review_events[e].packing) continue;
      packed_events++;
      sent += pack_review_events[e].words;
      unpacked += pack_review_events[e].hit_count + 3;
    end
    with_words = pack_review_packed_with_words(0);
    pack_review_check_settings(0, wrong, unknown);
    $display("monitor: %0d events, %0d packed (%0d with packed words), words sent %0d, unpacked %0d, decode faults %0d, events cut %0d (%0d packed)",
             pack_review_events.size(), packed_events, with_words, sent, unpacked,
             pack_review_faults, pack_review_cut, pack_review_cut_packed);
    $display("model: packed events %0d, words sent %0d, unpacked %0d, failures %0d",
             u_checker.pack_events(), u_checker.pack_words_sent(),
             u_checker.pack_words_unpacked(), u_checker.pack_failures());
    check(pack_review_faults == 0,
          $sformatf("every event decoded by the monitor (%0d faults)", pack_review_faults));
    check(wrong == 0 && unknown == 0,
          $sformatf("header bits of every event follow its own request (%0d wrong, %0d of no noted spill)",
                    wrong, unknown));
    check(with_words >= packed_min,
          $sformatf("%0d packed events carry packed words (at least %0d)", with_words, packed_min));
    check(u_checker.pack_failures() == 0,
          $sformatf("model decoded every packed event (%0d failures)", u_checker.pack_failures()));
    check(longint'(u_checker.pack_events()) == packed_events &&
          longint'(u_checker.pack_words_sent()) == sent &&
          longint'(u_checker.pack_words_unpacked()) == unpacked,
          "model and monitor agree on packed events and their words");
  endtask

  // channels in all three kinds, with pulses that cross the short ToT field at every setting
  task automatic pack_review_traffic(real mhz);
    set_channels(0, PackReviewPaired, 1, MODE_PAIRED, 2, 0);
    set_channels(PackReviewPaired, PackReviewLeading, 1, MODE_LEADING, 2, 0);
    set_channels(PackReviewPaired + PackReviewLeading, PackReviewTrailing, 1, MODE_TRAILING, 2, 0);
    u_macro.width_min_ns = 3.0;
    u_macro.width_max_ns = 20.0;
    u_macro.long_width_ns = 300.0;
    u_macro.long_width_ppm = 30_000;
    u_macro.set_rate(0, PackReviewChannels, mhz);
  endtask

  //--------------------------------------------------------------------------------------
  // Streaming at rated load, packed, with short frames
  //--------------------------------------------------------------------------------------

  // check tiling and hit count on the monitor's frames, as check_frames does on the sink's
  task automatic pack_review_check_frames(input int first_event, output int frames,
                                          output int flagged, output int gaps,
                                          output longint lost, output longint duplicated);
    int entry;
    int spill_now;
    int expected_number;
    longint expected_start;
    longint start;
    longint low[$];
    longint high[$];
    longint key;
    int seen[longint];
    bit rises[longint];
    pack_review_event_t frame;
    frames = 0;
    flagged = 0;
    gaps = 0;
    lost = 0;
    duplicated = 0;
    entry = -1;
    spill_now = -1;
    expected_number = 0;
    expected_start = -1;

    for (int e = first_event; e < pack_review_events.size(); e++) begin
      frame = pack_review_events[e];
      if (!frame.frame) continue;
      frames++;

      // start a new spill at its begin-of-spill with frame 0
      if (int'(frame.spill) != spill_now) begin
        gaps += close_segment(entry, expected_start);
        spill_now = frame.spill;
        entry = spill_entry(MSG_BOS, spill_num_t'(frame.spill), frame.first_word);
        if (entry < 0) begin
          $display("frame %0d of spill %0d: no begin-of-spill taken", frame.number, spill_now);
          gaps++;
          expected_start = -1;
        end else begin
          expected_start = period_at(u_timing.spill_log[entry].sampled);
        end
        expected_number = 0;
      end
      if (entry < 0) continue;
      if (int'(frame.number) != expected_number) begin
        $display("spill %0d: frame %0d where %0d was due", spill_now, frame.number,
                 expected_number);
        gaps++;
      end
      expected_number = int'(frame.number) + 1;
      if (frame.request_flags[0] || frame.request_flags[2]) begin
        flagged++;
        expected_start = -1;
        continue;
      end
      start = period_at(u_timing.spill_log[entry].sampled) + frame.spill_time;
      if (expected_start >= 0 && start != expected_start) begin
        $display("spill %0d frame %0d: starts at period %0d, the frame before ended at %0d",
                 spill_now, frame.number, start, expected_start);
        gaps++;
      end
      expected_start = start + longint'(frame.window);
      if (frame.data_flags != '0 || frame.loss_mask != '0) begin
        flagged++;
        continue;
      end

      // count each hit once, by channel and absolute period
      low.push_back(start);
      high.push_back(expected_start);
      for (int h = 0; h < frame.hit_count; h++) begin
        key = (longint'(pack_review_hits[frame.first_hit+h].channel) << 40) + start +
            longint'(pack_review_hits[frame.first_hit+h].rel_coarse);
        if (seen.exists(key)) begin
          seen[key]++;
          duplicated++;
        end else begin
          seen[key] = 1;
        end
      end
    end
    gaps += close_segment(entry, expected_start);

    // look for every delivered rise inside the counted frames, and nothing else
    foreach (low[i]) begin
      for (int r = first_rise(low[i]);
           r < u_macro.rise_log.size() && u_macro.rise_log[r].period < high[i]; r++) begin
        key = (longint'(u_macro.rise_log[r].channel) << 40) + u_macro.rise_log[r].period;
        rises[key] = 1'b1;
        if (!seen.exists(key)) begin
          lost++;
          if (debug_hits) $display("hit channel %0d period %0d in no frame",
                                   u_macro.rise_log[r].channel, u_macro.rise_log[r].period);
        end
      end
    end
    foreach (seen[k]) begin
      if (!rises.exists(k)) duplicated++;
    end
  endtask

  // average the words per frame as sent and as hit words would take them
  function automatic void pack_review_frame_words(int first, int last, output int frames,
                                                  output real sent, output real unpacked,
                                                  output int short_frames);
    longint sent_total;
    longint unpacked_total;
    frames = 0;
    short_frames = 0;
    sent_total = 0;
    unpacked_total = 0;
    for (int e = first; e < last; e++) begin
      if (!pack_review_events[e].frame) continue;
      frames++;
      short_frames += pack_review_events[e].request_flags[5];
      sent_total += pack_review_events[e].words;
      unpacked_total += pack_review_events[e].hit_count + 3;
    end
    sent = frames > 0 ? real'(sent_total) / frames : 0.0;
    unpacked = frames > 0 ? real'(unpacked_total) / frames : 0.0;
  endfunction

  task automatic run_pack_review_stream();
    int frames_wanted;
    int offsets[4] = '{2, -2, 0, 4};
    int first_event;
    int last_event;
    int spills;
    int measured;
    int short_measured;
    int frames;
    int flagged;
    int gaps;
    int short_frames;
    int short_packed;
    longint lost;
    longint duplicated;
    longint words_start;
    longint cycles_start;
    longint words_run;
    longint cycles_run;
    real sent;
    real unpacked;
    real model_events;
    apb_data_t value;
    apb_data_t counters[5];
    if (!$value$plusargs("frames=%d", frames_wanted)) frames_wanted = 2000;
    bring_up(PackReviewRatedLatency, PackReviewWindow);
    set_channels(0, NUM_CHANNELS, 1, MODE_PAIRED, 2, 0);
    stream_mode(1, PackReviewStreamLength);
    pack_review_config(1, 12);
    apply();
    u_apb.read_ok(ADDR_PACK + ACTIVE_OFFSET, value);
    check(value == 1, $sformatf("active PACK %0d after APPLY", value));
    clean_traffic();
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    pack_review_start();
    wait_ns(2000.0);
    pack_review_spill();
    $display("[%0.0f ns] streaming %0d-tick frames packed, 2 MHz on every channel",
             $realtime / 1000.0, PackReviewStreamLength);

    // measure between the first and the last counted frame
    while (u_sink.frame_events < 8) wait_core(1);
    first_event = pack_review_events.size();
    words_start = u_sink.words;
    cycles_start = core_cycles;

    // send begin-of-spill at random points and near frame ends, each cutting a frame
    spills = 0;
    while (pack_review_events.size() - first_event < frames_wanted) begin
      wait_ns(3000.0 + real'($urandom_range(4000)));
      if (spills % 2 == 1) begin
        spill_message_at_end(0, offsets[(spills / 2) % 4]);
        pack_review_note_spill();
      end else begin
        pack_review_spill();
      end
      spills++;
      $display("[%0.0f ns] %0d frames", $realtime / 1000.0,
               pack_review_events.size() - first_event);
    end
    last_event = pack_review_events.size();
    words_run = u_sink.words - words_start;
    cycles_run = core_cycles - cycles_start;

    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    stream_drain(60.0);

    // report words per frame, packed and as hit words
    pack_review_frame_words(first_event, last_event, measured, sent, unpacked, short_measured);
    $display("TARGET pack stream words_per_frame_sent=%0.2f words_per_frame_unpacked=%0.2f ratio=%0.3f frames=%0d short_frames=%0d words_per_cycle=%0.3f",
             sent, unpacked, unpacked > 0.0 ? sent / unpacked : 0.0, measured, short_measured,
             real'(words_run) / real'(cycles_run));
    model_events = real'(u_checker.pack_events());
    $display("model: words per packed event sent %0.2f, unpacked %0.2f over %0.0f packed events",
             model_events > 0.0 ? real'(u_checker.pack_words_sent()) / model_events : 0.0,
             model_events > 0.0 ? real'(u_checker.pack_words_unpacked()) / model_events : 0.0,
             model_events);
    check(measured >= frames_wanted, $sformatf("%0d frames measured", measured));
    check(sent > 0.0 && sent < unpacked,
          $sformatf("packed frames take fewer words (%0.2f) than hit words would (%0.2f)", sent,
                    unpacked));

    // check that no frame or hit was lost and that short frames were packed
    read_counter(CNT_LOST_TRIGGERS, counters[0]);
    read_counter(CNT_TRUNCATED, counters[1]);
    read_counter(CNT_EXPIRED, counters[2]);
    read_counter(CNT_RING_LOSSES, counters[3]);
    read_counter(CNT_QUEUE_LOSSES, counters[4]);
    check(counters[0] == 0 && counters[1] == 0 && counters[2] == 0 && counters[3] == 0 &&
          counters[4] == 0,
          $sformatf("no frame lost, truncated or expired, no hit lost (%0d, %0d, %0d, %0d, %0d)",
                    counters[0], counters[1], counters[2], counters[3], counters[4]));
    pack_review_check_frames(0, frames, flagged, gaps, lost, duplicated);
    $display("frames %0d (%0d flagged), tiling faults %0d, hits in no frame %0d, hits repeated %0d",
             frames, flagged, gaps, lost, duplicated);
    check(frames > 0 && gaps == 0 && flagged == 0,
          $sformatf("%0d frames numbered from 0 and tiling each spill, none flagged", frames));
    check(lost == 0 && duplicated == 0,
          $sformatf("every hit in exactly one decoded frame (%0d missing, %0d repeated)", lost,
                    duplicated));
    short_frames = 0;
    short_packed = 0;
    foreach (pack_review_events[e]) begin
      if (!pack_review_events[e].request_flags[5]) continue;
      short_frames++;
      if (pack_review_events[e].packing && pack_review_events[e].packed_words > 0) short_packed++;
    end
    check(short_frames >= spills / 2 && short_packed >= spills / 4,
          $sformatf("%0d short frames after %0d begin-of-spill, %0d of them packed with hits",
                    short_frames, spills, short_packed));
    pack_review_finish(frames_wanted);
  endtask

  //--------------------------------------------------------------------------------------
  // DR-13: settings changed at a begin-of-spill with events pending under backpressure
  //--------------------------------------------------------------------------------------

  // Change the settings, and the mode when asked, at a begin-of-spill while the sink holds
  // ready low, so events or frames of the older spill wait in every queue
  task automatic pack_review_switch(bit enable, int tot_bits, int mode, string label);
    $display("[%0.0f ns] %s: output held, then begin-of-spill", $realtime / 1000.0, label);
    pack_review_config(enable, tot_bits);
    if (mode >= 0) stream_mode(mode[0], PackReviewStreamLength);
    u_sink.hold_low = 1;
    u_timing.burst(20);
    wait_ns(3000.0);
    pack_review_spill();
    u_timing.burst(4);
    wait_ns(1500.0);
    u_sink.hold_low = 0;
    $display("[%0.0f ns] %s: output released", $realtime / 1000.0, label);
    wait_ns(6000.0);
  endtask

  task automatic run_pack_review_dr13(bit streaming);
    int first_spill;
    int late_min;
    int wrong;
    int unknown;
    int changes;
    string labels[$];
    bring_up(PackReviewLatency, PackReviewSwitchWindow);
    pack_review_traffic(2.0);
    pack_review_config(1, 12);
    stream_mode(0, PackReviewStreamLength);
    apply();
    pack_review_start();
    pack_review_spill();
    first_spill = int'(u_timing.spill);
    u_timing.source(0.5, 1);
    wait_ns(4000.0);

    // change the settings with events of the older spill pending
    if (!streaming) begin
      pack_review_switch(1, 16, -1, "ToT bits 12 to 16");
      labels.push_back("ToT bits 12 to 16");
      pack_review_switch(0, 16, -1, "packing on to off");
      labels.push_back("packing on to off");
      pack_review_switch(1, 18, -1, "packing off to on");
      labels.push_back("packing off to on");
      pack_review_switch(1, 8, -1, "ToT bits 18 to 8");
      labels.push_back("ToT bits 18 to 8");
    end else begin
      pack_review_switch(0, 12, 1, "triggered packed to streaming unpacked");
      labels.push_back("triggered packed to streaming unpacked");
      pack_review_switch(1, 16, 1, "streaming unpacked to packed");
      labels.push_back("streaming unpacked to packed");
      pack_review_switch(1, 12, 1, "streaming ToT bits 16 to 12");
      labels.push_back("streaming ToT bits 16 to 12");
      pack_review_switch(0, 12, 0, "streaming packed to triggered unpacked");
      labels.push_back("streaming packed to triggered unpacked");
      pack_review_switch(1, 18, 1, "triggered unpacked to streaming packed");
      labels.push_back("triggered unpacked to streaming packed");
      pack_review_switch(1, 8, 0, "streaming packed to triggered packed");
      labels.push_back("streaming packed to triggered packed");
    end
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, PackReviewChannels, 0.0);
    stream_drain(60.0);

    // check that every event follows its own spill and each change met pending events
    pack_review_check_settings(0, wrong, unknown);
    late_min = 3;
    changes = labels.size();
    foreach (labels[k])
      pack_review_check_switch(int'(spill_num_t'(first_spill + k)), labels[k], late_min);
    check(int'(u_timing.spill) == int'(spill_num_t'(first_spill + changes)),
          $sformatf("%0d begin-of-spill after the first", changes));
    check(u_sink.lost_events == 0 && u_sink.expired_events == 0,
          $sformatf("no event lost or expired under the holds (%0d, %0d)", u_sink.lost_events,
                    u_sink.expired_events));
    if (streaming)
      check(u_sink.frame_events > 0 && u_sink.short_events >= 3,
            $sformatf("%0d frames, %0d short", u_sink.frame_events, u_sink.short_events));
    pack_review_finish(20);
  endtask

  //--------------------------------------------------------------------------------------
  // Core reset while a packed event leaves, and an APB access in its first cycle
  //--------------------------------------------------------------------------------------

  // Wait until words of a packed event are on their way, then reset the core alone with one
  // APB access and one trigger lined up for the first cycle after it, as walk_reset_alone does
  task automatic pack_review_reset_alone(real before_edge_ps, bit write, apb_addr_t address,
                                         apb_data_t data, output apb_data_t value,
                                         output bit error, output event_num_t number,
                                         output bit in_packed);
    int guard;
    guard = 0;
    forever begin
      @(negedge clk_core_i);
      if (pack_review_in_event && pack_review_current.packing &&
          pack_review_current.packed_words > 0 && m_axis_tvalid_o === 1'b1)
        break;
      guard++;
      if (guard > 200_000) break;
    end
    in_packed = pack_review_in_event && pack_review_current.packing &&
        pack_review_current.packed_words > 0;
    #(CorePeriod / 2 - before_edge_ps);
    rst_core_ni = 1'b0;
    $display("[%0.0f ns] core reset asserted %0.0f ps before a core edge, event %0d after %0d packed words, %s of 0x%03h next",
             $realtime / 1000.0, before_edge_ps, pack_review_current.number,
             pack_review_current.packed_words, write ? "write" : "read", address);
    wait_core(20);

    // hold both until the first edge at which the core domain takes transfers
    @(negedge clk_core_i);
    number = u_timing.next_number;
    u_timing.hold_until_ready = 1;
    u_timing.trigger();
    fork
      u_apb.transfer(write, address, data, 4'b1111, first_read_value, first_read_error, 1'b1);
    join_none
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = u_sink.events.size();
    wait_core(4);
    while (u_apb.busy || u_timing.hold_until_ready) wait_core(1);
    value = first_read_value;
    error = first_read_error;
  endtask

  // find the monitor's event of a trigger number in the current epoch, -1 when none
  function automatic int pack_review_event_of(event_num_t number);
    for (int e = pack_review_events.size() - 1; e >= 0; e--) begin
      if (pack_review_events[e].epoch == pack_review_epoch && !pack_review_events[e].frame &&
          pack_review_events[e].number == number)
        return e;
    end
    return -1;
  endfunction

  task automatic run_pack_review_reset_core();
    real phases[3] = '{5.0, 1300.0, 700.0};
    int tot_after[3] = '{14, 12, 17};
    apb_data_t value;
    bit error;
    bit in_packed;
    event_num_t number;
    int trigger_event;
    int mark;
    longint cut_before;
    bring_up(PackReviewLatency, 300);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    pack_review_config(1, 12);
    apply();
    pack_review_start();
    pack_review_spill();
    u_macro.set_rate(0, 32, 2.0);
    u_sink.ready_percent = 30;
    u_timing.source(0.5, 1);
    wait_ns(10_000.0);

    for (int k = 0; k < 3; k++) begin
      cut_before = pack_review_cut_packed;
      case (k)
        // read PACK in the first cycle
        0: begin
          pack_review_reset_alone(phases[k], 0, ADDR_PACK, '0, value, error, number, in_packed);
          check(!error && release_access_timed("PACK read") && value == 0,
                $sformatf("PACK reads %0d in the first cycle after core reset 1", value));
        end
        // write PACK in the first cycle, so the next begin-of-spill packs with it
        1: begin
          pack_review_reset_alone(phases[k], 1, ADDR_PACK, 32'd1, value, error, number, in_packed);
          check(!error && release_access_timed("PACK write"),
                "PACK write taken in the first cycle after core reset 2");
        end
        // read PACK_TOT_BITS in the first cycle
        default: begin
          pack_review_reset_alone(phases[k], 0, ADDR_PACK_TOT_BITS, '0, value, error, number,
                                  in_packed);
          check(!error && release_access_timed("PACK_TOT_BITS read") && value == 12,
                $sformatf("PACK_TOT_BITS reads %0d in the first cycle after core reset 3", value));
        end
      endcase
      pack_review_expect(int'(u_timing.spill), 1'b0, 12);
      pack_review_shadow_enable = k == 1;
      pack_review_shadow_tot = 12;
      check(in_packed && pack_review_cut_packed == cut_before + 1,
            $sformatf("core reset %0d cut a packed event after its first packed words", k + 1));

      // read the shadow and active values after the reset
      u_apb.read_ok(ADDR_PACK, value);
      check(value == (k == 1), $sformatf("PACK %0d after core reset %0d", value, k + 1));
      u_apb.read_ok(ADDR_PACK_TOT_BITS, value);
      check(value == 12, $sformatf("PACK_TOT_BITS %0d after core reset %0d", value, k + 1));
      u_apb.read_ok(ADDR_PACK + ACTIVE_OFFSET, value);
      check(value == 0, $sformatf("active PACK %0d after core reset %0d", value, k + 1));
      u_apb.read_ok(ADDR_PACK_TOT_BITS + ACTIVE_OFFSET, value);
      check(value == 12, $sformatf("active PACK_TOT_BITS %0d after core reset %0d", value, k + 1));
      u_apb.read_ok(ADDR_STATUS, value);
      check(value[3] == (k == 1), $sformatf("STATUS 0x%08h after core reset %0d", value, k + 1));

      // check that the trigger of the first cycle leaves unpacked, in the reset configuration
      u_timing.source(0.0, 0);
      wait_ns(14_000.0);
      trigger_event = pack_review_event_of(number);
      check(trigger_event >= 0 && !pack_review_events[trigger_event].packing &&
            pack_review_events[trigger_event].tot_bits == 0,
            $sformatf("trigger %0d of the first cycle after core reset %0d left unpacked", number,
                      k + 1));

      // program again and send packed events
      set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
      configure(PackReviewLatency, 300);
      if (k == 1) begin
        pack_review_shadow_enable = 1'b1;
      end else begin
        pack_review_config(1, tot_after[k]);
      end
      mark = pack_review_events.size();
      pack_review_spill();
      u_timing.source(1.0, 1);
      wait_ns(12_000.0);
      check(pack_review_packed_with_words(mark) >= 3,
            $sformatf("%0d packed events with hits after core reset %0d",
                      pack_review_packed_with_words(mark), k + 1));
    end
    u_timing.source(0.0, 0);
    u_macro.set_rate(0, 32, 0.0);
    drain(60.0);
    check(pack_review_stray == 0, $sformatf("no word outside an event after the resets (%0d)",
                                            pack_review_stray));
    pack_review_finish(15);
  endtask

  //--------------------------------------------------------------------------------------
  // Lost runs, truncated and expired events and an unreadable request, packed
  //--------------------------------------------------------------------------------------

  // tell whether a trigger FIFO slot is still unread by every consumer, as held_entry judges it
`define RBT_PACK_REVIEW_FIFO u_dut.u_trigger_unit.u_fifo
  function automatic bit pack_review_slot_held(int unsigned slot);
    int unsigned span;
    int unsigned write;
    int unsigned tail;
    int unsigned ahead;
    span = 2 * TRIG_FIFO_DEPTH;
    write = int'(`RBT_PACK_REVIEW_FIFO.pointers_q.write);
    tail = int'(`RBT_PACK_REVIEW_FIFO.pointers_q.tail);
    if ((slot + span - tail) % span >= (write + span - tail) % span) return 0;
    foreach (`RBT_PACK_REVIEW_FIFO.pointers_q.read[c]) begin
      ahead = (slot + span - int'(`RBT_PACK_REVIEW_FIFO.pointers_q.read[c])) % span;
      if (ahead < 2 || ahead >= TRIG_FIFO_DEPTH) return 0;
    end
    return 1;
  endfunction

  function automatic int unsigned pack_review_write_slot();
    return int'(`RBT_PACK_REVIEW_FIFO.pointers_q.write);
  endfunction
`undef RBT_PACK_REVIEW_FIFO

  // start packed traffic on two groups at the rated latency, so requests wait in the FIFO
  task automatic pack_review_error_bring_up();
    bring_up(PackReviewRatedLatency, PackReviewWindow);
    set_channels(0, 32, 1, MODE_PAIRED, 2, 0);
    pack_review_config(1, 12);
    apply();
    pack_review_start();
    pack_review_spill();
    u_macro.set_rate(0, 32, 2.0);
    wait_ns(2000.0);
  endtask

  task automatic run_pack_review_errors();
    bit expiry;
    int lost_events;
    int lost_with_words;
    int truncated;
    int truncated_wrong;
    int expired;
    int expired_packed;
    int expired_with_hits;
    int limit;
    longint lost_spills[longint];
    apb_data_t value;
    if (!$value$plusargs("expiry=%d", expiry)) expiry = 1;
    limit = 3;
    pack_review_error_bring_up();

    // fill the trigger FIFO in one spill, then across a begin-of-spill that changes the settings
    $display("[%0.0f ns] burst of 45", $realtime / 1000.0);
    u_timing.burst(45);
    wait_ns(20_000.0);
    $display("[%0.0f ns] burst of 40, begin-of-spill with ToT bits 15, burst of 10", $realtime / 1000.0);
    u_timing.burst(40);
    pack_review_config(1, 15);
    pack_review_spill();
    u_timing.burst(10);
    wait_ns(20_000.0);

    // truncate packed events
    configure(PackReviewRatedLatency, PackReviewWindow, limit);
    pack_review_config(1, 8);
    pack_review_spill();
    u_timing.source(1.0, 1);
    wait_ns(12_000.0);
    u_timing.source(0.0, 0);
    wait_ns(14_000.0);

    // expire packed events behind a long hold of the output
    if (expiry) begin
      configure(PackReviewRatedLatency, WINDOW_MAX);
      pack_review_config(1, 18);
      pack_review_spill();
      u_timing.source(0.3, 1);
      wait_ns(2000.0);
      $display("[%0.0f ns] output stalled past the expiry time", $realtime / 1000.0);
      u_sink.hold_low = 1;
      wait_ns(40_000.0);
      u_sink.hold_low = 0;
      $display("[%0.0f ns] output released", $realtime / 1000.0);
      wait_ns(4000.0);
    end
    u_timing.source(0.0, 0);
    u_macro.set_rate(0, 32, 0.0);
    drain(80.0);

    // tally each kind of error event
    lost_events = 0;
    lost_with_words = 0;
    truncated = 0;
    truncated_wrong = 0;
    expired = 0;
    expired_packed = 0;
    expired_with_hits = 0;
    foreach (pack_review_events[e]) begin
      if (pack_review_events[e].request_flags[0]) begin
        lost_events++;
        lost_spills[longint'(pack_review_events[e].spill)] = 1;
        if (pack_review_events[e].words != 3 || !pack_review_events[e].packing) lost_with_words++;
      end
      if (pack_review_events[e].data_flags[0]) begin
        truncated++;
        if (pack_review_events[e].hit_count != limit || !pack_review_events[e].packing ||
            pack_review_events[e].tot_bits != 8)
          truncated_wrong++;
      end
      if (pack_review_events[e].data_flags[2]) begin
        expired++;
        expired_packed += pack_review_events[e].packing && pack_review_events[e].tot_bits == 18;
        expired_with_hits += pack_review_events[e].hit_count > 0;
      end
    end
    $display("lost events %0d in %0d spills, truncated %0d, expired %0d (%0d with hits)",
             lost_events, lost_spills.size(), truncated, expired, expired_with_hits);
    check(lost_events >= 20 && lost_spills.size() == 2 && lost_with_words == 0,
          $sformatf("%0d lost events in %0d spills, each packed with no hits (%0d not)",
                    lost_events, lost_spills.size(), lost_with_words));
    check(truncated >= 6 && truncated_wrong == 0,
          $sformatf("%0d truncated events, each packed with ToT bits 8 and %0d hits (%0d not)",
                    truncated, limit, truncated_wrong));
    if (expiry)
      check(expired > 0 && expired_packed == expired,
            $sformatf("%0d expired events, %0d packed with ToT bits 18", expired, expired_packed));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(longint'(value) == lost_events,
          $sformatf("LOST_TRIGGERS %0d matches %0d lost events", value, lost_events));
    read_counter(CNT_TRUNCATED, value);
    check(longint'(value) == truncated,
          $sformatf("TRUNCATED %0d matches %0d truncated events", value, truncated));
    read_counter(CNT_EXPIRED, value);
    check(longint'(value) == expired, $sformatf("EXPIRED %0d matches %0d expired events", value,
                                                expired));
    pack_review_finish(20);
  endtask

  // The first request of an unpacked spill read with a double-bit error leaves with the
  // spill number and packing of the event before it, from the packed spill
  task automatic run_pack_review_unreadable();
    int target;
    int unsigned slot;
    int unreadable;
    event_num_t number;
    apb_data_t value;
    pack_review_error_bring_up();
    target = -1;
    foreach (ram_paths[i]) if (path_has(ram_paths[i], "u_trigger_unit.u_fifo")) target = i;
    check(target >= 0, "trigger FIFO RAM found");
    u_timing.burst(4);
    wait_ns(15_000.0);
    pack_review_config(1, 15);
    pack_review_spill();

    // send three requests of the packed spill ahead, so every consumer of the FIFO is behind it
    u_timing.burst(3);
    pack_review_config(0, 12);
    pack_review_spill();
    slot = pack_review_write_slot();
    number = u_timing.next_number;
    u_timing.trigger();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    @(negedge clk_core_i);
    check(pack_review_slot_held(slot),
          $sformatf("request %0d held in trigger FIFO slot %0d", number, slot % TRIG_FIFO_DEPTH));
    if (target >= 0 && pack_review_slot_held(slot)) begin
      upset_words(target, slot % TRIG_FIFO_DEPTH, $urandom, 1, 0);
    end
    wait_ns(2000.0);
    u_timing.burst(3);
    wait_ns(16_000.0);
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);

    // check the one event of the request, numbered on from the event before it, with its packing
    unreadable = 0;
    foreach (pack_review_events[e]) begin
      if (!pack_review_unreadable(e)) continue;
      unreadable++;
      $display("unreadable request: event %0d spill %0d, packed %0d ToT bits %0d, %0d words; event before it %0d spill %0d, packed %0d ToT bits %0d",
               pack_review_events[e].number, pack_review_events[e].spill,
               pack_review_events[e].packing, pack_review_events[e].tot_bits,
               pack_review_events[e].words, e > 0 ? pack_review_events[e-1].number : 0,
               e > 0 ? pack_review_events[e-1].spill : 0, e > 0 ? pack_review_events[e-1].packing : 0,
               e > 0 ? pack_review_events[e-1].tot_bits : 0);
      check(e > 0 && pack_review_events[e].number ==
            (pack_review_events[e-1].number + 1) % (1 << EVENT_NUM_W) &&
            pack_review_events[e].spill == pack_review_events[e-1].spill &&
            pack_review_events[e].packing && pack_review_events[e].tot_bits == 15 &&
            pack_review_events[e].words == 3,
            $sformatf("unreadable request left as event %0d with the spill and packing of the event before it (ToT bits 15) and no hits",
                      pack_review_events[e].number));
    end
    check(unreadable == 1, $sformatf("%0d unreadable requests left", unreadable));
    read_counter(CNT_ECC_UNCORRECTABLE, value);
    $display("ECC_UNCORRECTABLE %0d", value);
    check(value > 0, $sformatf("ECC_UNCORRECTABLE %0d", value));
    pack_review_finish(3);
  endtask

  task automatic dispatch_pack_review(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pack_stream": run_pack_review_stream();
      "pack_dr13": run_pack_review_dr13(0);
      "pack_dr13_stream": run_pack_review_dr13(1);
      "pack_reset_core": run_pack_review_reset_core();
      "pack_errors": run_pack_review_errors();
      "pack_unreadable": run_pack_review_unreadable();
      default: found = 1'b0;
    endcase
  endtask
