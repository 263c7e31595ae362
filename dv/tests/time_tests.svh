// Register, reset, switchover and time tests

  typedef struct {
    logic [15:0] addr;
    logic [31:0] value;
    string       name;
  } reset_value_t;

  // Start a run with the next boundary lead_ns away
  task automatic bench_start(longint lead_ns = 400_000);
    time_before_boundary(lead_ns);
    apply_reset();
    wait_cycles(STREAMS + 16);
  endtask

  // One isolated stream per port pair, class 7
  task automatic load_basic_list(int unsigned bytes = 64, int unsigned count = 2);
    configure_ports();
    for (int unsigned i = 0; i < count; i++)
      load_stream(i, 100 + i, 8'h1 << ((i + 1) % PORTS), i % PORTS, 7, 500, bytes, 1,
                  20_000 + 37_000 * i, bound_for(bytes, 4096));
  endtask

  function automatic logic [127:0] hypercycle_start(logic [127:0] abs_ns);
    return abs_ns - 128'(position_of(abs_ns));
  endfunction

  // Wait until the time of output cycles reaches abs_ns
  task automatic wait_until_ns(logic [127:0] abs_ns);
    while (ns_at(u_ptp.cycle) < abs_ns) @(negedge clk);
  endtask

  // Cycle of a future time, assuming nominal rate
  function automatic longint cycle_of_ns(logic [127:0] abs_ns);
    logic [127:0] now_time = ns_at(u_ptp.cycle);
    if (abs_ns <= now_time) return u_ptp.cycle;
    return u_ptp.cycle + longint'((abs_ns - now_time) * 1000 / 1876);
  endfunction

  // Every register at its reset value
  task automatic test_reset_values();
    reset_value_t table_values[$];
    table_values.push_back('{A_ID, ID_VALUE, "ID"});
    table_values.push_back('{A_CTRL, 0, "CTRL"});
    table_values.push_back('{A_STATUS, 32'h8, "STATUS"});
    table_values.push_back('{A_COMMIT_CRC, 0, "COMMIT_CRC"});
    table_values.push_back('{A_CHANGE_NS, 0, "CHANGE_NS"});
    table_values.push_back('{A_CHANGE_SEC_LO, 0, "CHANGE_SEC_LO"});
    table_values.push_back('{A_CHANGE_SEC_HI, 0, "CHANGE_SEC_HI"});
    table_values.push_back('{A_LAST_GEN, 0, "LAST_GEN"});
    table_values.push_back('{A_FAULT, 0, "FAULT"});
    table_values.push_back('{A_FAULT_CLASSES, 0, "FAULT_CLASSES"});
    table_values.push_back('{A_COMMIT_CYCLES, 0, "COMMIT_CYCLES"});
    table_values.push_back('{A_IRQ_STATUS, 0, "IRQ_STATUS"});
    table_values.push_back('{A_IRQ_ENABLE, 0, "IRQ_ENABLE"});
    table_values.push_back('{A_APB_ERR, 0, "APB_ERR"});
    table_values.push_back('{A_PORT_ENABLE, 32'hFF, "PORT_ENABLE"});
    table_values.push_back('{A_ARRIVAL_EARLY, 500, "ARRIVAL_EARLY"});
    table_values.push_back('{A_ARRIVAL_LATE, 500, "ARRIVAL_LATE"});
    table_values.push_back('{A_FWD_LATENCY, 1000, "FWD_LATENCY"});
    table_values.push_back('{A_START_GUARD, 64, "START_GUARD"});
    table_values.push_back('{A_HOLD_ADVANCE, 1024, "HOLD_ADVANCE"});
    table_values.push_back('{A_SWITCH_MARGIN, 65_536, "SWITCH_MARGIN"});
    table_values.push_back('{A_BASE_NS, 0, "BASE_NS"});
    table_values.push_back('{A_NOMINAL_INC, RST_NOMINAL_INC, "NOMINAL_INC"});
    table_values.push_back('{A_INC_RANGE, 32'h301, "INC_RANGE"});
    table_values.push_back('{A_HOLDOVER, 533_000, "HOLDOVER"});
    table_values.push_back('{A_BLOCK_THRESHOLD, 16, "BLOCK_THRESHOLD"});
    table_values.push_back('{A_LATE_COUNT, 0, "LATE_COUNT"});
    table_values.push_back('{A_STEP_COUNT, 0, "STEP_COUNT"});
    table_values.push_back('{A_SWITCH_COUNT, 0, "SWITCH_COUNT"});
    table_values.push_back('{A_RB_ADDR, 0, "RB_ADDR"});
    for (int k = 0; k < 8; k++) table_values.push_back('{A_RB_DATA + 16'(4 * k), 0, "RB_DATA"});
    for (int p = 0; p < 8; p++) begin
      table_values.push_back('{A_PORT_CFG + 16'(4 * p), RST_PORT_CFG, "PORT_CFG"});
      table_values.push_back('{A_LOAD_CEILING + 16'(4 * p), 31_250, "LOAD_CEILING"});
      table_values.push_back('{A_ENTRY_COUNT + 16'(4 * p), 0, "ENTRY_COUNT"});
      table_values.push_back('{A_OVERRUN_COUNT + 16'(4 * p), 0, "OVERRUN_COUNT"});
      table_values.push_back('{A_UNMATCHED_DROPS + 16'(4 * p), 0, "UNMATCHED_DROPS"});
      table_values.push_back('{A_UNPLACED + 16'(4 * p), 0, "UNPLACED"});
    end
    for (int i = 0; i < STREAMS; i += 85)
      for (int w = 0; w < 4; w++)
        table_values.push_back('{A_DESC + 16'(16 * i + 4 * w), 0, "DESC"});

    // Hold time invalid so that no resynchronization sets synced
    time_before_boundary(400_000);
    void'(u_ptp.set_valid(0));
    apply_reset();
    wait_cycles(STREAMS + 16);
    note($sformatf("reading %0d registers with time invalid", table_values.size()));
    foreach (table_values[i]) bench_expect(table_values[i].addr, table_values[i].value, '1,
                                           table_values[i].name);
    check(irq === 1'b0, "o_irq high after reset");

    // Make time valid, synced rises and nothing else changes
    void'(u_ptp.set_valid(1));
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + 16);
    bench_expect(A_STATUS, 32'h28, '1, "STATUS with valid time");
    foreach (table_values[i])
      if (!(table_values[i].addr inside {A_STATUS, A_STEP_COUNT}))
        bench_expect(table_values[i].addr, table_values[i].value, '1, table_values[i].name);
  endtask

  // Each refusal reason, and that a refused access changes nothing
  task automatic test_apb_refusals();
    logic err;
    logic [31:0] value;
    logic [31:0] status;
    logic [127:0] change;
    bench_start();
    load_basic_list();

    // Partial strobes
    u_apb.write_strobe = 4'h3;
    bench_refused(1, A_CTRL, 32'h1, ERR_STRB, "partial strobe");
    u_apb.write_strobe = 4'hf;
    bench_expect(A_CTRL, 0, '1, "CTRL after refused write");

    // Unmapped and read-only
    bench_refused(0, 16'h003C, 0, ERR_ADDR, "read of 0x03C");
    bench_refused(0, 16'h0044, 0, ERR_ADDR, "read of 0x044");
    bench_refused(0, 16'h2000, 0, ERR_ADDR, "read past the descriptors");
    bench_refused(1, A_ID, 32'h1234, ERR_ADDR, "write of ID");
    bench_refused(1, A_STATUS, 32'hFFFF, ERR_ADDR, "write of STATUS");
    bench_refused(1, A_LAST_GEN, 32'h5, ERR_ADDR, "write of LAST_GEN");
    bench_expect(A_ID, ID_VALUE, '1, "ID after refused write");
    bench_expect(A_LAST_GEN, 0, '1, "LAST_GEN after refused write");

    // Cancel with nothing pending
    bench_refused(1, A_COMMIT, {16'd1, 8'd0, 6'd0, 2'(MODE_CANCEL)}, ERR_CANCEL, "idle cancel");

    // Busy while the commit is computed
    change = boundary_after(u_ptp.cycle, 100_000);
    bench_write(A_COMMIT_CRC, model.crc32_list());
    bench_write(A_CHANGE_NS, 32'(change % NS_PER_SEC_W));
    bench_write(A_CHANGE_SEC_LO, 32'(change / NS_PER_SEC_W));
    bench_write(A_IRQ_ENABLE, 32'h1);
    irq_rise_cycle = -1;
    void'(model.commit(MODE_FULL, 0, 16'd1, model.crc32_list()));
    u_apb.idle_cycles = 0;
    bench_write(A_COMMIT, {16'd1, 8'd0, 6'd0, 2'(MODE_FULL)});
    bench_refused(1, A_DESC + 16'h40, 32'h1234, ERR_BUSY, "descriptor write while busy");
    bench_refused(0, A_DESC, 0, ERR_BUSY, "descriptor read while busy");
    bench_refused(1, A_COMMIT, {16'd2, 8'd0, 6'd0, 2'(MODE_FULL)}, ERR_BUSY, "commit while busy");
    bench_refused(1, A_RB_ADDR, 32'h0000_0000, ERR_BUSY, "GCL read-back while busy");
    bench_refused(1, A_RB_ADDR, 32'h1000_0000, ERR_BUSY, "filter read-back while busy");
    bench_refused(1, A_RB_ADDR, 32'h2000_0000, ERR_BUSY, "record read-back while busy");
    u_apb.idle_cycles = 1;
    bench_read(A_STATUS, status);
    check(status[0], "refusals were not tested while busy");
    do bench_read(A_STATUS, status); while (status[0]);
    accept_cycle = irq_rise_cycle >= 0 ? irq_rise_cycle : u_ptp.cycle;
    check(status[1], "commit not pending after the busy refusals");
    bench_expect(A_DESC + 16'h40, 0, '1, "descriptor after refused write");
    expect_switch(change);

    // Pending switch
    bench_refused(1, A_DESC + 16'h40, 32'h1234, ERR_PENDING, "descriptor write while pending");
    bench_refused(1, A_COMMIT, {16'd2, 8'd0, 6'd0, 2'(MODE_FULL)}, ERR_PENDING, "commit while pending");
    bench_expect(A_LAST_GEN, 1, '1, "LAST_GEN while pending");

    // Cancel, then a second cancel
    u_apb.write(A_COMMIT, {16'd2, 8'd0, 6'd0, 2'(MODE_CANCEL)}, err);
    check(!err, "cancel of a pending switch refused");
    if (!err) begin
      model.cancel();
      switch_pending = 0;
    end
    bench_read(A_STATUS, status);
    check(!status[1] && status[3], $sformatf("STATUS 0x%08h after cancel, expected stale and not pending", status));
    bench_expect(A_LAST_GEN, 1, '1, "LAST_GEN after cancel");
    bench_refused(1, A_COMMIT, {16'd2, 8'd0, 6'd0, 2'(MODE_CANCEL)}, ERR_CANCEL, "second cancel");
    wait_cycles(1000);
  endtask

  // APB access and filter request in the first cycle after reset
  task automatic test_reset_first_access();
    logic [31:0] value;
    logic err;
    flt_req_t req;
    longint ready_first = -1;
    time_before_boundary(400_000);
    @(negedge clk);
    rst_n = 0;
    model.reset();
    monitor_reset();
    wait_cycles(16);

    // Present a request before reset ends
    req = '0;
    req.match = 0;
    req.cls = 3'd0;
    req.len = 11'd64;
    req.ts_ns = 32'd1000;
    g_port[0].u_parser.send(req, 0, 0);
    rst_n = 1;
    reset_release_cycle = u_ptp.cycle;
    resync_window(u_ptp.cycle, u_ptp.cycle + TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK, "reset");
    u_apb.idle_cycles = 0;
    u_apb.read(A_ID, value, err);
    check(!err && value == ID_VALUE, $sformatf("first read after reset gave 0x%08h err %0d", value, err));
    check(u_apb.last_waits == 0, $sformatf("first register read took %0d wait states", u_apb.last_waits));
    u_apb.write(A_CTRL, 32'h1, err);
    check(!err, "first write after reset refused");
    u_apb.read(A_STATUS, value, err);
    check(value[7], $sformatf("STATUS 0x%08h early after reset, sweeping expected", value));
    u_apb.read(A_CTRL, value, err);
    check(value == 32'h1, "CTRL write in the first cycles after reset lost");
    u_apb.idle_cycles = 1;
    model.cfg.partial = 1;

    // Ready stays low through the sweep, then takes the request at once
    while (u_ptp.cycle < reset_release_cycle + STREAMS + 64) begin
      @(posedge clk);
      if (flt_req_ready[0] && ready_first < 0) ready_first = u_ptp.cycle;
    end
    note($sformatf("filter ready %0d cycles after reset", ready_first - reset_release_cycle));
    check(ready_first >= reset_release_cycle + STREAMS,
          $sformatf("filter ready %0d cycles after reset, during the sweep", ready_first - reset_release_cycle));
    check(ready_first >= 0, "filter never ready after reset");
    check(g_port[0].u_parser.accepted.size() == 1, "request not accepted after the sweep");
    wait_cycles(64);
    check(responses == 1, $sformatf("%0d responses, expected 1", responses));

    // First access after the sweep
    @(negedge clk);
    u_apb.read(A_STATUS, value, err);
    check(!value[7], $sformatf("STATUS 0x%08h after the sweep", value));
    check(u_apb.last_waits == 0, "register read after the sweep waited");
  endtask

  // Reset while a commit is computed
  task automatic test_reset_mid_commit();
    logic [31:0] status;
    bench_start();
    load_basic_list(64, 8);
    bench_write(A_COMMIT_CRC, model.crc32_list());
    bench_write(A_COMMIT, {16'd1, 8'd0, 6'd0, 2'(MODE_FULL)});
    wait_cycles(20);
    bench_read(A_STATUS, status);
    note($sformatf("STATUS 0x%08h before reset", status));
    apply_reset();
    wait_cycles(STREAMS + 16);
    bench_expect(A_STATUS, 32'h28, 32'hFFFF_FF7F, "STATUS after reset in a commit");
    bench_expect(A_LAST_GEN, 0, '1, "LAST_GEN after reset in a commit");
    bench_expect(A_DESC, 0, '1, "descriptor after reset");
    for (int p = 0; p < PORTS; p++) bench_expect(A_ENTRY_COUNT + 16'(4 * p), 0, '1, "ENTRY_COUNT");

    // A fresh list commits and switches
    time_before_boundary(400_000);
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + 16);
    resync_window(u_ptp.cycle - RESYNC_CYCLES - 20, u_ptp.cycle, "restart");
    load_basic_list(64, 8);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    wait_cycles(20_000);
    bench_expect(A_SWITCH_COUNT, 1, '1, "SWITCH_COUNT");
  endtask

  // Reset with a schedule active and frames in flight
  task automatic test_reset_mid_traffic();
    logic [31:0] status;
    bench_start();
    load_basic_list(64, 4);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    start_frames(0, 4, 1);
    wait_cycles(40_000);
    apply_reset();
    allow_discards = 1;
    check(!schedule_active, "monitor still active after reset");
    wait_cycles(STREAMS + 16);
    bench_read(A_STATUS, status);
    check(!status[2] && !status[1], $sformatf("STATUS 0x%08h after reset, schedule still active", status));
    bench_expect(A_SWITCH_COUNT, 0, '1, "SWITCH_COUNT after reset");
    for (int p = 0; p < PORTS; p++) bench_expect(A_OVERRUN_COUNT + 16'(4 * p), 0, '1, "OVERRUN_COUNT");

    // Run again from a new commit
    time_before_boundary(400_000);
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + 16);
    resync_window(u_ptp.cycle - RESYNC_CYCLES - 20, u_ptp.cycle, "restart");
    load_basic_list(64, 4);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    wait_cycles(50_000);
  endtask

  // Write a register only where the drawn value differs from its reset value, so that seed 1
  // keeps the cycles of the written case
  task automatic write_drawn(logic [15:0] addr, int unsigned value, int unsigned reset_value);
    if (value != reset_value) bench_write(addr, value);
  endtask

  // Switch exactly at the change time
  task automatic test_switch_at_change();
    logic [31:0] value;
    logic [127:0] boundary;
    int unsigned count;
    int unsigned bytes;
    int unsigned margin;
    int unsigned advance;
    int unsigned ahead;
    bench_start();

    // Draw the list, the margins and a change time up to 100 us ahead of the boundary
    count = draw("streams", 6, 1, 8);
    bytes = draw("frame bytes", 64, 64, 1522);
    margin = draw("switch margin", 65_536, 4_096, 200_000);
    advance = draw("hold advance", 1_024, 64, margin > 65_536 ? 65_535 : margin - 1);
    ahead = draw("change before boundary", 0, 0, 100_000);
    write_drawn(A_SWITCH_MARGIN, margin, 65_536);
    write_drawn(A_HOLD_ADVANCE, advance, 1_024);
    load_basic_list(bytes, count);
    boundary = boundary_after(u_ptp.cycle, 300_000);
    commit_full(boundary - 128'(ahead));
    check(switch_ns == boundary, "switch not expected at the first boundary after the change time");
    check(!switch_late, "switch expected late");
    wait_switch();
    wait_cycles(30_000);
    bench_expect(A_SWITCH_COUNT, 1, '1, "SWITCH_COUNT");
    bench_expect(A_LATE_COUNT, 0, '1, "LATE_COUNT");
    bench_expect(A_STATUS, 32'h24, 32'h0000_031F, "STATUS after switch");
    bench_read(A_IRQ_STATUS, value);
    check(value[2] && !value[3], $sformatf("IRQ_STATUS 0x%08h after switch", value));
    for (int p = 0; p < PORTS; p++)
      bench_expect(A_ENTRY_COUNT + 16'(4 * p), {7'd0, 9'(model.active_count(p)), 16'h0}, 32'h01FF_0000,
                   "ENTRY_COUNT active");
  endtask

  // Commit accepted inside the margin before its change time
  task automatic test_switch_late();
    logic [127:0] change;
    logic [31:0] value;
    bench_start(120_000);
    load_basic_list(64, 2);
    change = boundary_after(u_ptp.cycle, 0);
    wait_until_ns(change - 128'(model.cfg.switch_margin) + 2_000);
    note("committing inside the switch margin");
    commit_full(change);
    check(switch_late, "commit inside the margin not expected late");
    wait_switch();
    wait_cycles(5_000);
    bench_expect(A_LATE_COUNT, 1, '1, "LATE_COUNT");
    bench_expect(A_SWITCH_COUNT, 1, '1, "SWITCH_COUNT");
    bench_read(A_IRQ_STATUS, value);
    check(value[2] && value[3], $sformatf("IRQ_STATUS 0x%08h after late switch", value));
  endtask

  // Offset that puts a stream's first window at a slot
  function automatic int unsigned offset_for_slot(int unsigned slot, int unsigned bytes);
    longint lag = longint'(model.cfg.arrival_late) + longint'(model.cfg.fwd_latency)
        + 8 * longint'(bytes + 8);
    longint o = longint'(slot) * SLOT_NS - lag;
    while (o < 0) o += CYCLE_NS;
    return int'(o);
  endfunction

  // Run at new slot 0, then an old run that wraps the boundary
  task automatic test_switch_slot_zero();
    logic [31:0] w[4];
    bench_start();
    configure_ports();

    // Wrapping run on port 1, stream of 8 ms
    load_stream(0, 10, 8'h02, 0, 7, 8000, 64, 1, offset_for_slot(31_248, 64), bound_for(64, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    note($sformatf("first list: port 1 window at slot %0d", model.rec_active[1][0]));
    check(model.rec_active[1][0] == 31_248, "wrapping window not at slot 31248");

    // New list with a run at slot 0 on port 1
    load_stream(0, 10, 8'h02, 0, 7, 8000, 64, 1, offset_for_slot(31_250, 64), bound_for(64, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    note($sformatf("second list: port 1 window at slot %0d", model.rec_shadow[1][0]));
    check(model.rec_shadow[1][0] == 0, "second window not at slot 0");
    wait_switch();
    wait_cycles(10_000);
    bench_expect(A_SWITCH_COUNT, 2, '1, "SWITCH_COUNT");
  endtask

  // Schedule with edges every few us on port 1 and 2
  task automatic load_dense_list();
    configure_ports();
    for (int unsigned i = 0; i < 12; i++)
      load_stream(i, 200 + i, 8'h06 & PORT_MASK, 0, 7, 1000, 64 + 100 * i, 1, 5_000 + 9_000 * i,
                  bound_for(64 + 100 * i, 2048));
  endtask

  // Next gate edge of port p after a time, from the active list
  function automatic int unsigned next_edge(int p, int unsigned pos);
    int unsigned best = CYCLE_NS;
    for (int j = 0; j < list_active[p].size(); j++) begin
      int unsigned s = list_active[p][j][22:0];
      if (s > pos && s < best) best = s;
    end
    return best;
  endfunction

  // Step by delta_ns at a position, measure the recovery
  task automatic step_and_measure(longint delta_ns, string what);
    longint k;
    int w;
    longint recovery;
    logic [31:0] count_before;
    logic [31:0] count_after;
    bench_read(A_STEP_COUNT, count_before);
    k = u_ptp.step(delta_ns);
    wait_cycles(TIME_LEAD + 4);
    w = window_of(k);
    wait_cycles(TWO_SLOT_CYCLES + 200);
    recovery = recovery_of(w);
    note($sformatf("%s: step of %0d ns, edges exact again after %0d cycles (%0d ns)", what, delta_ns,
                   recovery, recovery * 1876 / 1000));
    check(w >= 0, $sformatf("%s: step not seen by the monitor", what));
    check(recovery <= TWO_SLOT_CYCLES, $sformatf("%s: recovery of %0d cycles", what, recovery));
    bench_read(A_STEP_COUNT, count_after);
    check(count_after == count_before + 1, $sformatf("%s: STEP_COUNT %0d, expected %0d", what, count_after, count_before + 1));
  endtask

  task automatic test_step_edge(bit backward);
    int unsigned pos;
    int unsigned edge_position;
    int unsigned port;
    int unsigned search;
    int unsigned near;
    int unsigned beyond;
    bench_start();
    load_dense_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    wait_cycles(5_000);

    // Draw the port and how far ahead the edge is looked for. The list has its edges in the
    // first 120 us of every millisecond, so a search past 60 us would wait for the next one.
    port = PORTS > 2 ? draw_one("port", {1, 2}) : 1;
    search = draw("edge search ahead", 2_000, 2_000, 60_000);
    pos = position_of(ns_at(u_ptp.cycle));
    edge_position = next_edge(port, pos + search);
    note($sformatf("position %0d, next edge of port %0d at %0d", pos, port, edge_position));
    check(edge_position < CYCLE_NS - 100_000, "no edge ahead in the hypercycle");

    // Land inside the run behind the edge, or step back out of it. The step is the distance
    // to the edge plus the drawn part beyond it, so that it always crosses the edge.
    if (backward) begin
      near = draw("after the edge", 300, 50, 10_000);
      beyond = draw("landing before the edge", 9_700, 200, edge_position - 1_000 < 20_000 ?
                    edge_position - 1_000 : 20_000);
      wait_until_ns(ns_at(u_ptp.cycle) + 128'(edge_position - pos) + 128'(near));
      step_and_measure(-longint'(near + beyond), "backward across an edge");
    end else begin
      near = draw("before the edge", 3_000, 200, 10_000);
      beyond = draw("landing after the edge", 500, 200, 20_000);
      wait_until_ns(ns_at(u_ptp.cycle) + 128'(edge_position - pos) - 128'(near));
      step_and_measure(longint'(near + beyond), "forward across an edge");
    end
    wait_cycles(20_000);
  endtask

  task automatic test_step_boundary();
    bench_start();
    load_dense_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    wait_until_ns(switch_ns + 128'(CYCLE_NS) - 1_000);
    step_and_measure(8_500, "forward across the boundary");
    wait_cycles(10_000);
    wait_until_ns(switch_ns + 2 * 128'(CYCLE_NS) + 3_000);
    step_and_measure(-10_000, "backward across the boundary");
    wait_cycles(10_000);
  endtask

  task automatic test_step_pending();
    logic [31:0] value;
    logic [127:0] boundary;
    int unsigned ahead;
    int unsigned beyond;
    int unsigned pause;
    int unsigned back;
    longint elapsed;
    bench_start();
    load_dense_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;

    // Draw a forward step from inside the decided stretch to past the boundary
    ahead = draw("step before boundary", 5_000, 500, 60_000);
    beyond = draw("landing after boundary", 5_000, 500, 60_000);
    wait_until_ns(boundary - 128'(ahead));
    step_and_measure(longint'(ahead + beyond), "forward across a pending switch");
    check(!switch_pending, "switch not taken after the step");

    // Step back to before the boundary, which must not repeat the switch
    pause = draw("cycles before the backward step", 2_000, 500, 20_000);
    wait_cycles(pause);
    elapsed = longint'(ns_at(u_ptp.next_free()) - boundary);
    back = draw("backward step", 10_000, elapsed + 100, elapsed + 20_000);
    step_and_measure(-longint'(back), "backward after the switch");
    bench_expect(A_SWITCH_COUNT, 1, '1, "SWITCH_COUNT");
    bench_read(A_STATUS, value);
    check(value[2], "backward step undid the switch");
  endtask

  // Valid dropout with drift, below or above the holdover limit
  task automatic test_dropout(bit longer);
    logic [31:0] value;
    longint k;
    int unsigned limit;
    int unsigned drift;
    int unsigned dropout;
    bit slow;
    bench_start();

    // Draw the holdover limit, the drift and the dropout, below the limit or past it
    limit = draw("holdover cycles", 20_000, 5_000, 24_000);
    drift = draw("drift ppb", 80_000, 0, 100_000);
    slow = draw_one("drift slow", {0, 1});
    if (longer) dropout = limit + draw("cycles past the limit", 10_000, 1_000, 15_000);
    else dropout = draw("dropout cycles", limit / 2, 1_000, limit - 1_000);
    load_dense_list();
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_0FFF);
    bench_write(A_HOLDOVER, limit);
    bench_write(A_IRQ_STATUS, 32'h3F);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    u_ptp.set_drift(slow ? -longint'(drift) : longint'(drift));
    wait_cycles(5_000);
    k = u_ptp.set_valid(0);
    note($sformatf("valid dropped for %0d cycles with %s%0d ppm drift", dropout, slow ? "-" : "",
                   drift / 1_000));
    wait_cycles(TIME_LEAD + 100);
    bench_read(A_STATUS, value);
    check(value[6] && value[5], $sformatf("STATUS 0x%08h in holdover", value));
    if (longer) begin
      wait_cycles(limit + 200);
      bench_read(A_STATUS, value);
      check(value[4] && !cur_slot_valid, $sformatf("STATUS 0x%08h after holdover, safe expected", value));
      bench_read(A_IRQ_STATUS, value);
      check(value[4], "IRQ_STATUS safe bit not set");
      wait_cycles(dropout - limit - 400);
    end else begin
      wait_cycles(dropout - 200);
    end
    k = u_ptp.set_valid(1);
    wait_cycles(TIME_LEAD + TWO_SLOT_CYCLES + 100);
    bench_read(A_STATUS, value);
    check(!value[4] && !value[6] && value[5], $sformatf("STATUS 0x%08h after valid returned", value));
    if (!longer) begin
      bench_read(A_IRQ_STATUS, value);
      check(!value[4], "safe state entered in a short dropout");
    end
    wait_cycles(30_000);
  endtask

  task automatic time_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "reset_values": test_reset_values();
      "apb_refusals": test_apb_refusals();
      "reset_first_access": test_reset_first_access();
      "reset_mid_commit": test_reset_mid_commit();
      "reset_mid_traffic": test_reset_mid_traffic();
      "switch_at_change": test_switch_at_change();
      "switch_late": test_switch_late();
      "switch_slot_zero": test_switch_slot_zero();
      "step_forward_edge": test_step_edge(0);
      "step_backward_edge": test_step_edge(1);
      "step_boundary": test_step_boundary();
      "step_pending_switch": test_step_pending();
      "dropout_short": test_dropout(0);
      "dropout_long": test_dropout(1);
      default: found = 0;
    endcase
  endtask
