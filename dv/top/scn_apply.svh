// CTRL.APPLY edge scenarios

  localparam int ApplyLatency = 200;
  localparam int ApplyWindows[2] = '{62, 300};
  localparam int ApplyLimits[2] = '{3, 2047};
  localparam int ApplyHitWindow = 300;

  realtime apply_taken_at;
  bit      apply_error;
  bit      apply_done;

  //--------------------------------------------------------------------------------------
  // Common tasks
  //--------------------------------------------------------------------------------------

  // Write CTRL.APPLY and note the edge at which it is taken, the first of its access phase
  task automatic apply_timed_write();
    apb_data_t unused;
    bit error;
    fork
      begin
        do @(posedge clk_core_i); while (!(psel_i === 1'b1 && penable_i === 1'b1));
        apply_taken_at = $realtime;
      end
    join_none
    u_apb.transfer(1'b1, ADDR_CTRL, apb_data_t'(1 << CTRL_APPLY), 4'b1111, unused, error);
    apply_error = error;
    apply_done = 1'b1;
  endtask

  // Edges between the APPLY and a message the core took, message minus APPLY
  function automatic int apply_edges_to(realtime sampled);
    return int'((sampled - apply_taken_at) / CorePeriod);
  endfunction

  // APPLY with a timing message taken offset core edges after it (before it when negative).
  // A message queued in the cycle before core edge k is taken at edge k + 1, and an APB write
  // started then is taken at edge k + 2.
  task automatic apply_with_message(int offset, logic [2:0] kind);
    int start;
    int queue_at;
    start = offset < -1 ? -offset - 1 : 1;
    queue_at = start + 1 + offset;
    apply_done = 1'b0;
    @(negedge clk_core_i);
    for (int i = 0; i <= start || i <= queue_at; i++) begin
      if (i == start) begin
        fork
          apply_timed_write();
        join_none
      end
      if (i == queue_at) begin
        case (kind)
          MSG_BOS: u_timing.begin_spill();
          MSG_EOS: u_timing.end_spill();
          default: u_timing.trigger();
        endcase
      end
      @(negedge clk_core_i);
    end
    while (!apply_done || u_timing.pending() > 0) wait_core(1);

    // the driver logs a message at the edge that takes it
    wait_core(2);
  endtask

  // Event of a trigger number, -1 until it has left
  function automatic int apply_event_of(event_num_t number);
    for (int e = u_sink.events.size() - 1; e >= 0; e--) begin
      if (!u_sink.events[e].frame && u_sink.events[e].number == number) return e;
    end
    return -1;
  endfunction

  task automatic apply_wait_event(event_num_t number, output int index);
    realtime limit;
    limit = $realtime + 20.0e6;
    index = apply_event_of(number);
    while (index < 0 && $realtime < limit) begin
      wait_core(16);
      index = apply_event_of(number);
    end
    check(index >= 0, $sformatf("event %0d left", number));
  endtask

  // Shadow value of one setting, chosen by its index in the pair
  task automatic apply_set_shadow(string setting, int choice);
    case (setting)
      "window": u_apb.write_ok(ADDR_WINDOW, apb_data_t'(ApplyWindows[choice]));
      "hit_limit": u_apb.write_ok(ADDR_HIT_LIMIT, apb_data_t'(ApplyLimits[choice]));
      default: u_apb.write_ok(ADDR_PACK, apb_data_t'(choice));
    endcase
  endtask

  // Compare an event with the setting it must carry
  task automatic apply_check_event(string setting, int offset, int choice, int index);
    string label;
    label = $sformatf("trigger %0d edges from the APPLY", offset);
    case (setting)
      "window":
      check(u_sink.events[index].window_len == window_t'(ApplyWindows[choice]),
            $sformatf("%s: window %0d, expected %0d", label, u_sink.events[index].window_len,
                      ApplyWindows[choice]));
      "hit_limit": begin
        if (ApplyLimits[choice] < ApplyLimits[1])
          check(u_sink.events[index].hit_count <= ApplyLimits[choice] &&
                u_sink.events[index].data_flags.truncated,
                $sformatf("%s: %0d hits, truncated %0d, limit %0d", label,
                          u_sink.events[index].hit_count, u_sink.events[index].data_flags.truncated,
                          ApplyLimits[choice]));
        else
          check(u_sink.events[index].hit_count > ApplyLimits[0] &&
                !u_sink.events[index].data_flags.truncated,
                $sformatf("%s: %0d hits, truncated %0d, limit %0d", label,
                          u_sink.events[index].hit_count, u_sink.events[index].data_flags.truncated,
                          ApplyLimits[choice]));
      end
      default: begin
        int packed_index;
        packed_index = pack_event_of(u_sink.events[index].number);
        check(packed_index >= 0 && pack_events[packed_index].packed_hits == choice,
              $sformatf("%s: PACK %0d, expected %0d", label,
                        packed_index >= 0 ? int'(pack_events[packed_index].packed_hits) : -1,
                        choice));
      end
    endcase
  endtask

  //--------------------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------------------

  // A trigger taken at each edge from two before to two after an APPLY of one setting
  task automatic run_apply_edge();
    string setting;
    int active;
    int offsets[$] = '{-3, -2, -1, 0, 1, 2, 3};
    int index;
    int measured;
    event_num_t number;
    if (!$value$plusargs("setting=%s", setting)) setting = "window";
    $display("APPLY edge scenario for %s", setting);

    // closed spill with valid time, traffic on group 0
    bring_up(ApplyLatency, setting == "hit_limit" ? ApplyHitWindow : ApplyWindows[0],
             setting == "hit_limit" ? ApplyLimits[1] : 2047);
    set_channels(0, 16, 1, MODE_LEADING, 2, 0);
    if (setting == "pack") begin
      pack_set(0, 12);
      pack_start_collect();
    end
    start_run();
    u_timing.end_spill();
    wait_core(16);
    clean_traffic();
    u_macro.set_rate(0, 16, 4.0);
    wait_ns(1000.0);
    active = setting == "hit_limit" ? 1 : 0;

    foreach (offsets[k]) begin
      apply_set_shadow(setting, 1 - active);
      number = u_timing.next_number;
      apply_with_message(offsets[k], MSG_TRIGGER);
      check(!apply_error, $sformatf("APPLY before trigger %0d taken", number));
      measured = find_trigger(number) >= 0 ?
          apply_edges_to(u_timing.sent[find_trigger(number)].sampled) : -99;
      check(measured == offsets[k],
            $sformatf("trigger %0d taken %0d edges from the APPLY, planned %0d", number, measured,
                      offsets[k]));
      apply_wait_event(number, index);
      if (index >= 0) apply_check_event(setting, measured, offsets[k] >= 0 ? 1 - active : active, index);
      active = 1 - active;
      $display("[%0.0f ns] offset %0d done", $realtime / 1000.0, offsets[k]);
    end
    u_macro.set_rate(0, 16, 0.0);
    drain(20.0);
    if (setting == "pack") pack_collecting = 1'b0;
  endtask

  // APPLY taken around a begin-of-spill and an end-of-spill: refused from the second edge after
  // a begin-of-spill, and still refused up to three edges after an end-of-spill
  task automatic run_apply_boundary();
    apb_data_t value;
    int measured;
    int window;
    bring_up(ApplyLatency, ApplyWindows[0]);
    start_run();
    u_timing.end_spill();
    wait_core(16);
    window = 0;

    // begin-of-spill taken at edge b, APPLY at b - 1 to b + 3
    for (int after = -1; after <= 3; after++) begin
      window = 1 - window;
      u_apb.write_ok(ADDR_WINDOW, apb_data_t'(ApplyWindows[window]));
      apply_with_message(-after, MSG_BOS);
      measured = -apply_edges_to(u_timing.spill_log[$].sampled);
      check(measured == after && apply_error == (after >= 2),
            $sformatf("APPLY %0d edges after a begin-of-spill (planned %0d): pslverr %0d", measured,
                      after, apply_error));
      u_apb.read_ok(ADDR_WINDOW + ACTIVE_OFFSET, value);
      check(value == apb_data_t'(ApplyWindows[window]),
            $sformatf("active WINDOW %0d after the begin-of-spill", value));
      u_timing.end_spill();
      wait_core(16);
    end

    // end-of-spill taken at edge e, APPLY at e to e + 5
    for (int after = 0; after <= 5; after++) begin
      u_timing.begin_spill();
      wait_core(16);
      window = 1 - window;
      u_apb.write_ok(ADDR_WINDOW, apb_data_t'(ApplyWindows[window]));
      apply_with_message(-after, MSG_EOS);
      measured = -apply_edges_to(u_timing.spill_log[$].sampled);
      check(measured == after && apply_error == (after <= 3),
            $sformatf("APPLY %0d edges after an end-of-spill (planned %0d): pslverr %0d", measured,
                      after, apply_error));
      u_apb.read_ok(ADDR_WINDOW + ACTIVE_OFFSET, value);
      check(value == apb_data_t'(ApplyWindows[after <= 3 ? 1 - window : window]),
            $sformatf("active WINDOW %0d after the end-of-spill", value));
      wait_core(16);
    end
  endtask

  // Scenario dispatch
  task automatic dispatch_apply(input string name, output bit found);
    found = 1'b1;
    case (name)
      "apply_edge": run_apply_edge();
      "apply_boundary": run_apply_boundary();
      default: found = 1'b0;
    endcase
  endtask
