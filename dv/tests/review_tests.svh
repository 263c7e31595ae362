// Boundary, filter and cancel corner cases

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  // Pops of one stream on port 2 after a cycle
  function automatic int unsigned stream_pops_port2(int stream, longint after);
    int unsigned count = 0;
    for (int i = 0; i < g_port[PORT_ARM[2]].u_qm.popped.size(); i++)
      if (g_port[PORT_ARM[2]].u_qm.popped[i].scheduled && g_port[PORT_ARM[2]].u_qm.popped[i].stream == stream
          && g_port[PORT_ARM[2]].u_qm.pop_cycles[i] >= after)
        count++;
    return count;
  endfunction

  // Invalidate an entry by clearing its word 3
  task automatic drop_stream(int unsigned index);
    bench_write(A_DESC + 16'(16 * index + 12), 32'h0);
  endtask

  // Step forward to a position of the current hypercycle
  task automatic step_to_position(int unsigned target);
    longint k = u_ptp.next_free();
    int unsigned pos = position_of(ns_at(k));
    if (target <= pos) begin
      fail($sformatf("position %0d already past %0d", pos, target));
      return;
    end
    void'(u_ptp.step(longint'(target - pos)));
    note($sformatf("time stepped by %0d ns to position %0d", target - pos, target));
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK + 8);
  endtask

  // Frame of a removed stream stranded across the switch, then a step over a window
  task automatic test_stranded_frame(bit full);
    logic [127:0] boundary;
    bit accepted;
    int unsigned slots[4];
    longint switch_at;
    bench_start(300_000);
    bench_write(A_ARRIVAL_LATE, 1000);
    bench_write(A_FWD_LATENCY, 2000);
    configure_ports();

    // X wraps into slot 7, Y at slot 20, W at slot 60, Z at slot 150, all on port 2
    load_stream(0, 16'h0A00, 8'h04, 0, 7, 8000, 64, 1, 7_998_000, bound_for(64, 3000));
    load_stream(1, 16'h0A01, 8'h04, 0, 7, 8000, 64, 1, offset_for_slot(20, 64), bound_for(64, 3000));
    load_stream(2, 16'h0A02, 8'h04, 0, 7, 8000, 64, 1, offset_for_slot(60, 64), bound_for(64, 3000));
    load_stream(3, 16'h0A03, 8'h04, 0, 6, 8000, 64, 1, offset_for_slot(150, 64), bound_for(64, 3000));
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
    for (int i = 0; i < 4; i++) slots[i] = model.rec_active[2][16*i];
    note($sformatf("windows on port 2 at slots %0d %0d %0d %0d", slots[0], slots[1], slots[2], slots[3]));
    check(slots[0] == 7 && slots[1] == 20 && slots[2] == 60 && slots[3] == 150,
          "windows not where the test placed them");

    // Remove X for the next boundary, by a remove or a full commit
    drop_stream(0);
    boundary = switch_ns + 128'(CYCLE_NS);
    commit(full ? MODE_FULL : MODE_REMOVE, 0, boundary, accepted);
    check(accepted, "commit without X not accepted");
    check(!switch_late, "remove expected late");

    // Skip most of the hypercycle, stay ahead of the decision
    step_to_position(7_900_000);

    // X drops as switched, because its window after the boundary is removed. Y and W follow.
    send_frame(0, 0, 7, 64, boundary - 128'd2000, 0);
    send_frame(0, 1, 7, 64, boundary + 128'(offset_for_slot(20, 64)), 0);
    send_frame(0, 2, 7, 64, boundary + 128'(offset_for_slot(60, 64)), 0);
    wait_until_ns(boundary - 128'd500);
    check(responses == 1 && counters[0][7] == 1, "X not dropped as switched before the boundary");
    wait_switch();
    switch_at = switch_cycle;

    // No gate for X in slots 7 to 9
    wait_until_ns(boundary + 128'(8 * SLOT_NS));
    check(gate_state[2][7] === 1'b0, $sformatf("port 2 gates %02h in the removed window", gate_state[2]));

    // Step 10 us over W's window after its frame passed
    wait_until_ns(boundary + 128'd14_000);
    check(counters[2][0] == 1, "W did not pass before the step");
    step_to_position(24_000);

    // Z after the step
    send_frame(0, 3, 6, 64, boundary + 128'(offset_for_slot(150, 64)), 0);
    wait_until_ns(boundary + 128'd50_000);

    // Only Y and Z on the wire, W discarded by the queue manager
    allow_discards = 1;
    note($sformatf("port 2: %0d pops, %0d discards, %0d skipped", g_port[PORT_ARM[2]].u_qm.pops,
                   g_port[PORT_ARM[2]].u_qm.discards, g_port[PORT_ARM[2]].u_qm.skipped));
    check(stream_pops_port2(0, 0) == 0, "stranded frame of X started");
    check(stream_pops_port2(2, 0) == 0, "frame of W started after its window was skipped");
    check(stream_pops_port2(1, switch_at) == 1, "Y did not start after the switch");
    check(stream_pops_port2(3, switch_at) == 1, "Z did not start after the step");
    check(g_port[PORT_ARM[2]].u_qm.discards == 1, $sformatf("%0d discards on port 2, expected 1",
                                                  g_port[PORT_ARM[2]].u_qm.discards));
    expect_starts(2, "Y and Z");
  endtask

  // Line-rate wrong-port frames of a stream never block it
  task automatic test_wrong_port_babble();
    logic [31:0] value;
    bench_start(300_000);
    configure_ports();
    bench_write(A_BLOCK_THRESHOLD, 16);
    load_stream(5, 16'h0B05, 8'h10, 1, 7, 500, 64, 1, 40_000, bound_for(64, 3000));
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
    bench_write(A_IRQ_STATUS, 32'h3F);

    // Port 3 babbles stream 5 while port 1 sends it on time
    g_port[PORT_ARM[3]].u_parser.babble(1, 1, 5, 7, 64);
    start_frames(5, 1, 3);
    wait_cycles(3 * 500_000 * 1000 / 1876 + 40_000);
    g_port[PORT_ARM[3]].u_parser.babble(0, 1, 5, 7, 64);
    wait_cycles(2_000);
    note($sformatf("babbler sent %0d frames, %0d wrong-port drops, stream 5 passed %0d",
                   g_port[PORT_ARM[3]].u_parser.babble_sent, counters[5][R_WRONG_PORT-1], counters[5][0]));

    check(counters[5][R_WRONG_PORT-1] > 16, "too few wrong-port frames to reach the threshold");
    check(counters[5][0] == frames_sent, $sformatf("stream 5 passed %0d of %0d", counters[5][0],
                                                   frames_sent));
    check(!blocked[5] && violations[5] == 0, "model counted wrong-port frames as violations");
    check_counters(5);
    bench_read(A_IRQ_STATUS, value);
    check(!value[5], $sformatf("IRQ_STATUS 0x%08h, stream blocked", value));
    expect_starts(frames_sent, "stream 5 beside a babbler");
  endtask

  // Early frame of the next instance, lost instances, and passes across hypercycles
  task automatic test_early_instance();
    logic [127:0] start;
    int unsigned drops = 0;
    bench_start(300_000);
    configure_ports();
    load_stream(0, 16'h0C00, 8'h02, 0, 7, 1000, 64, 1, 100_000, bound_for(64, 3000));
    load_stream(1, 16'h0C01, 8'h04, 0, 7, 4000, 64, 1, 200_000, bound_for(64, 3000));
    load_stream(2, 16'h0C02, 8'h08, 0, 7, 8000, 64, 1, 300_000, bound_for(64, 3000));
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
    start = switch_ns;

    // 1 ms stream: instances 0 to 2 on time, instance 3 early by 100 ns
    for (int n = 0; n < 3; n++) send_frame(0, 0, 7, 64, start + 128'(100_000 + n * 1_000_000), 0);
    send_frame(0, 0, 7, 64, start + 128'd3_100_000, -100);

    // 4 ms stream: instance 0, instance 1 lost, then instance 0 of the next hypercycle
    send_frame(0, 1, 7, 64, start + 128'd200_000, 0);
    send_frame(0, 1, 7, 64, start + 128'(CYCLE_NS + 200_000), 0);

    // 8 ms stream in two hypercycles
    send_frame(0, 2, 7, 64, start + 128'd300_000, 0);
    send_frame(0, 2, 7, 64, start + 128'(CYCLE_NS + 300_000), 0);
    wait_until_ns(start + 128'(CYCLE_NS + 360_000));

    for (int r = 1; r < 8; r++) drops += reason_seen[r];
    note($sformatf("passes %0d %0d %0d, drops %0d", counters[0][0], counters[1][0], counters[2][0],
                   drops));
    check(responses == 8, $sformatf("%0d responses, expected 8", responses));
    check(counters[0][0] == 4, "1 ms stream did not pass four instances");
    check(counters[1][0] == 2, "4 ms stream did not pass in both hypercycles");
    check(counters[2][0] == 2, "8 ms stream did not pass in both hypercycles");
    check(passed_n[0] == 3, $sformatf("early frame taken as instance %0d", passed_n[0]));
    for (int i = 0; i < 3; i++) check_counters(i);
    expect_starts(8, "early and cross-hypercycle frames");
  endtask

  // Long express frame of an unscheduled class waiting at a switch, or at the first switch after
  // reset with the default gates as the old state
  task automatic test_switch_express_cap(bit first);
    logic [127:0] boundary;
    longint pop_cycle = -1;
    logic [127:0] pop_ns;
    int unsigned window_end;
    bench_start(300_000);
    configure_ports();
    bench_write(A_PORT_CFG + 16'(4 * 2), 32'hE0C0_00FF);

    // Old list: one window at slot 1,000 on port 2
    if (!first) begin
      load_stream(0, 16'h0D00, 8'h04, 0, 7, 8000, 64, 1, offset_for_slot(1000, 64),
                  bound_for(64, 3000));
      commit_full(boundary_after(u_ptp.cycle, 250_000));
      wait_switch();
      check(model.rec_active[2][0] == 1000, "old window not at slot 1000");
      drop_stream(0);
    end

    // New list: one window at slot 14 on port 2
    load_stream(1, 16'h0D01, 8'h04, 0, 7, 8000, 64, 1, offset_for_slot(14, 64), bound_for(64, 3000));
    boundary = first ? boundary_after(u_ptp.cycle, 250_000) : switch_ns + 128'(CYCLE_NS);
    commit_full(boundary);
    check(model.rec_shadow[2][16] == 14, "new window not at slot 14");
    window_end = (14 + window_len(64, 64)) * SLOT_NS;

    // Skip ahead, then queue the long frame 1,000 ns before the boundary
    if (!first) step_to_position(7_900_000);
    send_frame(0, 1, 7, 64, boundary + 128'(offset_for_slot(14, 64)), 0);
    wait_until_ns(boundary - 128'd1000);
    note("queueing a 1522-byte class 5 express frame on port 2");
    g_port[PORT_ARM[2]].u_qm.push(5, 1522);
    wait_until_ns(boundary + 128'd30_000);

    for (int i = 0; i < g_port[PORT_ARM[2]].u_qm.popped.size(); i++)
      if (g_port[PORT_ARM[2]].u_qm.popped[i].cls == 5) pop_cycle = g_port[PORT_ARM[2]].u_qm.pop_cycles[i];
    check(pop_cycle >= 0, "class 5 frame never started");
    if (pop_cycle >= 0) begin
      pop_ns = ns_at(pop_cycle);
      note($sformatf("class 5 frame started %0d ns after the boundary",
                     longint'(pop_ns) - longint'(boundary)));
      check(pop_ns + 128'd2 >= boundary + 128'(window_end),
            $sformatf("class 5 frame started at position %0d, before the new window ends at %0d",
                      position_of(pop_ns), window_end));
    end
    expect_starts(1, "window at slot 14");
  endtask

  // Cancel after the time stepped back an hour
  task automatic test_cancel_step_back();
    logic [127:0] boundary;
    logic [31:0] status;
    logic [15:0] gen;
    longint ns;

    // Start at second 5000 so that an hour back stays positive
    time_before_boundary(300_000);
    ns = u_ptp.ns_field(u_ptp.time_at(u_ptp.next_free()));
    u_ptp.set_time(5000, ns);
    apply_reset();
    wait_cycles(STREAMS + 16);
    load_basic_list(64, 2);
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();

    // Pending switch at the next boundary, then an hour back
    load_stream(2, 102, 8'h08, 2, 7, 500, 64, 1, 95_000, bound_for(64, 4096));
    boundary = switch_ns + 128'(CYCLE_NS);
    commit_full(boundary);
    gen = model.last_gen;
    step_to_position(7_900_000);
    void'(u_ptp.step(-64'sd3_600_000_000_000));
    note("time stepped back one hour");
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK + 8);
    wait_until_ns(boundary - 128'd3_600_000_000_000 + 128'd20_000);
    bench_read(A_STATUS, status);
    check(status[1] && !status[8], $sformatf("STATUS 0x%08h after the step, pending undecided expected",
                                             status));
    bench_expect(A_SWITCH_COUNT, 1, '1, "SWITCH_COUNT after the step");

    // Refused while pending, then cancelled
    bench_refused(1, A_DESC + 16'(16 * 3), 32'h0, ERR_PENDING, "descriptor write while pending");
    sw.sw_cancel();
    bench_expect(A_LAST_GEN, {16'd0, gen}, '1, "LAST_GEN after cancel");
    bench_read(A_STATUS, status);
    check(status[2] && status[3] && !status[1], $sformatf("STATUS 0x%08h after cancel", status));
    wait_cycles(20_000);

    // Writes and a full commit accepted again
    load_stream(3, 103, 8'h10, 3, 7, 500, 64, 1, 130_000, bound_for(64, 4096));
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
    bench_expect(A_SWITCH_COUNT, 2, '1, "SWITCH_COUNT after the new commit");
    bench_read(A_STATUS, status);
    check(status[2] && !status[3], $sformatf("STATUS 0x%08h after the new switch", status));
  endtask

  // START_GUARD below its minimum is refused, and zero-slack windows work at the minimum
  task automatic test_min_start_guard();
    bit accepted;
    int unsigned sizes[2] = '{74, 106};
    bench_start();
    configure_ports();
    foreach (sizes[i])
      load_stream(i, 600 + i, 8'h1 << (i + 1), 0, 7, 4000, sizes[i], 1,
                  aligned_offset(sizes[i], 40_000 + 50_000 * i), bound_for(sizes[i], 0));

    // One ns below the minimum
    bench_write(A_START_GUARD, MIN_START_GUARD - 1);
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 300_000), accepted, 0);
    check(!accepted, "commit with START_GUARD below the minimum accepted");

    // At the minimum, with the queue managers on the same guard
    bench_write(A_START_GUARD, MIN_START_GUARD);
    g_port[1].u_qm.guard_ns = MIN_START_GUARD;
    g_port[PORT_ARM[2]].u_qm.guard_ns = MIN_START_GUARD;
    foreach (sizes[i])
      load_stream(i, 600 + i, 8'h1 << (i + 1), 0, 7, 4000, sizes[i], 1,
                  aligned_offset(sizes[i], 40_000 + 50_000 * i), bound_for(sizes[i], 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    foreach (sizes[i]) begin
      note($sformatf("%0d bytes: window at slot %0d, %0d slots", sizes[i],
                     model.rec_active[i+1][16*i], window_len(sizes[i], MIN_START_GUARD)));
      check(8 * (sizes[i] + 20) + MIN_START_GUARD == window_len(sizes[i], MIN_START_GUARD) * SLOT_NS,
            "window has slack");
    end
    start_frames(0, 2, 2);
    wait_cycles(8_000_000 * 1000 / 1876 + 40_000);
    expect_starts(frames_sent, "zero-slack streams at the minimum START_GUARD");
  endtask

  task automatic review_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "review_stranded_frame": test_stranded_frame(0);
      "review_stranded_frame_full": test_stranded_frame(1);
      "review_wrong_port_babble": test_wrong_port_babble();
      "review_early_instance": test_early_instance();
      "review_switch_express_cap": test_switch_express_cap(0);
      "review_first_switch_express_cap": test_switch_express_cap(1);
      "review_cancel_step_back": test_cancel_step_back();
      "review_min_start_guard": test_min_start_guard();
      default: found = 0;
    endcase
  endtask
