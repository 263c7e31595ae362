// Decided switches under steps, restarts and refused writes

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam longint SF_SETTLE = TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK + 8;

  // Counts before a switch, taken by sf_mark
  int unsigned sf_switches;
  logic [31:0] sf_switch_count;
  logic [31:0] sf_late_count;

  // Number with thousands separators
  function automatic string grouped(longint n);
    if (n < 0) return {"-", grouped(-n)};
    if (n < 1000) return $sformatf("%0d", n);
    return {grouped(n / 1000), $sformatf(",%03d", n % 1000)};
  endfunction

  // Dense list with its last stream moved, so that consecutive lists differ
  task automatic sf_load_list(int unsigned shift_ns);
    load_dense_list();
    load_stream(11, 211, 8'h06, 0, 7, 1000, 1164, 1, 104_000 + shift_ns, bound_for(1164, 2048));
  endtask

  // Step forward so that the next boundary is lead_ns ahead
  task automatic sf_skip_to(longint lead_ns);
    longint k = u_ptp.next_free();
    longint ahead = longint'(CYCLE_NS - position_of(ns_at(k)));
    if (ahead > lead_ns) void'(u_ptp.step(ahead - lead_ns));
    wait_cycles(SF_SETTLE);
  endtask

  task automatic sf_mark();
    sf_switches = dut_switches;
    bench_read(A_SWITCH_COUNT, sf_switch_count);
    bench_read(A_LATE_COUNT, sf_late_count);
  endtask

  // Check the status of a switch that is still decided
  task automatic sf_expect_decided(string what);
    logic [31:0] status;
    bench_read(A_STATUS, status);
    check(status[8] && status[1], $sformatf("%s: STATUS 0x%08h, expected pending and decided", what,
                                            status));
    check(dut_switches == sf_switches, $sformatf("%s: the block switched in cycle %0d", what,
                                                 dut_switch_cycle));
  endtask

  // One switch since sf_mark, in the output cycle that holds the boundary, on time unless late
  task automatic sf_check_switch(logic [127:0] boundary, string what, bit late = 0);
    logic [31:0] status;
    longint k = dut_switch_cycle;
    check(!switch_pending, $sformatf("%s: the monitor saw no switch", what));
    check(dut_switches == sf_switches + 1,
          $sformatf("%s: %0d switches by the block, expected one", what, dut_switches - sf_switches));
    check(k == switch_cycle, $sformatf("%s: block switched in cycle %0d, monitor in cycle %0d", what,
                                       k, switch_cycle));
    if (k >= 0) begin
      note($sformatf("%s: switch in cycle %0d, from %0d.%09d to %0d.%09d, boundary %0d.%09d", what,
                     k, longint'(ns_at(k) / NS_PER_SEC_W), longint'(ns_at(k) % NS_PER_SEC_W),
                     longint'(ns_at(k + 1) / NS_PER_SEC_W), longint'(ns_at(k + 1) % NS_PER_SEC_W),
                     longint'(boundary / NS_PER_SEC_W), longint'(boundary % NS_PER_SEC_W)));
      check(ns_at(k) <= boundary && boundary < ns_at(k + 1),
            $sformatf("%s: switch cycle %0d does not hold the boundary", what, k));
    end
    bench_expect(A_SWITCH_COUNT, sf_switch_count + 1, '1, $sformatf("%s: SWITCH_COUNT", what));
    bench_expect(A_LATE_COUNT, sf_late_count + 32'(late), '1, $sformatf("%s: LATE_COUNT", what));
    bench_read(A_STATUS, status);
    check(status[2] && !status[1] && !status[8],
          $sformatf("%s: STATUS 0x%08h after the switch", what, status));
  endtask

  // A 10 us backward step 100 ns after the decision with the largest margin
  task automatic test_step_back_large_margin();
    logic [127:0] boundary;
    longint k_step;
    bench_start(4_400_000);
    load_dense_list();
    bench_write(A_SWITCH_MARGIN, 4_000_000);
    commit_full(boundary_after(u_ptp.cycle, 4_300_000));
    boundary = switch_ns;
    check(!switch_late, "switch expected late");
    sf_mark();

    // Place the step at position 4,000,100, then check the decision before it arrives
    wait_until_ns(boundary - 128'd4_005_000);
    k_step = cycle_holding(boundary - 128'd3_999_900);
    step_at(k_step, -10_000);
    note($sformatf("step of -10,000 ns in cycle %0d, landing at position %0d", k_step,
                   position_at(k_step)));
    wait_until_ns(boundary - 128'd3_999_940);
    sf_expect_decided("after the decision");
    while (u_ptp.cycle < k_step + SF_SETTLE) @(negedge clk);
    sf_expect_decided("after the step");
    wait_switch();
    sf_check_switch(boundary, "back 10 us at position 4,000,100");
  endtask

  // Backward steps of 3.94 ms and of one second while a switch is decided
  task automatic test_step_back_far();
    logic [127:0] boundary;
    longint k_step;
    bench_start(400_000);
    sf_load_list(0);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    sf_mark();

    // Step back 3.94 ms from position 7,935,000 into the first half
    wait_until_ns(boundary - 128'd70_000);
    k_step = cycle_holding(boundary - 128'd65_000);
    step_at(k_step, -3_940_000);
    note($sformatf("step of -3,940,000 ns in cycle %0d, landing at position %0d", k_step,
                   position_at(k_step)));
    while (u_ptp.cycle < k_step + SF_SETTLE) @(negedge clk);
    sf_expect_decided("after the 3.94 ms step");
    wait_switch();
    sf_check_switch(boundary, "back 3.94 ms");

    // Step back one second from position 7,990,000, pass the boundary one second before,
    // then step forward one second over the boundary
    sf_load_list(200_000);
    sf_skip_to(400_000);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    sf_mark();
    wait_until_ns(boundary - 128'd15_000);
    k_step = cycle_holding(boundary - 128'd10_000);
    step_at(k_step, -longint'(NS_PER_SEC));
    note($sformatf("step of -1 s in cycle %0d, landing at position %0d", k_step,
                   position_at(k_step)));
    while (u_ptp.cycle < k_step + SF_SETTLE) @(negedge clk);
    sf_expect_decided("after the one second step");
    wait_until_ns(boundary - 128'(NS_PER_SEC) + 128'd20_000);
    check(switch_pending, "monitor switched one second early");
    sf_expect_decided("past the boundary one second earlier");
    k_step = u_ptp.step(longint'(NS_PER_SEC));
    note($sformatf("step of +1 s in cycle %0d", k_step));
    while (u_ptp.cycle < k_step + SF_SETTLE) @(negedge clk);
    sf_check_switch(boundary, "back 1 s, then forward 1 s over the boundary");
  endtask

  // Time invalid after the decision, then valid again 5 ms earlier
  task automatic test_time_restart();
    logic [127:0] boundary;
    longint k_drop;
    longint k_back;
    bench_start(400_000);
    load_dense_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    sf_mark();
    wait_until_ns(boundary - 128'd60_000);
    sf_expect_decided("before the dropout");
    k_drop = u_ptp.set_valid(0);
    wait_cycles(2_000);
    k_back = u_ptp.next_free();
    u_ptp.add_segment(k_back, u_ptp.time_at(k_back) - 128'd5_000_000 * ZS_PER_NS_W, 1);
    note($sformatf("valid low from cycle %0d, back 5 ms earlier in cycle %0d at position %0d",
                   k_drop, k_back, position_at(k_back)));
    while (u_ptp.cycle < k_back + SF_SETTLE) @(negedge clk);
    sf_expect_decided("after the restart");
    wait_switch();
    sf_check_switch(boundary, "restart 5 ms earlier");
  endtask

  // Two steps before the first lookup, the second landing land_ns before the boundary. The
  // first step and the gap are drawn, and the second step goes back where the landing
  // leaves room for it.
  task automatic second_step_case(int unsigned shift_ns, longint land_ns, string what);
    logic [127:0] boundary;
    longint k_first;
    longint delta;
    longint first_before;
    longint first_delta;
    longint gap;
    bit backward;
    first_before = draw("first step before boundary", 50_000, 30_000, 60_000);
    gap = draw("cycles between the steps", 4, 2, 40);
    backward = land_ns >= 1_000 ? draw_one("second step backward", {0, 1}) : 0;
    if (backward)
      first_delta = draw("first step", 10_000, first_before - land_ns + 200,
                         first_before - 2 * gap - 200);
    else
      first_delta = draw("first step", 10_000, 1_000, first_before - land_ns - 2 * gap - 300);
    sf_load_list(shift_ns);
    sf_skip_to(400_000);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    sf_mark();
    wait_until_ns(boundary - 128'(first_before + 5_000));
    sf_expect_decided($sformatf("%s, before the steps", what));
    k_first = cycle_holding(boundary - 128'(first_before));
    step_at(k_first, first_delta);
    delta = longint'(boundary - 128'(land_ns)) - longint'(ns_at(k_first + gap));
    step_at(k_first + gap, delta);
    note($sformatf("%s: steps in cycles %0d and %0d, the second of %0d ns to %0d ns before the boundary",
                   what, k_first, k_first + gap, delta, land_ns));
    while (u_ptp.cycle < k_first + gap + SF_SETTLE) @(negedge clk);
    wait_switch();
    sf_check_switch(boundary, what);
  endtask

  task automatic test_second_step_near_end();
    longint land;
    bench_start(400_000);
    sf_load_list(0);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    land = draw("landing before boundary", 1_500, 1_000, 20_000);
    second_step_case(200_000, land, $sformatf("second step %s ns before the boundary", grouped(land)));

    // The boundary then falls inside the lookup of the second step, then on its first cycle
    land = draw("landing before boundary", 20, 2, 60);
    second_step_case(0, land, $sformatf("second step %s ns before the boundary", grouped(land)));
    second_step_case(200_000, 0, "second step onto the boundary");
  endtask

  // A forward step from before the decision point to past the boundary
  task automatic test_step_over_decision();
    logic [127:0] boundary;
    longint k_step;
    logic [31:0] status;
    longint margin;
    longint ahead;
    longint beyond;
    bench_start(400_000);

    // Draw the margin, and a step from before its decision point to past the boundary
    margin = draw("switch margin", 65_536, 4_096, 200_000);
    ahead = draw("step before decision point", 5_000, 100, 50_000);
    beyond = draw("landing after boundary", 5_000, 10, 40_000);
    write_drawn(A_SWITCH_MARGIN, margin, 65_536);
    load_dense_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    check(!switch_late, "switch expected late");
    sf_mark();
    wait_until_ns(boundary - 128'(margin + ahead + 5_000));
    bench_read(A_STATUS, status);
    check(status[1] && !status[8], $sformatf("STATUS 0x%08h before the step, expected pending", status));
    k_step = cycle_holding(boundary - 128'(margin + ahead));
    step_at(k_step, margin + ahead + beyond);
    note($sformatf("step of %s ns in cycle %0d from position %0d", grouped(margin + ahead + beyond),
                   k_step, position_of(ns_at(k_step - 1))));
    while (u_ptp.cycle < k_step + SF_SETTLE) @(negedge clk);
    sf_check_switch(boundary, "forward over the decision point and the boundary");
  endtask

  // BASE_NS writes while a commit is computed, pending and decided
  task automatic test_base_write_pending();
    logic [127:0] change_ns;
    logic [31:0] status;
    logic [31:0] steps;
    logic [15:0] generation;
    commit_result_t expected;
    int polls;
    int unsigned base_busy;
    int unsigned base_pending;
    int unsigned base_decided;
    int unsigned base_after;
    int unsigned pause;
    longint write_before;
    bench_start(400_000);

    // Draw the written values, the wait before the pending write and the time of the write
    // while decided, which leaves room for the checks before the boundary
    base_busy = draw("BASE_NS while computed", 1_000, 1, 999_999_999);
    base_pending = draw("BASE_NS while pending", 2_000, 1, 999_999_999);
    base_decided = draw("BASE_NS while decided", 3_000, 1, 999_999_999);
    base_after = draw("BASE_NS after the switch", 4_000, 1, 999_999_999);
    pause = draw("cycles before the pending write", 0, 0, 100_000);
    write_before = draw("decided write before boundary", 60_000, 5_000, 62_000);
    load_dense_list();
    bench_read(A_STEP_COUNT, steps);

    // Start the commit by hand, so that a write can meet it while it is computed
    change_ns = boundary_after(u_ptp.cycle, 300_000);
    generation = model.last_gen + 16'd1;
    bench_write(A_COMMIT_CRC, model.crc32_list());
    bench_write(A_CHANGE_NS, 32'(change_ns % NS_PER_SEC_W));
    bench_write(A_CHANGE_SEC_LO, 32'(change_ns / NS_PER_SEC_W));
    bench_write(A_CHANGE_SEC_HI, 32'((change_ns / NS_PER_SEC_W) >> 32));
    bench_write(A_IRQ_STATUS, 32'h3F);
    bench_write(A_IRQ_ENABLE, 32'h01);
    expected = model.commit(MODE_FULL, 0, generation, model.crc32_list());
    check(expected.accept, "model rejects the list");
    irq_rise_cycle = -1;
    commit_write_cycle = u_ptp.cycle;
    bench_write(A_COMMIT, {generation, 8'd0, 6'd0, 2'(MODE_FULL)});
    bench_refused(1, A_BASE_NS, base_busy, ERR_BUSY, "BASE_NS while the commit is computed");
    bench_read(A_STATUS, status);
    check(status[0], $sformatf("STATUS 0x%08h after the refusal, expected busy", status));
    polls = 0;
    do begin
      bench_read(A_STATUS, status);
      polls++;
    end while (status[0] && polls < 20000);
    check(status[1], $sformatf("STATUS 0x%08h, commit not accepted", status));
    accept_cycle = irq_rise_cycle >= 0 ? irq_rise_cycle : u_ptp.cycle;
    expect_switch(change_ns);
    sf_mark();

    // Pending, then decided
    wait_cycles(pause);
    bench_refused(1, A_BASE_NS, base_pending, ERR_BUSY, "BASE_NS while pending");
    bench_expect(A_BASE_NS, 0, '1, "BASE_NS after the refusal while pending");
    wait_until_ns(switch_ns - 128'(write_before));
    sf_expect_decided("before the write");
    bench_refused(1, A_BASE_NS, base_decided, ERR_BUSY, "BASE_NS while decided");
    bench_expect(A_BASE_NS, 0, '1, "BASE_NS after the refusal while decided");
    wait_cycles(SF_SETTLE);
    bench_read(A_STATUS, status);
    check(status[5] && status[8], $sformatf("STATUS 0x%08h after the refusals, expected synced and decided", status));
    bench_expect(A_STEP_COUNT, steps, '1, "STEP_COUNT after the refusals");
    wait_switch();
    sf_check_switch(change_ns, "BASE_NS refused");

    // Accepted again once the switch has happened
    resync_window(u_ptp.cycle, u_ptp.cycle + SF_SETTLE + 16, "BASE_NS write");
    bench_write(A_BASE_NS, base_after);
    bench_expect(A_BASE_NS, base_after, '1, "BASE_NS after the switch");
    wait_cycles(SF_SETTLE + 40);
    bench_read(A_STATUS, status);
    check(status[5], $sformatf("STATUS 0x%08h after the write, expected synced", status));
  endtask

  // HOLD_ADVANCE at or above SWITCH_MARGIN
  task automatic test_hold_advance_above_margin();
    bit accepted;
    int unsigned margin;
    int unsigned above;
    int unsigned below;
    bench_start(400_000);

    // Draw the margin, a value above it and a legal value below it
    margin = draw("switch margin", 4_096, 4_096, 60_000);
    above = draw("hold advance above margin", 12_000, margin + 1, 65_535);
    below = draw("hold advance below margin", 4_095, 64, margin - 1);
    load_dense_list();
    bench_write(A_SWITCH_MARGIN, margin);
    bench_write(A_FAULT_CLASSES, 32'hFFFF_FFFF);

    bench_write(A_HOLD_ADVANCE, above);
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 300_000), accepted, 0);
    check(!accepted, $sformatf("HOLD_ADVANCE %s with SWITCH_MARGIN %s accepted", grouped(above),
                               grouped(margin)));
    bench_expect(A_FAULT, 32'(F_CONFIG), 32'h00FF_00FF, $sformatf("FAULT after HOLD_ADVANCE %s",
                                                                  grouped(above)));
    bench_expect(A_FAULT_CLASSES, 32'h1 << F_CONFIG, 32'h1 << F_CONFIG, "FAULT_CLASSES");

    bench_write(A_HOLD_ADVANCE, margin);
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 300_000), accepted, 0);
    check(!accepted, "HOLD_ADVANCE equal to SWITCH_MARGIN accepted");
    bench_expect(A_FAULT, 32'(F_CONFIG), 32'h00FF_00FF, $sformatf("FAULT after HOLD_ADVANCE %s",
                                                                  grouped(margin)));

    bench_write(A_HOLD_ADVANCE, below);
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 300_000), accepted);
    sf_mark();
    wait_switch();
    sf_check_switch(switch_ns, $sformatf("HOLD_ADVANCE %s", grouped(below)));
  endtask

  task automatic switch_fault_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_step_back_large_margin": test_step_back_large_margin();
      "switch_step_back_far": test_step_back_far();
      "switch_time_restart": test_time_restart();
      "switch_second_step_near_end": test_second_step_near_end();
      "switch_step_over_decision": test_step_over_decision();
      "base_write_pending": test_base_write_pending();
      "hold_advance_above_margin": test_hold_advance_above_margin();
      default: found = 0;
    endcase
  endtask
