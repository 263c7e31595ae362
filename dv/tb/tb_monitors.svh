// Gate, hold, filter and wire monitors

  typedef struct {
    longint first;
    longint last;
    string  cause;
    longint last_mismatch;
  } window_t;

  // Commit and reset instants
  longint      reset_release_cycle;
  longint      commit_write_cycle;
  longint      accept_cycle;
  logic [15:0] last_apb_addr;
  logic [7:0]  last_refusal;

  // Gate monitor state
  bit          monitor_on = 1;
  bit          schedule_active;
  bit          switch_pending;
  bit          switch_late;
  logic [127:0] switch_ns;
  longint      switch_margin_ns;
  longint      switch_cycle;
  longint      irq_rise_cycle;
  logic        irq_seen;
  logic [63:0] list_active[PORTS][$];
  logic [63:0] list_next[PORTS][$];
  int unsigned entry_cached[PORTS];
  int unsigned next_cached[PORTS];
  longint      last_valid_cycle;
  bit          time_seen;
  window_t     windows[$];
  longint      gate_checks;
  longint      gate_mismatches;
  longint      slot_mismatches;
  logic [7:0]  expected_gate[PORTS];
  logic        expected_hold[PORTS];
  logic [7:0]  expected_gate_prev[PORTS];
  bit          expected_ready;
  bit          in_safe;
  int unsigned printed;
  longint      hold_late_cycles[PORTS];
  longint      hold_early_cycles[PORTS];
  bit          hold_whole_next = 0;

  // Wire monitor state
  int unsigned allow_discards = 0;
  bit          expect_overruns = 0;
  int unsigned wire_checked;
  int unsigned wire_outside;
  int unsigned window_opens;
  int unsigned fragments_at_open;
  int unsigned overruns_seen[PORTS];
  longint      worst_start_delay;
  int          mm_seen[PORTS];

  // Filter expectation state
  int unsigned violations[STREAMS];
  bit          blocked[STREAMS];
  bit          passed_once[STREAMS];
  int unsigned passed_h[STREAMS];
  int unsigned passed_n[STREAMS];
  int unsigned counters[STREAMS][7];
  int unsigned unmatched_drops[PORTS];
  int unsigned responses;
  int unsigned response_errors;
  int unsigned reason_seen[8];
  longint      response_latency;
  int          responded[PORTS];
  bit          route_frames = 1;

  // Filter responses in flight at a switch
  typedef struct {
    int     port;
    int     handle;
    longint accepted_at;
    longint cycle;
    int     bank;
    bit     either;
    bit     pass;
    int     n;
    logic [7:0] egress;
    string  diff;
  } judgment_t;

  cfg_t        cfg_before_switch;
  int          swaps_seen;
  bit          log_responses;
  judgment_t   judgments[$];
  int unsigned judged_old;
  int unsigned judged_new;
  int unsigned judged_either;
  longint      newest_new_accept;
  int unsigned order_errors;

  function automatic void monitor_reset();
    schedule_active = 0;
    switch_pending = 0;
    switch_late = 0;
    time_seen = 0;
    last_valid_cycle = -1;
    expected_ready = 0;
    in_safe = 0;
    for (int p = 0; p < PORTS; p++) begin
      list_active[p].delete();
      list_next[p].delete();
      entry_cached[p] = 0;
      next_cached[p] = 0;
      hold_late_cycles[p] = 0;
      hold_early_cycles[p] = 0;
    end
    judgments.delete();
    judged_old = 0;
    judged_new = 0;
    judged_either = 0;
    newest_new_accept = -1;
    order_errors = 0;
    for (int i = 0; i < STREAMS; i++) begin
      violations[i] = 0;
      blocked[i] = 0;
      passed_once[i] = 0;
      for (int r = 0; r < 7; r++) counters[i][r] = 0;
    end
    foreach (unmatched_drops[p]) unmatched_drops[p] = 0;
    for (int p = 0; p < PORTS; p++) begin
      responded[p] = 0;
      mm_seen[p] = 0;
    end
  endfunction

  // Allow any gate state while the block resynchronizes
  function automatic void resync_window(longint first, longint last, string cause);
    window_t w;
    w.first = first;
    w.last = last;
    w.cause = cause;
    w.last_mismatch = -1;
    windows.push_back(w);
  endfunction

  function automatic int window_of(longint k);
    for (int i = windows.size() - 1; i >= 0; i--)
      if (k >= windows[i].first && k <= windows[i].last) return i;
    return -1;
  endfunction

  // Cycles from a window start to its last mismatch, or 0
  function automatic longint recovery_of(int i);
    if (i < 0 || i >= windows.size() || windows[i].last_mismatch < 0) return 0;
    return windows[i].last_mismatch - windows[i].first + 1;
  endfunction

  // Take the shadow lists and the boundary of an accepted commit
  function automatic void expect_switch(logic [127:0] change_ns);
    logic [127:0] first_boundary;
    logic [127:0] accept_ns;
    string kind;
    int unsigned pos = position_of(change_ns);
    first_boundary = pos == 0 ? change_ns : change_ns + 128'(CYCLE_NS - pos);

    // The block needs 528 cycles after acceptance before it can decide
    accept_ns = ns_at(accept_cycle + 528);
    switch_margin_ns = longint'(model.lcfg.switch_margin);
    switch_ns = first_boundary;
    while (switch_ns < accept_ns + 128'(switch_margin_ns)) switch_ns += 128'(CYCLE_NS);
    switch_late = switch_ns != first_boundary;
    for (int p = 0; p < PORTS; p++) begin
      list_next[p].delete();
      next_cached[p] = 0;
      for (int j = 0; j < model.shadow_count(p); j++) list_next[p].push_back(model.shadow_gcl(p, j));
    end
    switch_pending = 1;
    kind = switch_late ? "late" : "on time";
    note($sformatf("switch expected at %0d.%09d (%s), accepted at cycle %0d",
                   longint'(switch_ns / NS_PER_SEC_W), longint'(switch_ns % NS_PER_SEC_W),
                   kind, accept_cycle));
  endfunction

  // Gate and hold of a list at a position
  function automatic void look_up(int p, bit use_next, int unsigned pos, output logic [7:0] gate,
                                  output logic hold_level);
    logic [63:0] e;
    int unsigned j;
    int unsigned n = use_next ? list_next[p].size() : list_active[p].size();
    if (n == 0) begin
      gate = model.cfg.port_cfg[p].dflt;
      hold_level = 0;
      return;
    end
    j = use_next ? next_cached[p] : entry_cached[p];
    if (j >= n) j = 0;
    e = use_next ? list_next[p][j] : list_active[p][j];
    if (e[22:0] > pos) j = 0;
    forever begin
      logic [63:0] following;
      if (j + 1 >= n) break;
      following = use_next ? list_next[p][j+1] : list_active[p][j+1];
      if (following[22:0] > pos) break;
      j++;
    end
    if (use_next) next_cached[p] = j;
    else entry_cached[p] = j;
    e = use_next ? list_next[p][j] : list_active[p][j];
    gate = e[63:56];
    hold_level = e[24] || (e[25] && pos >= e[54:32]);
  endfunction

  // Hold asked by the next list, set from the first position at or after the decision
  // threshold at which the list asks for hold
  function automatic logic next_lead_hold(int p, int unsigned pos);
    longint threshold = longint'(CYCLE_NS) - switch_margin_ns;
    int n = list_next[p].size();
    for (int i = 0; i < n; i++) begin
      logic [63:0] e = list_next[p][i];
      longint start = longint'(e[22:0]);
      longint stop = (i == n - 1) ? longint'(CYCLE_NS) : longint'(list_next[p][i+1][22:0]);
      longint from = start;
      if (stop <= threshold || !(e[24] || e[25])) continue;
      if (!e[24] && longint'(e[54:32]) > start) from = longint'(e[54:32]);
      if (from >= stop) continue;
      if (from < threshold) from = threshold;
      return longint'(pos) >= from;
    end
    return 0;
  endfunction

  // Time the block believes for output cycle k, in 2^-24 ns
  function automatic logic [127:0] believed(longint k);
    if (u_ptp.valid_at(k) || last_valid_cycle < 0) return ns_at(k) << 24;
    return (ns_at(last_valid_cycle) << 24)
        + 128'(k - last_valid_cycle) * 128'(model.cfg.nominal_inc);
  endfunction

  // Look ahead for a resynchronization cause reaching the input
  function automatic void watch_input(longint k);
    longint c = k + TIME_LEAD;
    logic [127:0] a;
    logic [127:0] b;
    longint increment;
    if (!u_ptp.valid_at(c)) return;
    if (!u_ptp.valid_at(c - 1)) begin
      resync_window(k, c + RESYNC_CYCLES + RESYNC_SLACK, "valid rise");
      return;
    end
    a = ns_at(c - 1);
    b = ns_at(c);
    increment = b >= a ? longint'(b - a) : -longint'(a - b);
    if (increment < longint'(model.cfg.inc_min) || increment > longint'(model.cfg.inc_max))
      resync_window(k, c + RESYNC_CYCLES + RESYNC_SLACK, $sformatf("step of %0d ns", increment));
  endfunction

  // Check every output cycle
  always @(posedge clk) begin
    automatic longint k = u_ptp.cycle;
    if (!rst_n) begin
      expected_ready = 0;
    end else if (monitor_on) begin
      logic [127:0] next_time;
      logic [127:0] this_time;
      logic [127:0] q_abs;
      logic [127:0] k_abs;
      int unsigned pos;
      int win;
      bit safe;
      bit decided;
      bit use_next;
      logic [7:0] next_gate;
      logic next_level;

      watch_input(k);
      if (u_ptp.valid_at(k)) begin
        last_valid_cycle = k;
        time_seen = 1;
      end
      safe = time_seen && !u_ptp.valid_at(k) && (k - last_valid_cycle) > longint'(model.cfg.holdover);
      if (safe && !in_safe) note("safe state expected");
      if (!safe && in_safe) note("safe state left");
      in_safe = safe;

      this_time = believed(k);
      next_time = believed(k + 1);
      q_abs = ((next_time + 128'((1 << 24) - 1)) >> 24) - 1;
      k_abs = this_time >> 24;
      pos = position_of(q_abs);

      if (switch_pending && time_seen && q_abs >= switch_ns && !safe) begin
        for (int p = 0; p < PORTS; p++) begin
          list_active[p] = list_next[p];
          entry_cached[p] = 0;
        end
        switch_pending = 0;
        schedule_active = 1;
        switch_cycle = k;
        cfg_before_switch = model.active_cfg;
        newest_new_accept = -1;
        judged_old = 0;
        judged_new = 0;
        judged_either = 0;
        swaps_seen++;
        model.swap();
      end
      decided = switch_pending && k_abs + 128'(switch_margin_ns) >= switch_ns;
      use_next = 0;

      for (int p = 0; p < PORTS; p++) begin
        logic [7:0] gate;
        logic level;
        if (safe) begin
          gate = model.cfg.port_cfg[p].safe;
          level = 0;
        end else if (!schedule_active || !time_seen) begin
          gate = model.cfg.port_cfg[p].dflt;
          level = 0;
        end else begin
          look_up(p, use_next, pos, gate, level);
        end
        // Before the switch, hold covers the new list's lead, and the whole new list where a
        // test asks for it
        if (decided && !safe) begin
          level = level | next_lead_hold(p, pos);
          if (hold_whole_next) begin
            look_up(p, 1, pos, next_gate, next_level);
            level = level | next_level;
          end
        end
        expected_gate_prev[p] = expected_ready ? expected_gate[p] : gate;
        expected_gate[p] = gate;
        expected_hold[p] = level;
      end
      expected_ready = 1;

      win = window_of(k);
      gate_checks++;
      for (int p = 0; p < PORTS; p++) begin
        if (gate_state[p] !== expected_gate[p] || hold[p] !== expected_hold[p]) begin
          if (win >= 0) begin
            windows[win].last_mismatch = k;
          end else if (decided && !safe && gate_state[p] === expected_gate[p] && hold[p] === 1'b1) begin
            // Early hold before a switch is allowed, so it is only counted
            hold_early_cycles[p]++;
          end else begin
            if (decided && !safe && hold[p] === 1'b0 && expected_hold[p]) hold_late_cycles[p]++;
            gate_mismatches++;
            if (printed < 12) begin
              printed++;
              fail($sformatf("port %0d cycle %0d position %0d: gate %02h hold %0d, expected %02h %0d",
                             p, k, pos, gate_state[p], hold[p], expected_gate[p], expected_hold[p]));
            end
          end
        end
      end

      // Slot and its valid flag
      if (win < 0 && time_seen) begin
        automatic int unsigned slot = position_of(k_abs) / SLOT_NS;
        if (cur_slot_valid !== !safe || (!safe && cur_slot !== SLOT_W'(slot))) begin
          slot_mismatches++;
          if (printed < 12) begin
            printed++;
            fail($sformatf("cycle %0d: o_cur_slot %0d valid %0d, expected %0d valid %0d", k,
                           cur_slot, cur_slot_valid, slot, !safe));
          end
        end
      end
    end
  end

  // Commit acceptance seen on the interrupt
  always @(posedge clk) begin
    if (rst_n && irq && !irq_seen && irq_rise_cycle < 0) irq_rise_cycle = u_ptp.cycle;
    irq_seen <= irq;
  end

  // Present the current ns field to the parsers
  always @(negedge clk) begin
    for (int p = 0; p < PORTS; p++) now_ns[p] <= 32'(ns_at(u_ptp.cycle) % NS_PER_SEC_W);
  end

  // Expected filter response
  function automatic void expect_filter(int p, flt_req_t req, bit previous, output bit pass,
                                        output int reason, output int n_out, output int h_out);
    logic [63:0] word;
    cfg_t c = previous ? cfg_before_switch : model.active_cfg;
    longint a;
    longint h;
    longint q;
    longint v;
    longint period;
    longint n;
    int i = req.handle;
    logic [7:0] scheduled = '0;
    pass = 0;
    n_out = -1;
    h_out = -1;
    // Classes gated by the active schedule, none before the first switch
    if (model.active_valid) begin
      for (int e = 0; e < PORTS; e++) scheduled |= model.active_cfg.port_cfg[e].sched;
    end
    if (!req.match) begin
      reason = scheduled[req.cls] ? R_UNMATCHED : R_PASS;
      pass = reason == R_PASS;
      return;
    end
    word = previous ? model.ft_shadow[i] : model.ft_active[i];
    if (!word[0]) begin
      reason = R_INACTIVE;
      return;
    end
    if (blocked[i]) begin
      reason = R_BLOCKED;
      return;
    end
    if (word[3:1] != 3'(p)) begin
      reason = R_WRONG_PORT;
      return;
    end
    if (req.len > word[25:15]) begin
      reason = R_TOO_LONG;
      return;
    end
    a = longint'((longint'(req.ts_ns) - longint'(model.cfg.base_ns) + 2 * longint'(NS_PER_SEC))
                 % longint'(NS_PER_SEC));
    h = a / CYCLE_NS;
    q = a % CYCLE_NS;
    v = q + longint'(c.arrival_early) - longint'(word[48:26]);
    if (v < 0) begin
      v += CYCLE_NS;
      h = (h + HYPER_PER_SEC - 1) % HYPER_PER_SEC;
    end else if (v >= CYCLE_NS) begin
      v -= CYCLE_NS;
      h = (h + 1) % HYPER_PER_SEC;
    end
    period = 500_000 * (longint'(1) << word[51:49]);
    n = v / period;
    n_out = int'(n);
    h_out = int'(h);
    if (v - n * period > longint'(c.arrival_early + c.arrival_late)) begin
      reason = R_GATE_CLOSED;
      return;
    end
    if (passed_once[i] && passed_h[i] == h && passed_n[i] == n) begin
      reason = R_DUPLICATE;
      return;
    end
    reason = R_PASS;
    pass = 1;
  endfunction

  // Update counters and blocks after a response
  function automatic void account(int p, flt_req_t req, int reason, int n, int h);
    int i = req.handle;
    reason_seen[reason]++;
    if (!req.match) begin
      if (reason == R_UNMATCHED) unmatched_drops[p]++;
      return;
    end
    if (reason == R_PASS) begin
      counters[i][0]++;
      passed_once[i] = 1;
      passed_h[i] = h;
      passed_n[i] = n;
    end else begin
      counters[i][reason-1]++;
    end
    if (reason == R_BLOCKED || reason == R_TOO_LONG || reason == R_GATE_CLOSED
        || reason == R_DUPLICATE) begin
      violations[i]++;
      if (model.cfg.block_threshold != 0 && violations[i] >= model.cfg.block_threshold && !blocked[i])
        blocked[i] = 1;
    end
  endfunction

  // How a response differs from one schedule, empty when it matches
  function automatic string response_diff(flt_req_t req, flt_rsp_t rsp, bit previous, bit pass,
                                          int reason, int n);
    logic [63:0] word = previous ? model.ft_shadow[req.handle] : model.ft_active[req.handle];
    if (rsp.pass !== pass || rsp.reason !== 3'(reason))
      return $sformatf("pass %0d reason %0d, expected %0d %0d", rsp.pass, rsp.reason, pass, reason);
    if (!pass) return "";
    if (!req.match)
      return rsp.egress !== 8'h00 ? $sformatf("unmatched pass with egress %02h", rsp.egress) : "";
    if (rsp.egress !== word[11:4] || rsp.cls !== word[14:12])
      return $sformatf("egress %02h class %0d, expected %02h %0d", rsp.egress, rsp.cls, word[11:4],
                       word[14:12]);
    for (int e = 0; e < PORTS; e++) begin
      int unsigned slot;
      if (!word[4+e]) continue;
      slot = previous ? model.rec_shadow[e][16*req.handle+n] : model.rec_active[e][16*req.handle+n];
      if (rsp.elig[e] !== SLOT_W'(slot))
        return $sformatf("instance_index %0d port %0d slot %0d, expected %0d", n, e, rsp.elig[e],
                         slot);
    end
    return "";
  endfunction

  // Check and route one response of port p
  function automatic void take_response(int p, flt_req_t req, longint accepted_at, flt_rsp_t rsp);
    bit pass;
    int reason;
    int n;
    int h;
    bit pass_old;
    int reason_old;
    int n_old;
    int h_old;
    string diff;
    string diff_old;
    int schedule;
    responses++;
    if (response_latency < 0) response_latency = u_ptp.cycle - accepted_at;
    else if (u_ptp.cycle - accepted_at != response_latency && response_errors < 10) begin
      response_errors++;
      fail($sformatf("port %0d response latency %0d, first was %0d", p, u_ptp.cycle - accepted_at,
                     response_latency));
    end
    expect_filter(p, req, 0, pass, reason, n, h);
    diff = response_diff(req, rsp, 0, pass, reason, n);
    schedule = 1;

    // A request in flight at the switch takes either schedule, but all of it from one
    if (schedule_active && accepted_at < switch_cycle && u_ptp.cycle >= switch_cycle) begin
      expect_filter(p, req, 1, pass_old, reason_old, n_old, h_old);
      diff_old = response_diff(req, rsp, 1, pass_old, reason_old, n_old);
      if (diff == "" && diff_old == "") begin
        schedule = 2;
        judged_either++;
      end else if (diff_old == "") begin
        schedule = 0;
        judged_old++;
        pass = pass_old;
        reason = reason_old;
        n = n_old;
        h = h_old;
        diff = "";
        if (newest_new_accept >= 0) begin
          order_errors++;
          fail($sformatf("port %0d handle %0d accepted at %0d matches only the old schedule, after a request accepted at %0d matched only the new one",
                         p, req.handle, accepted_at, newest_new_accept));
        end
      end else if (diff == "") begin
        judged_new++;
        newest_new_accept = accepted_at;
      end else begin
        diff = $sformatf("%s under the new schedule, %s under the old one", diff, diff_old);
      end
    end
    if (diff != "") begin
      response_errors++;
      if (response_errors < 10)
        fail($sformatf("port %0d handle %0d ts %0d accepted at %0d: %s", p, req.handle, req.ts_ns,
                       accepted_at, diff));
    end
    if (log_responses) begin
      judgment_t j;
      j.port = p;
      j.handle = req.handle;
      j.accepted_at = accepted_at;
      j.cycle = u_ptp.cycle;
      j.bank = diff != "" ? -1 : schedule == 0 ? swaps_seen - 1 : swaps_seen;
      j.either = schedule == 2;
      j.pass = rsp.pass;
      j.n = n;
      j.egress = rsp.egress;
      j.diff = diff;
      judgments.push_back(j);
    end
    account(p, req, reason, n, h);
    if (route_frames && pass && req.match) schedule_frame(req, rsp, n);
  endfunction

  // Hand a passed frame to every egress queue manager
  function automatic void schedule_frame(flt_req_t req, flt_rsp_t rsp, int n);
    for (int e = 0; e < PORTS; e++) begin
      if (!rsp.egress[e]) continue;
      case (e)
        0: g_port[0].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[0]);
        1: g_port[1].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[1]);
        2: g_port[2].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[2]);
        3: g_port[3].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[3]);
        4: g_port[4].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[4]);
        5: g_port[5].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[5]);
        6: g_port[6].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[6]);
        default: g_port[7].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[7]);
      endcase
    end
  endfunction

  initial response_latency = -1;

  for (genvar p = 0; p < PORTS; p++) begin : g_response
    always @(posedge clk) begin
      if (rst_n && flt_rsp_valid[p]) begin
        if (responded[p] >= g_port[p].u_parser.accepted.size()) begin
          response_errors++;
          fail($sformatf("port %0d response without a request", p));
        end else begin
          take_response(p, g_port[p].u_parser.accepted[responded[p]].req,
                        g_port[p].u_parser.accept_cycles[responded[p]], flt_rsp[p]);
          responded[p]++;
        end
      end
    end

    // Check starts on the wire against their windows
    always @(negedge clk) begin
      if (rst_n && expected_ready) begin
        automatic logic [7:0] sched = model.active_cfg.port_cfg[p].sched;
        automatic logic [7:0] opened = expected_gate[p] & ~expected_gate_prev[p] & sched;
        automatic logic [7:0] closed = ~expected_gate[p] & expected_gate_prev[p] & sched;
        if (opened != 0 && schedule_active) begin
          window_opens++;
          if (g_port[p].u_mm.pre_on_wire) begin
            fragments_at_open++;
            if (!expect_overruns) fail($sformatf("port %0d: preemptable fragment on the wire when a window opens", p));
          end
        end
        if (closed != 0 && schedule_active && g_port[p].u_mm.express_on_wire)
          overruns_seen[p]++;
        while (mm_seen[p] < g_port[p].u_mm.starts.size()) begin
          check_start(p, g_port[p].u_mm.starts[mm_seen[p]].cycle,
                      g_port[p].u_mm.starts[mm_seen[p]].pop_index,
                      g_port[p].u_mm.starts[mm_seen[p]].bytes,
                      g_port[p].u_mm.starts[mm_seen[p]].express);
          mm_seen[p]++;
        end
      end
    end
  end

  // A scheduled frame must start in its window and end before it closes
  function automatic void check_start(int p, longint k, int pop_index, int bytes, bit express);
    int stream;
    int n;
    int slot;
    int len;
    longint start_pos;
    longint delay;
    bit scheduled;
    case (p)
      0: scheduled = g_port[0].u_qm.popped[pop_index].scheduled;
      1: scheduled = g_port[1].u_qm.popped[pop_index].scheduled;
      2: scheduled = g_port[2].u_qm.popped[pop_index].scheduled;
      3: scheduled = g_port[3].u_qm.popped[pop_index].scheduled;
      4: scheduled = g_port[4].u_qm.popped[pop_index].scheduled;
      5: scheduled = g_port[5].u_qm.popped[pop_index].scheduled;
      6: scheduled = g_port[6].u_qm.popped[pop_index].scheduled;
      default: scheduled = g_port[7].u_qm.popped[pop_index].scheduled;
    endcase
    if (!scheduled) return;
    case (p)
      0: begin stream = g_port[0].u_qm.popped[pop_index].stream; n = g_port[0].u_qm.popped[pop_index].instance_index; end
      1: begin stream = g_port[1].u_qm.popped[pop_index].stream; n = g_port[1].u_qm.popped[pop_index].instance_index; end
      2: begin stream = g_port[2].u_qm.popped[pop_index].stream; n = g_port[2].u_qm.popped[pop_index].instance_index; end
      3: begin stream = g_port[3].u_qm.popped[pop_index].stream; n = g_port[3].u_qm.popped[pop_index].instance_index; end
      4: begin stream = g_port[4].u_qm.popped[pop_index].stream; n = g_port[4].u_qm.popped[pop_index].instance_index; end
      5: begin stream = g_port[5].u_qm.popped[pop_index].stream; n = g_port[5].u_qm.popped[pop_index].instance_index; end
      6: begin stream = g_port[6].u_qm.popped[pop_index].stream; n = g_port[6].u_qm.popped[pop_index].instance_index; end
      default: begin stream = g_port[7].u_qm.popped[pop_index].stream; n = g_port[7].u_qm.popped[pop_index].instance_index; end
    endcase
    wire_checked++;
    if (!express) begin
      wire_outside++;
      fail($sformatf("port %0d stream %0d: scheduled frame sent preemptable", p, stream));
      return;
    end
    slot = int'(model.rec_active[p][16*stream+n]);
    len = int'(window_len(bytes, model.active_cfg.start_guard));
    start_pos = longint'(position_of(ns_at(k)));
    delay = (start_pos - longint'(slot) * SLOT_NS + CYCLE_NS) % CYCLE_NS;
    if (delay > worst_start_delay) worst_start_delay = delay;
    if (delay + 8 * longint'(bytes + 20) > longint'(len) * SLOT_NS) begin
      wire_outside++;
      if (!expect_overruns) fail($sformatf("port %0d stream %0d instance_index %0d: starts %0d ns into its %0d-slot window",
                     p, stream, n, delay, len));
    end
  endfunction

  // Counters of the models at the end of a run
  function automatic void final_checks();
    int unsigned discards = 0;
    int unsigned late = 0;
    int unsigned bad_pops = 0;
    int unsigned mm_errors = 0;
    discards += g_port[0].u_qm.discards + g_port[1].u_qm.discards + g_port[2].u_qm.discards
        + g_port[3].u_qm.discards + g_port[4].u_qm.discards + g_port[5].u_qm.discards
        + g_port[6].u_qm.discards + g_port[7].u_qm.discards;
    late += g_port[0].u_qm.late_frames + g_port[1].u_qm.late_frames + g_port[2].u_qm.late_frames
        + g_port[3].u_qm.late_frames + g_port[4].u_qm.late_frames + g_port[5].u_qm.late_frames
        + g_port[6].u_qm.late_frames + g_port[7].u_qm.late_frames;
    bad_pops += g_port[0].u_qm.bad_pops + g_port[1].u_qm.bad_pops + g_port[2].u_qm.bad_pops
        + g_port[3].u_qm.bad_pops + g_port[4].u_qm.bad_pops + g_port[5].u_qm.bad_pops
        + g_port[6].u_qm.bad_pops + g_port[7].u_qm.bad_pops;
    mm_errors += g_port[0].u_mm.protocol_errors + g_port[1].u_mm.protocol_errors
        + g_port[2].u_mm.protocol_errors + g_port[3].u_mm.protocol_errors
        + g_port[4].u_mm.protocol_errors + g_port[5].u_mm.protocol_errors
        + g_port[6].u_mm.protocol_errors + g_port[7].u_mm.protocol_errors;
    note($sformatf("monitors: %0d cycles checked, %0d gate and %0d slot mismatches, %0d responses",
                   gate_checks, gate_mismatches, slot_mismatches, responses));
    note($sformatf("wire: %0d scheduled starts, %0d outside, worst start %0d ns, %0d opens, %0d with a fragment",
                   wire_checked, wire_outside, worst_start_delay, window_opens, fragments_at_open));
    for (int p = 0; p < PORTS; p++)
      if (hold_early_cycles[p] != 0 || hold_late_cycles[p] != 0)
        note($sformatf("port %0d before a switch: hold early in %0d cycles, late in %0d", p,
                       hold_early_cycles[p], hold_late_cycles[p]));
    if (u_apb.timeouts != 0) fail("APB transfer timed out");
    if (bad_pops != 0) fail("pop of an empty queue or not one-hot");
    if (mm_errors != 0) fail("MAC merge protocol error");
    if (allow_discards == 0 && !expect_overruns && discards != 0) fail($sformatf("%0d scheduled frames discarded", discards));
    if (allow_discards == 0 && late != 0) fail($sformatf("%0d frames arrived after their slot", late));
  endfunction

