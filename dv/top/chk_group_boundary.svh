  // Group boundary checks

  int unsigned boundary_fast_resets;
  int unsigned boundary_core_resets;
  int unsigned boundary_latency_changes;

  // Count what the checks below saw
  logic     boundary_fast_reset_n_q;
  logic     boundary_core_reset_n_q;
  latency_t boundary_latency_q;

  always @(posedge clk_fast_i) begin
    if (u_dut.rst_core_n === 1'b1 && u_dut.rst_fast_n === 1'b0 && boundary_fast_reset_n_q === 1'b1)
      boundary_fast_resets++;
    if (u_dut.rst_fast_n === 1'b1 && u_dut.rst_core_n === 1'b0 && boundary_core_reset_n_q === 1'b1)
      boundary_core_resets++;
    boundary_fast_reset_n_q = u_dut.rst_fast_n;
    boundary_core_reset_n_q = u_dut.rst_core_n;
  end

  always @(posedge clk_core_i) begin
    if (u_dut.rst_core_n === 1'b1 && u_dut.global_cfg.latency !== boundary_latency_q)
      boundary_latency_changes++;
    boundary_latency_q = u_dut.global_cfg.latency;
  end

  final begin
    $display("group boundary: %0d fast resets, %0d core resets and %0d latency changes checked",
             boundary_fast_resets, boundary_core_resets, boundary_latency_changes);
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_boundary_check
    // Pair the count with the latency of the same core edge, as the shared units see them
    GroupLatencyOfItsEdge :
    assert property (@(posedge clk_core_i) disable iff (u_dut.rst_core_n !== 1'b1)
        u_dut.gen_group[g].u_group.latency_q == u_dut.global_cfg.latency &&
        u_dut.gen_group[g].u_group.now_q == u_dut.now)
    else
      check(1'b0, $sformatf(
            "group %0d pairs C = %0d with latency %0d while the shared units have C = %0d and latency %0d",
            g,
            $sampled(u_dut.gen_group[g].u_group.now_q),
            $sampled(u_dut.gen_group[g].u_group.latency_q),
            $sampled(u_dut.now),
            $sampled(u_dut.global_cfg.latency)
            ));

    // Mask the capture outputs over the whole core cycle in which the fast reset clears them,
    // including the cycle that ends at a core edge where the reset asserts
    GroupMaskBeforeFastReset :
    assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_core_n !== 1'b1)
        $fell(u_dut.rst_fast_n) |->
        u_dut.gen_group[g].u_group.capture_mask && $past(u_dut.gen_group[g].u_group.capture_mask))
    else check(1'b0, $sformatf("group %0d takes capture outputs as the fast reset clears them", g));

    // Keep the mask up at every core edge while the fast reset is asserted
    GroupMaskDuringFastReset :
    assert property (@(posedge clk_core_i) disable iff (u_dut.rst_core_n !== 1'b1)
        !u_dut.rst_fast_n |-> u_dut.gen_group[g].u_group.capture_mask)
    else check(1'b0, $sformatf("group %0d takes capture outputs during the fast reset", g));

    // Keep capture from loading core signals over the whole fast cycle before every fast edge
    // at which the core reset is asserted or released, and before the edge after it
    CaptureBlockedInCoreReset :
    assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_fast_n !== 1'b1)
        !u_dut.rst_core_n || $past(!u_dut.rst_core_n) |->
        u_dut.gen_group[g].u_group.u_capture.core_in_reset_i &&
        $past(u_dut.gen_group[g].u_group.u_capture.core_in_reset_i))
    else check(1'b0, $sformatf("group %0d loads its configuration as the core reset clears it", g));

    CaptureToggleHeldInCoreReset :
    assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_fast_n !== 1'b1)
        !u_dut.rst_core_n || $past(!u_dut.rst_core_n) |->
        $stable(u_dut.gen_group[g].u_group.u_capture.toggle_q) &&
        $past($stable(u_dut.gen_group[g].u_group.u_capture.toggle_q)))
    else check(1'b0, $sformatf("group %0d samples the core toggle as the core reset clears it", g));

    for (genvar c = 0; c < GROUP_CHANNELS; c++) begin : g_channel
      CaptureFlushedInCoreReset :
      assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_fast_n !== 1'b1)
          !u_dut.rst_core_n || $past(!u_dut.rst_core_n) |->
          u_dut.gen_group[g].u_group.u_capture.gen_channel[c].flush_q &&
          $past(u_dut.gen_group[g].u_group.u_capture.gen_channel[c].flush_q))
      else
        check(1'b0, $sformatf(
              "group %0d channel %0d takes the core's hand-off flag as the core reset clears it",
              g,
              c
              ));
    end
  end

  // Block the time base, trigger unit and register block in the same order
  SharedBlockBeforeFastReset :
  assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_core_n !== 1'b1)
      $fell(u_dut.rst_fast_n) |-> u_dut.fast_in_reset && $past(u_dut.fast_in_reset))
  else check(1'b0, "the shared units take fast outputs as the fast reset clears them");

  SharedBlockDuringFastReset :
  assert property (@(posedge clk_core_i) disable iff (u_dut.rst_core_n !== 1'b1)
      !u_dut.rst_fast_n |-> u_dut.fast_in_reset)
  else check(1'b0, "the shared units take fast outputs during the fast reset");

  // Hold the time base's sample of the core toggle in the same way
  TimeToggleHeldInCoreReset :
  assert property (@(posedge clk_fast_i) disable iff (u_dut.rst_fast_n !== 1'b1)
      !u_dut.rst_core_n || $past(!u_dut.rst_core_n) |->
      $stable(u_dut.u_time_base.u_phase.core_toggle_i) &&
      $past($stable(u_dut.u_time_base.u_phase.core_toggle_i)))
  else check(1'b0, "the time base samples the core toggle as the core reset clears it");
