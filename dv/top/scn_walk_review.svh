// Walk correction review scenarios

  localparam int WalkReviewShift = 9;
  localparam int WalkReviewFramePeriod = 128;

  //--------------------------------------------------------------------------------------
  // Event capture with the fine time, walk bit and ToT of every hit
  //--------------------------------------------------------------------------------------

  typedef struct {
    int     channel;
    int     kind;
    bit     walk;
    longint relative;
    int     tot;
  } walk_review_hit_t;

  typedef struct {
    bit          frame;
    int unsigned number;
    int unsigned spill;
    int          window;
    logic [7:0]  request_flags;
    logic [7:0]  data_flags;
    logic [7:0]  loss_mask;
    int          first_hit;
    int          hit_count;
  } walk_review_event_t;

  bit                 walk_review_capture = 1'b0;
  walk_review_event_t walk_review_events [$];
  walk_review_hit_t   walk_review_hits   [$];
  walk_review_event_t walk_review_current;

  // offsets of model ticks and coarse counts from macro periods
  longint             walk_review_tick_shift;
  longint             walk_review_coarse_shift;

  // trigger time of each begin-of-spill, in model ticks, by spill number
  longint             walk_review_spill_start[int];

  always @(posedge clk_core_i) begin
    logic [63:0] word;
    word = m_axis_tdata_o;
    if (walk_review_capture && rst_core_ni === 1'b1 && m_axis_tvalid_o === 1'b1 &&
        m_axis_tready_i === 1'b1) begin
      case (word[63:60])
        4'hA: begin
          walk_review_current = '{default: 0};
          walk_review_current.frame = word[59];
          walk_review_current.number = int'(word[53:30]);
          walk_review_current.spill = int'(word[29:14]);
          walk_review_current.window = int'(word[10:0]);
          walk_review_current.first_hit = walk_review_hits.size();
        end
        4'hB: walk_review_current.request_flags = word[59:52];
        4'h0: begin
          walk_review_hits.push_back('{channel: int'(word[59:53]), kind: int'(word[52:51]),
                                      walk: word[50], relative: longint'(word[38:19]),
                                      tot: int'(word[18:0])});
          walk_review_current.hit_count++;
        end
        4'hE: begin
          walk_review_current.data_flags = word[39:32];
          walk_review_current.loss_mask = word[47:40];
          walk_review_events.push_back(walk_review_current);
        end
        default: ;
      endcase
    end
  end

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // measure the offsets of model ticks and coarse counts against macro periods
  task automatic walk_review_scales();
    @(negedge clk_fast_i);
    walk_review_tick_shift = u_checker.tick_now() - u_macro.period;
    walk_review_coarse_shift =
        (longint'(u_macro.coarse_now) - (u_macro.period - 1)) % 65536 + 65536;
    $display("[%0.0f ns] model tick = period + %0d, coarse count = period + %0d mod 2^16",
             $realtime / 1000.0, walk_review_tick_shift, walk_review_coarse_shift % 65536);
  endtask

  function automatic longint walk_review_tick(longint period);
    return period + walk_review_tick_shift;
  endfunction

  // find the loss bucket of a macro period, unwrapped
  function automatic longint walk_review_bucket(longint period);
    return (period + walk_review_coarse_shift) / 64;
  endfunction

  // find an event's window or frame start in model ticks, -1 when unknown
  function automatic longint walk_review_start(int e, int latency);
    int trigger;
    if (walk_review_events[e].frame) begin
      if (!walk_review_spill_start.exists(walk_review_events[e].spill)) return -1;
      return walk_review_spill_start[walk_review_events[e].spill] +
          longint'(walk_review_events[e].number) * WalkReviewFramePeriod;
    end
    trigger = find_trigger(event_num_t'(walk_review_events[e].number));
    if (trigger < 0) return -1;
    return walk_review_tick(period_at(u_timing.sent[trigger].sampled)) - longint'(latency);
  endfunction

  function automatic bit walk_review_readable(int e);
    return !walk_review_events[e].request_flags[0] && !walk_review_events[e].request_flags[2];
  endfunction

  // place a rising edge in the middle of a bin, whole periods from now
  function automatic real walk_review_delay(int channel, int ticks, int bin);
    return real'(ticks) + bin_middle(channel, bin);
  endfunction

  // enable paired channels with or without walk
  task automatic walk_review_channels(int first, int count, bit walk);
    for (int c = first; c < first + count; c++) begin
      u_apb.write_ok(ADDR_CHAN_CFG + apb_addr_t'(4 * c),
                     chan_word(1, MODE_PAIRED, 2, 0) | (apb_data_t'(walk) << CHAN_CFG_WALK_BIT));
    end
  endtask

  function automatic apb_data_t walk_review_address(int bank, int channel, int segment);
    walk_addr_reg_t address;
    address = '0;
    address.bank = bank[0];
    address.channel = channel_t'(channel);
    address.segment = walk_segment_t'(segment);
    return apb_data_t'(address);
  endfunction

  function automatic apb_data_t walk_review_word(int offset, int slope);
    rbt_ref_walk_pkg::ref_walk_entry_t entry;
    entry.offset = offset;
    entry.slope = slope;
    return apb_data_t'(rbt_ref_walk_pkg::rbt_ref_walk::word_of_entry(entry));
  endfunction

  // build tables from the macro model's discriminator curve
  function automatic void walk_review_curve(output rbt_ref_walk_pkg::ref_walk_table_t entries);
    entries = rbt_ref_walk_pkg::rbt_ref_walk::build_table(u_macro.walk_pulse, WalkReviewShift);
  endfunction

  task automatic walk_review_load(int channel, rbt_ref_walk_pkg::ref_walk_table_t entries);
    bit refused;
    walk_load(channel, entries, refused);
    check(!refused, $sformatf("table of channel %0d loaded", channel));
  endtask

  task automatic walk_review_status(string when, int group, bit requested, bit pending,
                                    int bank, bit valid);
    walk_status_reg_t status;
    u_apb.read_ok(ADDR_WALK_STATUS, status);
    check(status.swap_requested[group] == requested && status.swap_pending[group] == pending &&
          status.active_bank[group] == bank[0] && status.active_valid[group] == valid,
          $sformatf("%s: WALK_STATUS 0x%08h, group %0d requested %0d pending %0d bank %0d valid %0d",
                    when, status, group, requested, pending, bank, valid));
  endtask

  task automatic walk_review_counter(counter_e index, string name, longint expected);
    apb_data_t value;
    read_counter(index, value);
    $display("[%0.0f ns] %s %0d", $realtime / 1000.0, name, value);
    check(longint'(value) == expected, $sformatf("%s %0d, expected %0d", name, value, expected));
  endtask

  // queue a trigger sampled at about a period
  task automatic walk_review_trigger_at(longint period, output event_num_t number);
    while (u_macro.period < period - 4) @(posedge clk_fast_i);
    number = u_timing.next_number;
    u_timing.trigger();
  endtask

  // take the model's paired hit of a channel keyed near a period
  task automatic walk_review_model_hit(int channel, longint period, string label,
                                       output rbt_ref_model_pkg::ref_walk_hit_t hit,
                                       output bit found);
    rbt_ref_model_pkg::ref_walk_hit_t near[$];
    rbt_ref_model_pkg::ref_walk_hit_t paired[$];
    u_checker.walk_hits(channel, walk_review_tick(period) - 2, walk_review_tick(period) + 3, near);
    foreach (near[i]) if (near[i].kind == KIND_PAIRED) paired.push_back(near[i]);
    found = paired.size() == 1;
    check(found, $sformatf("%s: one paired hit of channel %0d in the model near period %0d (%0d)",
                           label, channel, period, paired.size()));
    if (found) begin
      hit = paired[0];
      $display("%s: channel %0d key %0d fine %0d tot %0d correction %0d corrected %0d.%0d marked %0d dropped %0d",
               label, channel, hit.key, hit.fine, hit.tot, hit.correction, hit.corrected / 512,
               hit.corrected % 512, hit.marked, hit.dropped);
    end
  endtask

  // Count the sent hits of a channel at a corrected time and the windows or frames that cover
  // it. Every copy must carry the walk bit.
  task automatic walk_review_count(int channel, longint corrected, int latency, bit frames_only,
                                   string label, output int seen, output int covering);
    longint start;
    longint time_of;
    seen = 0;
    covering = 0;
    foreach (walk_review_events[e]) begin
      if (!walk_review_readable(e) || (frames_only && !walk_review_events[e].frame)) continue;
      start = walk_review_start(e, latency);
      if (start < 0) continue;
      time_of = corrected / 512 - start;
      if (time_of >= 0 && time_of < walk_review_events[e].window) covering++;
      for (int h = 0; h < walk_review_events[e].hit_count; h++) begin
        walk_review_hit_t hit;
        hit = walk_review_hits[walk_review_events[e].first_hit + h];
        if (hit.channel != channel || start * 512 + hit.relative != corrected) continue;
        seen++;
        check(hit.walk && hit.kind == KIND_PAIRED,
              $sformatf("%s: hit in event %0d carries kind %0d walk %0d", label,
                        walk_review_events[e].number, hit.kind, hit.walk));
      end
    end
  endtask

  // bring up group 0 paired with walk and the other channels without
  task automatic walk_review_bring_up(int latency, int window, int orphan, int walk_channels,
                                      int channels);
    bring_up(latency, window, 2047, orphan);
    walk_review_channels(0, walk_channels, 1);
    walk_review_channels(walk_channels, channels - walk_channels, 0);
    walk_review_capture = 1'b1;
    walk_review_events.delete();
    walk_review_hits.delete();
    walk_review_spill_start.delete();
    walk_review_scales();
  endtask

  // note the trigger time of the last begin-of-spill
  task automatic walk_review_note_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(2);
    walk_review_spill_start[int'(u_timing.spill)] =
        walk_review_tick(period_at(u_timing.bos_sampled));
    $display("[%0.0f ns] begin-of-spill %0d at tick %0d", $realtime / 1000.0, u_timing.spill,
             walk_review_spill_start[int'(u_timing.spill)]);
  endtask

  // swap group 0's tables in at a begin-of-spill
  task automatic walk_review_first_swap();
    apb_data_t value;
    u_apb.read_ok(ADDR_WALK_LOADED, value);
    check(value[15:0] == 16'hFFFF, $sformatf("WALK_LOADED[0] 0x%08h after loading group 0", value));
    apply();
    walk_swap(8'h01);
    walk_review_note_spill();
    walk_review_status("after the first swap", 0, 0, 0, 1, 1);
    u_apb.read_ok(ADDR_WALK_LOADED, value);
    check(value == 0, $sformatf("WALK_LOADED[0] 0x%08h cleared by the swap", value));
    check(u_checker.walk_active_bank(0) == 1, "model: bank 1 active in group 0");
  endtask

  //--------------------------------------------------------------------------------------
  // DR-11: double-bit error in an active walk entry under rated traffic
  //--------------------------------------------------------------------------------------

  localparam int Dr11Latency = 400;
  localparam int Dr11Window = 62;
  localparam int Dr11Correction = 3000;
  localparam int Dr11Rounds = 3;

  typedef struct {
    int     channel;
    int     segment;
    longint period;
    longint key;
    longint corrected;
    bit     known;
  } walk_review_drop_t;

  task automatic run_walk_dr11();
    int channels[Dr11Rounds] = '{3, 9, 14};
    int segments[Dr11Rounds] = '{5, 6, 4};
    int offsets[8] = '{-140, -80, -68, -64, -30, -2, 6, 70};
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
    walk_review_drop_t drops[$];
    apb_data_t value;
    event_num_t number;
    bit found;
    int wrong;
    int checked;
    int flagged;
    int holding_corrected;
    int holding_raw;
    int reach_only;
    int optional;
    int optional_set;
    int stray;
    int rounds;
    if (!$value$plusargs("walk_rounds=%d", rounds)) rounds = Dr11Rounds;

    // load the curve, with one entry of each target channel at 3,000 fine
    walk_review_bring_up(Dr11Latency, Dr11Window, 249, GROUP_CHANNELS, NUM_CHANNELS);
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      walk_review_curve(entries);
      foreach (channels[r]) begin
        if (channels[r] == c) begin
          entries[segments[r]].offset = Dr11Correction;
          entries[segments[r]].slope = 0;
        end
      end
      walk_review_load(c, entries);
    end
    walk_review_first_swap();

    // start rated walk traffic on every channel but the targets
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, NUM_CHANNELS, 2.0);
    foreach (channels[r]) u_macro.set_rate(channels[r], 1, 0.0);
    u_timing.source(0.3, 1);
    wait_ns(5000.0);

    // break an entry, then send one hit through it with windows all around its key
    for (int r = 0; r < rounds; r++) begin
      walk_review_drop_t drop;
      drop.channel = channels[r];
      drop.segment = segments[r];
      walk_upset_entry(drop.channel, u_checker.walk_active_bank(0), drop.segment, 1'b1);
      drop.period = u_macro.period + 100;
      check(u_macro.inject(drop.channel, walk_review_delay(drop.channel, 100, 8),
                           (real'(drop.segment) + 0.5) * TickNs),
            $sformatf("round %0d: pulse on channel %0d placed", r, drop.channel));
      $display("[%0.0f ns] round %0d: entry %0d of channel %0d broken, hit keyed in period %0d",
               $realtime / 1000.0, r, drop.segment, drop.channel, drop.period);
      foreach (offsets[k]) walk_review_trigger_at(drop.period + Dr11Latency + offsets[k], number);
      wait_ns(3000.0);

      // check that the model dropped the hit
      walk_review_model_hit(drop.channel, drop.period, $sformatf("round %0d", r), hit, found);
      drop.known = found;
      if (found) begin
        drop.key = hit.key;
        drop.corrected = hit.corrected;
        check(hit.marked && hit.dropped && hit.correction == Dr11Correction,
              $sformatf("round %0d: model drops the hit on entry %0d (correction %0d, marked %0d, dropped %0d)",
                        r, drop.segment, hit.correction, hit.marked, hit.dropped));
      end
      drops.push_back(drop);
    end
    wait_ns(3000.0);
    u_macro.set_rate(0, NUM_CHANNELS, 0.0);
    drain(60.0);
    u_checker.model.finish();

    // count the model's drops
    foreach (drops[r]) begin
      check(u_checker.walk_drops(drops[r].channel) == 1,
            $sformatf("round %0d: model counts %0d drops on channel %0d", r,
                      u_checker.walk_drops(drops[r].channel), drops[r].channel));
    end

    // Check every loss mask. Group 0's bit must be set where [start, end + 8) holds a dropped
    // key, may be set where the range only touches its bucket, and must be clear elsewhere.
    // No target channel sends a hit.
    wrong = 0;
    checked = 0;
    flagged = 0;
    optional = 0;
    optional_set = 0;
    holding_corrected = 0;
    holding_raw = 0;
    reach_only = 0;
    stray = 0;
    foreach (walk_review_events[e]) begin
      longint start;
      longint start_period;
      bit required;
      bit allowed;
      if (!walk_review_readable(e)) continue;
      start = walk_review_start(e, Dr11Latency);
      if (start < 0) continue;
      start_period = start - walk_review_tick_shift;
      checked++;
      required = 1'b0;
      allowed = 1'b0;
      foreach (drops[r]) begin
        longint raw;
        if (walk_review_bucket(drops[r].period) >= walk_review_bucket(start_period) &&
            walk_review_bucket(drops[r].period) <=
            walk_review_bucket(start_period + walk_review_events[e].window + 7))
          allowed = 1'b1;
        if (!drops[r].known) continue;
        raw = drops[r].key - start;
        if (raw >= 0 && raw < walk_review_events[e].window + 8) required = 1'b1;
        if (raw >= 0 && raw < walk_review_events[e].window) holding_raw++;
        else if (raw >= 0 && raw < walk_review_events[e].window + 8) reach_only++;
        if (drops[r].corrected / 512 - start >= 0 &&
            drops[r].corrected / 512 - start < walk_review_events[e].window &&
            !(raw >= 0 && raw < walk_review_events[e].window))
          holding_corrected++;
      end
      flagged += required;
      if (allowed && !required) begin
        optional++;
        optional_set += walk_review_events[e].loss_mask[0];
      end
      if (walk_review_events[e].loss_mask[7:1] != 0 ||
          (required && !walk_review_events[e].loss_mask[0]) ||
          (!allowed && walk_review_events[e].loss_mask[0])) begin
        wrong++;
        $display("event %0d: window from tick %0d, loss mask 0x%02h, group 0 bit %s",
                 walk_review_events[e].number, start, walk_review_events[e].loss_mask,
                 required ? "required" : allowed ? "optional" : "not allowed");
      end
      for (int h = 0; h < walk_review_events[e].hit_count; h++) begin
        foreach (drops[r]) stray += walk_review_hits[walk_review_events[e].first_hit + h].channel == drops[r].channel;
      end
    end
    $display("  %0d events checked, %0d reach a dropped key, %0d of %0d more that touch its bucket carry the loss bit",
             checked, flagged, optional_set, optional);
    $display("  windows holding a dropped raw key %0d, only its corrected time %0d, reaching it only through end + 8 %0d",
             holding_raw, holding_corrected, reach_only);
    check(checked > rounds * 8 && flagged >= rounds * 4,
          $sformatf("%0d events checked, %0d reach a dropped key", checked, flagged));
    check(wrong == 0,
          $sformatf("group 0's loss bit set in every window reaching a dropped key, clear where no bucket of the range holds one, no other bit (%0d wrong)",
                    wrong));
    check(holding_raw > 0 && holding_corrected > 0 && reach_only > 0,
          "windows holding the raw key, holding only the corrected time and reaching the key only through end + 8 were all met");
    check(stray == 0, $sformatf("no hit of a target channel sent (%0d)", stray));

    // check the counters
    walk_review_counter(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE", rounds);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED", 0);
    walk_review_counter(CNT_QUEUE_LOSSES, "QUEUE_LOSSES", 0);
    walk_review_counter(CNT_RING_LOSSES, "RING_LOSSES", 0);
    wrong = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int expected_losses;
      expected_losses = 0;
      foreach (drops[r]) expected_losses += drops[r].channel == c;
      u_apb.read_ok(ADDR_CHAN_LOSSES + apb_addr_t'(4 * c), value);
      if (longint'(value) != expected_losses) begin
        wrong++;
        $display("CHAN_LOSSES[%0d] %0d, expected %0d", c, value, expected_losses);
      end
    end
    check(wrong == 0, "CHAN_LOSSES counts one loss on each target channel and none elsewhere");
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[5] && value[7] && !value[6],
          $sformatf("sticky hit_lost and ecc_uncorrectable set, ecc_corrected clear (STICKY 0x%08h)", value));
  endtask

  //--------------------------------------------------------------------------------------
  // DR-12: table writes after a swap while an open leading edge holds the stream
  //--------------------------------------------------------------------------------------

  localparam int Dr12Latency = 2000;
  localparam int Dr12Window = 1990;
  localparam int Dr12Orphan = 1023;
  localparam int Dr12Channel = 5;
  localparam int Dr12Before = 20;
  localparam int Dr12Width = 320;
  localparam int Dr12Old = 1000;
  localparam int Dr12New = 3500;
  localparam int Dr12Refused = 2222;
  localparam int Dr12Other = 20;
  localparam int Dr12Split = 7;
  localparam int Dr12SplitSegment = 3;
  localparam int Dr12SplitOld = 600;
  localparam int Dr12SplitNew = 2600;
  localparam int Dr12SplitTicks = 6;

  task automatic run_walk_dr12();
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
    rbt_ref_model_pkg::ref_walk_hit_t early;
    rbt_ref_model_pkg::ref_walk_hit_t late;
    rbt_ref_model_pkg::ref_walk_hit_t split[2];
    bit early_found;
    bit late_found;
    bit split_found[2];
    longint planned;
    walk_status_reg_t status;
    apb_data_t value;
    apb_data_t target;
    apb_data_t refused_word;
    bit error;
    longint lead;
    longint spill_period;
    longint fell;
    longint taken;
    longint after;
    int refused;
    int accepted_early;
    int open_reads;
    int unchanged;
    int address_reads;
    int seen;
    int covering;

    // swap the old tables in
    walk_review_bring_up(Dr12Latency, Dr12Window, Dr12Orphan, GROUP_CHANNELS, 2 * GROUP_CHANNELS);
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      walk_review_curve(entries);
      if (c == Dr12Channel) entries[31] = '{offset: Dr12Old, slope: 0};
      if (c == Dr12Split) entries[Dr12SplitSegment] = '{offset: Dr12SplitOld, slope: 0};
      walk_review_load(c, entries);
    end
    walk_review_first_swap();

    // tile windows over rated walk traffic
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 2.0);
    u_macro.set_rate(Dr12Channel, 1, 0.0);
    u_macro.set_rate(Dr12Split, 1, 0.0);
    review_tile();
    wait_ns(3000.0);

    // load the new tables and request the swap
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      walk_review_curve(entries);
      foreach (entries[s]) entries[s].offset = entries[s].offset + 300;
      if (c == Dr12Channel) entries[31] = '{offset: Dr12New, slope: 0};
      if (c == Dr12Split) entries[Dr12SplitSegment] = '{offset: Dr12SplitNew, slope: 0};
      walk_review_load(c, entries);
    end
    u_apb.read_ok(ADDR_WALK_LOADED, value);
    check(value[15:0] == 16'hFFFF, $sformatf("WALK_LOADED[0] 0x%08h after loading bank 0", value));
    walk_request_swap(8'h01);
    walk_review_status("swap requested", 0, 1, 0, 1, 1);
    target = walk_review_address(1, Dr12Channel, 31);
    refused_word = walk_review_word(Dr12Refused, 0);
    u_apb.write_ok(ADDR_WALK_ADDR, target);
    u_apb.write(ADDR_WALK_DATA, refused_word, 4'b1111, error);
    check(error, "WALK_DATA write refused while the swap is requested");
    u_apb.read_ok(ADDR_WALK_ADDR, value);
    check(value == target, $sformatf("WALK_ADDR 0x%08h kept by the refused write", value));

    // Open a leading edge 20 ticks before the begin-of-spill, and place short hits of another
    // channel on both sides of T. The message is queued four ticks ahead on a core edge.
    after_core_edge();
    planned = u_checker.tick_now() + 40;
    lead = planned - Dr12Before - walk_review_tick_shift;
    check(u_macro.inject(Dr12Channel, walk_review_delay(Dr12Channel, int'(lead - u_macro.period), 12),
                         Dr12Width * TickNs), "open pulse placed");
    for (int k = 0; k < 2; k++) begin
      check(u_macro.inject(Dr12Split,
                           walk_review_delay(Dr12Split, int'(planned - walk_review_tick_shift -
                                                             u_macro.period) + (2 * k - 1) * Dr12SplitTicks, 8),
                           (real'(Dr12SplitSegment) + 0.5) * TickNs),
            $sformatf("pulse keyed %0d ticks from T placed", (2 * k - 1) * Dr12SplitTicks));
    end
    while (u_checker.tick_now() + 4 < planned) after_core_edge();
    u_timing.begin_spill();
    $display("[%0.0f ns] begin-of-spill queued, leading edge in period %0d, trailing edge in period %0d",
             $realtime / 1000.0, lead, lead + Dr12Width);

    // Write the old bank from right after the begin-of-spill until the swap has taken effect,
    // each write followed by a status read. A write taken between a read that still shows the
    // swap pending and the next one is in order, and the read after it must show it over.
    refused = 0;
    accepted_early = 0;
    open_reads = 0;
    unchanged = 0;
    address_reads = 0;
    fell = -1;
    taken = -1;
    for (int k = 0; k < 400 && fell < 0; k++) begin
      u_apb.write(ADDR_WALK_DATA, refused_word, 4'b1111, error);
      after = u_macro.period;
      if (error) refused++;
      else begin
        taken = after;
        $display("[%0.0f ns] WALK_DATA write %0d accepted in period %0d", $realtime / 1000.0, k,
                 after);
      end
      u_apb.read_ok(ADDR_WALK_STATUS, status);
      if (after < lead + Dr12Width) open_reads++;
      if (!status.swap_pending[0]) begin
        fell = u_macro.period;
        check(fell >= lead + Dr12Width,
              $sformatf("swap pending until the trailing edge (fell in period %0d, edge in %0d)",
                        fell, lead + Dr12Width));
      end else if (!error) begin
        accepted_early++;
      end else if (k % 4 == 3) begin
        // read back the address, loaded bits and old entry
        u_apb.read_ok(ADDR_WALK_ADDR, value);
        address_reads++;
        unchanged += value == target;
        u_apb.read_ok(ADDR_WALK_LOADED, value);
        check(value == 0, $sformatf("WALK_LOADED[0] 0x%08h while the swap is pending", value));
        u_apb.read_ok(ADDR_WALK_DATA, value);
        check(value == walk_review_word(Dr12Old, 0),
              $sformatf("old entry reads 0x%08h while the swap is pending", value));
        u_apb.write_ok(ADDR_WALK_ADDR, target);

        // write another group's table
        if (k == 3) begin
          u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(1, Dr12Other, 0));
          u_apb.write(ADDR_WALK_DATA, walk_review_word(77, 1), 4'b1111, error);
          check(!error, "WALK_DATA write to group 1 accepted while group 0's swap is pending");
          u_apb.write_ok(ADDR_WALK_ADDR, target);
        end
      end
    end
    wait_core(4);
    spill_period = period_at(u_timing.bos_sampled);
    walk_review_spill_start[int'(u_timing.spill)] = walk_review_tick(spill_period);
    $display("[%0.0f ns] %0d writes refused, %0d accepted early, begin-of-spill in period %0d, pending fell in period %0d",
             $realtime / 1000.0, refused, accepted_early, spill_period, fell);
    check(walk_review_tick(spill_period) == planned,
          $sformatf("T at tick %0d as planned (%0d)", walk_review_tick(spill_period), planned));
    check(lead < spill_period && lead + Dr12Width > spill_period + 200,
          $sformatf("leading edge %0d ticks before the begin-of-spill, trailing edge %0d after",
                    spill_period - lead, lead + Dr12Width - spill_period));
    check(refused >= 4 && accepted_early == 0 && open_reads >= 4 &&
          (taken < 0 || taken >= lead + Dr12Width),
          $sformatf("every WALK_DATA write refused while the swap was pending (%0d refused, %0d accepted with the swap still pending, %0d before the trailing edge, one accepted in period %0d)",
                    refused, accepted_early, open_reads, taken));
    check(address_reads > 0 && unchanged == address_reads,
          $sformatf("WALK_ADDR kept at every read while pending (%0d of %0d)", unchanged,
                    address_reads));
    check(fell >= 0 && fell < lead + Dr12Orphan + 200,
          $sformatf("swap took effect %0d ticks after the trailing edge", fell - lead - Dr12Width));
    walk_review_model_hit(Dr12Channel, lead, "hit keyed before T", early, early_found);
    for (int k = 0; k < 2; k++) begin
      walk_review_model_hit(Dr12Split, spill_period + (2 * k - 1) * Dr12SplitTicks,
                            $sformatf("short hit keyed %0d ticks from T", (2 * k - 1) * Dr12SplitTicks),
                            split[k], split_found[k]);
    end

    // write once the swap has taken effect
    if (taken >= 0) begin
      u_apb.read_ok(ADDR_WALK_ADDR, value);
      check(value == walk_review_address(1, Dr12Channel + 1, 0),
            $sformatf("WALK_ADDR 0x%08h moved on by the write taken in the loop", value));
      u_apb.write_ok(ADDR_WALK_ADDR, target);
    end
    u_apb.write(ADDR_WALK_DATA, refused_word, 4'b1111, error);
    check(!error, "WALK_DATA write accepted once the swap has taken effect");
    u_apb.read_ok(ADDR_WALK_ADDR, value);
    check(value == walk_review_address(1, Dr12Channel + 1, 0),
          $sformatf("WALK_ADDR 0x%08h moved on by the accepted write", value));
    u_apb.write_ok(ADDR_WALK_ADDR, target);
    u_apb.read_ok(ADDR_WALK_DATA, value);
    check(value == refused_word, $sformatf("entry reads 0x%08h after the accepted write", value));
    u_apb.read_ok(ADDR_WALK_LOADED, value);
    check(value == (32'd1 << Dr12Channel), $sformatf("WALK_LOADED[0] 0x%08h", value));
    walk_review_status("after the second swap", 0, 0, 0, 0, 1);

    // send a hit keyed after T
    after = u_macro.period + 40;
    check(u_macro.inject(Dr12Channel, walk_review_delay(Dr12Channel, 40, 12), Dr12Width * TickNs),
          "second pulse placed");
    wait_ns(3000.0);
    walk_review_model_hit(Dr12Channel, after, "hit keyed after T", late, late_found);
    wait_ns(3000.0);
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 0.0);
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    drain(40.0);
    u_checker.model.finish();

    // compare both hits
    hit = early;
    if (early_found) begin
      check(hit.marked && hit.correction == Dr12Old,
            $sformatf("hit keyed before T corrected with the old bank (%0d)", hit.correction));
      walk_review_count(Dr12Channel, hit.corrected, Dr12Latency, 0, "hit keyed before T", seen,
                        covering);
      check(covering > 0 && seen == covering,
            $sformatf("hit keyed before T sent %0d times at its corrected time, %0d windows cover it",
                      seen, covering));
    end
    for (int k = 0; k < 2; k++) begin
      string label;
      label = $sformatf("short hit keyed %0d ticks from T", (2 * k - 1) * Dr12SplitTicks);
      if (!split_found[k]) continue;
      check(split[k].marked && split[k].correction == (k == 0 ? Dr12SplitOld : Dr12SplitNew),
            $sformatf("%s corrected with the %s bank (%0d)", label, k == 0 ? "old" : "new",
                      split[k].correction));
      walk_review_count(Dr12Split, split[k].corrected, Dr12Latency, 0, label, seen, covering);
      check(covering > 0 && seen == covering,
            $sformatf("%s sent %0d times at its corrected time, %0d windows cover it", label, seen,
                      covering));
    end
    hit = late;
    if (late_found) begin
      check(hit.marked && hit.correction == Dr12New,
            $sformatf("hit keyed after T corrected with the new bank (%0d)", hit.correction));
      walk_review_count(Dr12Channel, hit.corrected, Dr12Latency, 0, "hit keyed after T", seen,
                        covering);
      check(covering > 0 && seen == covering,
            $sformatf("hit keyed after T sent %0d times at its corrected time, %0d windows cover it",
                      seen, covering));
    end
    walk_review_counter(CNT_WALK_SWAPS, "WALK_SWAPS", 2);
    walk_review_counter(CNT_QUEUE_LOSSES, "QUEUE_LOSSES", 0);
  endtask

  //--------------------------------------------------------------------------------------
  // DR-14: triggered to streaming with large corrections on hits keyed just after T
  //--------------------------------------------------------------------------------------

  localparam int Dr14Latency = 400;
  localparam int Dr14Window = 62;
  localparam int Dr14Before = 10;
  localparam int Dr14After = 18;
  localparam int Dr14Lead = 80;

  typedef struct {
    int                               channel;
    longint                           period;
    int                               spill;
    longint                           spill_tick;
    bit                               found;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
  } walk_review_near_t;

  // Channel of the pulse keyed k ticks from T: channels 0 to 7, whose tables hold 4,095, take
  // [T, T + 8) and [T + 8, T + 18), channels 8 to 15 the ticks before T. Pulses of one channel
  // are 8 ticks apart or more.
  function automatic int walk_review_burst_channel(int k);
    if (k < 0) return 8 + (k + Dr14Before) % 8;
    return k % 8;
  endfunction

  // Pulses keyed from 10 ticks before a begin-of-spill to 17 after it on group 0, whose
  // background is held off meanwhile. The message is queued four ticks ahead on a core edge,
  // so that T falls on the planned tick.
  task automatic walk_review_spill_burst(string label, bit streaming_before,
                                         ref walk_review_near_t near[$]);
    longint planned;
    int first;
    first = near.size();
    u_macro.set_rate(0, GROUP_CHANNELS, 0.0);
    wait_ns(60.0);
    after_core_edge();
    planned = u_checker.tick_now() + 2 * Dr14Lead;
    for (int k = -Dr14Before; k < Dr14After; k++) begin
      int channel;
      longint period;
      channel = walk_review_burst_channel(k);
      period = planned + k - walk_review_tick_shift;
      check(u_macro.inject(channel, walk_review_delay(channel, int'(period - u_macro.period),
                                                      $urandom_range(2, 29)),
                           (2.5 + 2.5 * uniform_real()) * TickNs),
            $sformatf("%s: pulse on channel %0d keyed %0d ticks from T placed", label, channel, k));
      near.push_back('{channel: channel, period: period, spill: 0, spill_tick: 0, found: 0,
                       hit: '{default: 0}});
    end
    while (u_checker.tick_now() + 4 < planned) after_core_edge();
    u_timing.begin_spill();
    $display("[%0.0f ns] %s: begin-of-spill queued for tick %0d, %s before", $realtime / 1000.0,
             label, planned, streaming_before ? "streaming" : "triggered");
    walk_review_note_spill();
    for (int i = first; i < near.size(); i++) begin
      near[i].spill = int'(u_timing.spill);
      near[i].spill_tick = walk_review_spill_start[int'(u_timing.spill)];
    end
    check(near[first].spill_tick == planned,
          $sformatf("%s: T at tick %0d as planned (%0d)", label, near[first].spill_tick, planned));
    wait_ns(40.0 * TickNs);
    u_macro.set_rate(0, GROUP_CHANNELS, 2.0);
  endtask

  // take the model's hits of the pulses from a place in the list on
  task automatic walk_review_near_hits(ref walk_review_near_t near[$], input int first);
    for (int i = first; i < near.size(); i++) begin
      walk_review_model_hit(near[i].channel, near[i].period,
                            $sformatf("pulse %0d (channel %0d)", i, near[i].channel), near[i].hit,
                            near[i].found);
    end
  endtask

  task automatic run_walk_dr14();
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
    walk_review_near_t near[$];
    apb_data_t value;
    int first;
    int previous_spill;
    real settle_us;
    int clamped;
    int pinned;
    int placed;
    if (!$value$plusargs("walk_settle_us=%f", settle_us)) settle_us = 15.0;

    // load 4,095 on channels 0 to 7, large offsets and steep slopes on 8 to 15
    walk_review_bring_up(Dr14Latency, Dr14Window, 249, GROUP_CHANNELS, 2 * GROUP_CHANNELS);
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      foreach (entries[s]) begin
        if (c < 8) entries[s] = '{offset: 4095, slope: 0};
        else entries[s] = '{offset: 3000 + (37 * s + 101 * c) % 1096,
                            slope: (97 * s + 31 * c) % 1024 - 512};
      end
      walk_review_load(c, entries);
    end
    stream_mode(0, WalkReviewFramePeriod);
    walk_review_first_swap();
    previous_spill = int'(u_timing.spill);

    // run a triggered spill under rated walk traffic
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 2.0);
    u_timing.source(0.5, 1);
    wait_ns(8000.0);

    // change to streaming, then open a second streaming spill
    stream_mode(1, WalkReviewFramePeriod);
    walk_review_spill_burst("triggered to streaming", 0, near);
    wait_ns(4000.0);
    walk_review_near_hits(near, 0);
    wait_ns(settle_us * 1000.0 - 4000.0);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[5], $sformatf("STATUS 0x%08h: streaming", value));
    first = near.size();
    walk_review_spill_burst("streaming to streaming", 1, near);
    wait_ns(4000.0);
    walk_review_near_hits(near, first);
    wait_ns(settle_us * 1000.0 - 4000.0);
    u_timing.end_spill();
    wait_ns(1000.0);
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 0.0);
    stream_drain(60.0);
    u_checker.model.finish();

    // find each pulse in the frames
    clamped = 0;
    pinned = 0;
    placed = 0;
    foreach (near[i]) begin
      longint since;
      int seen;
      int covering;
      int in_spill;
      string label;
      label = $sformatf("pulse %0d (channel %0d)", i, near[i].channel);
      if (!near[i].found) continue;
      hit = near[i].hit;
      placed++;
      since = hit.key - near[i].spill_tick;
      check(hit.marked, $sformatf("%s: marked in the model", label));
      walk_review_count(near[i].channel, hit.corrected, Dr14Latency, 1, label, seen, covering);
      if (since >= 0) begin
        check(hit.corrected >= near[i].spill_tick * 512,
              $sformatf("%s keyed %0d ticks after T: model time %0d fine after T", label, since,
                        hit.corrected - near[i].spill_tick * 512));
        check(seen == 1 && covering == 1,
              $sformatf("%s keyed %0d ticks after T in exactly one frame (%0d seen, %0d frames cover it)",
                        label, since, seen, covering));
        in_spill = 0;
        foreach (walk_review_events[e]) begin
          if (!walk_review_events[e].frame || walk_review_events[e].spill != near[i].spill) continue;
          for (int h = 0; h < walk_review_events[e].hit_count; h++) begin
            walk_review_hit_t sent;
            sent = walk_review_hits[walk_review_events[e].first_hit + h];
            if (sent.channel == near[i].channel &&
                walk_review_start(e, Dr14Latency) * 512 + sent.relative == hit.corrected) begin
              in_spill++;

              // A correction of 4,095 is clamped to exactly T for keys in [T, T + 8).
              if (near[i].channel < 8 && since < 8) begin
                pinned++;
                check(walk_review_events[e].number == 0 && sent.relative == 0,
                      $sformatf("%s keyed %0d ticks after T sent at frame %0d time %0d fine, expected frame 0 time 0",
                                label, since, walk_review_events[e].number, sent.relative));
              end
            end
          end
        end
        check(in_spill == 1, $sformatf("%s in a frame of spill %0d", label, near[i].spill));
        if (hit.corrected == near[i].spill_tick * 512) clamped++;
      end else if (near[i].spill == previous_spill + 1) begin
        check(seen == 0, $sformatf("%s keyed %0d ticks before the first frame sent %0d times",
                                   label, -since, seen));
      end else begin
        check(seen == 1 && covering == 1,
              $sformatf("%s keyed %0d ticks before T in exactly one frame of the spill before (%0d seen, %0d cover it)",
                        label, -since, seen, covering));
      end
    end
    $display("  %0d pulses compared, %0d held at T by the clamp, %0d checked at frame 0 time 0",
             placed, clamped, pinned);
    check(placed == near.size(), $sformatf("%0d of %0d pulses found in the model", placed, near.size()));
    check(pinned >= 8 && clamped >= pinned,
          $sformatf("%0d hits held at T by the clamp, %0d of them on 4,095 tables", clamped, pinned));
  endtask

  //--------------------------------------------------------------------------------------
  // Single-bit errors in active walk entries
  //--------------------------------------------------------------------------------------

  localparam int EccLatency = 2000;
  localparam int EccWindow = 1990;
  localparam int EccChannel = 6;
  localparam int EccLookup = 5;
  localparam int EccRead = 7;
  localparam int EccUnloaded = 9;
  localparam int EccClose = 1;

  // send a pulse whose ToT falls in the middle of a segment
  task automatic walk_review_segment_pulse(int segment, int count, string label,
                                          ref rbt_ref_model_pkg::ref_walk_hit_t hits[$]);
    longint period;
    rbt_ref_model_pkg::ref_walk_hit_t hit;
    bit found;
    period = u_macro.period + 100;
    for (int k = 0; k < count; k++) begin
      check(u_macro.inject(EccChannel, walk_review_delay(EccChannel, 100 + 4 * k, 8),
                           (real'(segment) + 0.5) * TickNs),
            $sformatf("%s: pulse %0d placed", label, k));
    end
    $display("[%0.0f ns] %s: channel %0d keyed in period %0d, %0d pulses 4 ticks apart, segment %0d",
             $realtime / 1000.0, label, EccChannel, period, count, segment);
    wait_ns(2000.0);
    for (int k = 0; k < count; k++) begin
      walk_review_model_hit(EccChannel, period + 4 * k, label, hit, found);
      if (found) hits.push_back(hit);
    end
  endtask

  task automatic run_walk_ecc_single();
    rbt_ref_walk_pkg::ref_walk_table_t entries;
    rbt_ref_model_pkg::ref_walk_hit_t hits[$];
    int corrections[$];
    apb_data_t value;
    apb_data_t close_count;
    int seen;
    int covering;

    walk_review_bring_up(EccLatency, EccWindow, 249, GROUP_CHANNELS, 2 * GROUP_CHANNELS);
    for (int c = 0; c < GROUP_CHANNELS; c++) begin
      walk_review_curve(entries);
      if (c == EccChannel) begin
        entries[EccLookup] = '{offset: 2000, slope: 0};
        entries[EccRead] = '{offset: 1500, slope: 64};
        entries[EccClose] = '{offset: 800, slope: 0};
      end
      walk_review_load(c, entries);
    end
    walk_review_first_swap();
    u_macro.walk_pulses = 1'b1;
    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 2.0);
    u_macro.set_rate(EccChannel, 1, 0.0);
    review_tile();
    wait_ns(4000.0);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED before the errors", 0);

    // look up an entry with a one-bit error, twice
    walk_upset_entry(EccChannel, 1, EccLookup, 1'b0);
    walk_review_segment_pulse(EccLookup, 1, "first lookup", hits);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after one lookup", 1);
    walk_review_segment_pulse(EccLookup, 1, "second lookup", hits);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after the next lookup", 1);
    u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(1, EccChannel, EccLookup));
    u_apb.read_ok(ADDR_WALK_DATA, value);
    check(value == walk_review_word(2000, 0), $sformatf("entry %0d reads 0x%08h", EccLookup, value));
    wait_core(12);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after a window read", 1);

    // read an entry with a one-bit error, twice, then look it up
    walk_upset_entry(EccChannel, 1, EccRead, 1'b0);
    u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(1, EccChannel, EccRead));
    u_apb.read_ok(ADDR_WALK_DATA, value);
    check(value == walk_review_word(1500, 64), $sformatf("entry %0d reads 0x%08h", EccRead, value));
    wait_core(12);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after the window read", 2);
    u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(1, EccChannel, EccRead));
    u_apb.read_ok(ADDR_WALK_DATA, value);
    check(value == walk_review_word(1500, 64), $sformatf("entry %0d reads 0x%08h again", EccRead, value));
    wait_core(12);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after the second window read", 2);
    walk_review_segment_pulse(EccRead, 1, "lookup after the window reads", hits);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after the lookup", 2);

    // read an error in the bank without loaded tables
    walk_upset_entry(EccChannel, 0, EccUnloaded, 1'b0);
    u_apb.write_ok(ADDR_WALK_ADDR, walk_review_address(0, EccChannel, EccUnloaded));
    u_apb.read_ok(ADDR_WALK_DATA, value);
    wait_core(12);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after a read of the unloaded bank", 2);

    // look up an entry with a one-bit error twice in two core cycles, then once more
    walk_upset_entry(EccChannel, 1, EccClose, 1'b0);
    walk_review_segment_pulse(EccClose, 2, "two close lookups", hits);
    read_counter(CNT_ECC_CORRECTED, close_count);
    $display("[%0.0f ns] ECC_CORRECTED after two close lookups %0d", $realtime / 1000.0, close_count);
    check(close_count == 3 || close_count == 4,
          $sformatf("ECC_CORRECTED %0d after two close lookups, expected 3 or 4", close_count));
    walk_review_segment_pulse(EccClose, 1, "lookup after the close ones", hits);
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED after the lookup", longint'(close_count));

    u_macro.set_rate(0, 2 * GROUP_CHANNELS, 0.0);
    wait_ns(6000.0);
    review_tiling_stop = 1'b1;
    drain(40.0);
    u_checker.model.finish();

    // compare the hits
    corrections = '{2000, 2000, 1500, 800, 800, 800};
    check(hits.size() == corrections.size(),
          $sformatf("%0d of %0d lookups found in the model", hits.size(), corrections.size()));
    foreach (hits[i]) begin
      string label;
      label = $sformatf("lookup %0d", i);
      if (i == 2) corrections[i] += (64 * (hits[i].tot % 512)) >>> 9;
      check(hits[i].marked && i < corrections.size() && hits[i].correction == corrections[i],
            $sformatf("%s: model correction %0d from the entry as loaded", label,
                      hits[i].correction));
      walk_review_count(EccChannel, hits[i].corrected, EccLatency, 0, label, seen, covering);
      check(covering > 0 && seen == covering,
            $sformatf("%s sent %0d times at its corrected time, %0d windows cover it", label, seen,
                      covering));
    end
    walk_review_counter(CNT_ECC_CORRECTED, "ECC_CORRECTED at the end", longint'(close_count));
    walk_review_counter(CNT_ECC_UNCORRECTABLE, "ECC_UNCORRECTABLE", 0);
    walk_review_counter(CNT_QUEUE_LOSSES, "QUEUE_LOSSES", 0);
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[6] && !value[7] && !value[5],
          $sformatf("sticky ecc_corrected set, ecc_uncorrectable and hit_lost clear (STICKY 0x%08h)",
                    value));
  endtask

  // Scenario dispatch
  task automatic dispatch_walk_review(input string name, output bit found);
    found = 1'b1;
    case (name)
      "walk_dr11": run_walk_dr11();
      "walk_dr12": run_walk_dr12();
      "walk_dr14": run_walk_dr14();
      "walk_ecc_single": run_walk_ecc_single();
      default: found = 1'b0;
    endcase
  endtask
