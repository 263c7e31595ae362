// Windows at the head of a new list

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam logic [127:0] FLUSH_LEAD_NS = 128'd100;
  localparam longint RESTART_CYCLES = 160_000;

  // Class of the frame of wire start i of port p
  function automatic int start_class(int p, int i);
    case (p)
      0: return g_port[0].u_qm.popped[g_port[0].u_mm.starts[i].pop_index].cls;
      1: return g_port[1].u_qm.popped[g_port[1].u_mm.starts[i].pop_index].cls;
      2: return g_port[PORT_ARM[2]].u_qm.popped[g_port[PORT_ARM[2]].u_mm.starts[i].pop_index].cls;
      3: return g_port[PORT_ARM[3]].u_qm.popped[g_port[PORT_ARM[3]].u_mm.starts[i].pop_index].cls;
      4: return g_port[PORT_ARM[4]].u_qm.popped[g_port[PORT_ARM[4]].u_mm.starts[i].pop_index].cls;
      5: return g_port[PORT_ARM[5]].u_qm.popped[g_port[PORT_ARM[5]].u_mm.starts[i].pop_index].cls;
      6: return g_port[PORT_ARM[6]].u_qm.popped[g_port[PORT_ARM[6]].u_mm.starts[i].pop_index].cls;
      default: return g_port[PORT_ARM[7]].u_qm.popped[g_port[PORT_ARM[7]].u_mm.starts[i].pop_index].cls;
    endcase
  endfunction

  // Keep one class of port p full of frames, or stop and drop its best-effort frames
  function automatic void fill_class(int p, int cls, int bytes, bit on);
    case (p)
      0: if (on) g_port[0].u_qm.keep_class_full(cls, bytes); else g_port[0].u_qm.flush_best_effort(cls);
      1: if (on) g_port[1].u_qm.keep_class_full(cls, bytes); else g_port[1].u_qm.flush_best_effort(cls);
      2: if (on) g_port[PORT_ARM[2]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[2]].u_qm.flush_best_effort(cls);
      3: if (on) g_port[PORT_ARM[3]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[3]].u_qm.flush_best_effort(cls);
      4: if (on) g_port[PORT_ARM[4]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[4]].u_qm.flush_best_effort(cls);
      5: if (on) g_port[PORT_ARM[5]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[5]].u_qm.flush_best_effort(cls);
      6: if (on) g_port[PORT_ARM[6]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[6]].u_qm.flush_best_effort(cls);
      default: if (on) g_port[PORT_ARM[7]].u_qm.keep_class_full(cls, bytes); else g_port[PORT_ARM[7]].u_qm.flush_best_effort(cls);
    endcase
  endfunction

  function automatic int unsigned dropped_of(int p);
    case (p)
      0: return g_port[0].u_qm.dropped;
      1: return g_port[1].u_qm.dropped;
      2: return g_port[PORT_ARM[2]].u_qm.dropped;
      3: return g_port[PORT_ARM[3]].u_qm.dropped;
      4: return g_port[PORT_ARM[4]].u_qm.dropped;
      5: return g_port[PORT_ARM[5]].u_qm.dropped;
      6: return g_port[PORT_ARM[6]].u_qm.dropped;
      default: return g_port[PORT_ARM[7]].u_qm.dropped;
    endcase
  endfunction

  // Express frames of one class, or of every class when cls is negative, on port p from wire
  // start first on whose first bit goes out before the boundary. Each must end by the
  // boundary. Return how many there were.
  function automatic int unsigned class_ends_before(int p, int cls, int first,
                                                    logic [127:0] boundary, string what);
    int unsigned count = 0;
    longint last_end = -longint'(CYCLE_NS);
    longint last_start = 0;
    for (int i = first; i < wire_start_count(p); i++) begin
      longint k;
      int bytes;
      bit express;
      bit scheduled;
      logic [127:0] first_bit;
      longint end_offset;
      wire_start(p, i, k, bytes, express, scheduled);
      if (!express || (cls >= 0 && start_class(p, i) != cls)) continue;
      first_bit = ns_at(k + 1);
      if (first_bit >= boundary) continue;
      count++;
      end_offset = longint'(first_bit) + 8 * longint'(bytes + 20) - longint'(boundary);
      if (end_offset > last_end) begin
        last_end = end_offset;
        last_start = longint'(first_bit) - longint'(boundary);
      end
      check(end_offset <= 0,
            $sformatf("%s: port %0d class %0d frame of %0d bytes from %0d ns before the boundary ends %0d ns after it",
                      what, p, start_class(p, i), bytes, longint'(boundary - first_bit),
                      end_offset));
    end
    if (count != 0)
      note($sformatf("%s: port %0d sent %0d express frames%s before the boundary, the last from %0d ns, ending %0d ns from it",
                     what, p, count, cls >= 0 ? $sformatf(" of class %0d", cls) : "", last_start,
                     last_end));
    return count;
  endfunction

  // First cycle from k on whose next cycle starts after abs_ns, which is the cycle that holds
  // abs_ns in whole ns when the time runs forward from k
  function automatic longint cycle_reaching(logic [127:0] abs_ns, longint k);
    while (ns_at(k + 1) <= abs_ns) k++;
    return k;
  endfunction

  // A class that only the new list schedules, with its window at new slot 0 of port 1
  task automatic test_new_class_head();
    int unsigned fill_bytes;
    int unsigned stream_bytes;
    int unsigned margin;
    int unsigned offset;
    int unsigned stream_len;
    int unsigned sent;
    int first_start;
    longint skew;
    logic [127:0] boundary;
    logic [63:0] entry;
    logic [63:0] old_last;
    bench_start();
    configure_ports();

    // Draw the class 5 frames, the stream and the margin. The stream's window is at least as
    // long as a class 5 frame, so entry 0 of the new list keeps class 5 open long enough.
    fill_bytes = draw("class 5 frame bytes", 1522, 64, 1522);
    stream_bytes = draw("stream bytes", 1522, fill_bytes, 1522);
    margin = draw("SWITCH_MARGIN", 65_536, 16_384, 262_144);
    skew = draw_skew("");
    set_switch_margin(margin);
    offset = offset_for_slot(SLOTS, stream_bytes);
    stream_len = window_len(stream_bytes, 32'(model.cfg.start_guard));

    // Old list: A of class 7 in mid-cycle on port 1, which sends class 5 express but does not
    // schedule it, and S of class 5 at slot 0 of port 2, so that the old schedule passes its frame
    bench_write(A_PORT_CFG + 16'd4, 32'hE0C0_00FF);
    bench_write(A_PORT_CFG + 16'd8, 32'hE0E0_00FF);
    load_stream(0, 16'h4000, 8'h02, 0, 7, 8000, 64, 1, offset_for_slot(10_000, 64),
                bound_for(64, 3000));
    load_stream(1, 16'h4001, 8'h04, 0, 5, 8000, stream_bytes, 1, offset,
                bound_for(stream_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    check(model.rec_active[1][0] == 10_000 && model.rec_active[2][16] == 0,
          "old windows not where the test placed them");
    old_last = list_active[1][list_active[1].size() - 1];
    check(old_last[56+5] && !old_last[56+7], "old list of port 1 does not end free with class 5 open");

    // New list: port 1 schedules class 5 and S moves to its slot 0
    bench_write(A_PORT_CFG + 16'd4, 32'hE0E0_00FF);
    load_stream(1, 16'h4001, 8'h02, 0, 5, 8000, stream_bytes, 1, offset,
                bound_for(stream_bytes, 3000));
    boundary = switch_ns + 128'(CYCLE_NS);
    commit_full(boundary);
    check(!switch_late && switch_ns == boundary, "switch not expected at the next boundary");
    sw.sw_compare_shadow();
    entry = model.shadow_gcl(1, 0);
    note($sformatf("new list: S at slot %0d of port 1 (%0d slots), entry 0 gates %02h, A at slot %0d",
                   model.rec_shadow[1][16], stream_len, entry[63:56], model.rec_shadow[1][0]));
    check(model.rec_shadow[1][16] == 0, "S not at slot 0 of the new list");
    check(entry[56+5] && model.shadow_count(1) > 1
          && (model.shadow_gcl(1, 1) & 64'h7F_FFFF) == 64'(stream_len * SLOT_NS),
          "new entry 0 of port 1 is not S's window with class 5 open");

    // Fill the queues ahead of the decision and send S's frame for slot 0
    approach_switch(approach_position(margin));
    note($sformatf("every preemptable queue kept full of %s frames", flood_text(flood_drawn(1522))));
    first_start = wire_start_count(1);
    fill_class(1, 5, fill_bytes, 1);
    note($sformatf("port 1 class 5 kept full of %0d-byte express frames", fill_bytes));
    send_frame(0, 1, 5, stream_bytes, boundary - 128'(CYCLE_NS) + 128'(offset), skew);

    // The queue manager drops the class 5 best-effort frames once the class is scheduled
    wait_until_ns(boundary - FLUSH_LEAD_NS);
    fill_class(1, 5, 0, 0);
    wait_switch();
    wait_until_ns(boundary + 128'(stream_len * SLOT_NS) + 128'd20_000);

    // Class 5 frames of the old list end by the boundary, S starts in its window
    sent = class_ends_before(1, 5, first_start, boundary, "new class at the head");
    note($sformatf("S: %0d passed, %0d switched; port 1 dropped %0d class 5 frames at the boundary",
                   counters[1][0], counters[1][7], dropped_of(1)));
    check(sent > 0, "no class 5 frame started in the old list's free time");
    check(counters[1][0] == 1, "S's frame did not pass");
    expect_starts(1, "S at new slot 0");
    expect_no_overrun("new class at the head");
  endtask

  // First switch after reset to windows at slot 0, with the window's class kept full under
  // the default gates. No stream frame can reach these windows, because the filter passes none
  // before the first switch, so the check is on the express frames of every class.
  task automatic test_first_switch_head_window();
    int unsigned cls;
    int unsigned fill_bytes;
    int unsigned stream_bytes;
    int unsigned margin;
    int unsigned stream_len;
    int unsigned sent = 0;
    int first_start[PORTS];
    int unsigned classes[$];
    logic [127:0] boundary;
    bench_start();
    configure_ports();

    // Draw the window's class, the queued frames, the window and the margin
    classes = '{7, 6, 5};
    cls = draw_one("window class", classes);
    fill_bytes = draw("queued frame bytes", 1522, 64, 1522);
    stream_bytes = draw("stream bytes", 1522, fill_bytes, 1522);
    margin = draw("SWITCH_MARGIN", 65_536, 16_384, 262_144);
    set_switch_margin(margin);
    stream_len = window_len(stream_bytes, 32'(model.cfg.start_guard));

    // Ports 1 up schedule classes 5 to 7, which the flood of class 5 also fills with express
    // frames, and the default gates open every class
    for (int p = 1; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hE0E0_00FF);
    load_stream(0, 16'h4100, 8'hFE & PORT_MASK, 0, cls, 8000, stream_bytes, 1,
                offset_for_slot(SLOTS, stream_bytes), bound_for(stream_bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    for (int p = 1; p < PORTS; p++)
      check(model.rec_shadow[p][0] == 0, $sformatf("window of port %0d not at slot 0", p));
    note($sformatf("first list: class %0d window of %0d slots at slot 0 of ports 1 up", cls,
                   stream_len));

    // Fill the queues under the default gates
    approach_switch(approach_position(margin));
    note($sformatf("every preemptable queue kept full of %s frames", flood_text(flood_drawn(1522))));
    for (int p = 1; p < PORTS; p++) begin
      first_start[p] = wire_start_count(p);
      fill_class(p, cls, fill_bytes, 1);
    end
    note($sformatf("ports 1 up: class %0d kept full of %0d-byte express frames", cls, fill_bytes));

    // The queue managers drop the frames still queued once their classes are scheduled
    wait_until_ns(boundary - FLUSH_LEAD_NS);
    for (int p = 1; p < PORTS; p++)
      for (int c = 5; c < 8; c++) fill_class(p, c, 0, 0);
    wait_switch();
    wait_until_ns(boundary + 128'(stream_len * SLOT_NS) + 128'd20_000);

    // Every frame started under the default gates ends by the boundary
    for (int p = 1; p < PORTS; p++) begin
      sent += class_ends_before(p, -1, first_start[p], boundary, "first switch");
      note($sformatf("port %0d dropped %0d express frames at the boundary", p, dropped_of(p)));
    end
    check(sent > 0, "no express frame started under the default gates");
    expect_no_overrun("first switch");
  endtask

  // A decided switch whose boundary cycle is followed by a step back before the boundary
  task automatic test_step_back_after_boundary_cycle();
    logic [127:0] boundary;
    logic [127:0] restart_zs;
    logic [31:0] value;
    logic [31:0] switches_before;
    logic [31:0] steps_before;
    logic [31:0] late_before;
    longint phase_ps;
    longint back;
    longint k_restart;
    longint k_boundary;
    longint k_switch;
    longint recovery;
    int unsigned switches_seen;
    int w;
    int old_bank;
    string what;

    // Draw the windows, the phase of the boundary cycle and the step
    inflight_shift = draw("window shift", INFLIGHT_SHIFT, 2_000, 28_000);
    phase_ps = draw("boundary cycle start ps before the boundary", 0, 0, 1875);
    back = draw("backward step", 27_000, 2_000, 30_000);
    start_step_lists();
    load_inflight_list(1, 1);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    inflight_starts = 0;
    note($sformatf("every preemptable queue kept full of %s frames", flood_text(flood_drawn(1522))));

    // Restart the time about 300 us ahead of the boundary, so that a cycle starts phase_ps
    // before it
    k_restart = u_ptp.next_free() + 16;
    restart_zs = boundary * ZS_PER_NS_W - 128'(phase_ps) * 128'd1_000_000_000
        - 128'(RESTART_CYCLES) * 128'd1_876_000_000_000;
    u_ptp.add_segment(k_restart, restart_zs, 1);
    u_ptp.step_cycles.push_back(k_restart);
    while (u_ptp.cycle < k_restart + TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK + 8) @(negedge clk);
    note($sformatf("time restarted in cycle %0d at position %0d", k_restart,
                   position_of(ns_at(k_restart))));

    // Find the boundary cycle, then step back in the cycle after it
    k_boundary = cycle_reaching(boundary, k_restart + RESTART_CYCLES - 4);
    step_at(k_boundary + 1, -back);
    k_switch = cycle_reaching(boundary, k_boundary + 1);
    what = $sformatf("back %s in the cycle after the boundary cycle", ns_text(back));
    note($sformatf("%s: boundary cycle %0d starts %0d ns before the boundary, next cycle %0d ns before it, time reaches the boundary again in cycle %0d",
                   what, k_boundary, longint'(boundary - ns_at(k_boundary)),
                   longint'(boundary - ns_at(k_boundary + 1)), k_switch));
    check(ns_at(k_boundary) <= boundary && ns_at(k_boundary + 1) < boundary,
          "boundary cycle or step not placed");

    // Registers before the boundary, then frames around the cycle of the switch
    bench_read(A_SWITCH_COUNT, switches_before);
    bench_read(A_STEP_COUNT, steps_before);
    bench_read(A_LATE_COUNT, late_before);
    for (int p = 0; p < PORTS; p++) lists_before[p] = list_active[p];
    old_bank = swaps_seen;
    switches_seen = dut_switches;
    send_inflight_frames(k_switch);
    clear_changes();
    change_log_on = 1;

    // No switch in the boundary cycle, the switch stays decided after the step
    while (u_ptp.cycle < k_boundary + 1 + TIME_LEAD) @(negedge clk);
    w = window_of(k_boundary + 1);
    wait_cycles(TWO_SLOT_CYCLES + 200);
    recovery = recovery_of(w);
    note($sformatf("%s: edges exact again %0d cycles after the step reached the input", what,
                   recovery));
    check(w >= 0, "step not seen by the monitor");
    check(recovery <= TWO_SLOT_CYCLES, $sformatf("recovery of %0d cycles", recovery));
    check(dut_switches == switches_seen && switch_pending,
          $sformatf("switched in cycle %0d, before the time reached the boundary again",
                    dut_switch_cycle));
    bench_read(A_STATUS, value);
    check(value[1] && value[8], $sformatf("STATUS 0x%08h after the step, expected pending and decided",
                                          value));
    bench_expect(A_SWITCH_COUNT, switches_before, '1, "SWITCH_COUNT after the step");
    if (w >= 0) check_window_changes(w, what);

    // The switch in the cycle that holds the boundary again
    wait_switch();
    change_log_on = 0;
    note($sformatf("%s: monitor switched in cycle %0d, the block in cycle %0d, expected %0d", what,
                   switch_cycle, dut_switch_cycle, k_switch));
    check(switch_cycle == k_switch && dut_switch_cycle == k_switch,
          $sformatf("switch in cycle %0d, expected %0d", dut_switch_cycle, k_switch));

    // Registers, frames in flight and the shadow bank once the boundary has passed
    wait_until_ns(boundary + 128'd120_000);
    bench_expect(A_SWITCH_COUNT, switches_before + 1, '1, "SWITCH_COUNT");
    bench_expect(A_STEP_COUNT, steps_before + 1, '1, "STEP_COUNT");
    bench_expect(A_LATE_COUNT, late_before, '1, "LATE_COUNT");
    bench_read(A_STATUS, value);
    check(value[2] && !value[1] && !value[8], $sformatf("STATUS 0x%08h after the switch", value));
    for (int p = 0; p < PORTS; p++)
      bench_expect(A_ENTRY_COUNT + 16'(4 * p), {7'd0, 9'(model.active_count(p)), 16'h0},
                   32'h01FF_0000, $sformatf("ENTRY_COUNT[%0d] active", p));
    note($sformatf("%s: in flight at the switch, %0d responses on the old schedule, %0d on the new, %0d the same on both",
                   what, judged_old, judged_new, judged_either));
    check_inflight_frames(old_bank, what);
    expect_starts(inflight_starts, what);
    sw.sw_compare_shadow();
  endtask

  task automatic switch_head_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "switch_new_class_head": test_new_class_head();
      "first_switch_head_window": test_first_switch_head_window();
      "switch_step_back_after_boundary_cycle": test_step_back_after_boundary_cycle();
      default: found = 0;
    endcase
  endtask
