// Express frames under a hold that rose late

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam int unsigned LATE_BYTES = 138;
  localparam int unsigned LATE_OFFSET = 3_000_000;
  localparam int unsigned LATE_BOUND = 40_000;
  localparam int unsigned LATE_ADVANCE = 1_280;
  localparam int unsigned LATE_GUARD = 16;
  localparam int unsigned LATE_FILL_BYTES = 1_522;
  localparam int unsigned NEXT_BYTES = 64;
  localparam longint LATE_RUN_NS = 3_000;
  localparam longint LATE_DRAIN_NS = 16_000;
  localparam longint LATE_DROPOUT_CYCLES = 500;

  // Cycles from the cause at the input to the class 0 head, as for a step
  localparam longint LATE_FILL_CYCLES = 20;

  typedef enum {
    LATE_STEP,
    LATE_BASE_WRITE,
    LATE_VALID_RISE
  } late_cause_e;

  // Window of stream 0x71 on port 1, and of stream 0x72 where it abuts
  int unsigned late_open;
  int unsigned late_slot;
  int unsigned late_len_ns;
  int unsigned next_slot;
  int unsigned next_len_ns;
  bit          late_abutting;

  // First cycle with hold high on port 1 while the watch runs
  bit          late_watch;
  longint      late_hold_rise;

  always @(posedge clk)
    if (late_watch && late_hold_rise < 0 && hold[1] === 1'b1) late_hold_rise = u_ptp.cycle;

  // Slot of the first legal window of a stream, with ARRIVAL_LATE and FWD_LATENCY zero
  function automatic int unsigned first_slot(int unsigned offset, int unsigned bytes);
    return (offset + 8 * (bytes + 8) + SLOT_NS - 1) / SLOT_NS;
  endfunction

  // Stream 0x71 alone, or with stream 0x72 of class 6 in the window right after it
  task automatic start_late_hold(bit abutting);
    logic [63:0] entry;
    int unsigned run_end;
    bench_start(150_000);
    bench_write(A_HOLD_ADVANCE, LATE_ADVANCE);
    bench_write(A_START_GUARD, LATE_GUARD);
    bench_write(A_ARRIVAL_LATE, 0);
    bench_write(A_FWD_LATENCY, 0);
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_00FF);
    g_port[1].u_qm.guard_ns = LATE_GUARD;
    late_abutting = abutting;

    // Place the windows by hand, then commit
    late_slot = first_slot(LATE_OFFSET, LATE_BYTES);
    late_open = late_slot * SLOT_NS;
    late_len_ns = window_len(LATE_BYTES, LATE_GUARD) * SLOT_NS;
    next_slot = late_slot + late_len_ns / SLOT_NS;
    next_len_ns = window_len(NEXT_BYTES, LATE_GUARD) * SLOT_NS;
    load_stream(0, 16'h71, 8'h02, 0, 7, 8000, LATE_BYTES, 1, LATE_OFFSET, LATE_BOUND);
    if (abutting)
      load_stream(1, 16'h72, 8'h02, 0, 6, 8000, NEXT_BYTES, 1,
                  next_slot * SLOT_NS - 8 * (NEXT_BYTES + 8), LATE_BOUND);
    commit_full(boundary_after(u_ptp.cycle, 100_000));
    check(model.rec_shadow[1][0] == late_slot,
          $sformatf("stream 0x71 placed at slot %0d, expected %0d", model.rec_shadow[1][0],
                    late_slot));
    if (abutting)
      check(model.rec_shadow[1][16] == next_slot,
            $sformatf("stream 0x72 placed at slot %0d, expected %0d", model.rec_shadow[1][16],
                      next_slot));
    wait_switch();

    // Check the list of port 1: hold rise, one run and the free rest
    run_end = late_open + late_len_ns + (abutting ? next_len_ns : 0);
    check(list_active[1].size() == 3,
          $sformatf("port 1 has %0d entries, expected 3", list_active[1].size()));
    entry = list_active[1][0];
    check(entry[25] && entry[54:32] == late_open - LATE_ADVANCE,
          $sformatf("port 1 hold rise at %0d, expected %0d", entry[54:32], late_open - LATE_ADVANCE));
    entry = list_active[1][1];
    check(entry[22:0] == late_open, $sformatf("port 1 run starts at %0d", entry[22:0]));
    entry = list_active[1][2];
    check(entry[22:0] == run_end, $sformatf("port 1 run ends at %0d", entry[22:0]));
    note($sformatf("port 1: window W at position %0d, %0d ns, a %0d-byte frame takes %0d ns%s",
                   late_open, late_len_ns, LATE_BYTES, 8 * (LATE_BYTES + 20),
                   abutting ? $sformatf(", stream 0x72 from W + %0d ns for %0d ns", late_len_ns,
                                        next_len_ns) : ""));
  endtask

  // Show the frame of the window as a head from cycle c on. It is the scheduled frame whose
  // slot first shows in cycle ready, so the queue manager withdraws it START_GUARD after that.
  task automatic show_early_head(longint c, longint ready);
    int index;
    while (u_ptp.cycle < c - 1) @(posedge clk);
    check(u_ptp.cycle == c - 1, $sformatf("class 7 head placed late, in cycle %0d", u_ptp.cycle + 1));
    g_port[1].u_qm.push(7, LATE_BYTES);
    index = g_port[1].u_qm.queues[7].size() - 1;
    g_port[1].u_qm.queues[7][index].scheduled = 1;
    g_port[1].u_qm.queues[7][index].stream = 0;
    g_port[1].u_qm.queues[7][index].instance_index = 0;
    g_port[1].u_qm.queues[7][index].slot = int'(late_slot);
    g_port[1].u_qm.queues[7][index].ready_cycle = ready;
  endtask

  // Show a head in cycle c
  task automatic push_in_cycle(longint c, int cls, int bytes);
    while (u_ptp.cycle < c - 1) @(posedge clk);
    g_port[1].u_qm.push(cls, bytes);
  endtask

  // End a resynchronization from cause so that its first output cycle holds W - land_ns.
  // With the control set the landing lies before the hold rise, so the window has its full
  // lead and its frame must be sent in it. Otherwise hold rises late with a preemptable
  // fragment on the wire at W, and the frame must not be started.
  task automatic late_case(late_cause_e cause, longint land_ns, bit control, string what);
    logic [127:0] window_ns;
    logic [127:0] close_ns;
    logic [127:0] first_ns;
    logic [127:0] end_ns;
    logic [127:0] pre_first_ns = '0;
    logic [127:0] next_first_ns = '0;
    logic [31:0] overruns_before;
    logic [31:0] overruns_after;
    logic [29:0] base;
    longint k_cut;
    longint k_out;
    longint c;
    longint k_ready;
    longint pop_cycle;
    longint lead_ns;
    int pop_index;
    int pops_before;
    int starts_before;
    int next_pops = 0;
    int late_pops = 0;
    int unsigned discards_before;
    int unsigned opens_before;
    int unsigned faults_before;
    int unsigned outside_before;
    int unsigned overruns_seen_before;

    // Run up to free time before the window and place the cause
    window_ns = next_at_position(late_open, 20_000);
    k_cut = run_up_to(window_ns - 128'(LATE_RUN_NS));
    k_out = k_cut;
    case (cause)
      LATE_STEP: begin
        c = k_out - TIME_LEAD;
        u_ptp.add_segment(k_out, (window_ns - 128'(land_ns)) * ZS_PER_NS_W, 1);
        u_ptp.step_cycles.push_back(k_out);
      end
      LATE_VALID_RISE: begin
        c = k_out - TIME_LEAD;
        u_ptp.add_segment(k_out - LATE_DROPOUT_CYCLES, u_ptp.time_at(k_out - LATE_DROPOUT_CYCLES),
                          0);
        u_ptp.add_segment(k_out, (window_ns - 128'(land_ns)) * ZS_PER_NS_W, 1);
      end
      default: begin
        // Move the position forward by the write, so the window comes sooner
        c = k_out - 1;
        window_ns = ns_at(k_out) + 128'(land_ns);
        base = 30'((longint'(u_ptp.ns_field(u_ptp.time_at(k_out))) - longint'(late_open)
                    + land_ns + 2 * longint'(CYCLE_NS)) % longint'(CYCLE_NS));
      end
    endcase

    // Take the counters once the run-up has settled
    while (u_ptp.cycle < k_cut - 200) @(negedge clk);
    bench_read(A_OVERRUN_COUNT + 16'd4, overruns_before);
    pops_before = g_port[1].u_qm.popped.size();
    starts_before = g_port[1].u_mm.starts.size();
    discards_before = g_port[1].u_qm.discards;
    opens_before = fragments_at_open;
    faults_before = window_faults;
    outside_before = wire_outside;
    overruns_seen_before = overruns_seen[1];
    if (late_abutting) g_port[1].u_qm.schedule(6, NEXT_BYTES, 1, 0, int'(next_slot));
    close_ns = window_ns + 128'(late_len_ns);
    k_ready = first_cycle_at(window_ns);
    note($sformatf("%s: cause at the input in cycle %0d, first output cycle %0d at W - %0d ns, W in cycle %0d",
                   what, c, k_out, longint'(window_ns - ns_at(k_out)), k_ready));

    // Show the class 7 head from the cause on, then place the cause and the class 0 head
    late_hold_rise = -1;
    late_watch = 1;
    show_early_head(c, k_ready);
    if (cause == LATE_BASE_WRITE) begin
      @(negedge clk);
      bench_write(A_BASE_NS, base);
      check(base_write_setup == c, $sformatf("%s: BASE_NS setup phase in cycle %0d, expected %0d",
                                             what, base_write_setup, c));
      check(position_of(ns_at(k_out)) == late_open - land_ns,
            $sformatf("%s: position %0d after the write", what, position_of(ns_at(k_out))));

      // Keep the class 0 head as far from the first kept cycle as after a step
      push_in_cycle(k_out + LATE_FILL_CYCLES - TIME_LEAD + 1, 0, LATE_FILL_BYTES);
    end else begin
      push_in_cycle(c + LATE_FILL_CYCLES, 0, LATE_FILL_BYTES);
    end

    // Let the windows and the preemptable frame pass
    wait_until_ns(close_ns + 128'(next_len_ns) + 128'(LATE_DRAIN_NS));
    late_watch = 0;
    bench_read(A_OVERRUN_COUNT + 16'd4, overruns_after);
    for (int i = starts_before; i < g_port[1].u_mm.starts.size(); i++) begin
      if (g_port[1].u_mm.starts[i].express) continue;
      pre_first_ns = ns_at(g_port[1].u_mm.starts[i].cycle + 1);
      break;
    end
    lead_ns = late_hold_rise < 0 ? -1 : longint'(window_ns) - longint'(ns_at(late_hold_rise));
    note($sformatf("%s: resynchronization ended in cycle %0d at W - %0d ns, hold rose in cycle %0d at W - %0d ns, class 0 first bit at W - %0d ns",
                   what, kept_end_last, longint'(window_ns) - longint'(ns_at(kept_end_last)),
                   late_hold_rise, lead_ns, longint'(window_ns) - longint'(pre_first_ns)));

    // Check that the case is the one intended
    check(pre_first_ns != 0 && pre_first_ns < window_ns,
          $sformatf("%s: class 0 frame not on the wire before W", what));
    check(late_hold_rise >= 0, $sformatf("%s: hold of port 1 never rose", what));
    if (control) begin
      check(lead_ns == longint'(window_ns - ns_at(cycle_holding(window_ns - LATE_ADVANCE))),
            $sformatf("%s: hold rose %0d ns before W, not in the cycle of its rise", what,
                      lead_ns));
      check(fragments_at_open == opens_before,
            $sformatf("%s: preemptable fragment on the wire at W", what));
    end else begin
      check(lead_ns < longint'(LATE_ADVANCE),
            $sformatf("%s: hold rose %0d ns before W, a full lead", what, lead_ns));
      check(fragments_at_open == opens_before + 1,
            $sformatf("%s: no preemptable fragment on the wire at W", what));
    end

    // Follow the frame of the abutting window
    if (late_abutting) begin
      for (int i = pops_before; i < g_port[1].u_qm.popped.size(); i++) begin
        if (g_port[1].u_qm.popped[i].cls != 6) continue;
        next_pops++;
        foreach (g_port[1].u_mm.starts[j])
          if (g_port[1].u_mm.starts[j].pop_index == i)
            next_first_ns = ns_at(g_port[1].u_mm.starts[j].cycle + 1);
      end
      if (next_first_ns != 0)
        note($sformatf("%s: stream 0x72 popped %0d times, first bit at W + %0d ns", what, next_pops,
                       longint'(next_first_ns - window_ns)));
      check(next_pops == 1 && next_first_ns >= close_ns
            && next_first_ns + 128'(8 * (NEXT_BYTES + 20)) <= close_ns + 128'(next_len_ns),
            $sformatf("%s: stream 0x72 frame popped %0d times, not sent in its window", what,
                      next_pops));
    end

    // Follow the frame of the window
    for (int i = pops_before; i < g_port[1].u_qm.popped.size(); i++)
      if (g_port[1].u_qm.popped[i].cls == 7) late_pops++;
    express_on_wire(7, pops_before, pop_index, first_ns, end_ns, pop_cycle);
    if (pop_index >= 0)
      note($sformatf("%s: class 7 popped in cycle %0d, first bit at W + %0d ns, last at %s%0d ns from the close",
                     what, pop_cycle, longint'(first_ns - window_ns), end_ns > close_ns ? "+" : "-",
                     end_ns > close_ns ? longint'(end_ns - close_ns) : longint'(close_ns - end_ns)));
    else
      note($sformatf("%s: class 7 not started, %0d frames discarded on port 1", what,
                     g_port[1].u_qm.discards - discards_before));
    if (control) begin
      check(late_pops == 1 && pop_index >= 0,
            $sformatf("%s: class 7 frame popped %0d times, %s", what, late_pops,
                      pop_index >= 0 ? "sent as express" : "none sent as express"));
      check(g_port[1].u_qm.discards == discards_before,
            $sformatf("%s: %0d frames discarded on port 1", what,
                      g_port[1].u_qm.discards - discards_before));
    end else begin
      check(late_pops == 0,
            $sformatf("%s: class 7 frame started with %0d ns until the close, needs %0d ns behind the fragment",
                      what, pop_index < 0 ? 0 : longint'(close_ns - ns_at(pop_cycle + 1)),
                      8 * (LATE_BYTES + 20) + LATE_ADVANCE));
      check(g_port[1].u_qm.queues[7].size() == 0
            && g_port[1].u_qm.discards - discards_before == (next_pops == 0 && late_abutting ? 2 : 1),
            $sformatf("%s: class 7 frame not withdrawn and discarded, %0d frames discarded on port 1",
                      what, g_port[1].u_qm.discards - discards_before));
    end
    if (pop_index >= 0) begin
      check(first_ns >= window_ns && end_ns <= close_ns,
            $sformatf("%s: class 7 frame on the wire from W + %0d to W + %0d ns, window W to W + %0d ns",
                      what, longint'(first_ns) - longint'(window_ns),
                      longint'(end_ns) - longint'(window_ns), late_len_ns));
    end

    // Compare the counters and the wire monitor
    check(overruns_after == overruns_before,
          $sformatf("%s: OVERRUN_COUNT[1] went from %0d to %0d (testbench %0d)", what,
                    overruns_before, overruns_after, overruns_seen[1] - overruns_seen_before));
    check(window_faults == faults_before,
          $sformatf("%s: %0d express frames outside their own window", what,
                    window_faults - faults_before));
    check(wire_outside == outside_before,
          $sformatf("%s: %0d scheduled frames past their window", what,
                    wire_outside - outside_before));
  endtask

  // Late landings, then the control. Seeds other than 1 draw each late landing from 80 to
  // 600 ns before W, where the resynchronization ends before W and the fragment keeps the wire
  // until the frame can no longer end by the close, and the control from 1,450 to 2,800 ns
  // before W, where the resynchronization ends before the hold rise.
  task automatic late_sweep(late_cause_e cause, longint written[$], bit abutting, string name);
    longint late_lo = 80;
    longint late_hi = 600;
    start_late_hold(abutting);
    note($sformatf("%s: late landings from %0d to %0d ns before W, control from 1,450 to 2,800 ns",
                   name, late_lo, late_hi));

    // Check frames and discards here, because the monitors flag the fragment at W that a
    // late hold allows
    expect_overruns = 1;
    allow_discards = 1;
    foreach (written[i]) begin
      longint land = draw($sformatf("%s landing %0d, ns before W", name, i), written[i], late_lo,
                          late_hi);
      late_case(cause, land, 0, $sformatf("%s, landing at W - %0d ns", name, land));
    end
    begin
      longint land = draw($sformatf("%s control landing, ns before W", name), 1_500, 1_450, 2_800);
      late_case(cause, land, 1, $sformatf("%s, control landing at W - %0d ns", name, land));
    end
  endtask

  task automatic late_hold_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "late_hold_step_express": late_sweep(LATE_STEP, '{100, 250, 280}, 0, "step");
      "late_hold_base_write": late_sweep(LATE_BASE_WRITE, '{100, 250}, 0, "BASE_NS write");
      "late_hold_valid_rise": late_sweep(LATE_VALID_RISE, '{100, 250}, 0, "valid rise");
      "late_hold_abutting": late_sweep(LATE_STEP, '{100}, 1, "step, abutting window");
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
