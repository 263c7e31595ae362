// Gate, hold, filter and wire monitors

  typedef struct {
    longint first;
    longint last;
    string  cause;
    longint last_mismatch;
    longint gates_from;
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
  longint      lead_start[PORTS];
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

  // Switches of the block itself
  longint      dut_switch_cycle;
  int unsigned dut_switches;
  int unsigned switch_cycle_errors;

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

  // Window owners of the list in force and of the one before it, by port and slot, -1 free
  typedef struct {
    bit           on;
    longint       pop_cycle;
    logic [127:0] first_ns;
    longint       length_ns;
    int           cls;
    int           stream;
    bit           flagged;
    bit           unchecked;
  } wire_frame_t;

  shortint     slot_owner[2][PORTS][SLOTS];
  int          owner_bank;
  longint      owner_switch_cycle;
  logic [127:0] owner_switch_ns;
  wire_frame_t wire_frame[PORTS];
  int unsigned window_frames;
  int unsigned window_faults;
  int unsigned window_unchecked;

  // Counters of the port models, by port
  int unsigned model_discards[PORTS];
  int unsigned model_late[PORTS];
  int unsigned model_bad_pops[PORTS];
  int unsigned model_pops[PORTS];
  int unsigned model_mm_errors[PORTS];
  int unsigned model_preemptions[PORTS];

  // Filter expectation state
  int unsigned violations[STREAMS];
  bit          blocked[STREAMS];
  bit          passed_once[STREAMS];
  int unsigned passed_h[STREAMS];
  int unsigned passed_n[STREAMS];
  int unsigned counters[STREAMS][8];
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

  // Output cycles from which the pending and the last switch were decided
  longint      decided_from;
  longint      decided_from_last;

  // Outputs kept through a resynchronization. An event is an output change or an express pop
  // decided in a cycle of the kept stretch, and is allowed only in the two cycles before its end.
  typedef struct {
    longint first;
    longint limit;
    string  cause;
    bit     tentative;
  } kept_start_t;

  typedef struct {
    longint cycle;
    bit     allowed_late;
    string  text;
  } kept_event_t;

  kept_start_t kept_starts[$];
  kept_event_t kept_events[$];
  bit          kept_on;
  bit          kept_tentative;
  longint      kept_from;
  longint      kept_limit;
  string       kept_cause;
  int          kept_window;
  logic [7:0]  kept_gate[PORTS];
  logic        kept_level[PORTS];
  logic [7:0]  settled_gate[PORTS];
  logic        settled_level[PORTS];
  longint      kept_end_last;
  int unsigned kept_ends;
  longint      kept_cycles;
  int unsigned kept_faults;
  int unsigned kept_stretch_faults;
  int unsigned kept_printed;
  int unsigned kept_express_pops;
  logic        slot_valid_prev;
  longint      base_write_setup;

  function automatic void monitor_reset();
    schedule_active = 0;
    switch_pending = 0;
    switch_late = 0;
    time_seen = 0;
    last_valid_cycle = -1;
    expected_ready = 0;
    dut_switch_cycle = -1;
    dut_switches = 0;
    switch_cycle_errors = 0;
    in_safe = 0;
    for (int p = 0; p < PORTS; p++) begin
      list_active[p].delete();
      list_next[p].delete();
      lead_start[p] = -1;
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
    decided_from = -1;
    decided_from_last = -1;
    kept_starts.delete();
    kept_events.delete();
    kept_on = 0;
    kept_tentative = 0;
    kept_end_last = -1;
    slot_valid_prev = 1'b1;
    base_write_setup = -1;
    for (int i = 0; i < STREAMS; i++) begin
      violations[i] = 0;
      blocked[i] = 0;
      passed_once[i] = 0;
      for (int r = 0; r < 8; r++) counters[i][r] = 0;
    end
    foreach (unmatched_drops[p]) unmatched_drops[p] = 0;
    for (int p = 0; p < PORTS; p++) begin
      responded[p] = 0;
      mm_seen[p] = 0;
      wire_frame[p].on = 0;
    end
    clear_owners(0);
    clear_owners(1);
    owner_bank = 0;
    owner_switch_cycle = -1;
  endfunction

  function automatic void clear_owners(int bank);
    for (int p = 0; p < PORTS; p++)
      for (int s = 0; s < SLOTS; s++) slot_owner[bank][p][s] = -1;
  endfunction

  // Take the window owners of the active bank of the model after a switch in cycle k
  function automatic void take_owners(longint k);
    int bank = 1 - owner_bank;
    clear_owners(bank);
    for (int i = 0; i < STREAMS; i++) begin
      logic [63:0] word = model.ft_active[i];
      int unsigned count;
      int unsigned len;
      if (!word[0]) continue;
      count = 16 >> word[51:49];
      len = window_len(int'(word[25:15]), model.active_cfg.start_guard);
      for (int p = 0; p < PORTS; p++) begin
        if (!word[4+p]) continue;
        for (int n = 0; n < count; n++) begin
          int unsigned first = model.rec_active[p][16*i+n];
          for (int s = 0; s < len; s++) slot_owner[bank][p][(first + s) % SLOTS] = shortint'(i);
        end
      end
    end
    owner_bank = bank;
    owner_switch_cycle = k;
    owner_switch_ns = switch_ns;
  endfunction

  // Allow any gate state while the block resynchronizes
  function automatic void resync_window(longint first, longint last, string cause);
    window_t w;
    w.first = first;
    w.last = last;
    w.cause = cause;
    w.last_mismatch = -1;
    w.gates_from = first;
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

  // Place the pending switch on the time source as scheduled now. The block needs 528 cycles
  // after acceptance before it can decide, so a test that steps the time soon after a commit
  // places the switch again once its steps are scheduled.
  function automatic void place_switch(logic [127:0] first_boundary);
    logic [127:0] accept_ns = ns_at(accept_cycle + 528);
    switch_ns = first_boundary;
    while (switch_ns < accept_ns + 128'(switch_margin_ns)) switch_ns += 128'(CYCLE_NS);
    switch_late = switch_ns != first_boundary;
  endfunction

  // Take the shadow lists and the boundary of an accepted commit
  function automatic void expect_switch(logic [127:0] change_ns);
    logic [127:0] first_boundary;
    string kind;
    int unsigned pos = position_of(change_ns);
    first_boundary = pos == 0 ? change_ns : change_ns + 128'(CYCLE_NS - pos);
    switch_margin_ns = longint'(model.lcfg.switch_margin);
    place_switch(first_boundary);
    for (int p = 0; p < PORTS; p++) begin
      list_next[p].delete();
      next_cached[p] = 0;
      for (int j = 0; j < model.shadow_count(p); j++) list_next[p].push_back(model.shadow_gcl(p, j));
      lead_start[p] = model.shadow_lead(p, switch_margin_ns);
    end
    switch_pending = 1;
    decided_from = -1;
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

  // Hold lead of the next list, from the start taken by the reference model
  function automatic logic next_lead_hold(int p, int unsigned pos);
    return lead_start[p] >= 0 && longint'(pos) >= lead_start[p];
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
      windows[$].gates_from = c - 1;
      keep_outputs(c - 1, k + TIME_LEAD + 2 * RESYNC_CYCLES + RESYNC_SLACK, "valid rise", 0);
      return;
    end
    a = ns_at(c - 1);
    b = ns_at(c);
    increment = b >= a ? longint'(b - a) : -longint'(a - b);
    if (increment < longint'(model.cfg.inc_min) || increment > longint'(model.cfg.inc_max)) begin
      resync_window(k, c + RESYNC_CYCLES + RESYNC_SLACK, $sformatf("step of %0d ns", increment));
      windows[$].gates_from = c - 1;
      keep_outputs(c - 1, k + TIME_LEAD + 2 * RESYNC_CYCLES + RESYNC_SLACK,
                   $sformatf("step of %0d ns", increment), 0);
    end
  endfunction

  // Keep the outputs from output cycle first until the resynchronization ends, which must
  // happen by cycle limit
  function automatic void keep_outputs(longint first, longint limit, string cause, bit tentative);
    kept_start_t s;
    s.first = first;
    s.limit = limit;
    s.cause = cause;
    s.tentative = tentative;
    kept_starts.push_back(s);
  endfunction

  // A window excuses mismatches only until a resynchronization that ended inside it. The
  // slot may turn invalid from the cycle in which the cause reaches the input, but the gates
  // and hold run on exact time up to the last output cycle ahead of it.
  function automatic bit excused(int win, longint k, bit gates);
    if (win < 0) return 0;
    if (gates && k < windows[win].gates_from) return 0;
    return !(kept_end_last >= windows[win].first && k >= kept_end_last);
  endfunction

  // Take a kept stretch that starts in cycle k
  function automatic void start_kept(longint k);
    for (int i = 0; i < kept_starts.size(); i++) begin
      if (kept_starts[i].first > k) continue;
      if (!kept_on) begin
        kept_on = 1;
        kept_from = k;
        kept_limit = kept_starts[i].limit;
        kept_cause = kept_starts[i].cause;
        kept_tentative = kept_starts[i].tentative;
        kept_stretch_faults = 0;
        kept_events.delete();
        for (int p = 0; p < PORTS; p++) begin
          kept_gate[p] = settled_gate[p];
          kept_level[p] = settled_level[p];
        end
      end else begin
        if (kept_starts[i].limit > kept_limit) kept_limit = kept_starts[i].limit;
        kept_tentative = kept_tentative && kept_starts[i].tentative;
      end
      kept_starts.delete(i);
      i--;
    end
  endfunction

  // Fail the events of cycles up to last, the first of each stretch in full
  function automatic void judge_kept(longint last, bit late);
    while (kept_events.size() > 0 && (late || kept_events[0].cycle <= last)) begin
      kept_event_t e = kept_events.pop_front();
      if (late && e.cycle > last && e.allowed_late) continue;
      kept_faults++;
      kept_stretch_faults++;
      if (kept_stretch_faults == 1 && kept_printed < 24) begin
        kept_printed++;
        fail($sformatf("%s in the resynchronization after the %s kept from cycle %0d", e.text,
                       kept_cause, kept_from));
      end
    end
  endfunction

  // End the kept stretch in cycle k
  function automatic void end_kept(longint k, bit seen);
    judge_kept(k - 3, 1);
    kept_on = 0;
    kept_end_last = k;
    if (seen) kept_ends++;
    note($sformatf("resynchronization after the %s: outputs kept from cycle %0d, ended in cycle %0d, %0d events against the rule",
                   kept_cause, kept_from, k, kept_stretch_faults));
  endfunction

  // Watch BASE_NS writes on the bus. A write that is refused starts no resynchronization, and
  // the cycles kept for it are checked against the schedule instead.
  function automatic void watch_base_write(longint k);
    if (psel && !penable && pwrite && paddr == A_BASE_NS) begin
      base_write_setup = k;
      kept_window = windows.size();
      resync_window(k + 1, k + 1 + TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK, "BASE_NS write");
      keep_outputs(k + 1, k + 1 + TIME_LEAD + 2 * RESYNC_CYCLES + RESYNC_SLACK, "BASE_NS write", 1);
    end
    if (psel && penable && pready && pwrite && paddr == A_BASE_NS) begin
      if (pslverr !== 1'b1) begin
        kept_tentative = 0;
        foreach (kept_starts[i]) kept_starts[i].tentative = 0;
      end else begin
        windows[kept_window].last = windows[kept_window].first - 1;
        foreach (kept_starts[i])
          if (kept_starts[i].tentative) begin
            kept_starts.delete(i);
            break;
          end
        if (kept_on && kept_tentative) begin
          kept_on = 0;
          foreach (kept_events[i])
            if (!kept_events[i].allowed_late) begin
              kept_faults++;
              fail($sformatf("%s after a refused BASE_NS write", kept_events[i].text));
            end
          kept_events.delete();
        end
      end
    end
  endfunction

  // The block switches in the output cycle that holds the boundary in PTP time, and in no
  // other. A netlist has no internal switch signal, so the check needs the RTL.
  function automatic void check_switch_cycle(longint k, bit expected);
`ifndef GATE_NETLIST
    logic seen = u_dut.swap;
    if (seen === 1'b1) begin
      dut_switch_cycle = k;
      dut_switches++;
    end
    if (seen !== expected) begin
      switch_cycle_errors++;
      if (switch_cycle_errors <= 4)
        fail($sformatf("cycle %0d (%0d.%09d): block switch %0b, the boundary rule gives %0b", k,
                       longint'(ns_at(k) / NS_PER_SEC_W), longint'(ns_at(k) % NS_PER_SEC_W), seen,
                       expected));
    end
`endif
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
      bit switched_now;
      logic [7:0] next_gate;
      logic next_level;

      watch_input(k);
      watch_base_write(k);
      start_kept(k);

      // End the kept stretch where the slot turns valid again
      if (kept_on && k > kept_from && cur_slot_valid === 1'b1 && slot_valid_prev === 1'b0) begin
        end_kept(k, 1);
      end else if (kept_on && k > kept_limit) begin
        kept_faults++;
        fail($sformatf("no end of the resynchronization after the %s kept from cycle %0d by cycle %0d",
                       kept_cause, kept_from, k));
        end_kept(k, 0);
      end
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

      switched_now = 0;
      if (switch_pending && time_seen && q_abs >= switch_ns && !safe) begin
        // A switch inside a resynchronization may restart its lookup
        win = window_of(k);
        if (win >= 0 && windows[win].last < k + RESYNC_CYCLES + RESYNC_SLACK)
          windows[win].last = k + RESYNC_CYCLES + RESYNC_SLACK;
        switched_now = 1;
        for (int p = 0; p < PORTS; p++) begin
          list_active[p] = list_next[p];
          entry_cached[p] = 0;
        end
        switch_pending = 0;
        schedule_active = 1;
        switch_cycle = k;
        decided_from_last = decided_from;
        decided_from = -1;
        cfg_before_switch = model.active_cfg;
        newest_new_accept = -1;
        judged_old = 0;
        judged_new = 0;
        judged_either = 0;
        swaps_seen++;
        model.swap();
        take_owners(k);
      end
      check_switch_cycle(k, switched_now);
      decided = switch_pending && k_abs + 128'(switch_margin_ns) >= switch_ns;
      if (decided && decided_from < 0) decided_from = k;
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
        automatic bit exact = gate_state[p] === expected_gate[p] && hold[p] === expected_hold[p];
        automatic bit early = !exact && decided && !safe && gate_state[p] === expected_gate[p]
            && hold[p] === 1'b1;
        settled_gate[p] = expected_gate[p];
        settled_level[p] = expected_hold[p];
        if (kept_on) begin
          // Outputs keep the state of the cycle before the stretch
          if (gate_state[p] !== kept_gate[p] || hold[p] !== kept_level[p]) begin
            kept_event_t e;
            e.cycle = k;
            e.allowed_late = exact || early;
            e.text = $sformatf("port %0d cycle %0d: gate %02h hold %0d, kept %02h %0d", p, k,
                               gate_state[p], hold[p], kept_gate[p], kept_level[p]);
            kept_events.push_back(e);
          end
          if (!exact && win >= 0) windows[win].last_mismatch = k;
          settled_gate[p] = kept_gate[p];
          settled_level[p] = kept_level[p];
        end else if (!exact) begin
          if (excused(win, k, 1)) begin
            windows[win].last_mismatch = k;
            settled_gate[p] = gate_state[p];
            settled_level[p] = hold[p];
          end else if (early) begin
            // Early hold before a switch is allowed, so it is only counted
            hold_early_cycles[p]++;
            settled_level[p] = 1'b1;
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

        // Both times until close read zero, so no express frame is chosen
        if (kept_on && k > kept_from && q_pop[p] != 8'h00 && tx_express[p] === 1'b1) begin
          kept_event_t e;
          e.cycle = k - 1;
          e.allowed_late = 1;
          e.text = $sformatf("port %0d: express pop of class mask %02h in cycle %0d", p, q_pop[p], k);
          kept_events.push_back(e);
          kept_express_pops++;
        end
      end
      if (kept_on) begin
        kept_cycles++;
        if (!kept_tentative) judge_kept(k - 2, 0);
      end
      slot_valid_prev = cur_slot_valid;

      // Slot and its valid flag
      if (!kept_on && !excused(win, k, 0) && time_seen) begin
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
    if (reason == R_PASS || reason == R_SWITCHED) begin
      counters[i][reason == R_PASS ? 0 : 7]++;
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
    if (rsp.pass !== pass || rsp.reason !== 4'(reason))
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

  // Instance, hypercycle and gate of a frame under one filter entry. Shift is -1 or 1 where
  // the instance lies in the hypercycle before or after the one of the frame.
  function automatic void instance_of(flt_req_t req, logic [63:0] word, cfg_t c, output longint n,
                                      output longint h, output int shift, output bit open);
    longint a = (longint'(req.ts_ns) - longint'(model.cfg.base_ns) + 2 * longint'(NS_PER_SEC))
        % longint'(NS_PER_SEC);
    longint v = a % CYCLE_NS + longint'(c.arrival_early) - longint'(word[48:26]);
    longint period = 500_000 * (longint'(1) << word[51:49]);
    h = a / CYCLE_NS;
    shift = 0;
    if (v < 0) begin
      v += CYCLE_NS;
      h = (h + HYPER_PER_SEC - 1) % HYPER_PER_SEC;
      shift = -1;
    end else if (v >= CYCLE_NS) begin
      v -= CYCLE_NS;
      h = (h + 1) % HYPER_PER_SEC;
      shift = 1;
    end
    n = v / period;
    open = v - n * period <= longint'(c.arrival_early + c.arrival_late);
  endfunction

  // A window starts at or after the boundary that ends the hypercycle of the frame
  function automatic bit window_after(logic [63:0] word, int unsigned slot, longint n, int shift);
    longint release_ns = longint'(word[48:26]) + n * 500_000 * (longint'(1) << word[51:49]);
    if (shift != 0) return shift > 0;
    return longint'(slot) * SLOT_NS < release_ns;
  endfunction

  function automatic int unsigned record_of(bit shadow, int e, int i, longint n);
    return shadow ? model.rec_shadow[e][16*i+int'(n)] : model.rec_active[e][16*i+int'(n)];
  endfunction

  // A frame passed by the old schedule from the decision on, with any window at or after the
  // boundary, is answered from the new schedule or dropped as switched. The old schedule is the
  // shadow one when previous is set.
  function automatic void across_boundary(int p, flt_req_t req, bit previous, inout bit pass,
                                          inout int reason, output bit use_new,
                                          output int n_new);
    int i = req.handle;
    logic [63:0] old_word = previous ? model.ft_shadow[i] : model.ft_active[i];
    logic [63:0] new_word = previous ? model.ft_active[i] : model.ft_shadow[i];
    cfg_t old_cfg = previous ? cfg_before_switch : model.active_cfg;
    cfg_t new_cfg = previous ? model.active_cfg : model.pending_cfg;
    longint n;
    longint h;
    int shift;
    bit open;
    bit later = 0;
    bit fits;
    use_new = 0;
    n_new = -1;
    if (!pass || !req.match) return;
    instance_of(req, old_word, old_cfg, n, h, shift, open);
    for (int e = 0; e < PORTS; e++)
      if (old_word[4+e]) later |= window_after(old_word, record_of(previous, e, i, n), n, shift);
    if (!later) return;
    instance_of(req, new_word, new_cfg, n, h, shift, open);
    fits = new_word[0] && new_word[3:1] == 3'(p) && req.len <= new_word[25:15] && open;
    for (int e = 0; e < PORTS; e++)
      if (fits && new_word[4+e])
        fits = window_after(new_word, record_of(!previous, e, i, n), n, shift);
    if (fits) begin
      use_new = 1;
      n_new = int'(n);
    end else begin
      pass = 0;
      reason = R_SWITCHED;
    end
  endfunction

  // Whether a request accepted in cycle a falls in the decided stretch of a switch: 0 no, 1 yes,
  // 2 either, within a cycle of the decision
  function automatic int decided_class(longint a);
    longint from = switch_pending ? decided_from : decided_from_last;
    if (from < 0) return 0;
    if (!switch_pending && a >= switch_cycle) return 0;
    if (a + 1 < from - 1) return 0;
    if (a + 1 <= from + 1) return 2;
    return 1;
  endfunction

  // Expected answer of one schedule, and its difference from the response. The rule of the
  // decided stretch applies in class 1 and may apply in class 2.
  function automatic void expect_one(int p, flt_req_t req, flt_rsp_t rsp, bit previous, int dec,
                                     output bit pass, output int reason, output int n,
                                     output int h, output int slot_n, output string diff);
    bit rule_pass;
    int rule_reason;
    bit use_new;
    int n_new;
    string rule_diff;
    expect_filter(p, req, previous, pass, reason, n, h);
    diff = response_diff(req, rsp, previous, pass, reason, n);
    slot_n = n;
    if (dec == 0) return;
    rule_pass = pass;
    rule_reason = reason;
    across_boundary(p, req, previous, rule_pass, rule_reason, use_new, n_new);
    rule_diff = response_diff(req, rsp, use_new ? !previous : previous, rule_pass, rule_reason,
                              use_new ? n_new : n);
    if (dec == 1 || rule_diff == "") begin
      pass = rule_pass;
      reason = rule_reason;
      diff = rule_diff;
      if (use_new) slot_n = n_new;
    end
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
    bit in_flight;
    int dec;
    int slot_n;
    int slot_old;
    responses++;
    if (response_latency < 0) response_latency = u_ptp.cycle - accepted_at;
    else if (u_ptp.cycle - accepted_at != response_latency && response_errors < 10) begin
      response_errors++;
      fail($sformatf("port %0d response latency %0d, first was %0d", p, u_ptp.cycle - accepted_at,
                     response_latency));
    end
    in_flight = schedule_active && accepted_at < switch_cycle && u_ptp.cycle >= switch_cycle;
    dec = decided_class(accepted_at);
    expect_one(p, req, rsp, 0, in_flight ? 0 : dec, pass, reason, n, h, slot_n, diff);
    schedule = 1;

    // A request in flight at the switch takes either schedule, but all of it from one
    if (in_flight) begin
      expect_one(p, req, rsp, 1, dec, pass_old, reason_old, n_old, h_old, slot_old, diff_old);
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
        slot_n = slot_old;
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
    if (route_frames && pass && req.match) schedule_frame(req, rsp, slot_n);
  endfunction

  // Hand a passed frame to every egress queue manager
  function automatic void schedule_frame(flt_req_t req, flt_rsp_t rsp, int n);
    for (int e = 0; e < PORTS; e++) begin
      if (!rsp.egress[e]) continue;
      case (e)
        0: g_port[0].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[0]);
        1: g_port[1].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[1]);
        2: g_port[PORT_ARM[2]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[2]);
        3: g_port[PORT_ARM[3]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[3]);
        4: g_port[PORT_ARM[4]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[4]);
        5: g_port[PORT_ARM[5]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[5]);
        6: g_port[PORT_ARM[6]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[6]);
        default: g_port[PORT_ARM[7]].u_qm.schedule(rsp.cls, req.len, req.handle, n, rsp.elig[7]);
      endcase
    end
  endfunction

  initial response_latency = -1;

  for (genvar p = 0; p < PORTS; p++) begin : g_response
    assign model_discards[p] = g_port[p].u_qm.discards;
    assign model_late[p] = g_port[p].u_qm.late_frames;
    assign model_bad_pops[p] = g_port[p].u_qm.bad_pops;
    assign model_pops[p] = g_port[p].u_qm.pops;
    assign model_mm_errors[p] = g_port[p].u_mm.protocol_errors;
    assign model_preemptions[p] = g_port[p].u_mm.preemptions;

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
          automatic int pop = g_port[p].u_mm.starts[mm_seen[p]].pop_index;
          automatic longint start_cycle = g_port[p].u_mm.starts[mm_seen[p]].cycle;
          check_start(p, start_cycle, pop, g_port[p].u_mm.starts[mm_seen[p]].bytes,
                      g_port[p].u_mm.starts[mm_seen[p]].express);

          // Follow every new express frame through the windows. Starts left from before a
          // reset are not followed.
          if (g_port[p].u_mm.starts[mm_seen[p]].express && start_cycle + 2 >= u_ptp.cycle) begin
            if (wire_frame[p].on) finish_frame(p);
            wire_frame[p].on = 1;
            wire_frame[p].pop_cycle = start_cycle;
            wire_frame[p].first_ns = believed(start_cycle + 1) >> 24;
            wire_frame[p].length_ns = 8 * longint'(g_port[p].u_mm.starts[mm_seen[p]].bytes + 20);
            wire_frame[p].cls = g_port[p].u_qm.popped[pop].cls;
            wire_frame[p].stream = g_port[p].u_qm.popped[pop].scheduled
                ? g_port[p].u_qm.popped[pop].stream : -1;
            wire_frame[p].flagged = 0;
            wire_frame[p].unchecked = 0;
          end
          mm_seen[p]++;
        end
        if (wire_frame[p].on) check_wire_cycle(p, u_ptp.cycle);
      end
    end
  end

  function automatic void finish_frame(int p);
    wire_frame[p].on = 0;
    window_frames++;
    if (wire_frame[p].unchecked) window_unchecked++;
  endfunction

  // A stream frame must lie in a window of its own stream in the list in force, and a frame of
  // no stream in no window. The frame's first bit goes out at the start of the cycle after its
  // pop, and the block reckons in whole ns, so output cycle k covers its whole ns from t(k) to
  // t(k+1). A frame that meets a resynchronization is not followed further, because a time
  // step moves the schedule under it.
  function automatic void check_wire_cycle(int p, longint k);
    logic [127:0] from_ns;
    logic [127:0] to_ns;
    logic [127:0] end_ns;
    if (k <= wire_frame[p].pop_cycle) return;
    from_ns = believed(k) >> 24;
    if (from_ns < wire_frame[p].first_ns) from_ns = wire_frame[p].first_ns;
    to_ns = believed(k + 1) >> 24;
    end_ns = wire_frame[p].first_ns + 128'(wire_frame[p].length_ns);
    if (window_of(k) >= 0 || in_safe || to_ns < from_ns || to_ns > from_ns + 128'd4)
      wire_frame[p].unchecked = 1;
    if (!wire_frame[p].unchecked && !wire_frame[p].flagged) begin
      for (logic [127:0] z = from_ns; z < to_ns && z < end_ns; z++) begin
        int bank = (k == owner_switch_cycle && z < owner_switch_ns) ? 1 - owner_bank : owner_bank;
        int unsigned pos = position_of(z);
        int owner = slot_owner[bank][p][pos / SLOT_NS];
        string where;
        if (owner == wire_frame[p].stream) continue;
        where = owner < 0 ? "outside every window" : $sformatf("in the window of stream %0d", owner);
        wire_frame[p].flagged = 1;
        window_faults++;
        if (!expect_overruns && window_faults <= 8)
          fail($sformatf("port %0d: class %0d express frame of %s, popped in cycle %0d, on the wire %s at position %0d",
                         p, wire_frame[p].cls,
                         wire_frame[p].stream < 0 ? "no stream" : $sformatf("stream %0d", wire_frame[p].stream),
                         wire_frame[p].pop_cycle, where, pos));
        break;
      end
    end
    if (to_ns >= end_ns) finish_frame(p);
  endfunction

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
      2: scheduled = g_port[PORT_ARM[2]].u_qm.popped[pop_index].scheduled;
      3: scheduled = g_port[PORT_ARM[3]].u_qm.popped[pop_index].scheduled;
      4: scheduled = g_port[PORT_ARM[4]].u_qm.popped[pop_index].scheduled;
      5: scheduled = g_port[PORT_ARM[5]].u_qm.popped[pop_index].scheduled;
      6: scheduled = g_port[PORT_ARM[6]].u_qm.popped[pop_index].scheduled;
      default: scheduled = g_port[PORT_ARM[7]].u_qm.popped[pop_index].scheduled;
    endcase
    if (!scheduled) return;
    case (p)
      0: begin stream = g_port[0].u_qm.popped[pop_index].stream; n = g_port[0].u_qm.popped[pop_index].instance_index; end
      1: begin stream = g_port[1].u_qm.popped[pop_index].stream; n = g_port[1].u_qm.popped[pop_index].instance_index; end
      2: begin stream = g_port[PORT_ARM[2]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[2]].u_qm.popped[pop_index].instance_index; end
      3: begin stream = g_port[PORT_ARM[3]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[3]].u_qm.popped[pop_index].instance_index; end
      4: begin stream = g_port[PORT_ARM[4]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[4]].u_qm.popped[pop_index].instance_index; end
      5: begin stream = g_port[PORT_ARM[5]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[5]].u_qm.popped[pop_index].instance_index; end
      6: begin stream = g_port[PORT_ARM[6]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[6]].u_qm.popped[pop_index].instance_index; end
      default: begin stream = g_port[PORT_ARM[7]].u_qm.popped[pop_index].stream; n = g_port[PORT_ARM[7]].u_qm.popped[pop_index].instance_index; end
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
    for (int p = 0; p < PORTS; p++) begin
      discards += model_discards[p];
      late += model_late[p];
      bad_pops += model_bad_pops[p];
      mm_errors += model_mm_errors[p];
    end
    note($sformatf("monitors: %0d cycles checked, %0d gate and %0d slot mismatches, %0d responses",
                   gate_checks, gate_mismatches, slot_mismatches, responses));
    note($sformatf("switches: %0d by the block, %0d cycles against the boundary rule", dut_switches,
                   switch_cycle_errors));
    note($sformatf("wire: %0d scheduled starts, %0d outside, worst start %0d ns, %0d opens, %0d with a fragment",
                   wire_checked, wire_outside, worst_start_delay, window_opens, fragments_at_open));
    note($sformatf("windows: %0d express frames followed, %0d outside their own stream's window, %0d not followed across a resynchronization",
                   window_frames, window_faults, window_unchecked));
    note($sformatf("resynchronizations: %0d ended, %0d output cycles kept, %0d express pops in them, %0d faults",
                   kept_ends, kept_cycles, kept_express_pops, kept_faults));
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

