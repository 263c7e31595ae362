// Switch decisions inside resynchronizations

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  // Old and new windows of the lead case on port 1
  localparam int unsigned LEAD_OLD_SLOT = 27_344;
  localparam int unsigned LEAD_NEW_SLOT = 31_240;
  localparam int unsigned LEAD_OLD_BYTES = 600;
  localparam int unsigned LEAD_NEW_BYTES = 1000;

  // Output cycle of the setup phase of the latest APB access, as the gate monitor counts
  longint apb_setup_cycle = -1;

  always @(posedge clk) if (psel && !penable) apb_setup_cycle = u_ptp.cycle;

  // First output cycle whose whole ns is at or after abs_ns
  function automatic longint first_cycle_at(logic [127:0] abs_ns);
    longint k = cycle_holding(abs_ns);
    return ns_at(k) >= abs_ns ? k : k + 1;
  endfunction

  // Read STATUS in an access whose setup phase falls in output cycle k
  task automatic status_in_cycle(longint k, output logic [31:0] status);
    @(negedge clk);
    while (u_ptp.cycle < k - 1) @(negedge clk);
    if (u_ptp.cycle != k - 1) begin
      fail($sformatf("STATUS read for cycle %0d placed too late, in cycle %0d", k, u_ptp.cycle + 1));
      status = '0;
      return;
    end
    bench_read(A_STATUS, status);
    check(apb_setup_cycle == k, $sformatf("STATUS read for cycle %0d set up in cycle %0d", k,
                                          apb_setup_cycle));
  endtask

  // Check pending and undecided in cycle k, then decided in cycle k_decide
  task automatic expect_decided_from(longint k, longint k_decide, string what);
    logic [31:0] status;
    status_in_cycle(k, status);
    check(status[1] && !status[8],
          $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending and undecided", what,
                    status, k));
    status_in_cycle(k_decide, status);
    note($sformatf("%s: STATUS 0x%08h in cycle %0d", what, status, k_decide));
    check(status[1] && status[8],
          $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending and decided", what, status,
                    k_decide));
  endtask

  // Check the interrupt flags of one switch on time
  task automatic expect_on_time_flags(string what);
    logic [31:0] value;
    bench_read(A_IRQ_STATUS, value);
    check(value[2] && !value[3], $sformatf("%s: IRQ_STATUS 0x%08h, expected switch and not late",
                                           what, value));
  endtask

  // Reset, then one ordinary switch to the dense list, decided in the first cycle at its
  // decision point
  task automatic start_after_switch();
    longint k_decide;
    bench_start(400_000);
    sf_load_list(0);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    k_decide = first_cycle_at(switch_ns - 128'(switch_margin_ns));
    expect_decided_from(k_decide - 4, k_decide, "ordinary switch");
    wait_switch();
  endtask

  // First switch after reset, or the second where later is set, with a forward step from
  // 20 us before the decision point to land_ns past it, or before it where land_ns is negative
  task automatic first_step_case(longint land_ns, bit later, string what);
    logic [127:0] boundary;
    logic [127:0] decision;
    longint k_step;
    longint k_decide;
    if (later) begin
      start_after_switch();
      sf_load_list(200_000);
      sf_skip_to(2_000_000);
    end else begin
      bench_start(2_000_000);
      load_dense_list();
    end
    commit_full(boundary_after(u_ptp.cycle, 1_500_000));
    boundary = switch_ns;
    check(!switch_late, $sformatf("%s: switch expected late", what));
    sf_mark();
    decision = boundary - 128'(switch_margin_ns);

    // Place the step, then read STATUS around it
    wait_until_ns(decision - 128'd40_000);
    k_step = cycle_holding(decision - 128'd20_000);
    step_at(k_step, longint'(decision - ns_at(k_step)) + land_ns);
    k_decide = first_cycle_at(decision);
    note($sformatf("%s: step in cycle %0d to %0d ns from the decision point, decision expected in cycle %0d",
                   what, k_step, land_ns, k_decide));
    expect_decided_from(k_step - 4, k_decide, what);

    wait_switch();
    sf_check_switch(boundary, what);
    expect_on_time_flags(what);
  endtask

  task automatic test_first_step_margin();
    first_step_case(500, 0, "first switch, step to 500 ns past the decision point");
    first_step_case(-3, 0, "first switch, step to 3 ns before the decision point");
    first_step_case(500, 1, "second switch, step to 500 ns past the decision point");
  endtask

  // After a switch, a boundary 2.1 ms ahead, a step to 20 us before its decision point and a
  // second step from 5 us before it to land_ns before the boundary
  task automatic lookup_case(longint land_ns, string what);
    logic [127:0] boundary;
    logic [127:0] decision;
    longint k_first;
    longint k_step;
    longint k_boundary;
    longint recovery;
    int w;
    start_after_switch();
    sf_load_list(200_000);
    sf_skip_to(2_100_000);
    commit_full(boundary_after(u_ptp.cycle, 1_900_000));
    boundary = switch_ns;
    check(!switch_late, $sformatf("%s: switch expected late", what));
    sf_mark();
    decision = boundary - 128'(switch_margin_ns);

    // Step to 20 us before the decision point and run, then step close to the boundary
    k_first = u_ptp.next_free() + 2;
    step_at(k_first, longint'(decision - 128'd20_000 - ns_at(k_first)));
    while (u_ptp.cycle < k_first + SF_SETTLE) @(negedge clk);
    k_step = cycle_holding(decision - 128'd5_000);
    step_at(k_step, longint'(boundary - ns_at(k_step)) - land_ns);
    k_boundary = cycle_holding(boundary);
    note($sformatf("%s: step in cycle %0d to %0d.%09d, boundary cycle %0d", what, k_step,
                   longint'(ns_at(k_step) / NS_PER_SEC_W), longint'(ns_at(k_step) % NS_PER_SEC_W),
                   k_boundary));
    expect_decided_from(k_step - 4, k_step, what);

    // Let the lookup end, then check the switch and the recovery
    while (u_ptp.cycle < k_step + 2 * RESYNC_CYCLES + SF_SETTLE) @(negedge clk);
    check(!switch_pending && switch_cycle == k_boundary,
          $sformatf("%s: monitor switched in cycle %0d, boundary cycle %0d", what, switch_cycle,
                    k_boundary));
    w = window_of(k_step);
    recovery = recovery_of(w);
    note($sformatf("%s: outputs exact %0d cycles after the step reached the input", what,
                   recovery));
    check(w >= 0, $sformatf("%s: step not seen by the monitor", what));
    check(recovery <= 2 * RESYNC_CYCLES, $sformatf("%s: recovery of %0d cycles", what, recovery));
    sf_check_switch(boundary, what);
    expect_on_time_flags(what);
  endtask

  task automatic test_step_into_lookup();
    longint landings[$] = '{62, 4, 20, 40, 68};
    foreach (landings[i])
      lookup_case(landings[i], $sformatf("step to %0d ns before the boundary", landings[i]));
  endtask

  // Check the interrupt flags of one late switch
  task automatic expect_late_flags(string what);
    logic [31:0] value;
    bench_read(A_IRQ_STATUS, value);
    check(value[2] && value[3], $sformatf("%s: IRQ_STATUS 0x%08h, expected switch and late", what,
                                          value));
  endtask

  // Old window of stream 0x61 at 7 ms on port 1, and a new list that adds a window over the
  // boundary. wait_cycles after the acceptance, a step into the old window, then one
  // run_cycles later to land_ns before the boundary, where the old list is free and the new
  // list's lead asks for hold. The landing decides in the first cycle after the step, so the
  // switch is late where that cycle comes less than 528 cycles after the acceptance.
  task automatic resync_lead_case(longint wait_cycles, longint run_cycles, longint land_ns,
                                  bit late, string what);
    logic [127:0] boundary;
    logic [127:0] decision;
    logic [127:0] hyper_start;
    logic [8:0] state;
    logic [31:0] status;
    int unsigned from_position;
    longint k_decide;
    longint k_first;
    longint k_step;
    longint k_end;
    longint first_low = -1;
    logic [7:0] first_gate;
    int unsigned low_cycles = 0;
    int unsigned old_mismatches = 0;
    bench_start(400_000);
    configure_ports();
    bench_write(A_ARRIVAL_LATE, 0);
    bench_write(A_FWD_LATENCY, 0);
    bench_write(A_HOLD_ADVANCE, 1024);
    bench_write(A_START_GUARD, 64);

    // Switch to the old list
    load_stream(0, 16'h61, 8'h02, 0, 7, 8000, LEAD_OLD_BYTES, 1,
                offset_for_slot(LEAD_OLD_SLOT, LEAD_OLD_BYTES), bound_for(LEAD_OLD_BYTES, 2048));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    check(model.rec_shadow[1][0] == LEAD_OLD_SLOT,
          $sformatf("%s: old window at slot %0d", what, model.rec_shadow[1][0]));
    k_decide = first_cycle_at(switch_ns - 128'(switch_margin_ns));
    expect_decided_from(k_decide - 4, k_decide, "ordinary switch");
    wait_switch();

    // Commit the new list for a boundary 2.1 ms ahead
    load_stream(1, 16'h62, 8'h02, 0, 7, 8000, LEAD_NEW_BYTES, 1,
                offset_for_slot(LEAD_NEW_SLOT, LEAD_NEW_BYTES), bound_for(LEAD_NEW_BYTES, 2048));
    sf_skip_to(2_100_000);
    commit_full(boundary_after(u_ptp.cycle, 1_900_000));
    boundary = switch_ns;
    check(!switch_late, $sformatf("%s: switch expected late before the steps", what));
    check(model.rec_shadow[1][16] == LEAD_NEW_SLOT,
          $sformatf("%s: new window at slot %0d", what, model.rec_shadow[1][16]));
    note($sformatf("%s: new list lead of port 1 from position %0d", what, lead_start[1]));
    check(lead_start[1] >= 0 && lead_start[1] <= longint'(CYCLE_NS) - land_ns,
          $sformatf("%s: the new list's lead does not cover the landing", what));
    sf_mark();
    hyper_start = boundary - 128'(CYCLE_NS);
    decision = boundary - 128'(switch_margin_ns);

    // Step into the old window
    while (u_ptp.cycle < accept_cycle + wait_cycles) @(negedge clk);
    k_first = u_ptp.next_free() + 2;
    step_at(k_first, longint'(hyper_start + 128'd7_000_300 - ns_at(k_first)));
    while (u_ptp.cycle < k_first + run_cycles) @(negedge clk);

    // Step to the landing from a cycle that holds the old window's hold
    k_step = u_ptp.next_free() + 2;
    from_position = position_at(k_step - 1);
    state = list_state(list_active[1], from_position);
    check(state[8], $sformatf("%s: old list does not hold at position %0d", what, from_position));
    step_at(k_step, longint'(boundary - ns_at(k_step)) - land_ns);
    k_end = cycle_holding(boundary);
    note($sformatf("%s: step in cycle %0d from position %0d to %0d ns before the boundary, %0d cycles after the acceptance",
                   what, k_step, from_position, land_ns, k_step - accept_cycle));

    // Place the switch again on the steps as scheduled
    check(ns_at(k_step - 1) < decision && ns_at(k_step) >= decision,
          $sformatf("%s: step in cycle %0d does not land past the decision point", what, k_step));
    check((k_step - accept_cycle < 528) == late,
          $sformatf("%s: landing %0d cycles after the acceptance", what, k_step - accept_cycle));
    place_switch(boundary);
    note($sformatf("%s: switch now expected at %0d.%09d (%s)", what,
                   longint'(switch_ns / NS_PER_SEC_W), longint'(switch_ns % NS_PER_SEC_W),
                   switch_late ? "late" : "on time"));
    check(switch_late == late && switch_ns == boundary + (late ? 128'(CYCLE_NS) : 128'd0),
          $sformatf("%s: monitor places the switch %s", what, switch_late ? "late" : "on time"));

    if (late) begin
      // Check pending and undecided in the cycle of the step
      status_in_cycle(k_step, status);
      check(status[1] && !status[8],
            $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending and undecided", what,
                      status, k_step));
      state = list_state(list_active[1], position_at(k_step));
      check(!state[8], $sformatf("%s: old list holds at the landing", what));

      // Expect the old list's gates and hold of port 1 once the resynchronization has ended
      while (u_ptp.cycle < k_step + SF_SETTLE) @(posedge clk);
      while (u_ptp.cycle < k_end - 16) begin
        state = list_state(list_active[1], position_at(u_ptp.cycle));
        if (gate_state[1] !== state[7:0] || hold[1] !== state[8]) old_mismatches++;
        @(posedge clk);
      end
      note($sformatf("%s: port 1 checked on the old list from cycle %0d to %0d, %0d off it", what,
                     k_step + SF_SETTLE, k_end - 17, old_mismatches));
      check(old_mismatches == 0,
            $sformatf("%s: port 1 off the old list in %0d cycles before the boundary", what,
                      old_mismatches));

      // Check no decision before the boundary and no switch on it
      status_in_cycle(k_end - 4, status);
      check(status[1] && !status[8],
            $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending and undecided", what,
                      status, k_end - 4));
      while (u_ptp.cycle < k_end + 2) @(negedge clk);
      check(dut_switches == sf_switches,
            $sformatf("%s: the block switched in cycle %0d", what, dut_switch_cycle));
      bench_expect(A_SWITCH_COUNT, sf_switch_count, '1,
                   $sformatf("%s: SWITCH_COUNT after the first boundary", what));
      bench_read(A_STATUS, status);
      note($sformatf("%s: no switch in cycle %0d, STATUS 0x%08h", what, k_end, status));
      check(status[1] && !status[8],
            $sformatf("%s: STATUS 0x%08h after the first boundary, expected pending and undecided",
                      what, status));

      // Expect the decision and the late switch at the next boundary
      k_decide = first_cycle_at(switch_ns - 128'(switch_margin_ns));
      expect_decided_from(k_decide - 4, k_decide, what);
      wait_switch();
      sf_check_switch(switch_ns, what, 1);
      expect_late_flags(what);
      return;
    end

    // Expect hold in every cycle from the last one ahead of the step up to the boundary
    while (u_ptp.cycle < k_step - 1) @(posedge clk);
    while (u_ptp.cycle < k_end) begin
      if (hold[1] !== 1'b1) begin
        if (first_low < 0) begin
          first_low = u_ptp.cycle;
          first_gate = gate_state[1];
        end
        low_cycles++;
      end
      @(posedge clk);
    end
    if (first_low >= 0)
      note($sformatf("%s: port 1 hold low in %0d cycles, first in cycle %0d (gates %02h)", what,
                     low_cycles, first_low, first_gate));
    check(low_cycles == 0,
          $sformatf("%s: port 1 hold low in %0d cycles between the step and the boundary, first in cycle %0d",
                    what, low_cycles, first_low));

    wait_switch();
    sf_check_switch(boundary, what);
    expect_on_time_flags(what);
  endtask

  task automatic test_resync_lead_hold();
    longint landings[$] = '{3_500, 2_500, 1_400};

    // Step from the old window 2.8 us after entering it, then after its resynchronization
    foreach (landings[i])
      resync_lead_case(0, 1_500, landings[i], 0,
                       $sformatf("step to %s ns before the boundary", grouped(landings[i])));
    resync_lead_case(0, SF_SETTLE, 3_500, 1,
                     "step to 3,500 ns before the boundary soon after the first and the commit");
    resync_lead_case(600, SF_SETTLE, 3_500, 0,
                     "step to 3,500 ns before the boundary soon after the first, 600 cycles after the commit");
  endtask

  // After a switch, a commit with its change time on the boundary 2.1 ms ahead, a step to
  // 3 us before the hypercycle that ends there, and a forward step over the boundary from
  // the cycle that holds position_ns of that hypercycle. The switch is decided in the cycle
  // before the last one ahead of the step.
  task automatic carry_case(longint position_ns, longint beyond_ns, string what);
    logic [127:0] boundary;
    logic [127:0] hyper_start;
    longint k_back;
    longint k_last;
    start_after_switch();
    sf_load_list(200_000);
    sf_skip_to(2_100_000);
    boundary = boundary_after(u_ptp.cycle, 1_900_000);
    commit_full(boundary);
    check(!switch_late && switch_ns == boundary,
          $sformatf("%s: switch not expected at the change time", what));
    sf_mark();
    hyper_start = boundary - 128'(CYCLE_NS);

    // Step back before the hypercycle start and run into it
    k_back = u_ptp.next_free() + 2;
    step_at(k_back, -longint'(ns_at(k_back) - hyper_start + 128'd3_000));
    while (u_ptp.cycle < k_back + SF_SETTLE) @(negedge clk);

    // Step over the boundary from the cycle after the one holding the position
    k_last = cycle_holding(hyper_start + 128'(position_ns));
    step_at(k_last + 1, longint'(boundary - ns_at(k_last + 1)) + beyond_ns);
    note($sformatf("%s: step in cycle %0d from position %0d to %s past the boundary", what,
                   k_last + 1, position_of(ns_at(k_last)), ns_text(beyond_ns)));
    expect_decided_from(k_last - 5, k_last - 1, what);
    while (u_ptp.cycle < k_last + 1 + SF_SETTLE) @(negedge clk);
    check(!switch_pending && switch_cycle == k_last,
          $sformatf("%s: monitor switched in cycle %0d, last cycle ahead of the step %0d", what,
                    switch_cycle, k_last));
    sf_check_switch(boundary, what);
    expect_on_time_flags(what);
  endtask

  task automatic test_carry_hypercycle_start();
    longint positions[$] = '{20, 0, 2, 6, 13, 17, 24};
    longint beyond[$] = '{200, 9_000, 1_000, 3_000, 500, 7_000, 5_000};
    foreach (positions[i])
      carry_case(positions[i], beyond[i], $sformatf("step from position %0d to %s past the boundary",
                                                    positions[i], ns_text(beyond[i])));
  endtask

  task automatic switch_resync_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_first_step_margin": test_first_step_margin();
      "switch_step_into_lookup": test_step_into_lookup();
      "switch_resync_lead_hold": test_resync_lead_hold();
      "switch_carry_hypercycle_start": test_carry_hypercycle_start();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
