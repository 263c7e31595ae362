// Schedule faults at a switch

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam logic [127:0] ZS_PER_NS_W = 128'd1_000_000_000_000;
  localparam int unsigned INFLIGHT_PORTS = 3;
  localparam int unsigned INFLIGHT_STREAMS = INFLIGHT_PORTS * 65;
  localparam int unsigned INFLIGHT_GATE_NS = 30_000;
  localparam int unsigned INFLIGHT_FAR = 4_000_000;
  localparam int unsigned INFLIGHT_SHIFT = 15_000;
  localparam int unsigned INFLIGHT_BYTES = 64;
  localparam int unsigned TAIL_STREAM = 255;

  logic [63:0] lists_before[PORTS][$];
  int unsigned inflight_starts;
  int unsigned inflight_shift = INFLIGHT_SHIFT;
  longint inflight_center;

  // Text of a length in ns, in whole us where it is one
  function automatic string ns_text(longint ns);
    if (ns % 1000 == 0) return $sformatf("%0d us", ns / 1000);
    return $sformatf("%0d ns", ns);
  endfunction

  // Gate and hold changes at the outputs, labelled like the gate monitor's cycles
  bit         change_log_on;
  longint     change_cycles[PORTS][$];
  logic [8:0] change_values[PORTS][$];
  logic [8:0] change_last[PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (change_log_on && {hold[p], gate_state[p]} !== change_last[p]) begin
        change_cycles[p].push_back(u_ptp.cycle);
        change_values[p].push_back({hold[p], gate_state[p]});
      end
      change_last[p] = {hold[p], gate_state[p]};
    end
  end

  function automatic void clear_changes();
    for (int p = 0; p < PORTS; p++) begin
      change_cycles[p].delete();
      change_values[p].delete();
    end
  endfunction

  // Output cycle that holds abs_ns in the whole ns of the time input
  function automatic longint cycle_holding(logic [127:0] abs_ns);
    longint k = cycle_of_ns(abs_ns) - 4;
    if (k < 0) k = 0;
    while (ns_at(k + 1) <= abs_ns) k++;
    while (k > 0 && ns_at(k) > abs_ns) k--;
    return k;
  endfunction

  // Position of output cycle k, as the gate monitor takes it
  function automatic int unsigned position_at(longint k);
    return position_of(ns_at(k + 1) - 1);
  endfunction

  // Step the time source by delta_ns from output cycle k on
  function automatic void step_at(longint k, longint delta_ns);
    logic [127:0] t = u_ptp.time_at(k);
    if (k < u_ptp.next_free()) begin
      fail($sformatf("step at cycle %0d is too late to reach the input", k));
      return;
    end
    if (delta_ns < 0) t -= 128'(-delta_ns) * ZS_PER_NS_W;
    else t += 128'(delta_ns) * ZS_PER_NS_W;
    u_ptp.add_segment(k, t, u_ptp.valid_at(k));
    u_ptp.step_cycles.push_back(k);
  endfunction

  // Gate and hold of a list at a position
  function automatic logic [8:0] list_state(logic [63:0] l[$], int unsigned pos);
    int unsigned j = 0;
    while (j + 1 < l.size() && l[j+1][22:0] <= pos) j++;
    if (l.size() == 0) return 9'h0;
    return {l[j][24] || (l[j][25] && pos >= l[j][54:32]), l[j][63:56]};
  endfunction

  // First position before the boundary from which a list holds without a break
  function automatic int unsigned hold_from(logic [63:0] l[$]);
    int unsigned pos = CYCLE_NS;
    while (pos > CYCLE_NS - longint'(model.lcfg.switch_margin)) begin
      logic [8:0] state = list_state(l, pos - 1);
      if (!state[8]) break;
      pos--;
    end
    return pos;
  endfunction

  // Scheduled pops of one stream instance on port e from a cycle on. Frames of an earlier
  // case carry the same handle and instance, so only pops after the acceptance count.
  function automatic int unsigned instance_pops(int e, int stream, int n, longint after);
    int unsigned count = 0;
    case (e)
      0: for (int i = 0; i < g_port[0].u_qm.popped.size(); i++) if (g_port[0].u_qm.popped[i].scheduled && g_port[0].u_qm.popped[i].stream == stream && g_port[0].u_qm.popped[i].instance_index == n && g_port[0].u_qm.pop_cycles[i] >= after) count++;
      1: for (int i = 0; i < g_port[1].u_qm.popped.size(); i++) if (g_port[1].u_qm.popped[i].scheduled && g_port[1].u_qm.popped[i].stream == stream && g_port[1].u_qm.popped[i].instance_index == n && g_port[1].u_qm.pop_cycles[i] >= after) count++;
      2: for (int i = 0; i < g_port[PORT_ARM[2]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[2]].u_qm.popped[i].scheduled && g_port[PORT_ARM[2]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[2]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[2]].u_qm.pop_cycles[i] >= after) count++;
      3: for (int i = 0; i < g_port[PORT_ARM[3]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[3]].u_qm.popped[i].scheduled && g_port[PORT_ARM[3]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[3]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[3]].u_qm.pop_cycles[i] >= after) count++;
      4: for (int i = 0; i < g_port[PORT_ARM[4]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[4]].u_qm.popped[i].scheduled && g_port[PORT_ARM[4]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[4]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[4]].u_qm.pop_cycles[i] >= after) count++;
      5: for (int i = 0; i < g_port[PORT_ARM[5]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[5]].u_qm.popped[i].scheduled && g_port[PORT_ARM[5]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[5]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[5]].u_qm.pop_cycles[i] >= after) count++;
      6: for (int i = 0; i < g_port[PORT_ARM[6]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[6]].u_qm.popped[i].scheduled && g_port[PORT_ARM[6]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[6]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[6]].u_qm.pop_cycles[i] >= after) count++;
      default: for (int i = 0; i < g_port[PORT_ARM[7]].u_qm.popped.size(); i++) if (g_port[PORT_ARM[7]].u_qm.popped[i].scheduled && g_port[PORT_ARM[7]].u_qm.popped[i].stream == stream && g_port[PORT_ARM[7]].u_qm.popped[i].instance_index == n && g_port[PORT_ARM[7]].u_qm.pop_cycles[i] >= after) count++;
    endcase
    return count;
  endfunction

  function automatic int unsigned port_discards(int e);
    case (e)
      0: return g_port[0].u_qm.discards;
      1: return g_port[1].u_qm.discards;
      2: return g_port[PORT_ARM[2]].u_qm.discards;
      3: return g_port[PORT_ARM[3]].u_qm.discards;
      4: return g_port[PORT_ARM[4]].u_qm.discards;
      5: return g_port[PORT_ARM[5]].u_qm.discards;
      6: return g_port[PORT_ARM[6]].u_qm.discards;
      default: return g_port[PORT_ARM[7]].u_qm.discards;
    endcase
  endfunction

  function automatic int unsigned late_total();
    int unsigned total = 0;
    for (int p = 0; p < PORTS; p++) total += model_late[p];
    return total;
  endfunction

  // Last preemptable start before an instant on port p, in ns before it
  function automatic longint last_preemptable_start(int p, logic [127:0] instant);
    longint best = -1;
    for (int i = 0; i < wire_start_count(p); i++) begin
      longint k;
      int bytes;
      bit express;
      bit scheduled;
      wire_start(p, i, k, bytes, express, scheduled);
      if (!express && ns_at(k) < instant) best = longint'(instant - ns_at(k));
    end
    return best;
  endfunction

  // Refill the best-effort queues of port p, or empty them while a frame is in progress
  // and the empty queue cannot be popped
  task automatic keep_port_full(int p, bit on);
    for (int c = 0; c < 6; c++) begin
      case (p)
        4: g_port[PORT_ARM[4]].u_qm.keep_full[c] = on;
        5: g_port[PORT_ARM[5]].u_qm.keep_full[c] = on;
        6: g_port[PORT_ARM[6]].u_qm.keep_full[c] = on;
        default: g_port[PORT_ARM[7]].u_qm.keep_full[c] = on;
      endcase
    end
    if (on) return;
    case (p)
      4: begin
        wait (g_port[PORT_ARM[4]].u_mm.o_pre_busy === 1'b1 && g_port[PORT_ARM[4]].u_mm.fragment_end_ps > g_port[PORT_ARM[4]].u_mm.cycle * 1876 + 20_000);
        foreach (g_port[PORT_ARM[4]].u_qm.queues[c]) if (c < 6) g_port[PORT_ARM[4]].u_qm.queues[c].delete();
      end
      5: begin
        wait (g_port[PORT_ARM[5]].u_mm.o_pre_busy === 1'b1 && g_port[PORT_ARM[5]].u_mm.fragment_end_ps > g_port[PORT_ARM[5]].u_mm.cycle * 1876 + 20_000);
        foreach (g_port[PORT_ARM[5]].u_qm.queues[c]) if (c < 6) g_port[PORT_ARM[5]].u_qm.queues[c].delete();
      end
      6: begin
        wait (g_port[PORT_ARM[6]].u_mm.o_pre_busy === 1'b1 && g_port[PORT_ARM[6]].u_mm.fragment_end_ps > g_port[PORT_ARM[6]].u_mm.cycle * 1876 + 20_000);
        foreach (g_port[PORT_ARM[6]].u_qm.queues[c]) if (c < 6) g_port[PORT_ARM[6]].u_qm.queues[c].delete();
      end
      default: begin
        wait (g_port[PORT_ARM[7]].u_mm.o_pre_busy === 1'b1 && g_port[PORT_ARM[7]].u_mm.fragment_end_ps > g_port[PORT_ARM[7]].u_mm.cycle * 1876 + 20_000);
        foreach (g_port[PORT_ARM[7]].u_qm.queues[c]) if (c < 6) g_port[PORT_ARM[7]].u_qm.queues[c].delete();
      end
    endcase
  endtask

  // Start one preemptable frame on each of ports 4 to 7 in the last 608 ns before the
  // boundary, which is what a 64-byte minimum fragment and its check word take on the
  // wire. Ports 1 to 3 stay full at their own phase.
  task automatic line_up_fragments(logic [127:0] boundary);
    wait_until_ns(boundary - 128'd45_000);
    for (int p = 4; p < PORTS; p++) keep_port_full(p, 0);
    for (int p = 4; p < PORTS; p++) begin
      wait_until_ns(boundary - 128'(600 - 26 * (p - 4)));
      keep_port_full(p, 1);
    end
  endtask

  // Hold before the boundary against the new list, on every port
  task automatic watch_tail_hold(logic [127:0] boundary, string what);
    longint late_before[PORTS];
    longint early_before[PORTS];
    longint late_total_cycles = 0;
    for (int p = 0; p < PORTS; p++) begin
      logic [63:0] l[$] = list_next[p];
      late_before[p] = hold_late_cycles[p];
      early_before[p] = hold_early_cycles[p];
      if (l.size() > 1)
        note($sformatf("%s: port %0d new list holds from position %0d, %0d ns before the boundary",
                       what, p, hold_from(l), CYCLE_NS - hold_from(l)));
    end
    line_up_fragments(boundary);
    watch_boundary(boundary, PORTS - 1, what);
    for (int p = 1; p < PORTS; p++)
      note($sformatf("%s: port %0d last preemptable start %0d ns before the boundary", what, p,
                     last_preemptable_start(p, boundary)));
    for (int p = 0; p < PORTS; p++) begin
      longint late = hold_late_cycles[p] - late_before[p];
      longint early = hold_early_cycles[p] - early_before[p];
      late_total_cycles += late;
      if (late != 0 || early != 0)
        note($sformatf("%s: port %0d hold late in %0d cycles (%0d ns), early in %0d cycles", what,
                       p, late, late * 1876 / 1000, early));
    end
    check(late_total_cycles == 0,
          $sformatf("%s: hold below the new list's hold in %0d port cycles before the boundary",
                    what, late_total_cycles));
  endtask

  // Hold lead of the new list at a switch, under flood
  task automatic test_new_tail_hold();
    logic [127:0] boundary;
    int unsigned bytes = INFLIGHT_BYTES;
    bench_start();
    configure_ports();
    hold_whole_next = 1;
    note("hold before the switch checked against the whole new list");

    // Close the scheduled classes in the default gates, with the monitor paused
    // because the model takes each write only after it completes
    monitor_on = 0;
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_003F);
    wait_cycles(4);
    monitor_on = 1;
    flood_best_effort(1522);
    note("every preemptable queue kept full of 1522-byte frames");

    // Switch from reset to runs ending at slot 31,247 and starting at slot 31,249
    bench_write(A_HOLD_ADVANCE, 1280);
    load_stream(0, 16'h3000, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(31_245, bytes),
                bound_for(bytes, 0));
    load_stream(1, 16'h3001, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(31_249, bytes),
                bound_for(bytes, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    for (int p = 1; p < PORTS; p++)
      check(model.rec_shadow[p][0] == 31_245 && model.rec_shadow[p][16] == 31_249,
            $sformatf("case a: port %0d windows at slots %0d and %0d", p, model.rec_shadow[p][0],
                      model.rec_shadow[p][16]));
    note($sformatf("case a: %0d entries per port, hold advance 1280 ns", model.shadow_count(1)));
    watch_tail_hold(boundary, "case a");
    wait_switch();

    // Return to one window in mid-cycle, so that the old list holds nothing at its end
    drop_stream(0);
    drop_stream(1);
    load_stream(2, 16'h3002, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(15_000, bytes),
                bound_for(bytes, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    approach_switch(7_700_000);
    wait_switch();

    // Switch to a run at slot 0 whose 1,536 ns lead covers four entries of the list end
    bench_write(A_HOLD_ADVANCE, 1536);
    drop_stream(2);
    load_stream(3, 16'h3003, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(31_242, bytes),
                bound_for(bytes, 0));
    load_stream(4, 16'h3004, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(31_246, bytes),
                bound_for(bytes, 0));
    load_stream(5, 16'h3005, 8'hFE, 0, 7, 8000, bytes, 1, offset_for_slot(SLOTS, bytes),
                bound_for(bytes, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    for (int p = 1; p < PORTS; p++)
      check(model.rec_shadow[p][48] == 31_242 && model.rec_shadow[p][64] == 31_246
            && model.rec_shadow[p][80] == 0,
            $sformatf("case b: port %0d windows at slots %0d, %0d and %0d", p,
                      model.rec_shadow[p][48], model.rec_shadow[p][64], model.rec_shadow[p][80]));
    note($sformatf("case b: %0d entries per port, hold advance 1536 ns", model.shadow_count(1)));
    approach_switch(7_700_000);
    watch_tail_hold(boundary, "case b");
    wait_switch();
    wait_until_ns(boundary + 128'd20_000);
    expect_no_overrun("tail hold");
    note($sformatf("switch_new_tail_hold: %0d openings checked, %0d with a preemptable fragment",
                   window_opens, fragments_at_open));
  endtask

  // Egress port of in-flight stream i. Each kind has ports of its own, so that a frame
  // stranded on one schedule never meets a window of the other.
  function automatic int unsigned inflight_egress(int unsigned i);
    int unsigned ingress = i % INFLIGHT_PORTS;
    case ((i / 2) % 3)
      0: return 3 + ingress % 2;
      1: return 5 + ingress % 2;
      default: return (ingress + 1) % INFLIGHT_PORTS;
    endcase
  endfunction

  // Stream i of the in-flight list. Kind 0 passes frames near the boundary on the old
  // schedule only, kind 1 on the new one only, and kind 2 on both with windows 30 us apart.
  task automatic load_inflight_stream(int unsigned i, bit new_list);
    int unsigned kind = (i / 2) % 3;
    int unsigned ingress = i % INFLIGHT_PORTS;
    longint q0 = CYCLE_NS - 8 * (INFLIGHT_BYTES + 8);
    longint offset;
    case (kind)
      0: offset = new_list ? INFLIGHT_FAR : q0;
      1: offset = new_list ? q0 : INFLIGHT_FAR;
      default: offset = new_list ? q0 + inflight_shift : q0 - inflight_shift;
    endcase
    offset = offset % CYCLE_NS;
    load_stream(i, 16'h2000 + i, 8'h01 << inflight_egress(i), ingress, 7, 8000, INFLIGHT_BYTES,
                1, offset, 200_000);
  endtask

  // Every in-flight stream, and a window at the list end on port 1 in the new list only
  task automatic load_inflight_list(bit new_list, bit tail);
    for (int unsigned i = 0; i < INFLIGHT_STREAMS; i++) load_inflight_stream(i, new_list);
    if (tail)
      load_stream(TAIL_STREAM, 16'h2F00, 8'h02, 0, 7, 8000, INFLIGHT_BYTES, 1,
                  offset_for_slot(new_list ? 31_248 : 30_000, INFLIGHT_BYTES),
                  bound_for(INFLIGHT_BYTES, 0));
  endtask

  task automatic configure_inflight();
    configure_ports();
    bench_write(A_ARRIVAL_EARLY, INFLIGHT_GATE_NS);
    bench_write(A_ARRIVAL_LATE, INFLIGHT_GATE_NS);
  endtask

  // One frame per stream on each of ports 0 to 2, every cycle from 32 cycles before to 32
  // cycles after a cycle near the boundary
  function automatic flt_req_t inflight_request(int j);
    flt_req_t req;
    longint k = inflight_center - 32 + j / INFLIGHT_PORTS;
    req = '0;
    req.match = 1;
    req.handle = 8'(j);
    req.cls = 3'd7;
    req.len = BYTES_W'(INFLIGHT_BYTES);
    req.ts_ns = 32'((ns_at(k) - 128'(8 * (INFLIGHT_BYTES + 8))) % NS_PER_SEC_W);
    return req;
  endfunction

  // Whether a pass of the old schedule took the new schedule's slots under the rule of the
  // decided stretch, once the switch has swapped the banks
  function automatic bit moved_to_new(judgment_t j);
    bit pass = 1;
    int reason = 0;
    bit use_new;
    int n_new;
    across_boundary(j.port, inflight_request(j.handle), 1, pass, reason, use_new, n_new);
    return pass && use_new;
  endfunction

  task automatic send_inflight_frames(longint k_boundary);
    inflight_center = k_boundary;
    for (int j = 0; j < INFLIGHT_STREAMS; j++) begin
      flt_req_t req = inflight_request(j);
      longint k = k_boundary - 32 + j / INFLIGHT_PORTS;
      case (j % INFLIGHT_PORTS)
        0: g_port[0].u_parser.send(req, k, 0);
        1: g_port[1].u_parser.send(req, k, 0);
        default: g_port[PORT_ARM[2]].u_parser.send(req, k, 0);
      endcase
    end
    frames_sent += INFLIGHT_STREAMS;
    response_errors = 0;
    judgments.delete();
    log_responses = 1;
    allow_discards = 1;
  endtask

  // A passed frame of the new schedule starts once, in its window, which the wire monitor
  // checks. A frame passed on the old schedule has its window after the boundary, where
  // that schedule is gone, so the queue manager must discard it, unless the reference model
  // gives it the new schedule's slots because that window lies at or after the boundary.
  task automatic check_inflight_frames(int old_bank, string what);
    int unsigned counts[3];
    int unsigned passes[3];
    int unsigned straddled[3];
    int unsigned old_discards[PORTS];
    int unsigned far_unmatched = 0;
    bit moved;
    foreach (counts[s]) begin
      counts[s] = 0;
      passes[s] = 0;
      straddled[s] = 0;
    end
    for (int e = 0; e < PORTS; e++) old_discards[e] = 0;
    check(judgments.size() == INFLIGHT_STREAMS,
          $sformatf("%s: %0d responses to %0d frames", what, judgments.size(), INFLIGHT_STREAMS));
    foreach (judgments[i]) begin
      judgment_t j = judgments[i];
      int s = j.bank == old_bank ? 0 : j.bank == old_bank + 1 ? 1 : 2;
      if (j.either) s = 1;
      if (s == 2 && (j.accepted_at < switch_cycle - 24 || j.accepted_at > switch_cycle + 24))
        far_unmatched++;
      if (j.accepted_at >= switch_cycle - 24 && j.accepted_at <= switch_cycle + 24
          || s == 2 && far_unmatched <= 4)
        note($sformatf("%s: handle %0d kind %0d accepted %0d cycles from the switch, %s%s%s", what,
                       j.handle, (j.handle / 2) % 3, j.accepted_at - switch_cycle,
                       s == 0 ? "old schedule" : s == 1 ? "new schedule" : "no schedule",
                       j.pass ? ", passed" : ", dropped", s == 2 ? {": ", j.diff} : ""));
      counts[s]++;
      if (j.pass) passes[s]++;
      if (j.accepted_at < switch_cycle && j.cycle >= switch_cycle) straddled[s]++;
      if (!j.pass || s == 2) continue;
      moved = s == 0 && moved_to_new(j);
      for (int e = 0; e < PORTS; e++) begin
        int unsigned pops;
        if (!j.egress[e]) continue;
        pops = instance_pops(e, j.handle, j.n, j.accepted_at);
        if (s == 0 && !moved) old_discards[e]++;
        else inflight_starts++;
        check(pops == (s == 1 || moved ? 1 : 0),
              $sformatf("%s: handle %0d passed on the %s schedule, %0d starts on port %0d", what,
                        j.handle, s == 0 ? "old" : "new", pops, e));
      end
    end
    note($sformatf("%s: old schedule %0d responses (%0d passes, %0d in flight), new %0d (%0d passes, %0d in flight), unmatched %0d",
                   what, counts[0], passes[0], straddled[0], counts[1], passes[1], straddled[1],
                   counts[2]));
    check(straddled[0] + straddled[1] + straddled[2] > 0, $sformatf("%s: no request in flight at the switch", what));
    for (int e = 0; e < PORTS; e++)
      check(port_discards(e) >= old_discards[e],
            $sformatf("%s: port %0d discarded %0d frames, expected at least %0d", what, e,
                      port_discards(e), old_discards[e]));
    check(late_total() == 0, $sformatf("%s: %0d frames arrived after their slot", what, late_total()));
  endtask

  // Filter requests in flight at a switch that moves their gates and windows
  task automatic test_filter_inflight();
    logic [127:0] boundary;
    longint k_boundary;
    int old_bank;
    int center;
    bench_start(300_000);

    // Draw how far the windows of the third kind move, and the centre of the frames
    inflight_shift = draw("window shift", INFLIGHT_SHIFT, 2_000, 28_000);
    center = int'(draw("frame centre after boundary cycle", 24, 0, 48)) - 24;
    configure_inflight();
    load_inflight_list(0, 0);
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();

    load_inflight_list(1, 0);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    for (int kind = 0; kind < 3; kind++) begin
      int i = 2 * kind;
      int e = inflight_egress(i);
      note($sformatf("kind %0d: port %0d window at slot %0d, moves to slot %0d", kind, e,
                     model.rec_active[e][16*i], model.rec_shadow[e][16*i]));
      check(model.rec_active[e][16*i] != model.rec_shadow[e][16*i],
            $sformatf("kind %0d window does not move", kind));
    end
    approach_switch(7_700_000);
    k_boundary = cycle_holding(boundary);
    old_bank = swaps_seen;
    send_inflight_frames(k_boundary + center);
    note($sformatf("%0d frames on ports 0 to 2 from cycle %0d to %0d, boundary cycle %0d",
                   INFLIGHT_STREAMS, k_boundary + center - 32, k_boundary + center + 32, k_boundary));
    wait_switch();
    check(switch_cycle == k_boundary, $sformatf("switch in cycle %0d, boundary cycle %0d",
                                                switch_cycle, k_boundary));
    wait_until_ns(boundary + 128'd120_000);
    note($sformatf("in flight at the switch: %0d responses on the old schedule, %0d on the new, %0d the same on both",
                   judged_old, judged_new, judged_either));
    inflight_starts = 0;
    check_inflight_frames(old_bank, "frames at the boundary");
    expect_starts(inflight_starts, "frames at the boundary");
  endtask

  // Switch decided and taken while time is held over
  task automatic test_decide_holdover();
    logic [127:0] boundary;
    logic [31:0] value;
    logic [31:0] count_before;
    longint k_drop;
    longint k_valid;
    longint k_held;
    longint k_true;
    longint k_open = -1;
    longint recovery;
    int w;
    int unsigned drop_before;
    int unsigned drift;
    int unsigned drift_floor;
    int unsigned holdover_floor;
    int unsigned holdover;
    bit slow;
    bench_start();
    configure_ports();

    // Draw the dropout, the drift and the holdover limit. The drift moves the boundary by
    // at least 6 ns, so that holdover time and true time put it in different cycles, and the
    // limit covers the dropout up to 100 us after the boundary.
    drop_before = draw("dropout before boundary", 250_000, 75_000, 400_000);
    drift_floor = 6_000_000 / (drop_before / 1_000);
    drift = draw("drift ppb", 100_000, drift_floor, 150_000);
    slow = draw_one("drift slow", {0, 1});
    holdover_floor = (drop_before + 100_000) / 1_876 * 1_000 + 20_000;
    holdover = draw("holdover cycles", 533_000, holdover_floor, 1_066_000);
    write_drawn(A_HOLDOVER, holdover, 533_000);

    // Load an old list that opens port 1 in mid-cycle only
    load_stream(0, 16'h4000, 8'h02, 0, 7, 8000, 64, 1, offset_for_slot(15_000, 64),
                bound_for(64, 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    u_ptp.set_drift(slow ? -longint'(drift) : longint'(drift));
    bench_read(A_SWITCH_COUNT, count_before);

    // Open port 1 at the boundary in the new list, and port 2 every 500 us
    load_stream(0, 16'h4000, 8'h02, 0, 7, 8000, 64, 1, offset_for_slot(SLOTS, 64),
                bound_for(64, 0));
    load_stream(1, 16'h4001, 8'h04, 0, 7, 500, 64, 1, 150_000, bound_for(64, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    boundary = switch_ns;
    check(model.rec_shadow[1][0] == 0, "new window of port 1 not at slot 0");
    approach_switch(drop_before <= 350_000 ? 7_600_000 : CYCLE_NS - drop_before - 50_000);

    // Drop time before the decision point, so that the decision point passes in holdover
    wait_until_ns(boundary - 128'(drop_before));
    k_drop = u_ptp.set_valid(0);
    note($sformatf("time invalid from cycle %0d, %s%0d ppm drift, holdover %0d cycles", k_drop,
                   slow ? "-" : "", drift / 1_000, model.cfg.holdover));
    wait_cycles(TIME_LEAD + 100);
    bench_read(A_STATUS, value);
    check(value[6] && value[5] && value[1] && !value[8] && !value[4],
          $sformatf("STATUS 0x%08h in holdover before the decision", value));
    change_log_on = 1;
    clear_changes();
    wait_until_ns(boundary - 128'(model.lcfg.switch_margin) + 128'd5_000);
    bench_read(A_STATUS, value);
    check(value[6] && value[8] && value[1], $sformatf("STATUS 0x%08h after the decision point", value));

    // Compare the boundary by holdover time with the true one
    k_true = cycle_holding(boundary);
    k_held = -1;
    for (longint k = k_true - 200; k < k_true + 200; k++)
      if (k_held < 0 && believed(k + 1) > (boundary << 24)) k_held = k;
    note($sformatf("boundary cycle %0d by holdover time, %0d by true time", k_held, k_true));
    check(k_held != k_true, "drift too small to tell holdover time from true time");
    wait_until_ns(boundary + 128'd10_000);
    check(!switch_pending && switch_cycle == k_held,
          $sformatf("monitor switched in cycle %0d, expected %0d", switch_cycle, k_held));
    for (int i = 0; i < change_cycles[1].size(); i++)
      if (k_open < 0 && change_values[1][i][7] && change_cycles[1][i] >= k_held - 2000)
        k_open = change_cycles[1][i];
    note($sformatf("port 1 opened in cycle %0d", k_open));
    check(k_open == k_held, $sformatf("port 1 opened in cycle %0d, the holdover boundary is cycle %0d",
                                      k_open, k_held));
    bench_read(A_STATUS, value);
    check(value[6] && value[2] && !value[1] && !value[8],
          $sformatf("STATUS 0x%08h after the boundary in holdover", value));
    bench_expect(A_SWITCH_COUNT, count_before + 1, '1, "SWITCH_COUNT");
    bench_expect(A_LATE_COUNT, 0, '1, "LATE_COUNT");
    change_log_on = 0;

    // Make time valid again and measure the recovery
    wait_until_ns(boundary + 128'd100_000);
    k_valid = u_ptp.set_valid(1);
    wait_cycles(TIME_LEAD + 4);
    w = window_of(k_valid);
    wait_cycles(TWO_SLOT_CYCLES + 200);
    recovery = recovery_of(w);
    note($sformatf("time valid again in cycle %0d after %0d cycles, edges exact again after %0d cycles",
                   k_valid, k_valid - k_drop, recovery));
    check(w >= 0, "return of valid time not seen by the monitor");
    check(recovery <= TWO_SLOT_CYCLES, $sformatf("recovery of %0d cycles", recovery));
    bench_read(A_STATUS, value);
    check(!value[6] && !value[4] && value[5], $sformatf("STATUS 0x%08h after valid returned", value));
    wait_until_ns(boundary + 128'd1_200_000);
    bench_read(A_IRQ_STATUS, value);
    check(!value[4], "safe state entered");
  endtask

  // Changes in a resynchronization window: gates of the old list before the switch cycle,
  // gates and hold of the new list from it on, or no change
  task automatic check_window_changes(int w, string what);
    int unsigned changes = 0;
    int unsigned wrong = 0;
    for (int p = 0; p < PORTS; p++) begin
      logic [63:0] old_list[$] = lists_before[p];
      logic [63:0] new_list[$] = list_active[p];
      for (int i = 0; i < change_cycles[p].size(); i++) begin
        longint k = change_cycles[p][i];
        logic [8:0] seen = change_values[p][i];
        logic [8:0] expected;
        bit ok;
        if (k < windows[w].first || k > windows[w].last) continue;
        changes++;
        if (k < switch_cycle) begin
          expected = list_state(old_list, position_at(k));
          ok = seen[7:0] === expected[7:0];
        end else begin
          expected = list_state(new_list, position_at(k));
          ok = seen === expected;
        end
        if (!ok) begin
          wrong++;
          fail($sformatf("%s: port %0d changed to gate %02h hold %0d in cycle %0d, the %s list gives %02h %0d",
                         what, p, seen[7:0], seen[8], k, k < switch_cycle ? "old" : "new",
                         expected[7:0], expected[8]));
        end
      end
    end
    note($sformatf("%s: %0d output changes in the resynchronization, %0d against the schedule of their cycle",
                   what, changes, wrong));
  endtask

  // One decided switch with a step near its boundary, from before_ns ahead of the boundary
  // for a forward step, or step_after cycles after the boundary cycle for a backward one
  task automatic step_switch_case(longint before_ns, longint step_after, longint delta_ns,
                                  string what);
    logic [127:0] boundary = switch_ns;
    logic [31:0] value;
    logic [31:0] switches_before;
    logic [31:0] steps_before;
    logic [31:0] late_before;
    longint k_boundary;
    longint k_step;
    longint recovery;
    int w;
    int old_bank;
    approach_switch(7_700_000);
    bench_read(A_SWITCH_COUNT, switches_before);
    bench_read(A_STEP_COUNT, steps_before);
    bench_read(A_LATE_COUNT, late_before);
    for (int p = 0; p < PORTS; p++) lists_before[p] = list_active[p];

    // Place the step, then the frames around the boundary cycle
    if (delta_ns > 0) begin
      k_step = cycle_holding(boundary - 128'(before_ns)) + 1;
      step_at(k_step, delta_ns);
      k_boundary = cycle_holding(boundary);
      check(k_boundary == k_step - 1, $sformatf("%s: boundary cycle %0d, step in cycle %0d", what,
                                                k_boundary, k_step));
    end else begin
      k_boundary = cycle_holding(boundary);
      k_step = k_boundary + step_after;
      step_at(k_step, delta_ns);
    end
    note($sformatf("%s: boundary cycle %0d, step of %0d ns in cycle %0d (input %0d cycles before)",
                   what, k_boundary, delta_ns, k_step, TIME_LEAD));
    old_bank = swaps_seen;
    send_inflight_frames(k_boundary);
    clear_changes();
    change_log_on = 1;

    // Measure the recovery from the step
    while (u_ptp.cycle < k_step + TIME_LEAD) @(negedge clk);
    w = window_of(k_step);
    wait_cycles(TWO_SLOT_CYCLES + 200);
    change_log_on = 0;
    recovery = recovery_of(w);
    note($sformatf("%s: edges exact again %0d cycles after the step reached the input", what,
                   recovery));
    check(w >= 0, $sformatf("%s: step not seen by the monitor", what));
    check(recovery <= TWO_SLOT_CYCLES, $sformatf("%s: recovery of %0d cycles", what, recovery));
    check(!switch_pending && switch_cycle == k_boundary,
          $sformatf("%s: monitor switched in cycle %0d, boundary cycle %0d", what, switch_cycle,
                    k_boundary));
    if (w >= 0) check_window_changes(w, what);

    // Check the registers once the boundary has passed, twice after a backward step
    wait_until_ns(boundary + 128'd120_000);
    bench_expect(A_SWITCH_COUNT, switches_before + 1, '1, $sformatf("%s: SWITCH_COUNT", what));
    bench_expect(A_STEP_COUNT, steps_before + 1, '1, $sformatf("%s: STEP_COUNT", what));
    bench_expect(A_LATE_COUNT, late_before, '1, $sformatf("%s: LATE_COUNT", what));
    bench_read(A_STATUS, value);
    check(value[2] && !value[1] && !value[8], $sformatf("%s: STATUS 0x%08h after the switch", what,
                                                         value));
    for (int p = 0; p < PORTS; p++)
      bench_expect(A_ENTRY_COUNT + 16'(4 * p), {7'd0, 9'(model.active_count(p)), 16'h0},
                   32'h01FF_0000, $sformatf("%s: ENTRY_COUNT[%0d] active", what, p));
    note($sformatf("%s: in flight at the switch, %0d responses on the old schedule, %0d on the new, %0d the same on both",
                   what, judged_old, judged_new, judged_either));
    check_inflight_frames(old_bank, what);

    // Compare the shadow bank, which holds the old schedule after exactly one swap
    sw.sw_compare_shadow();
  endtask

  // Lists for the step cases, the first one active
  task automatic start_step_lists();
    bench_start(300_000);
    configure_inflight();
    load_inflight_list(0, 1);
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
  endtask

  // Draw a step from inside the decided stretch that lands up to 15 us past the boundary,
  // ahead of the first window of the new list
  task automatic test_step_forward_boundary();
    longint ahead;
    longint beyond;
    inflight_shift = draw("window shift", INFLIGHT_SHIFT, 2_000, 28_000);
    start_step_lists();
    load_inflight_list(1, 1);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    inflight_starts = 0;
    ahead = draw("step before boundary", 5_000, 1_000, 40_000);
    beyond = draw("landing after boundary", 5_000, 1_000, 15_000);
    step_switch_case(ahead, 0, ahead + beyond,
                     $sformatf("forward %s from %s before the boundary", ns_text(ahead + beyond),
                               ns_text(ahead)));
    expect_starts(inflight_starts, "forward step");
  endtask

  // Draw backward steps that land before the boundary, first within the switch's lookup and
  // then after it has ended
  task automatic test_step_backward_boundary();
    longint after_cycles;
    longint after_ns;
    longint back;
    inflight_shift = draw("window shift", INFLIGHT_SHIFT, 2_000, 28_000);
    start_step_lists();
    load_inflight_list(1, 1);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    inflight_starts = 0;
    // Step two cycles after the boundary cycle at the earliest. A step in the next cycle
    // takes the time back before B, so the boundary cycle no longer holds B and the switch
    // waits until the time reaches B again, which is another case.
    after_cycles = draw("step cycles after boundary", 3, 2, 16);
    back = draw("backward step", 10_000, 2_000, 30_000);
    step_switch_case(0, after_cycles, -back, $sformatf("back %s from %0d cycles after the boundary",
                                                       ns_text(back), after_cycles));
    expect_starts(inflight_starts, $sformatf("backward step %0d cycles after the boundary",
                                             after_cycles));

    // Repeat after the lookup has ended, back to the first list. Skip a hypercycle first,
    // so that no frame repeats an instance of the first case.
    void'(u_ptp.step(CYCLE_NS));
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK + 8);
    load_inflight_list(0, 1);
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    inflight_starts = 0;
    wire_checked = 0;
    after_ns = draw("step ns after boundary", 2_000, 500, 20_000);
    back = draw("backward step", 10_000, after_ns + 2_000, after_ns + 30_000);
    after_cycles = after_ns * 1_000 / 1_876;
    step_switch_case(0, after_cycles, -back, $sformatf("back %s from %s after the boundary",
                                                       ns_text(back), ns_text(after_ns)));
    expect_starts(inflight_starts, $sformatf("backward step %s after the boundary",
                                             ns_text(after_ns)));
  endtask

  task automatic fault_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_new_tail_hold": test_new_tail_hold();
      "switch_filter_inflight": test_filter_inflight();
      "switch_decide_holdover": test_decide_holdover();
      "switch_step_forward_boundary": test_step_forward_boundary();
      "switch_step_backward_boundary": test_step_backward_boundary();
      default: found = 0;
    endcase
  endtask
