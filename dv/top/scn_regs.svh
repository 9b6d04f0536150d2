// Register scenarios

  rbt_ref_regs_pkg::rbt_ref_regs spec_regs;
  int regs_wrong;

  //--------------------------------------------------------------------------------------
  // Register access tasks
  //--------------------------------------------------------------------------------------

  // Print the first few mismatches of a sweep and count them all
  function automatic void regs_miss(string text);
    regs_wrong++;
    if (regs_wrong <= 10) $display("  mismatch: %s", text);
  endfunction

  // Read one register and compare it with the register model where the model knows it
  task automatic regs_read_model(apb_addr_t addr);
    rbt_ref_regs_pkg::ref_read_t expected;
    apb_data_t value;
    bit error;
    expected = spec_regs.read(addr);
    u_apb.read(addr, value, error);
    if (error != expected.error)
      regs_miss($sformatf("read 0x%03h: pslverr %0d, expected %0d", addr, error, expected.error));
    else if (!error && expected.known && (value & expected.mask) != (expected.value & expected.mask))
      regs_miss($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, value, expected.value));
  endtask

  // Read one register and compare it with a given value
  task automatic regs_read_expect(apb_addr_t addr, apb_data_t expected, apb_data_t mask = '1);
    apb_data_t value;
    bit error;
    u_apb.read(addr, value, error);
    if (error) regs_miss($sformatf("read 0x%03h refused", addr));
    else if ((value & mask) != (expected & mask))
      regs_miss($sformatf("read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, value,
                          expected, mask));
  endtask

  // Write through the register model, which predicts pslverr and the new state
  task automatic regs_write_model(apb_addr_t addr, apb_data_t data, logic [3:0] strobe,
                                  output bit error);
    rbt_ref_regs_pkg::rbt_ref_regs saved;
    bit expected_error;
    bit apply;
    bit clear_counters;
    bit either;
    apb_data_t sticky_clear;
    saved = new spec_regs;
    expected_error = spec_regs.write(addr, data, strobe, apply, clear_counters, sticky_clear,
                                     either);
    u_apb.write(addr, data, strobe, error);
    if (!either && error != expected_error)
      regs_miss($sformatf("write 0x%03h data 0x%08h strobe %b: pslverr %0d, expected %0d", addr,
                          data, strobe, error, expected_error));
    if (error) spec_regs = saved;
    else if (apply) spec_regs.copy();
  endtask

  // Write with the outcome the specification table gives, and read the register back
  task automatic regs_write_limit(apb_addr_t addr, apb_data_t data, bit refused);
    bit error;
    bit either;
    bit apply;
    bit clear_counters;
    apb_data_t sticky_clear;
    rbt_ref_regs_pkg::rbt_ref_regs probe;
    probe = new spec_regs;
    if (probe.write(addr, data, 4'b1111, apply, clear_counters, sticky_clear, either) != refused)
      regs_miss($sformatf("register model disagrees on 0x%08h at 0x%03h", data, addr));
    regs_write_model(addr, data, 4'b1111, error);
    if (error != refused)
      regs_miss($sformatf("0x%08h at 0x%03h: pslverr %0d, expected %0d", data, addr, error,
                          refused));
    regs_read_model(addr);
  endtask

  // Every configuration register, shadow and active, against the model
  task automatic regs_sweep_config();
    regs_read_model(ADDR_IRQ_MASK);
    regs_read_model(ADDR_RATE_GATE);
    regs_read_model(ADDR_CTRL);
    for (int i = 0; i < 8; i++) begin
      regs_read_model(ADDR_LATENCY + apb_addr_t'(4 * i));
      regs_read_model(ADDR_LATENCY + ACTIVE_OFFSET + apb_addr_t'(4 * i));
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      regs_read_model(ADDR_CHAN_CFG + apb_addr_t'(4 * c));
      regs_read_model(ADDR_CHAN_CFG_ACTIVE + apb_addr_t'(4 * c));
    end
    regs_read_model(ADDR_WALK_SHIFT);
    regs_read_model(ADDR_WALK_SHIFT + ACTIVE_OFFSET);
    regs_read_model(ADDR_WALK_SWAP);
  endtask

  // Report a sweep as one check and start the next count
  function automatic void regs_report(string what);
    check(regs_wrong == 0, $sformatf("%s (%0d mismatches)", what, regs_wrong));
    regs_wrong = 0;
  endfunction

  // Wait for the falling core edge after rising edge 'target'; call only at a falling edge
  task automatic regs_at(longint target);
    while (core_cycles < target) @(negedge clk_core_i);
  endtask

  function automatic apb_addr_t chan_addr(apb_addr_t base, int channel);
    return base + apb_addr_t'(4 * channel);
  endfunction

  // Mirror in the register model a write made by another task
  function automatic void regs_mirror(apb_addr_t addr, apb_data_t data);
    bit apply;
    bit clear_counters;
    bit either;
    apb_data_t sticky_clear;
    void'(spec_regs.write(addr, data, 4'b1111, apply, clear_counters, sticky_clear, either));
    if (apply) spec_regs.copy();
  endfunction

  // Mirror a begin-of-spill in the register model
  task automatic regs_begin_spill();
    u_timing.begin_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    spec_regs.copy();
    spec_regs.spill_open = 1'b1;
  endtask

  task automatic regs_end_spill();
    u_timing.end_spill();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    spec_regs.spill_open = 1'b0;
  endtask

  // Unmapped addresses, one or more in every gap of the map
  function automatic void regs_unmapped(ref apb_addr_t list[$]);
    list = '{12'h01C, 12'h0D8, 12'h0FC, 12'h100, 12'h104, 12'h11C, 12'h14C, 12'h1FC, 12'h26C,
             12'h3FC, 12'hC00, 12'hD10, 12'hFFC};
  endfunction

  // Read-only addresses, a few of each kind
  function automatic void regs_read_only(ref apb_addr_t list[$]);
    list = '{ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_WALK_STATUS, ADDR_WALK_SHIFT + ACTIVE_OFFSET};
    for (int k = 0; k < 4; k++) list.push_back(ADDR_WALK_LOADED + apb_addr_t'(4 * k));
    list.push_back(ADDR_PACK + ACTIVE_OFFSET);
    list.push_back(ADDR_PACK_TOT_BITS + ACTIVE_OFFSET);
    for (int i = 0; i < 8; i++) list.push_back(ADDR_LATENCY + ACTIVE_OFFSET + apb_addr_t'(4 * i));
    for (int n = 0; n < 19; n++) list.push_back(ADDR_COUNTERS + apb_addr_t'(4 * n));
    for (int k = 0; k < 4; k++) begin
      int c;
      c = k == 0 ? 0 : k == 1 ? 1 : k == 2 ? 77 : 127;
      list.push_back(chan_addr(ADDR_CHAN_HITS, c));
      list.push_back(chan_addr(ADDR_CHAN_LOSSES, c));
      list.push_back(chan_addr(ADDR_CHAN_CFG_ACTIVE, c));
    end
  endfunction

  // Random register write value, in range about three times in four
  function automatic apb_data_t regs_random_value(int index);
    int high;
    int limit;
    case (index)
      0: return $urandom_range(3) == 0 ? $urandom_range(16383) : $urandom_range(15926, 16);
      1: return $urandom_range(3) == 0 ? $urandom_range(2047) : $urandom_range(1991, 1);
      2: return $urandom_range(2047);
      3: return $urandom_range(1023);
      4: return $urandom_range(65535);
      default: begin
        limit = index == 5 ? 32 : index == 6 ? 64 : 256;
        high = $urandom_range(3) == 0 ? $urandom_range(1023) : $urandom_range(limit);
        return (apb_data_t'(high) << 16) |
            apb_data_t'($urandom_range(3) == 0 ? $urandom_range(1023) : $urandom_range(high));
      end
    endcase
  endfunction

  // Random valid channel word
  function automatic apb_data_t regs_random_chan();
    return chan_word($urandom_range(1), edge_mode_e'($urandom_range(3)), $urandom_range(63, 2),
                     $urandom_range(64));
  endfunction

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // Every register's value after reset, and the unmapped gaps
  task automatic run_regs_reset();
    apb_addr_t list[$];
    apb_data_t value;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;
    $display("[%0.0f ns] reading every register after reset", $realtime / 1000.0);

    regs_read_expect(ADDR_ID, 32'h5254_4443);
    regs_read_expect(ADDR_VERSION, 32'h0001_0000);
    regs_report("ID and VERSION");

    regs_read_expect(ADDR_CTRL, 32'h0);
    regs_read_expect(ADDR_STATUS, 32'h0);
    regs_read_expect(ADDR_STICKY, 32'h0, ~(32'h1 << 11));
    regs_read_expect(ADDR_IRQ_MASK, 32'h0);
    regs_read_expect(ADDR_RATE_GATE, 32'd311_040);
    regs_report("CTRL, STATUS, STICKY (time_invalid either way), IRQ_MASK and RATE_GATE");
    check(irq_o === 1'b0, "irq_o low after reset");

    // Read the global configuration and its active copy
    regs_read_expect(ADDR_LATENCY, 32'd7963);
    regs_read_expect(ADDR_WINDOW, 32'd62);
    regs_read_expect(ADDR_HIT_LIMIT, 32'd2047);
    regs_read_expect(ADDR_ORPHAN_TIMEOUT, 32'd249);
    regs_read_expect(ADDR_RESYNC_OFFSET, 32'd0);
    regs_read_expect(ADDR_BUSY_TRIGGER, {16'd24, 16'd8});
    regs_read_expect(ADDR_BUSY_FRAGMENT, {16'd48, 16'd16});
    regs_read_expect(ADDR_BUSY_READOUT, {16'd192, 16'd64});
    regs_read_expect(12'h120, 32'd7963);
    regs_read_expect(12'h124, 32'd62);
    regs_read_expect(12'h128, 32'd2047);
    regs_read_expect(12'h12C, 32'd249);
    regs_read_expect(12'h130, 32'd0);
    regs_read_expect(12'h134, {16'd24, 16'd8});
    regs_read_expect(12'h138, {16'd48, 16'd16});
    regs_read_expect(12'h13C, {16'd192, 16'd64});
    regs_report("global configuration and its active copy at reset values");

    for (int n = 0; n < 19; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    regs_report("19 counters read 0");

    regs_read_expect(ADDR_WALK_SHIFT, 32'd9);
    regs_read_expect(ADDR_WALK_SHIFT + ACTIVE_OFFSET, 32'd9);
    regs_read_expect(ADDR_WALK_SWAP, 32'h0);
    regs_read_expect(ADDR_WALK_STATUS, 32'h0);
    regs_read_expect(ADDR_WALK_ADDR, 32'h0);
    for (int k = 0; k < 4; k++) regs_read_expect(ADDR_WALK_LOADED + apb_addr_t'(4 * k), 32'h0);
    regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * CNT_WALK_SWAPS), 32'h0);
    regs_report("walk registers and WALK_SWAPS at reset values");

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      regs_read_expect(chan_addr(ADDR_CHAN_CFG, c), 32'h0000_0014);
      regs_read_expect(chan_addr(ADDR_CHAN_CFG_ACTIVE, c), 32'h0000_0014);
      regs_read_expect(chan_addr(ADDR_CHAN_HITS, c), 32'h0);
      regs_read_expect(chan_addr(ADDR_CHAN_LOSSES, c), 32'h0);
    end
    regs_report("CHAN_CFG, its active copy, CHAN_HITS and CHAN_LOSSES of 128 channels");

    // Compare the register model with the table above
    regs_sweep_config();
    regs_report("register model agrees with the reset table");

    // Read gaps and unaligned addresses
    regs_unmapped(list);
    foreach (list[i]) begin
      u_apb.read(list[i], value, error);
      if (!error) regs_miss($sformatf("read of unmapped 0x%03h accepted", list[i]));
    end
    for (int k = 0; k < 64; k++) begin
      apb_addr_t addr;
      addr = apb_addr_t'((k * 68) & 12'hffc) | apb_addr_t'(1 + k % 3);
      u_apb.read(addr, value, error);
      if (!error) regs_miss($sformatf("unaligned read 0x%03h accepted", addr));
    end
    regs_report("reads of unmapped and unaligned addresses raise pslverr");
  endtask

  // Write and read back every RW register, limits, strobes and refused writes
  task automatic run_regs_rw();
    apb_addr_t list[$];
    apb_addr_t addr;
    apb_data_t value;
    apb_data_t data;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;

    // Walk a one through every global register, then random values
    $display("[%0.0f ns] walking ones and random values", $realtime / 1000.0);
    for (int i = 0; i < 8; i++) begin
      addr = ADDR_LATENCY + apb_addr_t'(4 * i);
      for (int b = 0; b < 32; b++) begin
        regs_write_model(addr, 32'h1 << b, 4'b1111, error);
        regs_read_model(addr);
        regs_read_model(addr + ACTIVE_OFFSET);
      end
      for (int k = 0; k < 24; k++) begin
        regs_write_model(addr, regs_random_value(i), 4'b1111, error);
        regs_read_model(addr);
        regs_read_model(addr + ACTIVE_OFFSET);
      end
    end
    // Bit 13 (calib_done) of IRQ_MASK is left to the calibration register scenario
    for (int b = 0; b < 32; b++) begin
      if (b != 13) begin
        regs_write_model(ADDR_IRQ_MASK, 32'h1 << b, 4'b1111, error);
        regs_read_model(ADDR_IRQ_MASK);
      end
      regs_write_model(ADDR_RATE_GATE, 32'h1 << b, 4'b1111, error);
      regs_read_model(ADDR_RATE_GATE);
    end
    regs_write_model(ADDR_IRQ_MASK, 32'hffff_dfff, 4'b1111, error);
    regs_read_model(ADDR_IRQ_MASK);
    regs_write_model(ADDR_IRQ_MASK, 32'h0, 4'b1111, error);
    regs_report("walking ones and random values in the global registers, active copies unchanged");

    // Write every channel word, then copy by APPLY
    for (int c = 0; c < NUM_CHANNELS; c++)
      regs_write_model(chan_addr(ADDR_CHAN_CFG, c), regs_random_chan(), 4'b1111, error);
    for (int b = 0; b < 32; b++) begin
      regs_write_model(chan_addr(ADDR_CHAN_CFG, 5), 32'h1 << b, 4'b1111, error);
      regs_read_model(chan_addr(ADDR_CHAN_CFG, 5));
    end
    regs_sweep_config();
    regs_report("CHAN_CFG of 128 channels written and read back, active copies unchanged");
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[3], $sformatf("STATUS 0x%08h: shadow_pending after shadow writes", value));
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    check(!error, "APPLY with no spill open is taken");
    regs_sweep_config();
    regs_report("active copies equal the shadows after APPLY");
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[3], $sformatf("STATUS 0x%08h: shadow_pending clear after APPLY", value));

    // Write each range limit and one past it
    $display("[%0.0f ns] range limits", $realtime / 1000.0);
    regs_write_limit(ADDR_LATENCY, 32'd16, 0);
    regs_write_limit(ADDR_LATENCY, 32'd15, 1);
    regs_write_limit(ADDR_LATENCY, 32'd15926, 0);
    regs_write_limit(ADDR_LATENCY, 32'd15927, 1);
    regs_write_limit(ADDR_LATENCY, 32'd0, 1);
    regs_write_limit(ADDR_LATENCY, 32'd16383, 1);
    regs_write_limit(ADDR_WINDOW, 32'd1, 0);
    regs_write_limit(ADDR_WINDOW, 32'd0, 1);
    regs_write_limit(ADDR_WINDOW, 32'd1991, 0);
    regs_write_limit(ADDR_WINDOW, 32'd1992, 1);
    regs_write_limit(ADDR_WINDOW, 32'd2047, 1);
    regs_write_limit(ADDR_HIT_LIMIT, 32'd0, 0);
    regs_write_limit(ADDR_HIT_LIMIT, 32'd2047, 0);
    regs_write_limit(ADDR_ORPHAN_TIMEOUT, 32'd1, 0);
    regs_write_limit(ADDR_ORPHAN_TIMEOUT, 32'd0, 1);
    regs_write_limit(ADDR_ORPHAN_TIMEOUT, 32'd1023, 0);
    regs_write_limit(ADDR_RESYNC_OFFSET, 32'd0, 0);
    regs_write_limit(ADDR_RESYNC_OFFSET, 32'hffff, 0);
    for (int k = 0; k < 3; k++) begin
      int limit;
      limit = k == 0 ? 32 : k == 1 ? 64 : 256;
      addr = ADDR_BUSY_TRIGGER + apb_addr_t'(4 * k);
      regs_write_limit(addr, {16'(limit), 16'(limit)}, 0);
      regs_write_limit(addr, {16'(limit + 1), 16'(limit)}, 1);
      regs_write_limit(addr, {16'(limit + 1), 16'd0}, 1);
      regs_write_limit(addr, {16'(limit - 1), 16'(limit)}, 1);
      regs_write_limit(addr, {16'd5, 16'd5}, 0);
      regs_write_limit(addr, {16'd5, 16'd6}, 1);
      regs_write_limit(addr, {16'd0, 16'd0}, 0);
      regs_write_limit(addr, {16'd1023, 16'd1}, 1);
      regs_write_limit(addr, {16'(limit), 16'd0}, 0);
    end
    regs_write_limit(ADDR_WALK_SHIFT, 32'd4, 0);
    regs_write_limit(ADDR_WALK_SHIFT, 32'd3, 1);
    regs_write_limit(ADDR_WALK_SHIFT, 32'd14, 0);
    regs_write_limit(ADDR_WALK_SHIFT, 32'd15, 1);
    regs_write_limit(ADDR_WALK_SHIFT, 32'd0, 1);
    regs_write_limit(ADDR_WALK_SHIFT, 32'd9, 0);
    regs_write_limit(ADDR_RATE_GATE, 32'd1, 0);
    regs_write_limit(ADDR_RATE_GATE, 32'd0, 1);
    regs_write_limit(ADDR_RATE_GATE, 32'hffff_ffff, 0);
    regs_write_limit(ADDR_RATE_GATE, 32'd311_040, 0);
    addr = chan_addr(ADDR_CHAN_CFG, 99);
    regs_write_limit(addr, chan_word(1, MODE_LEADING, 2, 0), 0);
    regs_write_limit(addr, chan_word(1, MODE_LEADING, 1, 0), 1);
    regs_write_limit(addr, chan_word(1, MODE_LEADING, 0, 0), 1);
    regs_write_limit(addr, chan_word(1, MODE_TRAILING, 63, 0), 0);
    regs_write_limit(addr, chan_word(1, MODE_PAIRED, 63, 64), 0);
    regs_write_limit(addr, chan_word(1, MODE_PAIRED, 63, 65), 1);
    regs_write_limit(addr, chan_word(1, MODE_OFF, 30, 127), 1);
    regs_write_limit(addr, chan_word(0, MODE_OFF, 2, 0), 0);
    regs_report("each range limit taken and one past it refused");

    // Write with every strobe pattern; the range checks apply to the merged word
    $display("[%0.0f ns] byte strobes", $realtime / 1000.0);
    for (int s = 0; s < 16; s++) begin
      regs_write_model(ADDR_RATE_GATE, $urandom | 32'h1, 4'(s), error);
      regs_read_model(ADDR_RATE_GATE);
      regs_write_model(ADDR_IRQ_MASK, $urandom & 32'hffff_dfff, 4'(s), error);
      regs_read_model(ADDR_IRQ_MASK);
      regs_write_model(ADDR_BUSY_READOUT, regs_random_value(7), 4'(s), error);
      regs_read_model(ADDR_BUSY_READOUT);
      regs_write_model(ADDR_RESYNC_OFFSET, $urandom & 32'hffff, 4'(s), error);
      regs_read_model(ADDR_RESYNC_OFFSET);
      regs_write_model(chan_addr(ADDR_CHAN_CFG, 17), regs_random_chan(), 4'(s), error);
      regs_read_model(chan_addr(ADDR_CHAN_CFG, 17));
      regs_write_model(ADDR_LATENCY, regs_random_value(0), 4'(s), error);
      regs_read_model(ADDR_LATENCY);
    end
    regs_write_limit(ADDR_LATENCY, 32'h0000_1000, 0);
    regs_write_model(ADDR_LATENCY, 32'hffff_ff20, 4'b0001, error);
    check(!error, "LATENCY low byte 0x20 over 0x1000 is taken although the whole word is out of range");
    regs_write_limit(ADDR_LATENCY, 32'h0000_3e00, 0);
    regs_write_model(ADDR_LATENCY, 32'h0000_0040, 4'b0001, error);
    check(error, "LATENCY low byte 0x40 over 0x3e00 (15936) is refused");
    regs_write_model(ADDR_LATENCY, 32'h0000_0036, 4'b0001, error);
    check(!error, "LATENCY low byte 0x36 over 0x3e00 (15926) is taken");
    regs_write_limit(ADDR_BUSY_TRIGGER, {16'd20, 16'd10}, 0);
    regs_write_model(ADDR_BUSY_TRIGGER, {16'd0, 16'd21}, 4'b0001, error);
    check(error, "BUSY_TRIGGER low byte 21 under high 20 is refused");
    regs_write_model(ADDR_BUSY_TRIGGER, {16'd0, 16'd0}, 4'b0000, error);
    check(!error, "write with no strobe is taken");
    regs_read_model(ADDR_LATENCY);
    regs_read_model(ADDR_BUSY_TRIGGER);
    regs_sweep_config();
    regs_report("byte strobes merge lanes and the checks apply to the merged value");

    // Write to gaps, unaligned and read-only addresses, then check that nothing changed
    $display("[%0.0f ns] refused accesses", $realtime / 1000.0);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    regs_unmapped(list);
    foreach (list[i]) begin
      data = $urandom;
      u_apb.write(list[i], data, 4'b1111, error);
      if (!error) regs_miss($sformatf("write to unmapped 0x%03h accepted", list[i]));
      u_apb.read(list[i], value, error);
      if (!error) regs_miss($sformatf("read of unmapped 0x%03h accepted", list[i]));
    end
    for (int i = 0; i < 8; i++) begin
      for (int offset = 1; offset < 4; offset++) begin
        addr = ADDR_LATENCY + apb_addr_t'(4 * i + offset);
        u_apb.write(addr, regs_random_value(i), 4'b1111, error);
        if (!error) regs_miss($sformatf("unaligned write to 0x%03h accepted", addr));
      end
    end
    for (int offset = 1; offset < 4; offset++) begin
      u_apb.write(ADDR_IRQ_MASK + apb_addr_t'(offset), 32'h1fff, 4'b1111, error);
      if (!error) regs_miss("unaligned write to IRQ_MASK accepted");
      u_apb.write(ADDR_RATE_GATE + apb_addr_t'(offset), 32'd77, 4'b1111, error);
      if (!error) regs_miss("unaligned write to RATE_GATE accepted");
      u_apb.write(chan_addr(ADDR_CHAN_CFG, 40) + apb_addr_t'(offset), regs_random_chan(), 4'b1111,
                  error);
      if (!error) regs_miss("unaligned write to CHAN_CFG accepted");
      u_apb.write(ADDR_CTRL + apb_addr_t'(offset), 32'h3, 4'b1111, error);
      if (!error) regs_miss("unaligned write to CTRL accepted");
    end
    regs_read_only(list);
    foreach (list[i]) begin
      u_apb.write(list[i], $urandom, 4'b1111, error);
      if (!error) regs_miss($sformatf("write to read-only 0x%03h accepted", list[i]));
    end
    regs_report("unmapped, unaligned and read-only writes raise pslverr");
    regs_sweep_config();
    regs_read_expect(ADDR_ID, 32'h5254_4443);
    regs_read_expect(ADDR_VERSION, 32'h0001_0000);
    for (int n = 0; n < 19; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    regs_report("nothing changed after the refused writes");
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[3], $sformatf("STATUS 0x%08h: shadow_pending still clear", value));

    // Write CTRL reserved bits and an unstrobed APPLY
    regs_write_model(ADDR_CTRL, 32'hffff_fffc, 4'b1111, error);
    check(!error, "CTRL write with only reserved bits is taken");
    regs_read_expect(ADDR_CTRL, 32'h0);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1110, error);
    regs_read_expect(ADDR_CTRL, 32'h0);
    regs_sweep_config();
    regs_report("CTRL reads 0");
  endtask

  // Reserved bits above a ranged field are ignored, so a word whose field is in range is taken
  task automatic run_regs_reserved();
    apb_data_t value;
    bit error;
    reset_all();
    regs_wrong = 0;
    u_apb.write(ADDR_LATENCY, 32'hffff_c010, 4'b1111, error);
    u_apb.read_ok(ADDR_LATENCY, value);
    check(!error && value == 32'd16,
          $sformatf("LATENCY 0xffffc010: pslverr %0d, reads 0x%08h (16 expected)", error, value));
    u_apb.write(ADDR_WINDOW, 32'h8000_0801, 4'b1111, error);
    u_apb.read_ok(ADDR_WINDOW, value);
    check(!error && value == 32'd1,
          $sformatf("WINDOW 0x80000801: pslverr %0d, reads 0x%08h (1 expected)", error, value));
    u_apb.write(ADDR_HIT_LIMIT, 32'd2048, 4'b1111, error);
    u_apb.read_ok(ADDR_HIT_LIMIT, value);
    check(!error && value == 32'd0,
          $sformatf("HIT_LIMIT 2048: pslverr %0d, reads 0x%08h (0 expected)", error, value));
    u_apb.write(ADDR_ORPHAN_TIMEOUT, 32'h0001_0405, 4'b1111, error);
    u_apb.read_ok(ADDR_ORPHAN_TIMEOUT, value);
    check(!error && value == 32'd5,
          $sformatf("ORPHAN_TIMEOUT 0x00010405: pslverr %0d, reads 0x%08h (5 expected)", error,
                    value));
    u_apb.write(ADDR_RESYNC_OFFSET, 32'hdead_beef, 4'b1111, error);
    u_apb.read_ok(ADDR_RESYNC_OFFSET, value);
    check(!error && value == 32'h0000_beef,
          $sformatf("RESYNC_OFFSET 0xdeadbeef: pslverr %0d, reads 0x%08h", error, value));
    u_apb.write(ADDR_BUSY_FRAGMENT, 32'hfc20_fc10, 4'b1111, error);
    u_apb.read_ok(ADDR_BUSY_FRAGMENT, value);
    check(!error && value == 32'h0020_0010,
          $sformatf("BUSY_FRAGMENT 0xfc20fc10: pslverr %0d, reads 0x%08h", error, value));
    u_apb.write(chan_addr(ADDR_CHAN_CFG, 3), 32'hffff_0000 | chan_word(1, MODE_LEADING, 9, 3),
                4'b1111, error);
    u_apb.read_ok(chan_addr(ADDR_CHAN_CFG, 3), value);
    check(!error && value == (chan_word(1, MODE_LEADING, 9, 3) | (32'h1 << CHAN_CFG_WALK_BIT)),
          $sformatf("CHAN_CFG[3] with reserved bits and walk: pslverr %0d, reads 0x%08h", error, value));
    u_apb.write(ADDR_IRQ_MASK, 32'hffff_dfff, 4'b1111, error);
    u_apb.read_ok(ADDR_IRQ_MASK, value);
    check(!error && value == 32'h0000_dfff,
          $sformatf("IRQ_MASK all ones but calib_done: pslverr %0d, reads 0x%08h", error, value));
    u_apb.write(ADDR_IRQ_MASK, 32'h0, 4'b1111, error);
  endtask

  // Shadow and active copies across spills, and APPLY refused in an open spill
  task automatic run_regs_spill_apply();
    apb_data_t value;
    apb_data_t earlier;
    bit error;
    int last;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    for (int c = 0; c < 16; c++) regs_mirror(chan_addr(ADDR_CHAN_CFG, c),
                                             chan_word(1, MODE_LEADING, 2, 0));
    regs_write_model(ADDR_LATENCY, 32'd400, 4'b1111, error);
    regs_write_model(ADDR_WINDOW, 32'd100, 4'b1111, error);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    check(!error, "APPLY taken with no spill open");
    regs_sweep_config();
    regs_report("active copies after APPLY with no spill");
    u_macro.set_rate(0, 16, 2.0);

    // Trigger before any spill
    u_timing.trigger();
    wait_ns(3000.0);
    last = u_sink.events.size() - 1;
    check(last >= 0 && u_sink.events[last].window_len == 100 &&
          u_sink.events[last].request_flags.no_spill,
          "event before the first spill has window 100 and no_spill");

    // Write shadows in an open spill
    regs_begin_spill();
    regs_write_model(ADDR_WINDOW, 32'd250, 4'b1111, error);
    regs_write_model(ADDR_HIT_LIMIT, 32'd3, 4'b1111, error);
    regs_write_model(chan_addr(ADDR_CHAN_CFG, 16), chan_word(1, MODE_LEADING, 2, 0), 4'b1111,
                     error);
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[0] && value[3], $sformatf("STATUS 0x%08h: spill open, shadow pending", value));
    u_timing.burst(4);
    wait_ns(2000.0);
    read_counter(CNT_TRIGGERS, earlier);
    check(earlier >= 4, $sformatf("TRIGGERS %0d before the refused APPLY", earlier));

    // Try APPLY, alone and with CLEAR_COUNTERS, in the open spill
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    check(error, "APPLY in an open spill is refused");
    regs_write_model(ADDR_CTRL, 32'h3, 4'b1111, error);
    check(error, "APPLY with CLEAR_COUNTERS in an open spill is refused");
    read_counter(CNT_TRIGGERS, value);
    check(value == earlier, $sformatf("TRIGGERS %0d not cleared by the refused write", value));
    regs_sweep_config();
    regs_report("active copies unchanged by the refused APPLY");
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[0] && value[3], $sformatf("STATUS 0x%08h: shadow still pending", value));
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1110, error);
    check(!error, "CTRL with APPLY set but its lane not strobed is taken in an open spill");
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS, 4'b1111, error);
    check(!error, "CLEAR_COUNTERS alone is taken in an open spill");
    read_counter(CNT_TRIGGERS, value);
    check(value == 0, $sformatf("TRIGGERS %0d after CLEAR_COUNTERS", value));

    // Trigger with the old active window
    u_timing.trigger();
    wait_ns(3000.0);
    last = u_sink.events.size() - 1;
    check(u_sink.events[last].window_len == 100, "trigger in the spill uses window 100");

    // Send begin-of-spill and a trigger on the next cycle
    u_timing.begin_spill();
    u_timing.trigger();
    while (u_timing.pending() > 0) wait_core(1);
    wait_core(4);
    spec_regs.copy();
    spec_regs.spill_open = 1'b1;
    wait_ns(3000.0);
    last = u_sink.events.size() - 1;
    check(u_sink.events[last].window_len == 250,
          $sformatf("trigger right after begin-of-spill has window %0d (250 expected)",
                    u_sink.events[last].window_len));
    regs_sweep_config();
    regs_report("shadow copied at begin-of-spill");
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[0] && !value[3], $sformatf("STATUS 0x%08h: spill open, nothing pending", value));

    // Close the spill and APPLY
    regs_end_spill();
    regs_write_model(ADDR_WINDOW, 32'd40, 4'b1111, error);
    regs_write_model(ADDR_HIT_LIMIT, 32'd2047, 4'b1111, error);
    regs_read_model(ADDR_WINDOW + ACTIVE_OFFSET);
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[0] && value[3], $sformatf("STATUS 0x%08h: spill closed, shadow pending", value));
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    check(!error, "APPLY after end-of-spill is taken");
    regs_sweep_config();
    regs_report("shadow copied by APPLY after end-of-spill");
    u_timing.trigger();
    wait_ns(3000.0);
    last = u_sink.events.size() - 1;
    check(u_sink.events[last].window_len == 40, "trigger after APPLY uses window 40");
    u_macro.set_rate(0, 16, 0.0);
    drain(20.0);
  endtask

  // Calibrate how many cycles after a malformed message a register shows it
  task automatic regs_delay_to(apb_addr_t addr, apb_data_t mask, output int delay);
    apb_data_t value;
    apb_data_t old;
    bit error;
    longint base;
    delay = -1;
    for (int d = 0; d < 16 && delay < 0; d++) begin
      u_apb.write(ADDR_STICKY, 32'h1fff, 4'b1111, error);
      wait_core(6);
      u_apb.read(addr, old, error);
      @(negedge clk_core_i);
      base = core_cycles;
      u_timing.malformed();
      regs_at(base + d);
      u_apb.read(addr, value, error);
      if (((value ^ old) & mask) != 0) delay = d - 1;
      wait_core(6);
    end
  endtask

  // Meeting requests: sticky set while cleared (part 0), counter increment at CLEAR_COUNTERS
  // (part 1), shadow write at a begin-of-spill copy (part 2)
  task automatic run_regs_meet(int part);
    apb_data_t value;
    bit error;
    int sticky_delay;
    int counter_delay;
    int seen;
    longint base;
    longint rise;
    reset_all();
    configure(400, 62);
    apply();
    begin_spill();

    // A message sampled at edge M sets STICKY at M + sticky_delay. A read started at the
    // falling edge after edge n returns the value after edge n + 1, and the driver puts a
    // message queued then on the port for edge n + 2.
    regs_delay_to(ADDR_STICKY, 32'h1, sticky_delay);
    regs_delay_to(ADDR_COUNTERS + 4 * CNT_MALFORMED, 32'hffff_ffff, counter_delay);
    $display("  STICKY.malformed set %0d cycles and MALFORMED %0d cycles after the message",
             sticky_delay, counter_delay);
    check(sticky_delay >= 0 && counter_delay >= 0, "malformed message shows in STICKY and MALFORMED");
    if (sticky_delay < 0 || counter_delay < 0) return;
    if (part == 1) begin
      regs_meet_counter(counter_delay);
      return;
    end
    if (part == 2) begin
      regs_meet_copy();
      return;
    end

    // Time irq_o against the sticky bit
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h1);
    u_apb.write_ok(ADDR_STICKY, 32'h1fff);
    wait_core(6);
    check(irq_o === 1'b0, "irq_o low with the sticky bits clear");
    @(negedge clk_core_i);
    base = core_cycles;
    u_timing.malformed();
    rise = -1;
    for (int k = 0; k < 40 && rise < 0; k++) begin
      @(negedge clk_core_i);
      if (irq_o === 1'b1) rise = core_cycles;
    end
    check(rise == base + 2 + sticky_delay + 1,
          $sformatf("irq_o rises at edge %0d after the message, sticky bit at %0d", rise - base - 2,
                    sticky_delay));

    // Set the sticky bit around its W1C; the offset is set cycle minus clear cycle
    for (int offset = -2; offset <= 2; offset++) begin
      u_apb.write_ok(ADDR_STICKY, 32'h1fff);
      wait_core(6);
      @(negedge clk_core_i);
      base = core_cycles;
      fork
        begin
          regs_at(base + 21 + offset - sticky_delay);
          u_timing.malformed();
        end
        begin
          regs_at(base + 20);
          u_apb.write(ADDR_STICKY, 32'h1, 4'b1111, error);
        end
      join
      wait_core(4);
      u_apb.read_ok(ADDR_STICKY, value);
      check(value[0] == (offset >= 0),
            $sformatf("sticky set %0d cycles after its clear reads %0d", offset, value[0]));
    end
  endtask

  // Increments that would show up to two edges after CLEAR_COUNTERS are lost, later ones
  // count; offset is the edge at which the increment would show minus the clear's edge
  task automatic regs_meet_counter(int counter_delay);
    apb_data_t value;
    bit error;
    longint base;
    for (int offset = -2; offset <= 5; offset++) begin
      u_timing.malformed();
      wait_core(10);
      @(negedge clk_core_i);
      base = core_cycles;
      fork
        begin
          regs_at(base + 21 + offset - counter_delay);
          u_timing.malformed();
        end
        begin
          regs_at(base + 20);
          u_apb.write(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS, 4'b1111, error);
        end
      join
      wait_core(4);
      read_counter(CNT_MALFORMED, value);
      check(value == (offset >= 3 ? 1 : 0),
            $sformatf("increment %0d cycles after CLEAR_COUNTERS: MALFORMED reads %0d", offset,
                      value));
    end
  endtask

  // A shadow write taken at the edge of the begin-of-spill copy waits for the next copy.
  // Offset is the message's edge minus the write's edge, and the copy follows the message by
  // one edge, so offset -1 meets the write and a larger offset copies after it.
  task automatic regs_meet_copy();
    apb_data_t value;
    bit error;
    int seen;
    longint base;
    for (int offset = -3; offset <= 2; offset++) begin
      u_timing.end_spill();
      wait_core(8);
      u_apb.write_ok(ADDR_WINDOW, 32'd100);
      apply();
      wait_core(4);
      @(negedge clk_core_i);
      base = core_cycles;
      fork
        begin
          regs_at(base + 21 + offset);
          u_timing.begin_spill();
        end
        begin
          regs_at(base + 20);
          u_apb.write(ADDR_WINDOW, 32'd200, 4'b1111, error);
        end
      join
      wait_core(6);
      u_apb.read_ok(ADDR_WINDOW + ACTIVE_OFFSET, value);
      seen = value;
      u_apb.read_ok(ADDR_STATUS, value);
      check(seen == (offset >= 0 ? 200 : 100) && value[3] == (offset < 0),
            $sformatf("shadow write %0d cycles after the copy: active WINDOW %0d, shadow_pending %0d",
                      -offset, seen, value[3]));
    end
  endtask

  // Wait for irq_o to rise, at most a given time
  task automatic regs_wait_irq(real timeout_us, output bit raised);
    realtime deadline;
    deadline = $realtime + timeout_us * 1.0e6;
    raised = 0;
    while (!raised && $realtime < deadline) begin
      @(negedge clk_core_i);
      raised = irq_o === 1'b1;
    end
  endtask

  // Raise, hold, mask and clear one sticky source with only its mask bit set. The clear waits
  // until the source has gone quiet, because a later cause sets the bit again.
  task automatic regs_irq_source(int bit_index, string name, bit raised, real settle_us = 1.0);
    apb_data_t value;
    check(raised, $sformatf("irq_o raised by %s", name));
    while (u_timing.pending() > 0) wait_core(1);
    wait_ns(settle_us * 1000.0);
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[bit_index], $sformatf("STICKY 0x%08h has %s", value, name));
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[4], $sformatf("STATUS.irq set by %s", name));
    u_apb.write_ok(ADDR_STICKY, 32'h1 << bit_index);
    wait_core(3);
    check(irq_o === 1'b0, $sformatf("irq_o low after W1C of %s", name));
    u_apb.read_ok(ADDR_STICKY, value);
    check(!value[bit_index], $sformatf("STICKY 0x%08h: %s cleared", value, name));
  endtask

  // Select one interrupt source and clear every sticky bit
  task automatic regs_irq_arm(int bit_index);
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h1 << bit_index);
    u_apb.write_ok(ADDR_STICKY, 32'h1fff);
    wait_core(3);
  endtask

  // Interrupt from masked sticky bits: raise, hold, mask, W1C, and every reachable source
  task automatic run_regs_irq();
    apb_data_t value;
    bit error;
    bit raised;
    int high_cycles;
    reset_all();
    configure(7963, 200, 2047, 249);
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    apply();
    u_apb.write_ok(ADDR_STICKY, 32'h1fff);
    u_macro.set_rate(0, 16, 2.0);
    begin_spill();

    // Set a sticky bit with its mask bit clear
    $display("[%0.0f ns] malformed message with IRQ_MASK clear", $realtime / 1000.0);
    u_timing.malformed();
    wait_core(20);
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[0], $sformatf("STICKY 0x%08h: malformed set", value));
    check(irq_o === 1'b0, "irq_o low with the mask bit clear");
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[4], "STATUS.irq clear with the mask bit clear");

    // Set the mask bit and hold
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h1);
    wait_core(2);
    check(irq_o === 1'b1, "irq_o high once the mask bit is set");
    high_cycles = 0;
    for (int k = 0; k < 300; k++) begin
      @(negedge clk_core_i);
      high_cycles += irq_o === 1'b1;
    end
    check(high_cycles == 300, $sformatf("irq_o held for %0d of 300 cycles", high_cycles));

    // Mask with the other bits, then with this one again
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h1ffe);
    wait_core(2);
    check(irq_o === 1'b0, "irq_o low with only other mask bits set");
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h1);
    wait_core(2);
    check(irq_o === 1'b1, "irq_o high again with the mask bit set");

    // Clear other bits, clear with no strobe, then clear this bit
    u_apb.write_ok(ADDR_STICKY, 32'h1ffe);
    wait_core(3);
    check(irq_o === 1'b1, "irq_o held after W1C of other bits");
    u_apb.write(ADDR_STICKY, 32'h1, 4'b0000, error);
    wait_core(3);
    check(irq_o === 1'b1, "irq_o held after W1C with no strobe");
    u_apb.write(ADDR_STICKY, 32'h100, 4'b0010, error);
    u_apb.write(ADDR_STICKY, 32'h1, 4'b0001, error);
    wait_core(3);
    check(irq_o === 1'b0, "irq_o low after W1C of the bit");
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[0] == 1'b0, $sformatf("STICKY 0x%08h after W1C", value));

    // Raise every source the testbench can reach
    $display("[%0.0f ns] number jump", $realtime / 1000.0);
    regs_irq_arm(1);
    u_timing.trigger();
    u_timing.jump(5);
    u_timing.trigger();
    regs_wait_irq(2.0, raised);
    regs_irq_source(1, "number_jump", raised);

    $display("[%0.0f ns] resync error", $realtime / 1000.0);
    regs_irq_arm(2);
    u_timing.trigger_bad_ref();
    regs_wait_irq(2.0, raised);
    regs_irq_source(2, "resync_error", raised);

    $display("[%0.0f ns] trigger FIFO overflow", $realtime / 1000.0);
    regs_irq_arm(3);
    u_timing.burst(45);
    regs_wait_irq(20.0, raised);
    regs_irq_source(3, "trigger_lost", raised, 2.0);
    wait_ns(20_000.0);

    $display("[%0.0f ns] hit limit", $realtime / 1000.0);
    u_apb.write_ok(ADDR_HIT_LIMIT, 32'd1);
    u_timing.end_spill();
    wait_core(8);
    apply();
    u_timing.begin_spill();
    wait_core(8);
    regs_irq_arm(10);
    for (int k = 0; k < 5; k++) begin
      u_timing.trigger();
      wait_ns(1000.0);
    end
    regs_wait_irq(20.0, raised);
    regs_irq_source(10, "truncated", raised, 8.0);

    $display("[%0.0f ns] run queue overflow", $realtime / 1000.0);
    regs_irq_arm(4);
    u_timing.burst(33);
    for (int k = 0; k < 8; k++) begin
      u_timing.jump(3);
      u_timing.burst(2);
    end
    regs_wait_irq(30.0, raised);
    regs_irq_source(4, "event_dropped", raised, 2.0);
    wait_ns(20_000.0);

    $display("[%0.0f ns] output stall", $realtime / 1000.0);
    u_apb.write_ok(ADDR_HIT_LIMIT, 32'd2047);
    u_apb.write_ok(ADDR_WINDOW, 32'd1991);
    u_timing.end_spill();
    wait_core(8);
    apply();
    u_timing.begin_spill();
    wait_core(8);
    regs_irq_arm(9);
    u_sink.hold_low = 1;
    u_timing.source(0.5, 1);
    wait_ns(60_000.0);
    u_timing.source(0.0, 0);
    u_sink.hold_low = 0;
    regs_wait_irq(60.0, raised);
    regs_irq_source(9, "expired", raised, 60.0);
    wait_ns(30_000.0);

    $display("[%0.0f ns] derandomizer queue overflow", $realtime / 1000.0);
    regs_irq_arm(5);
    for (int k = 0; k < 40; k++) begin
      for (int c = 0; c < 16; c++) void'(u_macro.inject(c, 20.0 + 2.0 * k, 1.0));
    end
    regs_wait_irq(40.0, raised);
    regs_irq_source(5, "hit_lost", raised);

    // Try to clear time_invalid during a fast reset
    $display("[%0.0f ns] fast reset", $realtime / 1000.0);
    u_macro.set_rate(0, 16, 0.0);
    wait_ns(5000.0);
    regs_irq_arm(11);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    regs_wait_irq(2.0, raised);
    check(raised, "irq_o raised by time_invalid during the fast reset");
    u_apb.write_ok(ADDR_STICKY, 32'h1 << 11);
    wait_core(4);
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11] && irq_o === 1'b1, "time_invalid not cleared while the fast domain is in reset");
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;
    wait_core(40);
    regs_irq_source(11, "time_invalid", 1'b1);
    begin_spill();
    u_apb.write_ok(ADDR_IRQ_MASK, 32'h0);
    drain(60.0);
  endtask

  // Counters against the testbench's own tallies, then CLEAR_COUNTERS
  task automatic run_regs_counters();
    apb_data_t value;
    longint expected;
    bit error;
    bring_up(400, 100);
    u_apb.write_ok(ADDR_RESYNC_OFFSET, 32'd21);
    u_timing.resync_offset = 16'd21;
    set_channels(0, 16, 1, MODE_PAIRED, 2, 0);
    start_run();
    u_macro.set_rate(0, 16, 2.0);
    u_timing.malformed_ppm = 40_000;
    u_timing.bad_ref_ppm = 40_000;
    u_timing.jump_ppm = 40_000;
    u_timing.source(1.0, 1);
    wait_ns(30_000.0);
    u_timing.source(0.0, 0);
    u_timing.malformed_ppm = 0;
    u_timing.bad_ref_ppm = 0;
    u_timing.jump_ppm = 0;
    u_macro.set_rate(0, 16, 0.0);
    drain(20.0);

    read_counter(CNT_TRIGGERS, value);
    check(value == u_timing.triggers_taken, $sformatf("TRIGGERS %0d of %0d taken", value,
                                                      u_timing.triggers_taken));
    read_counter(CNT_MALFORMED, value);
    check(value == u_timing.malformed_sent, $sformatf("MALFORMED %0d of %0d sent", value,
                                                      u_timing.malformed_sent));
    read_counter(CNT_RESYNC_ERRORS, value);
    check(value == u_timing.bad_ref_sent, $sformatf("RESYNC_ERRORS %0d of %0d sent", value,
                                                    u_timing.bad_ref_sent));
    read_counter(CNT_NUMBER_JUMPS, value);
    check(value == u_sink.jump_events, $sformatf("NUMBER_JUMPS %0d, %0d events flagged", value,
                                                 u_sink.jump_events));
    read_counter(CNT_EVENTS, value);
    check(value == u_sink.events.size(), $sformatf("EVENTS %0d, %0d received", value,
                                                   u_sink.events.size()));
    read_counter(CNT_LOST_TRIGGERS, value);
    check(value == u_sink.lost_events, $sformatf("LOST_TRIGGERS %0d, %0d lost events", value,
                                                 u_sink.lost_events));
    read_counter(CNT_TRUNCATED, value);
    check(value == u_sink.truncated_events, $sformatf("TRUNCATED %0d, %0d events flagged", value,
                                                      u_sink.truncated_events));
    for (int n = 0; n < 19; n++) read_counter(counter_e'(n), value);

    // Clear the counters
    u_apb.write(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS, 4'b1111, error);
    check(!error, "CLEAR_COUNTERS taken in an open spill");
    regs_wrong = 0;
    for (int n = 0; n < 19; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    for (int c = 0; c < NUM_CHANNELS; c++) regs_read_expect(chan_addr(ADDR_CHAN_LOSSES, c), 32'h0);
    regs_report("every counter and CHAN_LOSSES reads 0 after CLEAR_COUNTERS");

    // Count again from 0
    expected = u_timing.triggers_taken;
    u_timing.malformed();
    u_timing.burst(7);
    wait_ns(20_000.0);
    read_counter(CNT_TRIGGERS, value);
    check(value == 7, $sformatf("TRIGGERS %0d after 7 more", value));
    read_counter(CNT_MALFORMED, value);
    check(value == 1, $sformatf("MALFORMED %0d after 1 more", value));
    read_counter(CNT_EVENTS, value);
    check(value == 7 && u_timing.triggers_taken == expected + 7,
          $sformatf("EVENTS %0d after 7 more", value));
  endtask

  // Hits of every channel over one complete gate
  task automatic run_regs_chan_hits();
    int expected[NUM_CHANNELS];
    int pulses;
    longint gate_start;
    longint gate_cycles;
    apb_data_t value;
    bit unused;
    reset_all();
    configure(400, 100);
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    set_channels(16, 16, 1, MODE_TRAILING, 2, 0);
    set_channels(32, 16, 1, MODE_PAIRED, 2, 0);
    set_channels(48, 4, 1, MODE_OFF, 2, 0);
    set_channels(52, 4, 0, MODE_LEADING, 2, 0);
    set_channels(56, 4, 1, MODE_LEADING, 2, 64);
    set_channels(60, 4, 1, MODE_PAIRED, 63, 0);
    set_channels(64, 64, 1, MODE_PAIRED, 2, 0);
    start_run();
    clean_traffic();

    // Restart the gate at 20 us
    gate_cycles = 6220;
    @(negedge clk_core_i);
    u_apb.write_ok(ADDR_RATE_GATE, 32'(gate_cycles));
    gate_start = core_cycles;
    $display("[%0.0f ns] gate of %0d cycles restarted at cycle %0d", $realtime / 1000.0,
             gate_cycles, gate_start);

    // Place pulses in the middle of the second gate
    regs_at(gate_start + gate_cycles + 800);
    foreach (expected[c]) begin
      expected[c] = 0;
      pulses = (c * 7 + 3) % 11;
      for (int k = 0; k < pulses; k++) begin
        // Give the glitch channels 20-bin pulses and the dead-time channels pairs 20 ticks apart
        if (c >= 56 && c < 60) unused = u_macro.inject(c, 10.0 + 300.0 * k, 1.0);
        else if (c >= 60 && c < 64) begin
          unused = u_macro.inject(c, 10.0 + 300.0 * k, 5.0);
          unused = u_macro.inject(c, 30.0 + 300.0 * k, 5.0);
        end else unused = u_macro.inject(c, 10.0 + 300.0 * k + 0.37 * c, 8.0);
      end
      if (c < 48 || (c >= 60)) expected[c] = pulses;
    end
    regs_at(gate_start + 2 * gate_cycles + 200);
    regs_wrong = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) regs_read_expect(chan_addr(ADDR_CHAN_HITS, c),
                                                            32'(expected[c]));
    regs_report("CHAN_HITS of 128 channels after the gate with traffic");
    check(core_cycles < gate_start + 3 * gate_cycles, "CHAN_HITS read within the next gate");

    // Read the following gate, which had no hits
    @(negedge clk_core_i);
    regs_at(gate_start + 3 * gate_cycles + 200);
    for (int c = 0; c < NUM_CHANNELS; c++) regs_read_expect(chan_addr(ADDR_CHAN_HITS, c), 32'h0);
    regs_report("CHAN_HITS read 0 after a gate with no hits");

    // Write the shortest gate
    u_apb.write_ok(ADDR_RATE_GATE, 32'd1);
    u_apb.read_ok(ADDR_RATE_GATE, value);
    check(value == 1, "RATE_GATE of 1 taken");
    u_apb.write_ok(ADDR_RATE_GATE, 32'd311_040);
    drain(20.0);
  endtask

  // Per-channel losses at a full queue and a full ring, against the loss counters
  task automatic run_regs_chan_losses();
    apb_data_t value;
    apb_data_t queue_losses;
    apb_data_t ring_losses;
    longint total;
    longint group_total[NUM_GROUPS];
    int quiet_nonzero;
    bit unused;
    bring_up(15926, 1991);
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    set_channels(32, 16, 1, MODE_LEADING, 2, 0);
    set_channels(64, 16, 1, MODE_PAIRED, 2, 0);
    start_run();

    // Overflow the queues of group 0 and the ring of group 2, with light traffic in group 4
    $display("[%0.0f ns] bursts on group 0, 8 MHz on group 2", $realtime / 1000.0);
    for (int r = 0; r < 6; r++) begin
      for (int k = 0; k < 40; k++) begin
        for (int c = 0; c < 16; c++) unused = u_macro.inject(c, 20.0 + 2.0 * k, 1.0);
      end
      wait_ns(3000.0);
    end
    u_macro.set_rate(32, 16, 8.0);
    u_macro.set_rate(64, 16, 0.5);
    u_timing.source(0.2, 1);
    wait_ns(40_000.0);
    u_macro.set_rate(32, 16, 0.0);
    u_macro.set_rate(64, 16, 0.0);
    wait_ns(2000.0);
    drain(80.0);

    read_counter(CNT_QUEUE_LOSSES, queue_losses);
    read_counter(CNT_RING_LOSSES, ring_losses);
    $display("  QUEUE_LOSSES %0d, RING_LOSSES %0d", queue_losses, ring_losses);
    check(queue_losses > 0, "hits lost at a full derandomizer queue");
    check(ring_losses > 0, "hits lost at a full ring");
    total = 0;
    quiet_nonzero = 0;
    foreach (group_total[g]) group_total[g] = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      u_apb.read_ok(chan_addr(ADDR_CHAN_LOSSES, c), value);
      total += value;
      group_total[c / 16] += value;
      if (!((c < 16) || (c >= 32 && c < 48) || (c >= 64 && c < 80)) && value != 0) quiet_nonzero++;
    end
    check(total == longint'(queue_losses) + longint'(ring_losses),
          $sformatf("CHAN_LOSSES add up to %0d, QUEUE_LOSSES + RING_LOSSES %0d", total,
                    longint'(queue_losses) + longint'(ring_losses)));
    check(group_total[0] > 0 && group_total[2] > 0,
          $sformatf("losses in group 0 (%0d) and group 2 (%0d)", group_total[0], group_total[2]));
    check(quiet_nonzero == 0, $sformatf("%0d channels without traffic show losses", quiet_nonzero));
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[5], "sticky hit_lost set");

    u_apb.write_ok(ADDR_CTRL, 32'h1 << CTRL_CLEAR_COUNTERS);
    regs_wrong = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) regs_read_expect(chan_addr(ADDR_CHAN_LOSSES, c), 32'h0);
    regs_read_expect(ADDR_COUNTERS + 4 * CNT_QUEUE_LOSSES, 32'h0);
    regs_read_expect(ADDR_COUNTERS + 4 * CNT_RING_LOSSES, 32'h0);
    regs_report("CHAN_LOSSES and the loss counters read 0 after CLEAR_COUNTERS");
  endtask

  // Program everything away from its reset value
  task automatic regs_program_all();
    bit error;
    regs_write_model(ADDR_LATENCY, 32'd333, 4'b1111, error);
    regs_write_model(ADDR_WINDOW, 32'd77, 4'b1111, error);
    regs_write_model(ADDR_HIT_LIMIT, 32'd500, 4'b1111, error);
    regs_write_model(ADDR_ORPHAN_TIMEOUT, 32'd100, 4'b1111, error);
    regs_write_model(ADDR_RESYNC_OFFSET, 32'd0, 4'b1111, error);
    regs_write_model(ADDR_BUSY_TRIGGER, {16'd30, 16'd4}, 4'b1111, error);
    regs_write_model(ADDR_BUSY_FRAGMENT, {16'd60, 16'd6}, 4'b1111, error);
    regs_write_model(ADDR_BUSY_READOUT, {16'd250, 16'd50}, 4'b1111, error);
    regs_write_model(ADDR_IRQ_MASK, 32'h0800, 4'b1111, error);
    regs_write_model(ADDR_RATE_GATE, 32'd3110, 4'b1111, error);
    for (int c = 0; c < NUM_CHANNELS; c++)
      regs_write_model(chan_addr(ADDR_CHAN_CFG, c), chan_word(c < 32, MODE_LEADING, 3 + c % 40,
                                                              c % 5) | (apb_data_t'(c % 3 == 0) << CHAN_CFG_WALK_BIT),
                       4'b1111, error);
    regs_write_model(ADDR_WALK_SHIFT, 32'd12, 4'b1111, error);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
  endtask

  // Core reset alone: a write in its first cycle is taken, everything else is back at reset
  task automatic run_regs_reset_core();
    apb_data_t value;
    apb_data_t rdata;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;
    regs_program_all();
    begin_spill();
    spec_regs.copy();
    u_macro.set_rate(0, 32, 2.0);
    u_timing.source(1.0, 1);
    u_timing.malformed();
    wait_ns(10_000.0);
    regs_sweep_config();
    regs_report("programmed registers before the core reset");

    // Hold the core alone in reset, with a write waiting for its first cycle
    @(negedge clk_core_i);
    rst_core_ni = 1'b0;
    $display("[%0.0f ns] core reset asserted", $realtime / 1000.0);
    wait_core(20);
    u_timing.source(0.0, 0);
    // Give the forked write module-level outputs. Verilator copies the automatic variables a
    // forked process names, so a result written to them would never be seen here.
    first_read_error = 1'b1;
    fork
      u_apb.transfer(1'b1, ADDR_WINDOW, 32'd1234, 4'b1111, first_read_value, first_read_error,
                     1'b1);
    join_none
    @(posedge clk_core_i);
    @(negedge clk_fast_i);
    rst_core_ni = 1'b1;
    last_core_release = $realtime;
    events_at_reset = u_sink.events.size();
    wait_core(4);
    while (u_apb.busy) wait_core(1);
    wait_core(4);
    check(!first_read_error && release_access_timed("WINDOW write"),
          "WINDOW write in the first cycle after the core reset taken");
    spec_regs.reset();
    regs_mirror(ADDR_WINDOW, 32'd1234);

    // Compare everything with the reset values
    regs_sweep_config();
    regs_report("configuration at reset values after the core reset, WINDOW as written");
    for (int n = 0; n < 19; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    for (int c = 0; c < NUM_CHANNELS; c++) regs_read_expect(chan_addr(ADDR_CHAN_LOSSES, c), 32'h0);
    regs_report("counters and CHAN_LOSSES read 0 after the core reset");
    // Capture keeps decoding through a core reset and a repair needs no configuration, so
    // decode_repair can be set again as soon as the reset ends
    u_apb.read_ok(ADDR_STICKY, value);
    check((value & ~(32'h1 << 14)) == 0, $sformatf("STICKY 0x%08h after the core reset", value));
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[0] && value[3], $sformatf("STATUS 0x%08h: no spill, shadow pending", value));
    check(irq_o === 1'b0, "irq_o low after the core reset");
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
  endtask

  // Fast reset alone: a write in the cycle the fast domain restarts, configuration kept
  task automatic run_regs_reset_fast();
    apb_data_t value;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;
    regs_program_all();
    begin_spill();
    spec_regs.copy();
    u_macro.set_rate(0, 32, 2.0);
    u_timing.source(1.0, 1);
    wait_ns(10_000.0);

    @(negedge clk_fast_i);
    rst_fast_ni = 1'b0;
    $display("[%0.0f ns] fast reset asserted", $realtime / 1000.0);
    wait_core(20);
    @(negedge clk_fast_i);
    rst_fast_ni = 1'b1;

    // Write when coarse_tag_o first advances
    while (coarse_tag_o == 0) @(posedge clk_fast_i);
    @(negedge clk_core_i);
    u_apb.write(ADDR_HIT_LIMIT, 32'd9, 4'b1111, error);
    check(!error && u_apb.last_waits == 0, "HIT_LIMIT write right after the fast reset taken");
    regs_mirror(ADDR_HIT_LIMIT, 32'd9);
    regs_sweep_config();
    regs_report("configuration kept through the fast reset");
    u_apb.read_ok(ADDR_STICKY, value);
    check(value[11], $sformatf("STICKY 0x%08h: time_invalid", value));
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[1] && value[0], $sformatf("STATUS 0x%08h: spill open, time not valid", value));
    check(irq_o === 1'b1, "irq_o high from time_invalid with its mask bit set");
    begin_spill();
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[1], $sformatf("STATUS 0x%08h: time valid after begin-of-spill", value));
    u_timing.source(0.0, 0);
    u_macro.set_rate(0, 32, 0.0);
    drain(40.0);
  endtask

  //--------------------------------------------------------------------------------------
  // Streaming and calibration registers
  //--------------------------------------------------------------------------------------

  // Reset values of the streaming and calibration registers
  task automatic run_regs_calib_stream_reset();
    apb_data_t value;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;
    $display("[%0.0f ns] reading the streaming and calibration registers after reset",
             $realtime / 1000.0);
    regs_read_expect(12'h040, 32'd0);
    regs_read_expect(12'h044, 32'd128);
    regs_read_expect(12'h048, 32'd0);
    regs_read_expect(12'h140, 32'd0);
    regs_read_expect(12'h144, 32'd128);
    regs_read_expect(12'h148, 32'd0);
    regs_read_expect(12'h04C, 32'd16);
    for (int k = 0; k < 4; k++) begin
      regs_read_expect(12'h050 + apb_addr_t'(4 * k), 32'h0);
      regs_read_expect(12'h060 + apb_addr_t'(4 * k), 32'h0);
      regs_read_expect(12'h070 + apb_addr_t'(4 * k), 32'h0);
      regs_read_expect(12'h080 + apb_addr_t'(4 * k), 32'h0);
      regs_read_expect(12'h090 + apb_addr_t'(4 * k), 32'h0);
    end
    regs_read_expect(12'h0A0, 32'h0);
    regs_read_expect(12'h0A4, 32'h0);
    for (int n = 19; n < 25; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    regs_read_expect(ADDR_STATUS, 32'h0, 32'h20);
    regs_read_expect(ADDR_STICKY, 32'h0, 32'h6000);
    regs_report("MODE, FRAME_LENGTH, CALIB_*, their active copies and counters 19 to 24 at reset");
    for (int i = 8; i < 11; i++) begin
      regs_read_model(ADDR_LATENCY + apb_addr_t'(4 * i));
      regs_read_model(ADDR_LATENCY + ACTIVE_OFFSET + apb_addr_t'(4 * i));
    end
    regs_read_model(12'h04C);
    regs_report("register model agrees with the reset table");

    // Read CALIB_DATA once, which moves CALIB_ADDR to the next bin
    u_apb.read(12'h0A8, value, error);
    check(!error && u_apb.last_waits <= 16,
          $sformatf("CALIB_DATA read with %0d wait states", u_apb.last_waits));
    u_apb.read_ok(12'h0A4, value);
    check(value == 32'h1, $sformatf("CALIB_ADDR 0x%08h after one CALIB_DATA read", value));
  endtask

  // Write and read back the streaming and calibration registers
  task automatic run_regs_calib_stream_rw();
    apb_data_t value;
    apb_data_t bank;
    apb_data_t inactive;
    bit error;
    reset_all();
    spec_regs = new();
    regs_wrong = 0;

    // Write the new shadow words and their limits
    $display("[%0.0f ns] shadow words", $realtime / 1000.0);
    regs_write_limit(12'h040, 32'd1, 0);
    regs_write_limit(12'h040, 32'd0, 0);
    regs_write_limit(12'h044, 32'd127, 1);
    regs_write_limit(12'h044, 32'd128, 0);
    regs_write_limit(12'h044, 32'd1991, 0);
    regs_write_limit(12'h044, 32'd1992, 1);
    regs_write_limit(12'h044, 32'd0, 1);
    regs_write_limit(12'h044, 32'd700, 0);
    regs_write_limit(12'h048, 32'd1, 0);
    regs_write_limit(12'h04C, 32'd11, 1);
    regs_write_limit(12'h04C, 32'd12, 0);
    regs_write_limit(12'h04C, 32'd20, 0);
    regs_write_limit(12'h04C, 32'd21, 1);
    regs_write_limit(12'h04C, 32'd0, 1);
    regs_write_limit(12'h04C, 32'd14, 0);
    for (int s = 0; s < 16; s++) begin
      regs_write_model(12'h044, 32'd128 + $urandom_range(1863), 4'(s), error);
      regs_read_model(12'h044);
    end
    for (int i = 8; i < 11; i++) regs_read_model(ADDR_LATENCY + ACTIVE_OFFSET + apb_addr_t'(4 * i));
    regs_report("MODE, FRAME_LENGTH, CALIB_ENABLE and CALIB_HITS limits, active copies unchanged");

    // Copy by APPLY, then check that CALIB_HITS is not shadow configuration
    regs_write_model(12'h040, 32'd1, 4'b1111, error);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    for (int i = 8; i < 11; i++) regs_read_model(ADDR_LATENCY + ACTIVE_OFFSET + apb_addr_t'(4 * i));
    regs_report("MODE, FRAME_LENGTH and CALIB_ENABLE copied by APPLY");
    u_apb.read_ok(ADDR_STATUS, value);
    check(value[5] && !value[3], $sformatf("STATUS 0x%08h: streaming, nothing pending", value));
    regs_write_model(12'h04C, 32'd18, 4'b1111, error);
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[3], $sformatf("STATUS 0x%08h: CALIB_HITS write leaves shadow_pending clear", value));
    regs_write_model(12'h040, 32'd0, 4'b1111, error);
    regs_write_model(ADDR_CTRL, 32'h1 << CTRL_APPLY, 4'b1111, error);
    u_apb.read_ok(ADDR_STATUS, value);
    check(!value[5], $sformatf("STATUS 0x%08h: triggered again", value));

    // Walk a one through CALIB_ADDR and set IRQ_MASK bit 13
    for (int b = 0; b < 32; b++) begin
      u_apb.write_ok(12'h0A4, 32'h1 << b);
      regs_read_expect(12'h0A4, (32'h1 << b) & rbt_ref_regs_pkg::SPEC_CALIB_ADDR_BITS);
    end
    regs_write_model(ADDR_IRQ_MASK, 32'h2000, 4'b1111, error);
    regs_read_model(ADDR_IRQ_MASK);
    regs_write_model(ADDR_IRQ_MASK, 32'h0, 4'b1111, error);
    regs_report("CALIB_ADDR keeps bits 13:0 and IRQ_MASK takes calib_done");

    // Wrap CALIB_ADDR over bin and channel, keeping bank and histogram
    for (int k = 0; k < 4; k++) begin
      u_apb.write_ok(12'h0A4, apb_data_t'(k << 12) | 32'h0fff);
      u_apb.read(12'h0A8, value, error);
      if (error || u_apb.last_waits > 16)
        regs_miss($sformatf("CALIB_DATA read: pslverr %0d, %0d wait states", error,
                            u_apb.last_waits));
      regs_read_expect(12'h0A4, apb_data_t'(k << 12));
    end
    regs_report("CALIB_ADDR wraps from channel 127 bin 31 to channel 0 bin 0");

    // Load channel 5 into its group's inactive bank and read it back
    u_apb.read_ok(12'h0A0, bank);
    inactive = apb_data_t'(!bank[0]);
    u_apb.write_ok(12'h0A4, (inactive << 12) | (32'd5 << 5));
    for (int i = 0; i < 32; i++) begin
      u_apb.write(12'h0A8, 32'hffff_fe00 | apb_data_t'(16 * i + 8), 4'b1111, error);
      if (error) regs_miss($sformatf("table write of bin %0d refused", i));
    end
    regs_read_expect(12'h0A4, (inactive << 12) | (32'd6 << 5));
    regs_read_expect(12'h080, 32'h20, 32'h20);
    u_apb.write_ok(12'h0A4, (inactive << 12) | (32'd5 << 5));
    for (int i = 0; i < 32; i++) begin
      u_apb.read(12'h0A8, value, error);
      if (error || value[8:0] != 9'(16 * i + 8))
        regs_miss($sformatf("table bin %0d reads 0x%08h", i, value));
    end
    regs_report("channel 5 loaded into the inactive bank sets CALIB_DONE and reads back");

    // Refuse table writes to a histogram and to the active bank, CALIB_ADDR unchanged
    u_apb.write_ok(12'h0A4, 32'h2000 | (32'd9 << 5) | 32'd3);
    u_apb.write(12'h0A8, 32'h55, 4'b1111, error);
    if (!error) regs_miss("histogram write accepted");
    regs_read_expect(12'h0A4, 32'h2000 | (32'd9 << 5) | 32'd3);
    u_apb.write_ok(12'h0A4, (apb_data_t'(bank[0]) << 12) | (32'd9 << 5) | 32'd3);
    u_apb.write(12'h0A8, 32'h55, 4'b1111, error);
    if (!error) regs_miss("active bank write accepted");
    regs_read_expect(12'h0A4, (apb_data_t'(bank[0]) << 12) | (32'd9 << 5) | 32'd3);
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 3; r++) begin
        u_apb.write(12'h070 + apb_addr_t'(16 * r + 4 * k), 32'hffff_ffff, 4'b1111, error);
        if (!error) regs_miss($sformatf("write to 0x%03h accepted", 12'h070 + 16 * r + 4 * k));
      end
    end
    u_apb.write(12'h0A0, 32'hffff_ffff, 4'b1111, error);
    if (!error) regs_miss("write to CALIB_BANK accepted");
    regs_report("histogram, active bank and read-only calibration writes raise pslverr");

    // Start and abort a disabled channel, which never reaches its count
    u_apb.write(12'h054, 32'h80, 4'b1111, error);
    check(!error, "CALIB_START[1] taken");
    regs_read_expect(12'h054, 32'h0);
    regs_read_expect(12'h074, 32'h80);
    u_apb.write(12'h064, 32'h80, 4'b1111, error);
    check(!error, "CALIB_ABORT[1] taken");
    regs_read_expect(12'h064, 32'h0);
    regs_read_expect(12'h074, 32'h0);
    regs_report("channel 39 runs after CALIB_START and stops after CALIB_ABORT");
    for (int n = 19; n < 24; n++) regs_read_expect(ADDR_COUNTERS + apb_addr_t'(4 * n), 32'h0);
    regs_report("counters 19 to 23 still 0");
  endtask

  task automatic dispatch_regs(input string name, output bit found);
    found = 1'b1;
    case (name)
      "regs_reset": run_regs_reset();
      "regs_rw": run_regs_rw();
      "regs_reserved": run_regs_reserved();
      "regs_spill_apply": run_regs_spill_apply();
      "regs_meet_sticky": run_regs_meet(0);
      "regs_meet_counter": run_regs_meet(1);
      "regs_meet_copy": run_regs_meet(2);
      "regs_irq": run_regs_irq();
      "regs_counters": run_regs_counters();
      "regs_chan_hits": run_regs_chan_hits();
      "regs_chan_losses": run_regs_chan_losses();
      "regs_reset_core": run_regs_reset_core();
      "regs_reset_fast": run_regs_reset_fast();
      "regs_calib_stream_reset": run_regs_calib_stream_reset();
      "regs_calib_stream_rw": run_regs_calib_stream_rw();
      default: found = 1'b0;
    endcase
  endtask
