  // Group boundary checks

  int unsigned boundary_fast_resets;
  int unsigned boundary_latency_changes;

  // Count what the checks below saw
  logic     boundary_fast_reset_n_q;
  latency_t boundary_latency_q;

  always @(posedge clk_fast_i) begin
    if (u_dut.rst_core_n === 1'b1 && u_dut.rst_fast_n === 1'b0 && boundary_fast_reset_n_q === 1'b1)
      boundary_fast_resets++;
    boundary_fast_reset_n_q = u_dut.rst_fast_n;
  end

  always @(posedge clk_core_i) begin
    if (u_dut.rst_core_n === 1'b1 && u_dut.global_cfg.latency !== boundary_latency_q)
      boundary_latency_changes++;
    boundary_latency_q = u_dut.global_cfg.latency;
  end

  final begin
    $display("group boundary: %0d fast resets and %0d latency changes checked",
             boundary_fast_resets, boundary_latency_changes);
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
