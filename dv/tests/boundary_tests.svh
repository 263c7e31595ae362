// Boundary run tests

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  // Find the wire start of a scheduled frame of one stream on port 1
  function automatic int port1_start_of(int stream);
    for (int i = 0; i < g_port[1].u_mm.starts.size(); i++) begin
      automatic int pop = g_port[1].u_mm.starts[i].pop_index;
      if (g_port[1].u_qm.popped[pop].scheduled && g_port[1].u_qm.popped[pop].stream == stream)
        return i;
    end
    return -1;
  endfunction

  // Find the pop cycle of a scheduled frame of one stream on port 1
  function automatic longint port1_pop_of(int stream);
    for (int i = 0; i < g_port[1].u_qm.popped.size(); i++)
      if (g_port[1].u_qm.popped[i].scheduled && g_port[1].u_qm.popped[i].stream == stream)
        return g_port[1].u_qm.pop_cycles[i];
    return -1;
  endfunction

  // Old run of A (class 7) on port 1 wraps the boundary, and the new list gives the slots from
  // 0 on to B of class cls_b. Port 1 schedules classes 6 and 7 in the old list and the classes
  // of new_sched in the new one, so entry 0 of the new list opens or closes A's class.
  task automatic test_switch_wrap(int unsigned cls_b, logic [7:0] new_sched, string what);
    int unsigned a = 0;
    int unsigned b = 1;
    int unsigned cls_a = 7;
    bit a_open = new_sched[7];
    int unsigned before_slots;
    int unsigned a_bytes;
    int unsigned b_bytes;
    int unsigned a_skew;
    int unsigned b_skew;
    int unsigned a_moved;
    int unsigned a_new_slot;
    int unsigned a_slot;
    int unsigned a_len;
    int unsigned a_offset;
    int unsigned b_offset;
    int unsigned b_slot;
    int unsigned b_len;
    int unsigned guard;
    int unsigned moved_values[$];
    logic [63:0] entry;
    logic [127:0] boundary;
    logic [127:0] hyper_start;
    logic [127:0] b_open;
    logic [127:0] b_close;
    int a_index;
    int b_index;
    longint a_start_offset;
    longint a_end_offset;
    longint b_delay;
    bench_start();
    configure_ports();
    if (!new_sched[cls_b]) fail("B's class is not scheduled in the new list");

    // Schedule B's class on port 2 as well where it lies outside port 1's old classes
    if (cls_b < 6) bench_write(A_PORT_CFG + 16'd8, {8'hC0 | 8'(1 << cls_b), 8'hC0 | 8'(1 << cls_b),
                                                   8'h00, 8'hFF});

    // Draw the lengths and the timing
    before_slots = draw("a_slots_before_boundary", 1, 1, 3);
    a_bytes = draw("a_bytes", 1000, 300, 1200);
    b_bytes = draw("b_bytes", 1522, a_bytes, 1522);
    a_skew = draw("a_sfd_skew_ns", 0, 0, 400);
    b_skew = draw("b_sfd_skew_ns", 0, 0, 400);
    moved_values = '{1, 0};
    a_moved = draw_one("a_moved_to_port3", moved_values);
    a_new_slot = draw("a_new_slot", 16_000, 2_000, 28_000);
    guard = model.cfg.start_guard;
    a_slot = SLOTS - before_slots;
    a_len = window_len(a_bytes, guard);
    b_len = window_len(b_bytes, guard);
    a_offset = offset_for_slot(a_slot, a_bytes);
    b_offset = offset_for_slot(SLOTS, b_bytes);

    // Load the old list: A on port 1 over the boundary, B wrapping to slot 0 of port 2
    load_stream(a, 16'h0E00, 8'h02, 0, cls_a, 8000, a_bytes, 1, a_offset, bound_for(a_bytes, 3000));
    load_stream(b, 16'h0E01, 8'h04, 0, cls_b, 8000, b_bytes, 1, b_offset, bound_for(b_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    sw.sw_compare_shadow();
    wait_switch();
    note($sformatf("old list: A at slot %0d of port 1 (%0d slots), B at slot %0d of port 2 (%0d slots)",
                   model.rec_active[1][16*a], a_len, model.rec_active[2][16*b], b_len));
    check(model.rec_active[1][16*a] == a_slot && model.rec_active[2][16*b] == 0,
          "old windows not where the test placed them");
    check(a_len > before_slots, "old run of A does not wrap the boundary");

    // Load the new list: B takes slot 0 of port 1, A moves to port 3 or goes
    if (a_moved != 0)
      load_stream(a, 16'h0E00, 8'h08, 0, cls_a, 8000, a_bytes, 1,
                  offset_for_slot(a_new_slot, a_bytes), bound_for(a_bytes, 3000));
    else drop_stream(a);
    load_stream(b, 16'h0E01, 8'h02, 0, cls_b, 8000, b_bytes, 1, b_offset, bound_for(b_bytes, 3000));
    if (new_sched != 8'hC0) bench_write(A_PORT_CFG + 16'd4, {8'hC0 | new_sched, new_sched, 8'h00, 8'hFF});
    boundary = switch_ns + 128'(CYCLE_NS);
    commit_full(boundary);
    check(!switch_late && switch_ns == boundary, "switch not expected at the next boundary");
    sw.sw_compare_shadow();

    // Read the new list of port 1 back from the model
    b_slot = model.rec_shadow[1][16*b];
    entry = model.shadow_gcl(1, 0);
    note($sformatf("new list: B at slot %0d of port 1, A %s, port 1 has %0d entries",
                   b_slot, a_moved != 0 ? $sformatf("at slot %0d of port 3", model.rec_shadow[3][16*a])
                                        : "removed", model.shadow_count(1)));
    note($sformatf("new port 1 entry 0: gates %02h hold %0d, entry 1 starts at %0d ns",
                   entry[63:56], entry[24],
                   model.shadow_count(1) > 1 ? int'(model.shadow_gcl(1, 1) & 64'h7F_FFFF) : CYCLE_NS));
    check(b_slot == 0, "B not at slot 0 of the new list");
    if (a_moved != 0)
      check(model.rec_shadow[3][16*a] == a_new_slot, "A not at its new slot on port 3");
    check(model.shadow_count(1) > 1
          && (model.shadow_gcl(1, 1) & 64'h7F_FFFF) == 64'(b_len * SLOT_NS),
          "new entry 0 of port 1 is not B's window alone");
    check(entry[56+cls_b] == 1'b1, "new entry 0 of port 1 does not open B's class");
    check(entry[56+cls_a] == a_open,
          a_open ? "new entry 0 closes A's class" : "new entry 0 keeps A's class open");

    // Send A's frame into its old run and B's into its wrapped window
    step_to_position(7_900_000);
    hyper_start = boundary - 128'(CYCLE_NS);
    send_frame(0, a, cls_a, a_bytes, hyper_start + 128'(a_offset), a_skew);
    send_frame(0, b, cls_b, b_bytes, hyper_start + 128'(b_offset), b_skew);
    allow_discards = 1;
    wait_until_ns(boundary - 128'd1_000);
    check(switch_pending, "switch taken before the boundary");
    wait_switch();
    b_open = boundary + 128'(model.rec_active[1][16*b] * SLOT_NS);
    b_close = b_open + 128'(b_len * SLOT_NS);
    wait_until_ns(b_close + 128'd20_000);

    // Check the filter answers
    note($sformatf("A: %0d passed, %0d switched; B: %0d passed, %0d switched", counters[a][0],
                   counters[a][7], counters[b][0], counters[b][7]));
    check(counters[a][0] == 1, "A's frame did not pass");
    check(counters[b][0] == 1, "B's frame did not pass");

    // Check A's frame against B's window
    a_index = port1_start_of(a);
    if (a_index >= 0) begin
      longint k = g_port[1].u_mm.starts[a_index].cycle;
      a_start_offset = longint'(ns_at(k)) - longint'(boundary);
      a_end_offset = a_start_offset + 8 * longint'(a_bytes + 20);
      note($sformatf("A popped in cycle %0d, on the wire in cycle %0d, %0d ns from the boundary, ends %0d ns after it",
                     port1_pop_of(a), k, a_start_offset, a_end_offset));
      check(ns_at(k) + 128'(8 * (a_bytes + 20)) <= b_open + 128'd2 || ns_at(k) + 128'd2 >= b_close,
            $sformatf("A's frame runs %0d ns into B's window", a_end_offset
                      - longint'(b_open - boundary)));
    end else begin
      note("A's frame was not started");
    end

    // Check B's frame in its own window
    b_index = port1_start_of(b);
    check(b_index >= 0, "B's frame did not start");
    if (b_index >= 0) begin
      longint k = g_port[1].u_mm.starts[b_index].cycle;
      b_delay = longint'(ns_at(k)) - longint'(b_open);
      note($sformatf("B popped in cycle %0d, on the wire in cycle %0d, %0d ns into its window",
                     port1_pop_of(b), k, b_delay));
      check(b_delay >= 0 && b_delay <= longint'(guard),
            $sformatf("B's frame started %0d ns into its window", b_delay));
    end

    // Expect B alone on the wire, and A's frame, which fits nowhere before B's window, discarded
    note($sformatf("port 1: %0d pops, %0d discards", g_port[1].u_qm.pops, g_port[1].u_qm.discards));
    check(a_index < 0, "A's frame started in its old run although it cannot end before B's window");
    check(g_port[1].u_qm.discards == 1, $sformatf("%0d discards on port 1, expected one",
                                                  g_port[1].u_qm.discards));
    expect_starts(1, $sformatf("old run over the boundary, B of %s", what));
    expect_no_overrun(what);
    note($sformatf("switch_wrap (%s): A %0d bytes from slot %0d, B %0d bytes at slot %0d",
                   what, a_bytes, a_slot, b_bytes, b_slot));
  endtask

  task automatic boundary_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "switch_wrap_same_class": test_switch_wrap(7, 8'hC0, "the same class");
      "switch_wrap_other_class": test_switch_wrap(5, 8'h20, "another class");
      "switch_wrap_closed_class": test_switch_wrap(6, 8'h40, "class 6 with class 7 closed");
      default: found = 0;
    endcase
  endtask
