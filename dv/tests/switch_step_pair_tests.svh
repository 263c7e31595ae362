// Carries and decisions soon after a step or a wrap

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  // Extra window of ports 1 and 2, at one slot in every other list. The two lists differ
  // only between positions 10,240 and 14,592, where the output check runs.
  localparam int unsigned PAIR_SLOT_A = 44;
  localparam int unsigned PAIR_SLOT_B = 54;
  localparam int unsigned PAIR_CHECK_TO = 15_500;
  localparam int unsigned PAIR_START_MARGIN = 8_192;
  localparam longint PAIR_SETTLE = TIME_LEAD + 2 * RESYNC_CYCLES + RESYNC_SLACK;

  bit pair_list;

  function automatic int unsigned pair_slot();
    return pair_list ? PAIR_SLOT_B : PAIR_SLOT_A;
  endfunction

  // Load the dense list with the extra window moved to the other slot
  task automatic pair_load_list();
    pair_list = !pair_list;
    load_dense_list();
    load_stream(12, 212, 8'h06 & PORT_MASK, 0, 7, 1000, 64, 1, offset_for_slot(pair_slot(), 64),
                bound_for(64, 2048));
  endtask

  // Step at output cycle k so that cycle k + cycles holds abs_ns
  function automatic longint delta_to_hold(longint k, logic [127:0] abs_ns, int unsigned cycles);
    logic [127:0] t = u_ptp.time_at(k);
    logic [127:0] increment = u_ptp.time_at(k + 1) - t;
    logic [127:0] low = (abs_ns + 128'd1) * ZS_PER_NS_W - 128'(cycles + 1) * increment;
    if (low >= t) return longint'((low - t + ZS_PER_NS_W - 128'd1) / ZS_PER_NS_W);
    return -longint'((t - low) / ZS_PER_NS_W);
  endfunction

  // Output cycle from k on that holds abs_ns, on the time source as scheduled
  function automatic longint holding_from(longint k, logic [127:0] abs_ns);
    for (int i = 0; i < 1000 && ns_at(k + 1) <= abs_ns; i++) k++;
    return k;
  endfunction

  task automatic expect_undecided(longint k, string what);
    logic [31:0] status;
    status_in_cycle(k, status);
    check(status[1] && !status[8],
          $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending and undecided", what,
                    status, k));
  endtask

  // Reset, then one ordinary switch
  task automatic pair_start();
    logic [127:0] boundary;
    longint k_decide;
    bench_start(400_000);
    bench_write(A_SWITCH_MARGIN, PAIR_START_MARGIN);
    pair_load_list();
    boundary = boundary_after(u_ptp.cycle, 300_000);
    commit_full(boundary);
    check(!switch_late, "ordinary switch expected late");
    sf_mark();
    sf_skip_to(PAIR_START_MARGIN + 3_000);
    k_decide = first_cycle_at(boundary - 128'(PAIR_START_MARGIN));
    expect_decided_from(k_decide - 4, k_decide, "ordinary switch");
    wait_switch();
    sf_check_switch(boundary, "ordinary switch");
  endtask

  // Start again after a failed case, so that the next one runs from a known state
  task automatic pair_next(int unsigned failures_before, bit last, string what);
    if (failures == failures_before) begin
      note($sformatf("%s: passed", what));
      return;
    end
    note($sformatf("%s: failed", what));
    if (!last) pair_start();
  endtask

  // Check port 1 on the new list up to PAIR_CHECK_TO, across the stretch where the lists differ
  task automatic pair_check_outputs(logic [63:0] old_list[$], string what);
    logic [8:0] state;
    int unsigned pos;
    int unsigned differing = 0;
    int unsigned off = 0;
    longint first_off = -1;
    logic [8:0] first_seen;
    @(posedge clk);
    pos = position_at(u_ptp.cycle);
    check(pos < PAIR_SLOT_A * SLOT_NS - 1024,
          $sformatf("%s: output check starts late, at position %0d", what, pos));
    while (pos < PAIR_CHECK_TO) begin
      state = list_state(list_active[1], pos);
      if (state != list_state(old_list, pos)) differing++;
      if ({hold[1], gate_state[1]} !== state) begin
        if (first_off < 0) begin
          first_off = u_ptp.cycle;
          first_seen = {hold[1], gate_state[1]};
        end
        off++;
      end
      @(posedge clk);
      pos = position_at(u_ptp.cycle);
    end
    note($sformatf("%s: port 1 checked on the new list up to position %0d, %0d cycles where the lists differ, %0d off it",
                   what, PAIR_CHECK_TO, differing, off));
    check(differing > 0, $sformatf("%s: the lists do not differ in the checked stretch", what));
    if (off != 0)
      fail($sformatf("%s: port 1 off the new list in %0d cycles, first in cycle %0d (hold %0d, gates %02h)",
                     what, off, first_off, first_seen[8], first_seen[7:0]));
  endtask

  // After a switch, a commit for the boundary about 2 ms ahead, a backward step to
  // position_ns of the hypercycle that ends there, 300 cycles, a step of 1 us and, gap cycles
  // later, a step to beyond_ns past the boundary. The second step carries the commit, which
  // is decided in the cycle before the last one ahead of it and switches on time in that
  // last cycle.
  task automatic second_step_carry_case(int unsigned margin, int unsigned gap,
                                        longint position_ns, longint beyond_ns, string what);
    logic [127:0] boundary;
    logic [127:0] hyper_start;
    logic [63:0] old_list[$];
    longint k_back;
    longint k_first;
    longint k_second;
    bench_write(A_SWITCH_MARGIN, margin);
    pair_load_list();
    sf_skip_to(2_100_000);
    boundary = boundary_after(u_ptp.cycle, 1_900_000);
    commit_full(boundary);
    check(!switch_late && switch_ns == boundary,
          $sformatf("%s: switch not expected at the change time", what));
    check(model.rec_shadow[1][16*12] == pair_slot(),
          $sformatf("%s: extra window at slot %0d", what, model.rec_shadow[1][16*12]));
    sf_mark();
    old_list = list_active[1];
    hyper_start = boundary - 128'(CYCLE_NS);

    // Step back into the hypercycle, late enough for the second step to carry
    while (u_ptp.cycle < accept_cycle + 300) @(negedge clk);
    k_back = u_ptp.next_free() + 2;
    step_at(k_back, -longint'(ns_at(k_back) - hyper_start - 128'(position_ns)));

    // Schedule both steps before the first reaches the input
    k_first = k_back + 300;
    while (u_ptp.cycle < k_first - 20) @(negedge clk);
    step_at(k_first, 1_000);
    k_second = k_first + gap;
    step_at(k_second, longint'(boundary - ns_at(k_second)) + beyond_ns);
    note($sformatf("%s: steps in cycles %0d and %0d, the second from position %0d to %s past the boundary, %0d cycles after the acceptance",
                   what, k_first, k_second, position_of(ns_at(k_second - 1)), ns_text(beyond_ns),
                   k_second - accept_cycle));
    check(ns_at(k_second - 1) + 128'(margin) < boundary,
          $sformatf("%s: the second step starts past the decision point", what));
    check(k_second - 2 - accept_cycle >= 528,
          $sformatf("%s: the second step comes too soon after the acceptance", what));

    // Check the decision, the switch in the last cycle ahead and the outputs after it
    expect_decided_from(k_second - 6, k_second - 2, what);
    while (u_ptp.cycle < k_second + PAIR_SETTLE) @(negedge clk);
    check(!switch_pending && switch_cycle == k_second - 1,
          $sformatf("%s: monitor switched in cycle %0d, last cycle ahead of the step %0d", what,
                    switch_cycle, k_second - 1));
    sf_check_switch(boundary, what);
    expect_on_time_flags(what);
    pair_check_outputs(old_list, what);
  endtask

  task automatic test_second_step_carry();
    int unsigned gaps[$] = '{1, 2, 3, 4, 6, 8, 10, 12, 14, 16, 17, 18, 19, 20, 22, 25};
    int unsigned margins[$] = '{4_096, 20_000, 8_192, 12_000, 16_384};
    int unsigned cases;
    int unsigned count_before;
    int unsigned margin;
    int unsigned gap;
    longint position;
    longint beyond;
    cases = seed == 1 ? gaps.size() : 6;
    pair_start();
    for (int i = 0; i < cases; i++) begin
      count_before = failures;
      margin = draw("switch margin", margins[i%margins.size()], 4_096, 20_000);
      gap = draw("cycles between the steps", gaps[i%gaps.size()], 1, 25);
      position = draw("position of the backward step", 2_000_000 + 61_000 * i, 2_000_000,
                      3_000_000);
      beyond = draw("landing past the boundary", 200 + (1_777 * i) % 8_801, 200, 9_000);
      second_step_carry_case(margin, gap, position, beyond,
                             $sformatf("steps %0d cycles apart, margin %s", gap, grouped(margin)));
      pair_next(count_before, i == cases - 1,
                $sformatf("steps %0d cycles apart, margin %s", gap, grouped(margin)));
    end
  endtask

  // Commit the next list for the boundary first ahead, accepted after its decision point,
  // so that the switch waits for the boundary after it
  task automatic pair_late_commit(int unsigned margin, string what, output logic [127:0] first,
                                  output logic [63:0] old_list[$]);
    bench_write(A_SWITCH_MARGIN, margin);
    pair_load_list();
    sf_skip_to(longint'(margin) - 200);
    first = boundary_after(u_ptp.cycle, 1_000);
    commit_full(first);
    note($sformatf("%s: accepted %s ns before the boundary", what,
                   grouped(longint'(first - ns_at(accept_cycle)))));
    check(ns_at(accept_cycle) + 128'(margin) > first && ns_at(accept_cycle) + 128'd2_000 < first,
          $sformatf("%s: acceptance not between the decision point and the boundary", what));
    check(switch_late && switch_ns == first + 128'(CYCLE_NS),
          $sformatf("%s: late switch not expected at the next boundary", what));
    check(model.rec_shadow[1][16*12] == pair_slot(),
          $sformatf("%s: extra window at slot %0d", what, model.rec_shadow[1][16*12]));
    sf_mark();
    old_list = list_active[1];
  endtask

  // A late commit, then a step to beyond_ns past the boundary after the first, whose last
  // cycle ahead is the past_wrap-th cycle past the wrap at the first. The step carries the
  // commit. It is decided in the cycle before that last cycle and switches in it, late
  // because its boundary is later than the first one at or after the change time.
  task automatic wrap_late_step_case(int unsigned margin, int unsigned past_wrap,
                                     longint beyond_ns, string what);
    logic [127:0] first;
    logic [127:0] boundary;
    logic [63:0] old_list[$];
    longint k_step;
    pair_late_commit(margin, what, first, old_list);
    boundary = first + 128'(CYCLE_NS);

    // Step over the boundary from the past_wrap-th cycle past the wrap
    k_step = cycle_holding(first) + 1 + past_wrap;
    while (u_ptp.cycle < k_step - 40) @(negedge clk);
    step_at(k_step, longint'(boundary - ns_at(k_step)) + beyond_ns);
    note($sformatf("%s: step in cycle %0d from position %0d to %s past the next boundary, %0d cycles after the acceptance",
                   what, k_step, position_of(ns_at(k_step - 1)), ns_text(beyond_ns),
                   k_step - accept_cycle));
    check(k_step - 2 - accept_cycle >= 528,
          $sformatf("%s: the step comes too soon after the acceptance", what));

    // Check the decision, the late switch in the last cycle ahead and the outputs after it
    expect_decided_from(k_step - 6, k_step - 2, what);
    while (u_ptp.cycle < k_step + PAIR_SETTLE) @(negedge clk);
    check(!switch_pending && switch_cycle == k_step - 1,
          $sformatf("%s: monitor switched in cycle %0d, last cycle ahead of the step %0d", what,
                    switch_cycle, k_step - 1));
    sf_check_switch(boundary, what, 1);
    expect_late_flags(what);
    pair_check_outputs(old_list, what);
  endtask

  task automatic test_wrap_late_step();
    int unsigned past_wraps[$] = '{1, 2, 4, 6, 8, 10, 11, 12, 15};
    int unsigned margins[$] = '{16_384, 12_000, 20_000, 32_768};
    int unsigned cases;
    int unsigned count_before;
    int unsigned margin;
    int unsigned past_wrap;
    longint beyond;
    cases = seed == 1 ? past_wraps.size() : 4;
    pair_start();
    for (int i = 0; i < cases; i++) begin
      count_before = failures;
      margin = draw("switch margin", margins[i%margins.size()], 12_000, 40_000);
      past_wrap = draw("cycles from the wrap to the last cycle ahead of the step",
                       past_wraps[i%past_wraps.size()], 1, 15);
      beyond = draw("landing past the next boundary", 9_000 - (1_313 * i) % 8_801, 200, 9_000);
      wrap_late_step_case(margin, past_wrap, beyond,
                          $sformatf("step %0d cycles after the wrap", past_wrap));
      pair_next(count_before, i == cases - 1,
                $sformatf("step %0d cycles after the wrap", past_wrap));
    end
  endtask

  // A late commit, then a forward step from before the first boundary, past its missed
  // decision point, into the decision stretch of the next boundary, which is the commit's
  // own: at or after the change time, with its decision point after the acceptance. The
  // cycle that holds it comes cycles after the landing. The commit is decided in the first
  // cycle after the step and switches late in the cycle that holds the next boundary.
  task automatic land_forward_case(int unsigned margin, int unsigned cycles, string what);
    logic [127:0] first;
    logic [127:0] boundary;
    logic [63:0] old_list[$];
    longint k_step;
    longint k_hold;
    pair_late_commit(margin, what, first, old_list);
    boundary = first + 128'(CYCLE_NS);

    // Step into the decision stretch of the next boundary
    while (u_ptp.cycle < accept_cycle + 600) @(negedge clk);
    k_step = u_ptp.next_free() + 2;
    check(ns_at(k_step - 1) + 128'd500 < first,
          $sformatf("%s: step not from before the first boundary", what));
    step_at(k_step, delta_to_hold(k_step, boundary, cycles));
    k_hold = holding_from(k_step, boundary);
    note($sformatf("%s: step in cycle %0d from position %0d to %0d ns before the next boundary, held in cycle %0d",
                   what, k_step, position_of(ns_at(k_step - 1)),
                   longint'(boundary - ns_at(k_step)), k_hold));
    check(k_hold == k_step + cycles,
          $sformatf("%s: the boundary falls %0d cycles after the landing", what, k_hold - k_step));

    // Check the decision in the first cycle after the step, then the late switch
    expect_decided_from(k_step - 4, k_step, what);
    while (u_ptp.cycle < k_step + PAIR_SETTLE) @(negedge clk);
    check(!switch_pending && switch_cycle == k_hold,
          $sformatf("%s: monitor switched in cycle %0d, boundary cycle %0d", what, switch_cycle,
                    k_hold));
    sf_check_switch(boundary, what, 1);
    expect_late_flags(what);
    pair_check_outputs(old_list, what);
  endtask

  // A late commit, the time run past the first boundary, then a backward step into the
  // decision stretch of the first boundary, with the cycle that holds it cycles after the
  // landing. The first boundary is at or after the change time, but its decision point lies
  // before the acceptance, so it is not the commit's boundary: the commit stays undecided,
  // there is no switch at it, and the switch comes late at the next boundary.
  task automatic land_back_case(int unsigned margin, int unsigned cycles, string what);
    logic [127:0] first;
    logic [127:0] boundary;
    logic [63:0] old_list[$];
    longint k_step;
    longint k_hold;
    longint k_decide;
    pair_late_commit(margin, what, first, old_list);
    boundary = first + 128'(CYCLE_NS);

    // Step back from past the wrap into the decision stretch of the first boundary
    wait_until_ns(first + 128'd4_000);
    k_step = u_ptp.next_free() + 2;
    step_at(k_step, delta_to_hold(k_step, first, cycles));
    k_hold = holding_from(k_step, first);
    note($sformatf("%s: step in cycle %0d from position %0d to %0d ns before the first boundary, held in cycle %0d",
                   what, k_step, position_of(ns_at(k_step - 1)), longint'(first - ns_at(k_step)),
                   k_hold));
    check(k_hold == k_step + cycles,
          $sformatf("%s: the boundary falls %0d cycles after the landing", what, k_hold - k_step));

    // Check no decision and no switch at the first boundary
    expect_undecided(k_step - 4, what);
    expect_undecided(k_step, what);
    expect_undecided(k_hold + 4, what);
    while (u_ptp.cycle < k_step + PAIR_SETTLE) @(negedge clk);
    check(switch_pending, $sformatf("%s: monitor switched at the first boundary", what));
    check(dut_switches == sf_switches,
          $sformatf("%s: the block switched in cycle %0d", what, dut_switch_cycle));
    bench_expect(A_SWITCH_COUNT, sf_switch_count, '1,
                 $sformatf("%s: SWITCH_COUNT after the first boundary", what));

    // Expect the decision and the late switch at the next boundary
    sf_skip_to(longint'(margin) + 3_000);
    k_decide = first_cycle_at(boundary - 128'(margin));
    expect_decided_from(k_decide - 4, k_decide, what);
    wait_switch();
    sf_check_switch(boundary, what, 1);
    expect_late_flags(what);
    pair_check_outputs(old_list, what);
  endtask

  task automatic test_land_other_window();
    int unsigned counts[$] = '{1, 2, 4, 6, 8, 10, 12};
    int unsigned back_counts[$] = '{5, 11, 12};
    int unsigned margins[$] = '{20_000, 12_000, 16_384, 32_768};
    int unsigned cases;
    int unsigned back_cases;
    int unsigned count_before;
    int unsigned margin;
    int unsigned cycles;
    cases = seed == 1 ? counts.size() : 4;
    back_cases = seed == 1 ? back_counts.size() : 1;
    pair_start();
    for (int i = 0; i < cases; i++) begin
      count_before = failures;
      margin = draw("switch margin", margins[i%margins.size()], 12_000, 40_000);
      cycles = draw("cycles from the landing to the next boundary", counts[i%counts.size()], 1,
                    12);
      land_forward_case(margin, cycles,
                        $sformatf("landing %0d cycles before the next boundary", cycles));
      pair_next(count_before, 0, $sformatf("landing %0d cycles before the next boundary", cycles));
    end
    for (int i = 0; i < back_cases; i++) begin
      count_before = failures;
      margin = draw("switch margin", margins[(i+2)%margins.size()], 12_000, 40_000);
      cycles = draw("cycles from the landing to the first boundary",
                    back_counts[i%back_counts.size()], 1, 12);
      land_back_case(margin, cycles,
                     $sformatf("landing back %0d cycles before the first boundary", cycles));
      pair_next(count_before, i == back_cases - 1,
                $sformatf("landing back %0d cycles before the first boundary", cycles));
    end
  endtask

  task automatic switch_step_pair_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_second_step_carry": test_second_step_carry();
      "switch_wrap_late_step": test_wrap_late_step();
      "switch_land_other_window": test_land_other_window();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
