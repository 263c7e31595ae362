// Express frames behind a preemptable fragment

  // Time from a head shown to the first bit of its pop on a free channel, about four cycles
  localparam longint HEAD_TO_FIRST_BIT_NS = 8;

  // Window of the stream that follows the gap
  localparam int unsigned GAP_WINDOW_SLOT = 1000;
  localparam int unsigned GAP_STREAM_BYTES = 200;

  // First bit and end on the wire of the express frame of one class popped at or after index
  // first_pop of port 1, or -1 when none was started
  function automatic void express_on_wire(int cls, int first_pop, output int pop_index,
                                          output logic [127:0] first_ns,
                                          output logic [127:0] end_ns, output longint pop_cycle);
    pop_index = -1;
    pop_cycle = -1;
    first_ns = '0;
    end_ns = '0;
    for (int i = first_pop; i < g_port[1].u_qm.popped.size(); i++) begin
      if (g_port[1].u_qm.popped[i].cls != cls) continue;
      pop_index = i;
      pop_cycle = g_port[1].u_qm.pop_cycles[i];
      break;
    end
    if (pop_index < 0) return;
    foreach (g_port[1].u_mm.starts[j]) begin
      if (g_port[1].u_mm.starts[j].pop_index != pop_index || !g_port[1].u_mm.starts[j].express)
        continue;
      first_ns = ns_at(g_port[1].u_mm.starts[j].cycle + 1);
      end_ns = first_ns + 128'(8 * (g_port[1].u_mm.starts[j].bytes + 20));
      return;
    end
    pop_index = -1;
  endfunction

  // A 1,522-byte preemptable frame starts about 10 us before a window of port 1, and 60 ns later
  // a class 5 express head is shown that fits the time until close with the given spare ns. A
  // started express frame must end before the window, and the window's own frame must start in
  // it. Spares of at least sure_spare must be sent in the gap, because they fit even after the
  // non-preemptable remainder of the fragment.
  task automatic test_express_behind_fragment(int unsigned spares[$], int unsigned sure_spare);
    logic [127:0] boundary;
    logic [127:0] hypercycle;
    logic [127:0] window_ns;
    logic [127:0] window_end_ns;
    logic [127:0] head_ns;
    logic [127:0] first_ns;
    logic [127:0] end_ns;
    logic [127:0] pre_first_ns;
    longint pop_cycle;
    longint wire_before;
    int unsigned offset;
    int unsigned bytes;
    int pop_index;
    int pops_before;
    int starts_before;
    int unsigned discards_before;
    int unsigned sent_in_gap = 0;
    bench_start();
    configure_ports();
    bench_write(A_PORT_CFG + 16'(4 * 1), 32'hE0C0_00FF);
    offset = offset_for_slot(GAP_WINDOW_SLOT, GAP_STREAM_BYTES);
    load_stream(0, 16'h0E00, 8'h02, 0, 7, 500, GAP_STREAM_BYTES, 1, offset,
                bound_for(GAP_STREAM_BYTES, 3000));
    boundary = boundary_after(u_ptp.cycle, 300_000);
    commit_full(boundary);
    wait_switch();
    hypercycle = switch_ns;
    check(ns_at(u_ptp.cycle) + 128'd100_000 < hypercycle + 128'(GAP_WINDOW_SLOT * SLOT_NS),
          "switch seen too late for the first window");
    note($sformatf("HOLD_ADVANCE %0d ns, START_GUARD %0d ns, windows of %0d slots",
                   model.active_cfg.hold_advance, model.active_cfg.start_guard,
                   window_len(GAP_STREAM_BYTES, model.active_cfg.start_guard)));

    foreach (spares[n]) begin
      // Window of instance n and its own frame
      window_ns = hypercycle + 128'(longint'(model.rec_active[1][n]) * SLOT_NS);
      window_end_ns = window_ns
          + 128'(window_len(GAP_STREAM_BYTES, model.active_cfg.start_guard) * SLOT_NS);
      send_frame(0, 0, 7, GAP_STREAM_BYTES, hypercycle + 128'(offset + 500_000 * n), 0);
      wire_before = wire_checked;
      pops_before = g_port[1].u_qm.popped.size();
      discards_before = g_port[1].u_qm.discards;

      // Start the preemptable frame about 10 us before the window
      wait_until_ns(window_ns - 128'd10_020);
      starts_before = g_port[1].u_mm.starts.size();
      g_port[1].u_qm.push(0, 1522);
      while (g_port[1].u_mm.starts.size() == starts_before
             && ns_at(u_ptp.cycle) < window_ns - 128'd9_000)
        @(negedge clk);
      if (g_port[1].u_mm.starts.size() == starts_before) begin
        fail($sformatf("window %0d: preemptable frame not started", n));
        continue;
      end
      pre_first_ns = ns_at(g_port[1].u_mm.starts[starts_before].cycle + 1);

      // Show the express head 60 ns later
      wait_until_ns(pre_first_ns + 128'd60);
      head_ns = ns_at(u_ptp.cycle);
      bytes = int'((longint'(window_ns - head_ns) - HEAD_TO_FIRST_BIT_NS - longint'(spares[n]) + 4)
                   / 8) - 20;
      note($sformatf("window %0d at position %0d: preemptable frame from %0d ns before it, %0d-byte class 5 head at %0d ns before it, %0d ns on the wire",
                     n, position_of(window_ns), longint'(window_ns - pre_first_ns), bytes,
                     longint'(window_ns - head_ns), 8 * (bytes + 20)));
      g_port[1].u_qm.push(5, bytes);

      // Let the window and the frame pass
      wait_until_ns(window_end_ns + 128'd30_000);
      express_on_wire(5, pops_before, pop_index, first_ns, end_ns, pop_cycle);
      if (pop_index < 0) begin
        fail($sformatf("window %0d: class 5 frame of %0d bytes never sent", n, bytes));
        continue;
      end
      if (first_ns < window_ns) begin
        sent_in_gap++;
        note($sformatf("window %0d: spare %0d ns at the pop, first bit %0d ns and end %0d ns before the window",
                       n, longint'(window_ns) - longint'(ns_at(pop_cycle + 1)) - 8 * (bytes + 20),
                       longint'(window_ns - first_ns), longint'(window_ns) - longint'(end_ns)));
        check(end_ns <= window_ns,
              $sformatf("window %0d: class 5 express frame of %0d bytes ends %0d ns after its gate closes",
                        n, bytes, longint'(end_ns - window_ns)));
      end else begin
        note($sformatf("window %0d: class 5 frame held until %0d ns after the window start", n,
                       longint'(first_ns - window_ns)));
        check(first_ns >= window_end_ns,
              $sformatf("window %0d: class 5 frame starts inside the window", n));
      end
      if (spares[n] >= sure_spare)
        check(first_ns < window_ns,
              $sformatf("window %0d: class 5 frame with %0d ns to spare not sent before the window",
                        n, spares[n]));

      // The window's own frame
      check(wire_checked == wire_before + 1,
            $sformatf("window %0d: %0d scheduled starts, expected 1", n, wire_checked - wire_before));
      check(g_port[1].u_qm.discards == discards_before,
            $sformatf("window %0d: %0d scheduled frames discarded on port 1", n,
                      g_port[1].u_qm.discards - discards_before));
    end
    note($sformatf("%0d of %0d class 5 frames sent before their window", sent_in_gap,
                   spares.size()));
    expect_starts(spares.size(), "windows behind a preemptable frame");
  endtask

  task automatic express_fragment_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "express_behind_fragment": test_express_behind_fragment('{56, 300, 600, 1100, 3000}, 3000);
      default: found = 0;
    endcase
  endtask
