// Hold lead before a switch

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam int unsigned LARGE_MARGIN = 4_000_000;
  localparam int unsigned LARGE_ADVANCE = 4096;
  localparam int unsigned LARGE_BYTES = 1522;

  // Longest stretch without a preemptable start while the lists let them go: a 1,522-byte
  // frame, or one old run with its hold advance, plus the pops around it
  localparam longint PREEMPT_GAP_NS = 40_000;

  // Shortest free stretch in which a preemptable start is required
  localparam longint FREE_MIN_NS = 20_000;

  // Load one express stream per slot on ports 1 to 7, from descriptor index first on
  task automatic load_hold_windows(int unsigned first, int unsigned id, int unsigned slots[$]);
    foreach (slots[i])
      load_stream(first + i, id + i, 8'hFE, 0, 7, 8000, LARGE_BYTES, 1,
                  offset_for_slot(slots[i] == 0 ? SLOTS : slots[i], LARGE_BYTES),
                  bound_for(LARGE_BYTES, 0));
  endtask

  // Check the placement of every window on ports 1 to 7
  function automatic void check_hold_windows(int unsigned first, int unsigned slots[$], string what);
    for (int p = 1; p < PORTS; p++)
      foreach (slots[i])
        check(model.rec_shadow[p][16*(first+i)] == slots[i],
              $sformatf("%s: port %0d window %0d at slot %0d, expected %0d", what, p, i,
                        model.rec_shadow[p][16*(first+i)], slots[i]));
  endfunction

  // Check the preemptable starts of port p from the decision threshold to the boundary. They
  // must come at least every PREEMPT_GAP_NS up to the lead, in every free stretch of the new
  // list between its windows, and never from the lead on.
  function automatic void check_lead_starts(int p, logic [127:0] boundary, int unsigned slots[$],
                                            longint lead, string what);
    longint threshold = longint'(CYCLE_NS) - longint'(LARGE_MARGIN);
    longint len_ns = longint'(window_len(LARGE_BYTES, model.lcfg.start_guard)) * SLOT_NS;
    longint starts[$];
    longint free_from[$];
    longint free_to[$];
    longint previous = threshold;
    longint widest = 0;
    int unsigned late_starts = 0;
    int unsigned empty = 0;

    // Preemptable starts as positions of the hypercycle before the boundary
    for (int i = 0; i < wire_start_count(p); i++) begin
      longint k;
      int bytes;
      bit express;
      bit scheduled;
      longint ahead;
      wire_start(p, i, k, bytes, express, scheduled);
      if (express || ns_at(k) >= boundary) continue;
      ahead = longint'(boundary - ns_at(k));
      if (ahead > longint'(LARGE_MARGIN)) continue;
      starts.push_back(longint'(CYCLE_NS) - ahead);
    end

    // Widest stretch without a start up to the lead, and starts after it
    foreach (starts[i]) begin
      if (starts[i] >= lead) begin
        late_starts++;
        continue;
      end
      if (starts[i] - previous > widest) widest = starts[i] - previous;
      previous = starts[i];
    end
    if (lead - previous > widest) widest = lead - previous;

    // Free stretches of the new list between its windows after the threshold, the last one
    // ending at the lead
    begin
      longint from = threshold;
      foreach (slots[i]) begin
        longint start = longint'(slots[i]) * SLOT_NS;
        if (slots[i] == 0 || start < threshold) continue;
        free_from.push_back(from);
        free_to.push_back(start - longint'(LARGE_ADVANCE));
        from = start + len_ns;
      end
      free_from.push_back(from);
      free_to.push_back(lead);
    end
    foreach (free_from[f]) begin
      int unsigned hits = 0;
      if (free_to[f] - free_from[f] < FREE_MIN_NS) continue;
      foreach (starts[i]) if (starts[i] >= free_from[f] && starts[i] < free_to[f]) hits++;
      if (hits == 0) begin
        empty++;
        note($sformatf("%s: port %0d no preemptable start from position %0d to %0d", what, p,
                       free_from[f], free_to[f]));
      end
    end

    note($sformatf("%s: port %0d %0d preemptable starts after the threshold, widest stretch %0d ns, lead at %0d",
                   what, p, starts.size(), widest, lead));
    check(lead >= threshold && lead < longint'(CYCLE_NS),
          $sformatf("%s: port %0d lead at %0d outside the stretch", what, p, lead));
    check(empty == 0,
          $sformatf("%s: port %0d %0d free stretches of the new list without a preemptable start",
                    what, p, empty));
    check(widest <= PREEMPT_GAP_NS,
          $sformatf("%s: port %0d no preemptable start for %0d ns before the lead", what, p,
                    widest));
    check(late_starts == 0,
          $sformatf("%s: port %0d %0d preemptable starts after the lead", what, p, late_starts));
  endfunction

  // Watch one switch: exact hold against the reference model, then the wire
  task automatic watch_large_margin(logic [127:0] boundary, int unsigned slots[$], string what);
    longint early_before[PORTS];
    longint late_before[PORTS];
    longint lead[PORTS];
    longint early_total = 0;
    longint late_total_cycles = 0;
    int unsigned fragments_before = fragments_at_open;
    for (int p = 0; p < PORTS; p++) begin
      early_before[p] = hold_early_cycles[p];
      late_before[p] = hold_late_cycles[p];
      lead[p] = lead_start[p];
    end
    note($sformatf("%s: new list lead from position %0d, %0d ns before the boundary", what,
                   lead[1], longint'(CYCLE_NS) - lead[1]));
    watch_boundary(boundary, PORTS - 1, what);
    wait_switch();
    for (int p = 0; p < PORTS; p++) begin
      longint early = hold_early_cycles[p] - early_before[p];
      longint late = hold_late_cycles[p] - late_before[p];
      early_total += early;
      late_total_cycles += late;
      if (early != 0 || late != 0)
        note($sformatf("%s: port %0d hold early in %0d cycles, late in %0d", what, p, early, late));
    end
    check(early_total == 0,
          $sformatf("%s: hold above the old list and the new list's lead in %0d port cycles",
                    what, early_total));
    check(late_total_cycles == 0,
          $sformatf("%s: hold below the old list and the new list's lead in %0d port cycles",
                    what, late_total_cycles));
    check(lead[0] < 0, $sformatf("%s: port 0 lead at %0d without a window", what, lead[0]));
    for (int p = 1; p < PORTS; p++) check_lead_starts(p, boundary, slots, lead[p], what);
    check(fragments_at_open == fragments_before,
          $sformatf("%s: %0d window openings with a preemptable fragment", what,
                    fragments_at_open - fragments_before));
  endtask

  // Switches with a margin of 4 ms to lists with express windows in their last 4 ms
  task automatic test_hold_large_margin();
    int unsigned first_slots[$] = '{10_000, 16_000, 19_000, 22_000, 25_000, 28_000, 31_000, 0};
    int unsigned second_slots[$] = '{17_500, 20_500, 23_500, 26_500, 29_500, 31_190, 0};
    logic [127:0] boundary;
    bench_start(4_300_000);
    configure_ports();

    // Close the scheduled classes in the default gates, with the monitor paused
    // because the model takes each write only after it completes
    monitor_on = 0;
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_003F);
    wait_cycles(4);
    monitor_on = 1;
    bench_write(A_SWITCH_MARGIN, LARGE_MARGIN);
    bench_write(A_HOLD_ADVANCE, LARGE_ADVANCE);
    flood_best_effort(LARGE_BYTES);
    note($sformatf("margin %0d ns, hold advance %0d ns, every preemptable queue full of %0d-byte frames",
                   LARGE_MARGIN, LARGE_ADVANCE, LARGE_BYTES));

    // Switch from reset to isolated windows and a window at slot 0
    load_hold_windows(0, 16'h3100, first_slots);
    commit_full(boundary_after(u_ptp.cycle, 100_000));
    boundary = switch_ns;
    check(!switch_late, "first switch late");
    check_hold_windows(0, first_slots, "first list");
    watch_large_margin(boundary, first_slots, "from reset");

    // Switch again to windows between the old ones, ending in a run whose lead spans the
    // window at slot 31,190, the gap after it and the boundary
    for (int i = 0; i < first_slots.size(); i++) drop_stream(i);
    load_hold_windows(8, 16'h3200, second_slots);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    check(!switch_late, "second switch late");
    check_hold_windows(8, second_slots, "second list");
    approach_switch(3_900_000);
    watch_large_margin(boundary, second_slots, "from the first list");

    wait_until_ns(boundary + 128'd20_000);
    expect_no_overrun("large margin");
    note($sformatf("switch_hold_large_margin: %0d openings checked, %0d with a preemptable fragment",
                   window_opens, fragments_at_open));
  endtask

  task automatic switch_hold_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_hold_large_margin": test_hold_large_margin();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
