// Outputs around time steps, valid rises and BASE_NS writes

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam longint CUT_RUNUP_CYCLES = 2_000;
  localparam longint CUT_SETTLE_CYCLES = 600;
  localparam longint CUT_NOMINAL_ZS = 64'd1_876_000_000_000;
  localparam longint CUT_DROPOUT_CYCLES = 500;
  localparam int unsigned CUT_FIRST_NS = 1;
  localparam int unsigned CUT_LAST_NS = 11;

  // Positions of the port 1 window, its close and its hold rise, from the active list
  int unsigned cut_open;
  int unsigned cut_close;
  int unsigned cut_rise;

  // Express pops of class 3 on port 1, by output cycle
  bit          express_watch;
  longint      express_pop_cycles[$];

  always @(posedge clk) begin
    if (rst_n && express_watch && q_pop[1][3] === 1'b1 && tx_express[1] === 1'b1)
      express_pop_cycles.push_back(u_ptp.cycle);
  end

  // One 8 ms window of stream 0x55 on port 1, with its hold rise 2,000 ns ahead of it
  task automatic start_cut_list(logic [31:0] port_cfg, bit all_ports);
    logic [63:0] entry;
    bench_start();
    bench_write(A_HOLD_ADVANCE, 2_000);
    for (int p = 0; p < PORTS; p++)
      if (all_ports || p == 1) bench_write(A_PORT_CFG + 16'(4 * p), port_cfg);
    load_stream(0, 16'h55, 8'h02, 0, 7, 8000, 200, 1, 4_000_000, 30_000);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();

    // Take the edges of port 1 from the list in force
    check(list_active[1].size() == 3, $sformatf("port 1 has %0d entries, expected 3",
                                                list_active[1].size()));
    entry = list_active[1][0];
    cut_rise = entry[54:32];
    check(entry[25] && !entry[24], "entry 0 of port 1 has no hold rise");
    entry = list_active[1][1];
    cut_open = entry[22:0];
    entry = list_active[1][2];
    cut_close = entry[22:0];
    note($sformatf("port 1: hold rise at %0d, window from %0d to %0d", cut_rise, cut_open,
                   cut_close));
    check(cut_open - cut_rise == 2_000, "hold rise not 2,000 ns ahead of the window");
  endtask

  // Next instant at a position, at least lead_ns ahead of the current output cycle
  function automatic logic [127:0] next_at_position(int unsigned pos, longint lead_ns);
    logic [127:0] now_ns = ns_at(u_ptp.cycle) + 128'(lead_ns);
    logic [127:0] t = hypercycle_start(now_ns) + 128'(pos);
    if (t < now_ns) t += 128'(CYCLE_NS);
    return t;
  endfunction

  // Restart the time so that output cycle k_cut starts exactly at abs_ns, and return k_cut.
  // The restart is a step of its own, placed CUT_RUNUP_CYCLES ahead.
  function automatic longint run_up_to(logic [127:0] abs_ns);
    longint k_restart = u_ptp.next_free() + 4;
    longint k_cut = k_restart + CUT_RUNUP_CYCLES;
    logic [127:0] t = abs_ns * ZS_PER_NS_W - 128'(k_cut - k_restart) * 128'(CUT_NOMINAL_ZS);
    u_ptp.add_segment(k_restart, t, 1);
    u_ptp.step_cycles.push_back(k_restart);
    return k_cut;
  endfunction

  // Wait for the outputs to settle after a cause in output cycle k, and check that the
  // monitor saw the kept stretch start in the cycle before it and end
  task automatic settle_after(longint k, int unsigned ends_before, string what);
    while (u_ptp.cycle < k + CUT_SETTLE_CYCLES) @(negedge clk);
    check(kept_ends >= ends_before + 1 && kept_end_last > k,
          $sformatf("%s: no end of the resynchronization seen", what));
  endtask

  // Cut an event of port 1 by a step. The time input of the cycle before the step is
  // from 1 to 11 ns ahead of the event.
  task automatic cut_by_step(int unsigned pos, longint step_ns, string event_name);
    int unsigned faults_before = kept_faults;
    for (int unsigned ahead = CUT_FIRST_NS; ahead <= CUT_LAST_NS; ahead++) begin
      logic [127:0] target = next_at_position(pos, 20_000);
      longint k_cut = run_up_to(target - 128'(ahead));
      longint k_step = k_cut + 1;
      int unsigned ends_before;
      string what = $sformatf("%s %0d ns ahead, step of %0d ns", event_name, ahead, step_ns);
      while (u_ptp.cycle < k_cut - 200) @(negedge clk);
      ends_before = kept_ends;
      step_at(k_step, step_ns);
      check(ns_at(k_cut) == target - 128'(ahead),
            $sformatf("%s: cut cycle at %0d ns before the event", what,
                      longint'(target - ns_at(k_cut))));
      note($sformatf("%s: step in output cycle %0d, landing at position %0d", what, k_step,
                     position_of(ns_at(k_step))));
      settle_after(k_step, ends_before, what);
    end
    note($sformatf("%s: %0d faults in the kept stretches of the sweep", event_name,
                   kept_faults - faults_before));
  endtask

  // Hold rise cut by a step back of 6 us
  task automatic test_step_hold_rise_back();
    start_cut_list(32'hC0C0_00FF, 0);
    cut_by_step(cut_rise, -6_000, "hold rise");
  endtask

  // Hold rise cut by a step forward of 6 us, which lands past the end of the window
  task automatic test_step_hold_rise_forward();
    start_cut_list(32'hC0C0_00FF, 0);
    check(cut_rise + 6_000 - CUT_LAST_NS > cut_close, "forward step does not pass the window");
    cut_by_step(cut_rise, 6_000, "hold rise");
  endtask

  // Window opening cut by a step back of 6 us, to before the hold rise
  task automatic test_step_gate_open_back();
    start_cut_list(32'hC0C0_00FF, 0);
    cut_by_step(cut_open, -6_000, "window opening");
  endtask

  // Window close cut by a step back of 500 ns, into the window
  task automatic test_step_window_close_back();
    start_cut_list(32'hC0C0_00FF, 0);
    check(cut_close - 500 - CUT_LAST_NS > cut_open, "backward step leaves the window");
    cut_by_step(cut_close, -500, "window close");
  endtask

  // Hold rise due 3 to 11 output cycles after the setup phase of a BASE_NS write of the
  // base plus 1 ms
  task automatic test_base_write_hold_rise();
    int unsigned faults_before;
    start_cut_list(32'hC0C0_00FF, 0);
    faults_before = kept_faults;
    for (int unsigned cycles = 3; cycles <= 11; cycles++) begin
      logic [127:0] target = next_at_position(cut_rise, 20_000);
      longint k_cut = run_up_to(target - 128'd1_000);
      longint k_rise = cycle_reaching(target, k_cut);
      longint k_setup = k_rise - longint'(cycles);
      logic [29:0] base = 30'(model.cfg.base_ns + 1_000_000);
      int unsigned ends_before;
      string what = $sformatf("hold rise %0d cycles after the BASE_NS setup phase", cycles);
      check(ns_at(k_rise) <= target && ns_at(k_rise + 1) > target && k_rise > k_cut + 500,
            "hold rise not placed");

      // Start the setup phase in the cycle that is sampled as k_setup
      while (u_ptp.cycle < k_setup - 1) @(negedge clk);
      ends_before = kept_ends;
      bench_write(A_BASE_NS, base);
      check(base_write_setup == k_setup, $sformatf("%s: setup phase in cycle %0d, expected %0d",
                                                   what, base_write_setup, k_setup));
      note($sformatf("%s: hold rise of the old base in cycle %0d, BASE_NS now %0d", what, k_rise,
                     base));
      settle_after(k_setup + 1, ends_before, what);
    end
    note($sformatf("BASE_NS writes: %0d faults in the kept stretches of the sweep",
                   kept_faults - faults_before));
  endtask

  // Valid time returns near the hold rise, with the same time or 6 us back
  task automatic test_valid_rise_hold_rise();
    int unsigned faults_before;
    start_cut_list(32'hC0C0_00FF, 0);
    faults_before = kept_faults;
    for (int back = 0; back < 2; back++) begin
      for (int unsigned ahead = CUT_FIRST_NS; ahead <= CUT_LAST_NS; ahead++) begin
        logic [127:0] target = next_at_position(cut_rise, 20_000);
        longint k_cut = run_up_to(target - 128'(ahead));
        longint k_valid = k_cut + 1;
        longint k_drop = k_valid - CUT_DROPOUT_CYCLES;
        longint step_ns = back ? -6_000 : 0;
        logic [127:0] t;
        int unsigned ends_before;
        string what = $sformatf("hold rise %0d ns ahead, valid returns with a step of %0d ns",
                                ahead, step_ns);
        while (u_ptp.cycle < k_drop - 200) @(negedge clk);
        ends_before = kept_ends;
        u_ptp.add_segment(k_drop, u_ptp.time_at(k_drop), 0);
        t = u_ptp.time_at(k_valid);
        if (back) t -= 128'(-step_ns) * ZS_PER_NS_W;
        u_ptp.add_segment(k_valid, t, 1);
        note($sformatf("%s: valid from output cycle %0d, low for %0d cycles", what, k_valid,
                       CUT_DROPOUT_CYCLES));
        settle_after(k_valid, ends_before, what);
      end
    end
    note($sformatf("valid rises: %0d faults in the kept stretches of the sweep",
                   kept_faults - faults_before));
  endtask

  // Express pops of class 3 on port 1 around steps of 8 us in free time. The express channel
  // is free only in input cycle c + d, where c is the input cycle of the step.
  task automatic test_step_express_pop();
    int unsigned delays[$];
    int unsigned wrong = 0;
    start_cut_list(32'hCFC0_FFFF, 1);
    g_port[1].u_mm.busy_forced = 1;
    g_port[1].u_mm.exp_free_cycle = -1;
    g_port[1].u_qm.keep_class_full(3, 64);
    express_watch = 1;
    for (int unsigned d = 2; d <= 24; d++) delays.push_back(d);
    for (int unsigned d = 28; d <= 64; d += 4) delays.push_back(d);

    // Start in free time, well ahead of the window
    void'(run_up_to(next_at_position(1_000_000, 20_000)));
    wait_cycles(CUT_RUNUP_CYCLES + CUT_SETTLE_CYCLES);
    for (int direction = 0; direction < 2; direction++) begin
      foreach (delays[i]) begin
        longint step_ns = direction == 0 ? 8_000 : -8_000;
        longint k_step = u_ptp.next_free() + 16;
        longint c = k_step - TIME_LEAD;
        longint k_decide = c + delays[i];
        longint k_pop = -1;
        int unsigned pops = 0;
        int unsigned ends_before = kept_ends;
        bit expect_pop;
        bit either;
        string what = $sformatf("step of %0d ns, express free in input cycle c + %0d", step_ns,
                                delays[i]);
        check(position_of(ns_at(k_step)) > 200_000 && position_of(ns_at(k_step)) < 3_000_000,
              $sformatf("%s: step not in free time", what));
        express_pop_cycles.delete();
        g_port[1].u_mm.exp_free_cycle = k_decide;
        step_at(k_step, step_ns);
        settle_after(k_step, ends_before, what);
        g_port[1].u_mm.exp_free_cycle = -1;
        foreach (express_pop_cycles[j]) begin
          pops++;
          k_pop = express_pop_cycles[j];
        end

        // The frame starts in the cycle after the decision, unless the decision falls from the
        // last output cycle ahead of the step to the end of the resynchronization
        expect_pop = k_decide < k_step - 1 || k_decide >= kept_end_last;
        either = k_decide >= kept_end_last - 2 && k_decide < kept_end_last;
        note($sformatf("%s: %0d pops, last in cycle %0d, step output cycle %0d, end %0d", what,
                       pops, k_pop, k_step, kept_end_last));
        if (either) begin
          check(pops <= 1 && (pops == 0 || k_pop == k_decide + 1),
                $sformatf("%s: %0d pops, last in cycle %0d", what, pops, k_pop));
        end else if (expect_pop) begin
          check(pops == 1 && k_pop == k_decide + 1,
                $sformatf("%s: %0d pops, last in cycle %0d, expected one in cycle %0d", what, pops,
                          k_pop, k_decide + 1));
        end else if (pops != 0) begin
          wrong++;
          fail($sformatf("%s: express pop in cycle %0d, decided in the resynchronization kept from cycle %0d to %0d",
                         what, k_pop, k_step - 1, kept_end_last));
        end
      end
    end
    express_watch = 0;
    g_port[1].u_mm.busy_forced = 0;
    note($sformatf("express pops decided inside a resynchronization in %0d of %0d cases", wrong,
                   2 * delays.size()));
  endtask

  task automatic step_output_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "step_hold_rise_back": test_step_hold_rise_back();
      "step_hold_rise_forward": test_step_hold_rise_forward();
      "step_gate_open_back": test_step_gate_open_back();
      "step_window_close_back": test_step_window_close_back();
      "step_express_pop": test_step_express_pop();
      "base_write_hold_rise": test_base_write_hold_rise();
      "valid_rise_hold_rise": test_valid_rise_hold_rise();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
