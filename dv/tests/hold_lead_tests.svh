// Scheduled express frame behind a held preemptable frame in a window with a full hold lead

/* verilator lint_off WIDTHEXPAND */

  typedef enum {
    LEAD_PLAIN,
    LEAD_PENDING,
    LEAD_REJECTED
  } lead_variant_e;

  // Commit that the validator rejects by its generation, after writing HOLD_ADVANCE
  task automatic lead_rejected_commit(logic [15:0] advance);
    commit_result_t expected;
    logic [31:0] status;
    logic [15:0] generation;
    int polls = 0;
    bench_write(A_HOLD_ADVANCE, advance);
    generation = model.last_gen + 16'd2;
    bench_write(A_COMMIT_CRC, model.crc32_list());
    expected = model.commit(MODE_FULL, 0, generation, model.crc32_list());
    bench_write(A_COMMIT, {generation, 8'd0, 6'd0, 2'(MODE_FULL)});
    do begin
      bench_read(A_STATUS, status);
      polls++;
    end while (status[0] && polls < 20000);
    note($sformatf("rejected commit: status 0x%08h, model accept %0d code %0d", status,
                   expected.accept, expected.code));
    check(!status[1] && !expected.accept, "commit with a wrong generation accepted");
  endtask

  // One window of stream 0x71 on port 1 with its full hold lead, class 0 kept full of
  // 1,522-byte preemptable frames. Its frame must start in the window and end by the close.
  task automatic lead_full_window(int unsigned advance, int unsigned guard, lead_variant_e variant,
                                  logic [15:0] new_advance);
    logic [127:0] window_ns;
    logic [127:0] close_ns;
    logic [127:0] first_ns;
    logic [127:0] end_ns;
    longint pop_cycle;
    longint k_window;
    int pop_index;
    int pops_before;
    int class7_pops = 0;
    int unsigned discards_before;
    int unsigned slot;
    int unsigned len_ns;
    logic [63:0] entry;

    bench_start(150_000);
    bench_write(A_HOLD_ADVANCE, advance);
    bench_write(A_START_GUARD, guard);
    bench_write(A_ARRIVAL_LATE, 0);
    bench_write(A_FWD_LATENCY, 0);
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_00FF);
    g_port[1].u_qm.guard_ns = guard;
    slot = (3_000_000 + 8 * (138 + 8) + SLOT_NS - 1) / SLOT_NS;
    len_ns = window_len(138, guard) * SLOT_NS;
    load_stream(0, 16'h71, 8'h02, 0, 7, 8000, 138, 1, 3_000_000, 40_000);
    commit_full(boundary_after(u_ptp.cycle, 100_000));
    wait_switch();
    entry = list_active[1][0];
    note($sformatf("port 1: window at %0d for %0d ns, hold rise at %0d (lead %0d ns)", slot * SLOT_NS,
                   len_ns, entry[54:32], slot * SLOT_NS - entry[54:32]));
    check(entry[25] && entry[54:32] == slot * SLOT_NS - advance, "hold rise not at W - HOLD_ADVANCE");

    // Change HOLD_ADVANCE by a commit that is pending or rejected
    if (variant == LEAD_PENDING) begin
      bench_write(A_HOLD_ADVANCE, new_advance);
      commit_full(boundary_after(u_ptp.cycle, 2 * longint'(CYCLE_NS)));
      note($sformatf("pending commit with HOLD_ADVANCE %0d, the active list keeps a lead of %0d ns",
                     new_advance, advance));
    end else if (variant == LEAD_REJECTED) begin
      lead_rejected_commit(new_advance);
      note($sformatf("rejected commit with HOLD_ADVANCE %0d, the active list keeps a lead of %0d ns",
                     new_advance, advance));
    end

    // Keep class 0 busy from well before the hold rise, then show the window's frame
    window_ns = next_at_position(slot * SLOT_NS, longint'(advance) + 200_000);
    close_ns = window_ns + 128'(len_ns);
    wait_until_ns(window_ns - 128'(advance) - 128'(40_000));
    pops_before = g_port[1].u_qm.popped.size();
    discards_before = g_port[1].u_qm.discards;
    g_port[1].u_qm.keep_class_full(0, 1522);
    g_port[1].u_qm.schedule(7, 138, 0, 0, int'(slot));
    wait_until_ns(window_ns);
    k_window = u_ptp.cycle;
    note($sformatf("window in cycle %0d, hold %0d, preemptable busy %0d", k_window, hold[1],
                   g_port[1].u_mm.o_pre_busy));
    wait_until_ns(close_ns + 128'(20_000));
    g_port[1].u_qm.keep_full[0] = 0;

    for (int i = pops_before; i < g_port[1].u_qm.popped.size(); i++)
      if (g_port[1].u_qm.popped[i].cls == 7) class7_pops++;
    express_on_wire(7, pops_before, pop_index, first_ns, end_ns, pop_cycle);
    if (pop_index >= 0)
      note($sformatf("class 7 popped in cycle %0d (window cycle + %0d), first bit at W + %0d ns, last at W + %0d ns, close at W + %0d ns",
                     pop_cycle, pop_cycle - k_window, longint'(first_ns - window_ns),
                     longint'(end_ns - window_ns), len_ns));
    else
      note($sformatf("class 7 not started, %0d frames discarded on port 1",
                     g_port[1].u_qm.discards - discards_before));
    check(class7_pops == 1 && pop_index >= 0,
          $sformatf("class 7 frame of a window with a full hold lead popped %0d times", class7_pops));
    check(g_port[1].u_qm.discards == discards_before,
          $sformatf("%0d scheduled frames discarded on port 1", g_port[1].u_qm.discards - discards_before));
    if (pop_index >= 0)
      check(first_ns >= window_ns && end_ns <= close_ns, "class 7 frame outside its window");
  endtask

  // Late hold after a rejected commit that latched another HOLD_ADVANCE
  task automatic lead_rejected_late(logic [15:0] new_advance, longint land);
    start_late_hold(0);
    lead_rejected_commit(new_advance);
    expect_overruns = 1;
    allow_discards = 1;
    late_case(LATE_STEP, land, 0, $sformatf("rejected HOLD_ADVANCE %0d, landing at W - %0d ns",
                                            new_advance, land));
  endtask

  task automatic hold_lead_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "hold_lead_full": lead_full_window(1_280, 16, LEAD_PLAIN, 0);
      "hold_lead_full_30000": lead_full_window(30_000, 16, LEAD_PLAIN, 0);
      "hold_lead_full_65535": lead_full_window(65_535, 16, LEAD_PLAIN, 0);
      "hold_lead_pending_commit": lead_full_window(1_280, 16, LEAD_PENDING, 4_000);
      "hold_lead_rejected_commit": lead_full_window(1_280, 64, LEAD_REJECTED, 4_000);
      "late_hold_rejected_commit": lead_rejected_late(0, 100);
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
