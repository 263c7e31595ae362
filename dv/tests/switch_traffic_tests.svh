// Switchover tests under traffic

  // Count the wire starts of port p
  function automatic int wire_start_count(int p);
    case (p)
      0: return g_port[0].u_mm.starts.size();
      1: return g_port[1].u_mm.starts.size();
      2: return g_port[PORT_ARM[2]].u_mm.starts.size();
      3: return g_port[PORT_ARM[3]].u_mm.starts.size();
      4: return g_port[PORT_ARM[4]].u_mm.starts.size();
      5: return g_port[PORT_ARM[5]].u_mm.starts.size();
      6: return g_port[PORT_ARM[6]].u_mm.starts.size();
      default: return g_port[PORT_ARM[7]].u_mm.starts.size();
    endcase
  endfunction

  // Read one wire start of port p and whether its frame was scheduled
  function automatic void wire_start(int p, int i, output longint k, output int bytes,
                                     output bit express, output bit scheduled);
    case (p)
      0: begin
        k = g_port[0].u_mm.starts[i].cycle;
        bytes = g_port[0].u_mm.starts[i].bytes;
        express = g_port[0].u_mm.starts[i].express;
        scheduled = g_port[0].u_qm.popped[g_port[0].u_mm.starts[i].pop_index].scheduled;
      end
      1: begin
        k = g_port[1].u_mm.starts[i].cycle;
        bytes = g_port[1].u_mm.starts[i].bytes;
        express = g_port[1].u_mm.starts[i].express;
        scheduled = g_port[1].u_qm.popped[g_port[1].u_mm.starts[i].pop_index].scheduled;
      end
      2: begin
        k = g_port[PORT_ARM[2]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[2]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[2]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[2]].u_qm.popped[g_port[PORT_ARM[2]].u_mm.starts[i].pop_index].scheduled;
      end
      3: begin
        k = g_port[PORT_ARM[3]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[3]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[3]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[3]].u_qm.popped[g_port[PORT_ARM[3]].u_mm.starts[i].pop_index].scheduled;
      end
      4: begin
        k = g_port[PORT_ARM[4]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[4]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[4]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[4]].u_qm.popped[g_port[PORT_ARM[4]].u_mm.starts[i].pop_index].scheduled;
      end
      5: begin
        k = g_port[PORT_ARM[5]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[5]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[5]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[5]].u_qm.popped[g_port[PORT_ARM[5]].u_mm.starts[i].pop_index].scheduled;
      end
      6: begin
        k = g_port[PORT_ARM[6]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[6]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[6]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[6]].u_qm.popped[g_port[PORT_ARM[6]].u_mm.starts[i].pop_index].scheduled;
      end
      default: begin
        k = g_port[PORT_ARM[7]].u_mm.starts[i].cycle;
        bytes = g_port[PORT_ARM[7]].u_mm.starts[i].bytes;
        express = g_port[PORT_ARM[7]].u_mm.starts[i].express;
        scheduled = g_port[PORT_ARM[7]].u_qm.popped[g_port[PORT_ARM[7]].u_mm.starts[i].pop_index].scheduled;
      end
    endcase
  endfunction

  // Read every OVERRUN_COUNT, which must be zero as on the wire
  task automatic expect_no_overrun(string what);
    logic [31:0] value;
    for (int p = 0; p < PORTS; p++) begin
      bench_read(A_OVERRUN_COUNT + 16'(4 * p), value);
      if (value != 0 || overruns_seen[p] != 0)
        note($sformatf("%s: port %0d OVERRUN_COUNT %0d, wire monitor %0d", what, p, value,
                       overruns_seen[p]));
      check(value == 0, $sformatf("%s: port %0d OVERRUN_COUNT %0d, expected 0", what, p, value));
      check(overruns_seen[p] == 0,
            $sformatf("%s: port %0d express frame on the wire when its gate closed", what, p));
    end
  endtask

  // Count the window openings at one boundary
  task automatic watch_boundary(logic [127:0] boundary, int unsigned min_opens, string what);
    int unsigned opens_before;
    int unsigned fragments_before;
    wait_until_ns(boundary - 128'd2000);
    opens_before = window_opens;
    fragments_before = fragments_at_open;
    wait_until_ns(boundary + 128'd2000);
    note($sformatf("%s: %0d openings checked at the boundary, %0d with a preemptable fragment",
                   what, window_opens - opens_before, fragments_at_open - fragments_before));
    check(window_opens - opens_before >= min_opens,
          $sformatf("%s: %0d openings at the boundary, expected %0d or more", what,
                    window_opens - opens_before, min_opens));
  endtask

  // Step ahead to just before the decision point of the pending switch
  task automatic approach_switch(int unsigned position);
    int unsigned now_position = position_of(ns_at(u_ptp.next_free()));
    if (now_position < position) step_to_position(position);
    else note($sformatf("no step, position %0d", now_position));
  endtask

  // Position to step to, at least 100 us ahead of the decision point
  function automatic int unsigned approach_position(int unsigned margin);
    int unsigned latest = 8_000_000 - margin - 100_000;
    return latest < 7_700_000 ? latest : 7_700_000;
  endfunction

  // Write a drawn SWITCH_MARGIN, leaving the reset value unwritten
  task automatic set_switch_margin(int unsigned margin);
    if (margin != 65_536) bench_write(A_SWITCH_MARGIN, margin);
  endtask

  // Flood across a switch to a list with a window at slot 0
  task automatic test_new_slot0_flood();
    int unsigned frame_bytes;
    int unsigned flooded;
    int unsigned hold_advance;
    int unsigned margin;
    int unsigned offset;
    int unsigned frame_ns;
    logic [127:0] boundary;
    logic [127:0] release_ns;
    int unsigned scheduled_starts;
    longint first_offset;
    longint last_offset;
    bench_start();
    configure_ports();

    // Draw the scheduled frame, the new hold lead and the margin. The frame is accepted about
    // 1.5 us before the boundary, inside the decided stretch for every legal margin.
    frame_bytes = draw("scheduled frame bytes", 200, 64, 1522);
    hold_advance = draw("new HOLD_ADVANCE", 1280, 1280, 8192);
    margin = draw("SWITCH_MARGIN", 65_536, 16_384, 262_144);
    set_switch_margin(margin);

    // Load the old list, slot 0 on port 1 only and the shortest hold lead
    bench_write(A_HOLD_ADVANCE, 64);
    offset = offset_for_slot(SLOTS, frame_bytes);
    load_stream(0, 'h0E00, 'h02, 0, 7, 8000, frame_bytes, 1, offset, bound_for(frame_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    check(model.rec_active[1][0] == 0, "old window of port 1 not at slot 0");

    // Move the window to ports 1 to 7, whose old lists hold nothing at the boundary.
    // Keep it on port 1 so that the old filter entry passes the frame sent before the switch.
    // Its old window lies after the boundary, so the new schedule answers it on every port.
    bench_write(A_HOLD_ADVANCE, hold_advance);
    load_stream(0, 'h0E00, 'hFE, 0, 7, 8000, frame_bytes, 1, offset, bound_for(frame_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    for (int p = 1; p < PORTS; p++)
      check(model.rec_shadow[p][0] == 0, $sformatf("new window of port %0d not at slot 0", p));
    note($sformatf("old hold lead 64 ns, new hold lead %0d ns, window of %0d slots at slot 0",
                   hold_advance, window_len(frame_bytes, 32'(model.lcfg.start_guard))));

    // Flood and send the frame of the first new window
    approach_switch(approach_position(margin));
    flooded = flood_drawn(1522);
    release_ns = hypercycle_start(ns_at(u_ptp.cycle)) + 128'(offset);
    frame_ns = 8 * (frame_bytes + 8);
    check(release_ns + 128'(frame_ns) < boundary, "release not in the old cycle");
    send_frame(0, 0, 7, frame_bytes, release_ns, 0);
    note($sformatf("flooding %s preemptable frames, scheduled frame released %0d ns before the boundary",
                   flood_text(flooded), longint'(boundary - release_ns)));
    watch_boundary(boundary, PORTS - 1, "new slot 0");
    check(switch_cycle > 0 && !switch_pending, "switch not seen");
    wait_until_ns(boundary + 128'd20_000);

    // Measure the scheduled starts from the boundary
    scheduled_starts = 0;
    first_offset = -1;
    last_offset = -1;
    for (int p = 1; p < PORTS; p++)
      for (int i = 0; i < wire_start_count(p); i++) begin
        longint k;
        int length;
        bit express;
        bit scheduled;
        longint delta;
        wire_start(p, i, k, length, express, scheduled);
        if (!scheduled) continue;
        delta = longint'(ns_at(k)) - longint'(boundary);
        scheduled_starts++;
        if (first_offset < 0 || delta < first_offset) first_offset = delta;
        if (delta > last_offset) last_offset = delta;
        check(express, $sformatf("port %0d: scheduled frame not express", p));
        check(length == int'(frame_bytes), $sformatf("port %0d: scheduled start of %0d bytes", p, length));
      end
    note($sformatf("%0d scheduled starts, %0d to %0d ns after the boundary", scheduled_starts,
                   first_offset, last_offset));
    check(scheduled_starts == PORTS - 1,
          $sformatf("%0d scheduled starts, expected %0d", scheduled_starts, PORTS - 1));
    check(first_offset >= 0, "scheduled frame started before the boundary");
    expect_starts(PORTS - 1, "slot 0 window after the switch");
    expect_no_overrun("new slot 0");
    note($sformatf("switch_new_slot0_flood: %0d openings checked, %0d fragments seen, scheduled start offset %0d ns",
                   window_opens, fragments_at_open, worst_start_delay));
  endtask

  // Drop an old run that wraps the boundary, after a first switch under flood
  task automatic test_old_wrap_flood();
    int unsigned wrap_bytes;
    int unsigned wrap_len;
    int unsigned express_bytes;
    int unsigned head_slots;
    int unsigned wrap_slot;
    int unsigned hold_advance;
    int unsigned margin;
    logic [127:0] boundary;
    logic [31:0] value;
    int unsigned express_before;
    int unsigned old_starts;
    longint last_end;
    bench_start();

    // Draw the wrapping run and the express frames of its head. The head before the boundary
    // must hold one express frame with 256 ns to spare, and the run must reach past slot 0.
    wrap_bytes = draw("wrapping stream bytes", 164, 108, 1522);
    wrap_len = window_len(wrap_bytes, 32'(model.cfg.start_guard));
    express_bytes = draw("express frame bytes", 64, 64, 32 * (wrap_len - 2) - 20);
    head_slots = draw("wrapping run slots before the boundary", 4,
                      (8 * (express_bytes + 20) + 256 + SLOT_NS - 1) / SLOT_NS, wrap_len - 1);
    wrap_slot = SLOTS - head_slots;
    hold_advance = draw("HOLD_ADVANCE", 1280, 1280, 8192);
    margin = draw("SWITCH_MARGIN", 65_536, 16_384, 262_144);
    set_switch_margin(margin);

    // Close the scheduled classes in the default gates. Pause the monitor meanwhile,
    // because the model takes each write only after it completes.
    configure_ports();
    monitor_on = 0;
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_003F);
    wait_cycles(4);
    monitor_on = 1;
    bench_write(A_HOLD_ADVANCE, hold_advance);
    void'(flood_drawn(1522));

    // Switch from the default gates to windows at slot 0 on ports 1 to 7
    load_stream(0, 'h0F00, 'hFE, 0, 7, 8000, 200, 1, offset_for_slot(SLOTS, 200),
                bound_for(200, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    watch_boundary(boundary, PORTS - 1, "first switch after reset");
    wait_switch();
    for (int p = 1; p < PORTS; p++)
      check(model.rec_active[p][0] == 0, $sformatf("window of port %0d not at slot 0", p));
    expect_no_overrun("first switch");

    // Add a run on port 1 that wraps from the last slots to the first
    load_stream(0, 'h0F00, 'hFC, 0, 7, 8000, 200, 1, offset_for_slot(SLOTS, 200),
                bound_for(200, 3000));
    load_stream(1, 'h0F01, 'h02, 0, 7, 8000, wrap_bytes, 1, offset_for_slot(wrap_slot, wrap_bytes),
                bound_for(wrap_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    check(model.rec_shadow[1][16] == wrap_slot,
          $sformatf("wrapping window at slot %0d, expected %0d", model.rec_shadow[1][16], wrap_slot));
    check(wrap_slot + window_len(wrap_bytes, 32'(model.lcfg.start_guard)) > SLOTS,
          "wrapping window does not reach past the boundary");
    approach_switch(approach_position(margin));
    watch_boundary(boundary, PORTS - 1, "switch to the wrapping run");
    wait_switch();

    // Drop the wrapping run
    drop_stream(1);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    check(model.shadow_count(1) == 1, "port 1 of the new list is not one free entry");
    approach_switch(approach_position(margin));

    // Queue express frames of the scheduled class for the old run
    express_before = wire_start_count(1);
    g_port[1].u_qm.keep_class_full(7, express_bytes);
    note($sformatf("port 1 class 7 kept full of %0d-byte express frames, old run opens %0d ns before the boundary",
                   express_bytes, (SLOTS - wrap_slot) * SLOT_NS));
    watch_boundary(boundary, PORTS - 2, "old run wrapping the boundary");
    wait_until_ns(boundary + 128'd20_000);
    g_port[1].u_qm.keep_full[7] = 0;

    // Check that every old express start of port 1 ends by the boundary
    old_starts = 0;
    last_end = -longint'(CYCLE_NS);
    for (int i = express_before; i < wire_start_count(1); i++) begin
      longint k;
      int length;
      bit express;
      bit scheduled;
      longint end_offset;
      wire_start(1, i, k, length, express, scheduled);
      if (!express) continue;
      end_offset = longint'(ns_at(k)) + 8 * (longint'(length) + 20) - longint'(boundary);
      note($sformatf("port 1 express start %0d ns from the boundary, ends %0d ns from it (scheduled %0d)",
                     longint'(ns_at(k)) - longint'(boundary), end_offset, scheduled));
      if (ns_at(k) < boundary) begin
        old_starts++;
        if (end_offset > last_end) last_end = end_offset;
      end
      check(ns_at(k) >= boundary || end_offset <= 2,
            $sformatf("express frame started under the old list ends %0d ns after the boundary",
                      end_offset));
    end
    check(old_starts > 0, "no express frame started in the old run before the boundary");
    expect_no_overrun("old wrap");
    bench_read(A_OVERRUN_COUNT + 16'd4, value);
    note($sformatf("switch_old_wrap_flood: OVERRUN_COUNT[1] %0d, %0d openings checked, %0d fragments seen, %0d express starts in the old run, the last ending %0d ns from the boundary",
                   value, window_opens, fragments_at_open, old_starts, last_end));
  endtask

  task automatic switch_traffic_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_new_slot0_flood": test_new_slot0_flood();
      "switch_old_wrap_flood": test_old_wrap_flood();
      default: found = 0;
    endcase
  endtask
