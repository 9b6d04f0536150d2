// Top-level smoke testbench

module tb_rbt_top_smoke;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;

  localparam int unsigned FAST_HALF = 5;
  localparam int unsigned FAST_PERIOD = 2 * FAST_HALF;
  localparam int unsigned CORE_PERIOD = 2 * FAST_PERIOD;
  localparam int unsigned WATCHDOG_CYCLES = 20_000;
  localparam int unsigned LATENCY = 200;
  localparam int unsigned WINDOW = 100;
  localparam int unsigned HITS = 4;
  localparam int unsigned HIT_CHANNEL[HITS] = '{3, 17, 40, 127};
  localparam int unsigned HIT_POS[HITS] = '{5, 30, 0, 17};
  // Channel word: enabled, leading edges, dead time 2, no glitch filter
  localparam logic [31:0] CHAN_LEADING = 32'h0000_0011;
  // Channel word: enabled, paired edges, dead time 2, and the walk bit
  localparam logic [31:0] CHAN_PAIRED = 32'h0000_0015;
  localparam logic [31:0] CHAN_WALK = 32'h0001_0000;
  // Hit word bit of the walk mark
  localparam int unsigned WALK_BIT = 50;

  logic clk_fast, clk_core;
  logic rst_fast_n, rst_core_n;
  logic [NUM_CHANNELS-1:0] tap_valid;
  snapshot_t [NUM_CHANNELS-1:0] tap_snapshot;
  tap_cycle_t [NUM_CHANNELS-1:0] tap_cycle;
  tap_cycle_t coarse_tag;
  logic timing_valid;
  logic [DATA_W-1:0] timing_msg;
  logic busy;
  logic [DATA_W-1:0] tdata;
  logic tvalid, tready, tlast;
  logic psel, penable, pwrite;
  apb_addr_t paddr;
  apb_data_t pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr;
  logic irq;

  int unsigned cycle;
  int unsigned errors;
  int unsigned bos_cycle;
  logic [DATA_W-1:0] words[$];
  logic lasts[$];
  int unsigned waits;
  fine_t fine_seen[NUM_CHANNELS];

  rbt_top dut (
      .clk_fast_i     (clk_fast),
      .rst_fast_ni    (rst_fast_n),
      .clk_core_i     (clk_core),
      .rst_core_ni    (rst_core_n),
      .tap_valid_i    (tap_valid),
      .tap_snapshot_i (tap_snapshot),
      .tap_cycle_i    (tap_cycle),
      .coarse_tag_o   (coarse_tag),
      .timing_valid_i (timing_valid),
      .timing_msg_i   (timing_msg),
      .busy_o         (busy),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tlast_o (tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Edge-aligned clocks, core at half the fast rate, first edge after the reset edge
  initial begin
    clk_fast = 1'b0;
    #(FAST_HALF);
    clk_fast = 1'b1;
    forever #(FAST_HALF) clk_fast = ~clk_fast;
  end

  initial begin
    clk_core = 1'b0;
    #(FAST_HALF);
    clk_core = 1'b1;
    forever #(FAST_PERIOD) clk_core = ~clk_core;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_core);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  task automatic core_cycles(int unsigned n);
    repeat (n) @(posedge clk_core);
    #1;
  endtask

  // APB host
  task automatic apb(input bit write, input apb_addr_t addr, input apb_data_t data,
                     output apb_data_t rdata, output logic err, input logic [3:0] strb = 4'hF);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    core_cycles(1);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk_core);
      if (pready) break;
      waits++;
      @(posedge clk_core);
    end
    rdata = prdata;
    err   = pslverr;
    core_cycles(1);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(apb_addr_t addr, apb_data_t data);
    apb_data_t rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("APB write 0x%03h refused", addr));
  endtask

  task automatic read(apb_addr_t addr, output apb_data_t data);
    logic err;
    apb(1'b0, addr, '0, data, err);
    if (err) fail($sformatf("APB read 0x%03h refused", addr));
  endtask

  // Timing receiver: one message, sampled at the next core edge
  task automatic send_message(logic [2:0] kind, event_num_t number);
    timing_msg_t msg;
    int unsigned spill_time;
    spill_time = 2 * (cycle + 1 - bos_cycle);
    msg = '{
        kind: kind,
        event_type: 5'd3,
        event_num: number,
        spill_num: 16'd7,
        ref_tick: kind == MSG_BOS ? '0 : ref_tick_t'(spill_time >> REF_TICK_SHIFT)
    };
    timing_msg = msg;
    timing_valid = 1'b1;
    core_cycles(1);
    timing_valid = 1'b0;
    timing_msg   = $urandom;
  endtask

  // Tap-latch macro: a rising edge at a position, delivered a few fast cycles after its period
  task automatic send_edge(int unsigned channel, int unsigned pos, bit rising, int unsigned delay);
    tap_cycle_t tag;
    snapshot_t  taps;
    @(posedge clk_fast);
    #1;
    tag = coarse_tag;
    for (int t = 0; t < TAPS; t++) taps[t] = (t >= pos) ? rising : !rising;
    repeat (delay) @(posedge clk_fast);
    #1;
    tap_valid[channel] = 1'b1;
    tap_snapshot[channel] = taps;
    tap_cycle[channel] = tag;
    @(posedge clk_fast);
    #1;
    tap_valid[channel] = 1'b0;
    tap_snapshot[channel] = $urandom;
  endtask

  // AXI4-Stream sink with random backpressure
  always @(posedge clk_core) begin
    if (tvalid && tready) begin
      words.push_back(tdata);
      lasts.push_back(tlast);
    end
    #1 tready <= ($urandom_range(0, 3) != 0);
  end

  // Program the window and a few channels, then apply
  task automatic configure();
    apb_data_t rdata;
    write(ADDR_LATENCY, LATENCY);
    write(ADDR_WINDOW, WINDOW);
    foreach (HIT_CHANNEL[h]) write(ADDR_CHAN_CFG + apb_addr_t'(4 * HIT_CHANNEL[h]), CHAN_LEADING);
    write(ADDR_CTRL, 32'h1 << CTRL_APPLY);
    read(ADDR_LATENCY + ACTIVE_OFFSET, rdata);
    if (rdata !== LATENCY) fail($sformatf("active latency %0d", rdata));
  endtask

  // Open a spill and check that time is valid
  task automatic begin_spill();
    apb_data_t rdata;
    bos_cycle = cycle + 1;
    send_message(MSG_BOS, '0);
    core_cycles(5);
    read(ADDR_STATUS, rdata);
    if (rdata[1:0] !== 2'b11) begin
      fail($sformatf("STATUS 0x%08h: spill not open or time invalid", rdata));
    end
  endtask

  // Send a pulse on each hit channel, then a trigger whose window holds their leading edges
  task automatic hits_and_trigger(event_num_t number);
    core_cycles(20);
    for (int h = 0; h < HITS; h++) begin
      automatic int unsigned channel = HIT_CHANNEL[h];
      automatic int unsigned pos = HIT_POS[h];
      automatic int unsigned delay = 1 + h * 2;
      fork
        begin
          send_edge(channel, pos, 1'b1, delay);
          repeat (6) @(posedge clk_fast);
          send_edge(channel, 10, 1'b0, delay);
        end
      join_none
    end
    wait fork;
    core_cycles((LATENCY - WINDOW / 2) / 2);
    send_message(MSG_TRIGGER, number);
  endtask

  // Wait for one event and check its structure
  task automatic check_event(event_num_t number, int unsigned hits, bit time_invalid);
    header0_word_t header0;
    header1_word_t header1;
    hit_word_t hit;
    trailer_word_t trailer;
    int unsigned seen[NUM_CHANNELS];
    while (lasts.size() == 0 || !lasts[$]) core_cycles(1);
    core_cycles(50);
    $display("tb_rbt_top_smoke: event %0d, %0d words", number, words.size());
    if (words.size() != hits + 3)
      fail($sformatf("%0d words, expected %0d", words.size(), hits + 3));
    if (words.size() >= 3) begin
      header0 = header0_word_t'(words[0]);
      header1 = header1_word_t'(words[1]);
      trailer = trailer_word_t'(words[$]);
      if (header0.tag !== TAG_HEADER0) fail("first word is not header 0");
      if (header0.event_num !== number || header0.event_type !== 5'd3 ||
          header0.spill_num !== 16'd7) begin
        fail("header 0 identity");
      end
      if (header0.window_len !== window_t'(WINDOW)) fail("header 0 window");
      if (header1.tag !== TAG_HEADER1) fail("second word is not header 1");
      if (header1.flags.lost || header1.flags.time_invalid !== time_invalid ||
          header1.flags.no_spill) begin
        fail($sformatf("header 1 flags %b", header1.flags));
      end
      if (trailer.tag !== TAG_TRAILER) fail("last word is not a trailer");
      if (trailer.word_count !== word_count_t'(words.size())) begin
        fail($sformatf("trailer word count %0d", trailer.word_count));
      end
      foreach (seen[c]) seen[c] = 0;
      for (int w = 2; w < words.size() - 1; w++) begin
        hit = hit_word_t'(words[w]);
        if (hit.tag !== TAG_HIT) fail($sformatf("word %0d is not a hit", w));
        if (words[w][WALK_BIT:39] !== '0) fail($sformatf("word %0d: walk or reserved bits set", w));
        if (hit.kind !== KIND_LEADING) fail($sformatf("word %0d kind %0d", w, hit.kind));
        if (hit.rel_coarse >= window_t'(WINDOW)) fail($sformatf("word %0d outside the window", w));
        seen[hit.channel]++;
        fine_seen[hit.channel] = hit.fine;
      end
      if (hits != 0) begin
        if (trailer.loss_mask !== '0) fail("trailer loss mask");
        foreach (HIT_CHANNEL[h]) begin
          if (seen[HIT_CHANNEL[h]] != 1) begin
            fail($sformatf("channel %0d: %0d hits", HIT_CHANNEL[h], seen[HIT_CHANNEL[h]]));
          end
        end
      end
    end
    foreach (lasts[w]) begin
      if (lasts[w] !== (w == lasts.size() - 1))
        fail($sformatf("tlast %b on word %0d", lasts[w], w));
    end
    words.delete();
    lasts.delete();
  endtask

  task automatic check_counter(counter_e index, apb_data_t expected);
    apb_data_t rdata;
    read(ADDR_COUNTERS + apb_addr_t'(4 * index), rdata);
    if (rdata !== expected)
      fail($sformatf("%s counter %0d, expected %0d", index.name(), rdata, expected));
  endtask

  // A fast-domain reset alone: the core keeps running, time turns invalid until begin-of-spill
  task automatic fast_reset_alone();
    apb_data_t rdata;
    $display("tb_rbt_top_smoke: fast-domain reset alone");
    #3 rst_fast_n = 1'b0;
    core_cycles(10);
    read(ADDR_ID, rdata);
    if (rdata !== ID_VALUE) fail("APB read during a fast reset");
    if (coarse_tag !== '0) fail("coarse tag not 0 during a fast reset");
    #3 rst_fast_n = 1'b1;
    core_cycles(10);
    read(ADDR_STATUS, rdata);
    if (rdata[1] !== 1'b0) fail("time still valid after a fast reset");
    read(ADDR_STICKY, rdata);
    if (rdata[11] !== 1'b1) fail("sticky time_invalid not set by a fast reset");
    hits_and_trigger(24'd2);
    check_event(24'd2, 0, 1'b1);
    begin_spill();
    hits_and_trigger(24'd3);
    check_event(24'd3, HITS, 1'b0);
  endtask

  // A core-domain reset alone: no transfer is taken, configuration returns to reset values
  task automatic core_reset_alone();
    apb_data_t rdata;
    logic err;
    $display("tb_rbt_top_smoke: core-domain reset alone");
    #3 rst_core_n = 1'b0;
    core_cycles(10);
    if (pready !== 1'b0 || tvalid !== 1'b0) fail("pready or tvalid high during a core reset");
    fork
      apb(1'b0, ADDR_LATENCY, '0, rdata, err);
      begin
        core_cycles(10);
        if (pready !== 1'b0) fail("pready high during a core reset");
        #3 rst_core_n = 1'b1;
      end
    join
    if (err || rdata !== apb_data_t'(LATENCY_RESET))
      fail($sformatf("LATENCY 0x%08h after a core reset", rdata));
    read(ADDR_CHAN_CFG + 4 * HIT_CHANNEL[0], rdata);
    if (rdata !== 32'h14) fail($sformatf("CHAN_CFG 0x%08h after a core reset", rdata));
    configure();
    begin_spill();
    hits_and_trigger(24'd10);
    check_event(24'd10, HITS, 1'b0);
    check_counter(CNT_EVENTS, 1);
  endtask

  // Load a walk table through the window, swap it in at begin-of-spill and check that one
  // channel's paired hit is corrected by the table's constant offset and another is not
  task automatic walk_window();
    localparam int unsigned CHANNEL = 84;
    localparam int unsigned OTHER = 85;
    localparam int unsigned GROUP = CHANNEL / GROUP_CHANNELS;
    localparam int unsigned ANSWER_BOUND = 16;
    localparam int unsigned OFFSET = 1000;
    localparam int unsigned POS = 9;
    apb_data_t rdata;
    logic err;
    apb_data_t entry[32];
    int unsigned time_of[2];
    logic [DATA_W-1:0] hit_of[2];
    int unsigned found;
    $display("tb_rbt_top_smoke: walk window and swap");
    read(ADDR_WALK_SHIFT, rdata);
    if (rdata !== 32'd9) fail($sformatf("WALK_SHIFT %0d after reset", rdata));
    read(ADDR_WALK_SHIFT + ACTIVE_OFFSET, rdata);
    if (rdata !== 32'd9) fail($sformatf("active WALK_SHIFT %0d after reset", rdata));
    read(ADDR_WALK_STATUS, rdata);
    if (rdata !== '0) fail($sformatf("WALK_STATUS 0x%08h after reset", rdata));
    for (int k = 0; k < 4; k++) begin
      read(ADDR_WALK_LOADED + apb_addr_t'(4 * k), rdata);
      if (rdata !== '0) fail($sformatf("WALK_LOADED[%0d] 0x%08h after reset", k, rdata));
    end
    apb(1'b1, ADDR_WALK_SHIFT, 32'd15, rdata, err);
    if (!err) fail("WALK_SHIFT 15 taken");

    // Write the 32 entries of the inactive bank: a constant offset, the slope in the bits
    // that a lane write changes later
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd0});
    for (int s = 0; s < 32; s++) begin
      entry[s] = apb_data_t'(OFFSET);
      write(ADDR_WALK_DATA, entry[s]);
      if (waits > ANSWER_BOUND) fail($sformatf("walk entry write took %0d wait states", waits));
    end
    read(ADDR_WALK_ADDR, rdata);
    if (rdata !== {19'd0, 1'b1, 7'(CHANNEL + 1), 5'd0}) begin
      fail($sformatf("WALK_ADDR 0x%08h after 32 writes", rdata));
    end
    read(ADDR_WALK_LOADED + 4 * (CHANNEL / 32), rdata);
    if (rdata !== 32'h1 << (CHANNEL % 32)) fail($sformatf("WALK_LOADED 0x%08h", rdata));

    // A write of lane 2 sets the slope bits and keeps the offset, then the entry is restored
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd6});
    apb(1'b1, ADDR_WALK_DATA, 32'h0023_0000, rdata, err, 4'b0100);
    if (err) fail("walk write of one lane refused");
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd6});
    read(ADDR_WALK_DATA, rdata);
    if (rdata !== (32'h0023_0000 | apb_data_t'(OFFSET))) begin
      fail($sformatf("walk entry after a lane write reads 0x%08h", rdata));
    end
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd6});
    write(ADDR_WALK_DATA, entry[6]);

    // Read the entries back
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd0});
    for (int s = 0; s < 32; s++) begin
      read(ADDR_WALK_DATA, rdata);
      if (rdata !== entry[s]) fail($sformatf("walk entry %0d reads 0x%08h", s, rdata));
      if (waits > ANSWER_BOUND) fail($sformatf("walk entry read took %0d wait states", waits));
    end

    // The active bank refuses writes and keeps the pointer
    write(ADDR_WALK_ADDR, {19'd0, 1'b0, 7'(CHANNEL), 5'd4});
    apb(1'b1, ADDR_WALK_DATA, 32'h55, rdata, err);
    if (!err) fail("walk write into the active bank taken");
    read(ADDR_WALK_ADDR, rdata);
    if (rdata !== {19'd0, 1'b0, 7'(CHANNEL), 5'd4}) fail($sformatf("WALK_ADDR 0x%08h", rdata));

    // Turn the walk bit on for one of two paired channels, request the swap and begin a spill
    write(ADDR_CHAN_CFG + 4 * CHANNEL, CHAN_PAIRED | CHAN_WALK);
    write(ADDR_CHAN_CFG + 4 * OTHER, CHAN_PAIRED);
    write(ADDR_WALK_SWAP, 32'h1 << GROUP);
    read(ADDR_WALK_STATUS, rdata);
    if (rdata !== 32'h1 << GROUP) fail($sformatf("WALK_STATUS 0x%08h after the request", rdata));
    write(ADDR_WALK_ADDR, {19'd0, 1'b1, 7'(CHANNEL), 5'd4});
    apb(1'b1, ADDR_WALK_DATA, 32'h55, rdata, err);
    if (!err) fail("walk write taken while the swap is requested");
    begin_spill();
    read(ADDR_WALK_STATUS, rdata);
    if (rdata !== ((32'h1 << (8 + GROUP)) | (32'h1 << (16 + GROUP)) | (32'h1 << (24 + GROUP))))
    begin
      fail($sformatf("WALK_STATUS 0x%08h while the swap is pending", rdata));
    end
    // Wait for the group's stream to pass the begin-of-spill
    for (int t = 0; t < 100 && rdata[8+GROUP]; t++) read(ADDR_WALK_STATUS, rdata);
    if (rdata !== ((32'h1 << (16 + GROUP)) | (32'h1 << (24 + GROUP)))) begin
      fail($sformatf("WALK_STATUS 0x%08h after the swap", rdata));
    end
    read(ADDR_WALK_LOADED + 4 * (CHANNEL / 32), rdata);
    if (rdata !== '0) fail($sformatf("WALK_LOADED 0x%08h after the swap", rdata));
    check_counter(CNT_WALK_SWAPS, 1);
    read(ADDR_CHAN_CFG_ACTIVE + 4 * CHANNEL, rdata);
    if (rdata !== (CHAN_PAIRED | CHAN_WALK)) fail($sformatf("active CHAN_CFG 0x%08h", rdata));

    // One pulse of equal edges on both channels, in the middle of a window
    core_cycles(20);
    fork
      begin
        send_edge(CHANNEL, POS, 1'b1, 2);
        repeat (8) @(posedge clk_fast);
        send_edge(CHANNEL, 20, 1'b0, 2);
      end
      begin
        send_edge(OTHER, POS, 1'b1, 2);
        repeat (8) @(posedge clk_fast);
        send_edge(OTHER, 20, 1'b0, 2);
      end
    join
    core_cycles((LATENCY - WINDOW / 2) / 2);
    send_message(MSG_TRIGGER, 24'd30);
    while (lasts.size() == 0 || !lasts[$]) core_cycles(1);
    core_cycles(50);
    found = 0;
    if (words.size() != 5) fail($sformatf("walk event of %0d words, expected 5", words.size()));
    for (int w = 2; w < words.size() - 1; w++) begin
      automatic hit_word_t hit = hit_word_t'(words[w]);
      automatic int unsigned index = hit.channel == 7'(CHANNEL) ? 0 : 1;
      if (hit.kind !== KIND_PAIRED) fail($sformatf("walk event word %0d kind %0d", w, hit.kind));
      if (words[w][49:39] !== '0) fail($sformatf("walk event word %0d reserved bits set", w));
      if (words[w][WALK_BIT] !== (index == 0)) begin
        fail($sformatf("channel %0d walk bit %b", hit.channel, words[w][WALK_BIT]));
      end
      time_of[index] = 512 * hit.rel_coarse + hit.fine;
      hit_of[index] = words[w];
      found++;
    end
    if (found == 2) begin
      if (hit_of[0][18:0] !== hit_of[1][18:0]) fail("ToT differs between the two channels");
      if (time_of[1] - time_of[0] != OFFSET) begin
        fail($sformatf("corrected time %0d, uncorrected %0d: difference is not %0d", time_of[0],
                       time_of[1], OFFSET));
      end
    end
    words.delete();
    lasts.delete();
  endtask

  // Load a correction table through the window, swap it in at begin-of-spill and check that
  // the channel's hits use it while the others stay uncalibrated
  task automatic calib_window();
    localparam int unsigned CHANNEL = HIT_CHANNEL[2];
    localparam int unsigned GROUP = CHANNEL / GROUP_CHANNELS;
    localparam int unsigned OTHER = CHANNEL + 1;
    localparam int unsigned ANSWER_BOUND = 16;
    apb_data_t rdata;
    logic err;
    fine_t table_value[32];
    $display("tb_rbt_top_smoke: calibration window");
    read(ADDR_CALIB_BANK, rdata);
    if (rdata !== '0) fail($sformatf("CALIB_BANK 0x%08h after reset", rdata));

    // Start and abort a histogram on a channel next to the loaded one
    write(ADDR_CALIB_START + 4 * (OTHER / 32), 32'h1 << (OTHER % 32));
    read(ADDR_CALIB_RUNNING + 4 * (OTHER / 32), rdata);
    if (rdata !== 32'h1 << (OTHER % 32)) fail($sformatf("CALIB_RUNNING 0x%08h after start", rdata));
    write(ADDR_CALIB_ABORT + 4 * (OTHER / 32), 32'h1 << (OTHER % 32));
    read(ADDR_CALIB_RUNNING + 4 * (OTHER / 32), rdata);
    if (rdata !== '0) fail($sformatf("CALIB_RUNNING 0x%08h after abort", rdata));

    // Write the 32 entries of the inactive bank, entry 31 last
    write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b1, 7'(CHANNEL), 5'd0});
    for (int b = 0; b < 32; b++) begin
      table_value[b] = fine_t'(16 * b + 3 + b % 5);
      write(ADDR_CALIB_DATA, apb_data_t'(table_value[b]));
      if (waits > ANSWER_BOUND) fail($sformatf("table write took %0d wait states", waits));
    end
    read(ADDR_CALIB_ADDR, rdata);
    if (rdata !== {18'd0, 1'b0, 1'b1, 7'(CHANNEL + 1), 5'd0}) begin
      fail($sformatf("CALIB_ADDR 0x%08h after 32 writes", rdata));
    end
    read(ADDR_CALIB_DONE + 4 * (CHANNEL / 32), rdata);
    if (rdata !== 32'h1 << (CHANNEL % 32))
      fail($sformatf("CALIB_DONE 0x%08h after loading", rdata));

    // Read the entries back
    write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b1, 7'(CHANNEL), 5'd0});
    for (int b = 0; b < 32; b++) begin
      read(ADDR_CALIB_DATA, rdata);
      if (rdata !== apb_data_t'(table_value[b])) begin
        fail($sformatf("table entry %0d reads 0x%08h, expected 0x%03h", b, rdata, table_value[b]));
      end
      if (waits > ANSWER_BOUND) fail($sformatf("table read took %0d wait states", waits));
    end

    // A write of one byte lane keeps the other bits of the entry
    for (int lane = 0; lane < 2; lane++) begin
      automatic apb_data_t data = lane == 0 ? 32'hFFFF_FFAA : 32'hFFFF_FF00;
      automatic fine_t expected = lane == 0 ? {table_value[9][8], 8'hAA} : {1'b1, 8'hAA};
      write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b1, 7'(CHANNEL), 5'd9});
      apb(1'b1, ADDR_CALIB_DATA, data, rdata, err, 4'b0001 << lane);
      if (err) fail("write of one lane refused");
      if (waits > ANSWER_BOUND) fail($sformatf("write of one lane took %0d wait states", waits));
      write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b1, 7'(CHANNEL), 5'd9});
      read(ADDR_CALIB_DATA, rdata);
      if (rdata !== apb_data_t'(expected)) begin
        fail($sformatf(
             "entry after a write of lane %0d reads 0x%08h, expected 0x%03h", lane, rdata, expected
             ));
      end
    end
    write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b1, 7'(CHANNEL), 5'd9});
    write(ADDR_CALIB_DATA, apb_data_t'(table_value[9]));

    // The active bank and the histogram refuse writes and keep the pointer
    write(ADDR_CALIB_ADDR, {18'd0, 1'b0, 1'b0, 7'(CHANNEL), 5'd4});
    apb(1'b1, ADDR_CALIB_DATA, 32'h55, rdata, err);
    if (!err) fail("write into the active bank taken");
    write(ADDR_CALIB_ADDR, {18'd0, 1'b1, 1'b0, 7'(CHANNEL), 5'd4});
    apb(1'b1, ADDR_CALIB_DATA, 32'h55, rdata, err);
    if (!err) fail("histogram write taken");
    read(ADDR_CALIB_ADDR, rdata);
    if (rdata !== {18'd0, 1'b1, 1'b0, 7'(CHANNEL), 5'd4}) begin
      fail($sformatf("CALIB_ADDR 0x%08h after refused writes", rdata));
    end

    // Enable the tables and swap at the next begin-of-spill
    write(ADDR_CALIB_ENABLE, 32'h1);
    begin_spill();
    core_cycles(20);
    read(ADDR_CALIB_BANK, rdata);
    if (rdata[GROUP] !== 1'b1 || rdata[16+GROUP] !== 1'b1 || rdata[7:0] !== 8'(1 << GROUP)) begin
      fail($sformatf("CALIB_BANK 0x%08h after the swap", rdata));
    end
    read(ADDR_CALIB_DONE + 4 * (CHANNEL / 32), rdata);
    if (rdata !== '0) fail($sformatf("CALIB_DONE 0x%08h after the swap", rdata));
    check_counter(CNT_CALIB_SWAPS, 1);
    read(ADDR_CALIB_ENABLE + ACTIVE_OFFSET, rdata);
    if (rdata !== 32'h1) fail("CALIB_ENABLE not active after begin-of-spill");

    // The loaded channel's hits take the table, the others stay uncalibrated
    hits_and_trigger(24'd40);
    check_event(24'd40, HITS, 1'b0);
    foreach (HIT_CHANNEL[h]) begin
      automatic fine_t expected = (h == 2) ? table_value[HIT_POS[h]] : fine_t'(HIT_POS[h] * 16 + 8);
      if (fine_seen[HIT_CHANNEL[h]] !== expected) begin
        fail($sformatf(
             "channel %0d fine %0d, expected %0d",
             HIT_CHANNEL[h],
             fine_seen[HIT_CHANNEL[h]],
             expected
             ));
      end
    end
    read(ADDR_STATUS, rdata);
    if (rdata[5] !== 1'b0) fail("STATUS.streaming set in triggered mode");
  endtask

  initial begin
    apb_data_t rdata;
    errors = 0;
    bos_cycle = 0;

    // Assert both resets with a falling edge before the first clock edge. A pin that starts
    // low gives no edge, so flops and reset synchronizers would keep their random start
    // values until the first clock.
    rst_fast_n = 1'b1;
    rst_core_n = 1'b1;
    #1;
    rst_fast_n = 1'b0;
    rst_core_n = 1'b0;

    tap_valid = '0;
    tap_snapshot = '0;
    tap_cycle = '0;
    timing_valid = 1'b0;
    timing_msg = '0;
    tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Reset both domains
    $display("tb_rbt_top_smoke: reset");
    core_cycles(10);
    rst_fast_n = 1'b1;
    rst_core_n = 1'b1;
    core_cycles(10);
    read(ADDR_ID, rdata);
    if (rdata !== ID_VALUE) fail($sformatf("ID 0x%08h", rdata));

    $display("tb_rbt_top_smoke: programming and begin-of-spill");
    configure();
    begin_spill();

    $display("tb_rbt_top_smoke: hits and trigger");
    hits_and_trigger(24'd1);
    check_event(24'd1, HITS, 1'b0);
    check_counter(CNT_EVENTS, 1);
    check_counter(CNT_TRIGGERS, 1);

    walk_window();

    if ($test$plusargs("calib")) calib_window();

    if ($test$plusargs("resets")) begin
      fast_reset_alone();
      core_reset_alone();
    end

    if (errors != 0) $fatal(1, "tb_rbt_top_smoke: %0d errors", errors);
    $display("tb_rbt_top_smoke: PASS");
    $finish;
  end

endmodule
