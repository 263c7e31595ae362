// Random traffic tests

  localparam longint TR_CLEAR_NS = 20_000;
  localparam longint TR_DRAIN_NS = 100_000;
  localparam logic [127:0] TR_NEVER = '1;

  sag_list_gen tr_gen;
  cfg_t        tr_cfg;
  sag_list     tr_list_old;
  sag_list     tr_list_new;
  logic [63:0] tr_ft_old[STREAMS];
  logic [63:0] tr_ft_new[STREAMS];
  bit          tr_changed[STREAMS];
  int unsigned tr_planted[STREAMS];
  int unsigned tr_expected;
  int unsigned tr_steps;
  int unsigned tr_switches;
  int unsigned tr_late;

  // Draw from the test's own generator and print the value
  function automatic int unsigned tr_draw(string what, int unsigned lo, int unsigned hi);
    int unsigned value;
    value = tr_gen.pick(lo, hi);
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction

  // Port model settings: start guard and full preemptable classes
  function automatic void tr_port_setup(int unsigned p, int unsigned guard, logic [7:0] classes,
                                        int unsigned bytes);
    for (int c = 0; c < 8; c++) begin
      case (p)
        0: if (classes[c]) g_port[0].u_qm.keep_class_full(c, bytes);
        1: if (classes[c]) g_port[1].u_qm.keep_class_full(c, bytes);
        2: if (classes[c]) g_port[PORT_ARM[2]].u_qm.keep_class_full(c, bytes);
        3: if (classes[c]) g_port[PORT_ARM[3]].u_qm.keep_class_full(c, bytes);
        4: if (classes[c]) g_port[PORT_ARM[4]].u_qm.keep_class_full(c, bytes);
        5: if (classes[c]) g_port[PORT_ARM[5]].u_qm.keep_class_full(c, bytes);
        6: if (classes[c]) g_port[PORT_ARM[6]].u_qm.keep_class_full(c, bytes);
        default: if (classes[c]) g_port[PORT_ARM[7]].u_qm.keep_class_full(c, bytes);
      endcase
    end
    case (p)
      0: g_port[0].u_qm.guard_ns = guard;
      1: g_port[1].u_qm.guard_ns = guard;
      2: g_port[PORT_ARM[2]].u_qm.guard_ns = guard;
      3: g_port[PORT_ARM[3]].u_qm.guard_ns = guard;
      4: g_port[PORT_ARM[4]].u_qm.guard_ns = guard;
      5: g_port[PORT_ARM[5]].u_qm.guard_ns = guard;
      6: g_port[PORT_ARM[6]].u_qm.guard_ns = guard;
      default: g_port[PORT_ARM[7]].u_qm.guard_ns = guard;
    endcase
  endfunction

  // Print the entries of a list as drawn
  function automatic void tr_print_list(string what, sag_list l);
    for (int i = 0; i < STREAMS; i++) begin
      sag_ref_pkg::stream_t s;
      if (!l.valid(i)) continue;
      s = decode(l.words[i][0], l.words[i][1], l.words[i][2], l.words[i][3]);
      $display("[%0d] draw %s entry %0d id 0x%04h ingress %0d egress 0x%02h class %0d period %0d bytes %0d crit %0d offset %0d bound %0d",
               u_ptp.cycle, what, i, s.id, s.ingress, s.egress, s.cls, s.period_us, s.bytes,
               s.crit, s.offset, s.bound);
    end
  endfunction

  // Take both schedules of a pending switch and the streams whose answers or slots change
  function automatic void tr_take_schedules(sag_list old_list, sag_list new_list);
    int unsigned moved = 0;
    tr_list_old = old_list;
    tr_list_new = new_list;
    for (int i = 0; i < STREAMS; i++) begin
      tr_ft_old[i]  = model.ft_active[i];
      tr_ft_new[i]  = model.ft_shadow[i];
      tr_changed[i] = tr_ft_old[i] != tr_ft_new[i];
      if (!tr_changed[i] && tr_ft_old[i][0])
        for (int p = 0; p < PORTS; p++)
          for (int n = 0; n < (16 >> tr_ft_old[i][51:49]); n++)
            if (tr_ft_old[i][4+p] && model.rec_active[p][16*i+n] != model.rec_shadow[p][16*i+n])
              tr_changed[i] = 1;
      moved += tr_changed[i];
    end
    note($sformatf("%0d streams change their answers or windows at the switch", moved));
  endfunction

  // Schedule without a switch ahead
  function automatic void tr_take_active(sag_list l);
    tr_list_old = l;
    tr_list_new = l;
    for (int i = 0; i < STREAMS; i++) begin
      tr_ft_old[i]  = model.ft_active[i];
      tr_ft_new[i]  = model.ft_active[i];
      tr_changed[i] = 0;
    end
  endfunction

  // On-time frames of every placed stream with releases in [from, to). A stream that changes
  // at the boundary sends nothing whose window could lie on the other side, and no frame may
  // still be in flight at quiet.
  task automatic tr_send_range(logic [127:0] from, logic [127:0] to, logic [127:0] boundary,
                               logic [127:0] quiet);
    logic [127:0] start;
    int unsigned sent = 0;
    int unsigned expected_before = tr_expected;
    if (to <= from) return;
    start = hypercycle_start(from);
    for (int i = 0; i < STREAMS; i++)
      for (logic [127:0] cycle_start = start; cycle_start < to; cycle_start += 128'(CYCLE_NS)) begin
        for (int n = 0; n < MAX_INST; n++) begin
          bit use_new;
          logic [63:0] word;
          sag_list l;
          longint period;
          longint bound;
          logic [127:0] r;
          int unsigned bytes;
          int unsigned skew;
          int unsigned early;
          int unsigned late;
          use_new = 0;
          word = tr_ft_old[i];
          period = 500_000 * (longint'(1) << word[51:49]);
          r = cycle_start + 128'(word[48:26]) + 128'(longint'(n) * period);
          if (r >= boundary) begin
            use_new = 1;
            word = tr_ft_new[i];
            period = 500_000 * (longint'(1) << word[51:49]);
            r = cycle_start + 128'(word[48:26]) + 128'(longint'(n) * period);
          end
          if (!word[0] || longint'(n) * period >= CYCLE_NS) continue;
          if (r < from || r >= to) continue;
          if ((r >= boundary) != use_new) continue;
          l = use_new ? tr_list_new : tr_list_old;
          bound = longint'(l.words[i][3][19:0]);
          if (tr_changed[i] && !use_new && r + 128'(bound + TR_CLEAR_NS) > boundary) continue;
          if (tr_changed[i] && use_new && r < boundary + 128'(TR_CLEAR_NS)) continue;
          if (r + 128'(bound + TR_CLEAR_NS) > quiet) continue;
          if (blocked[i]) continue;

          // Frame length up to the stream's bytes, SFD anywhere in the acceptance window
          early = tr_cfg.arrival_early;
          late  = tr_cfg.arrival_late;
          bytes = tr_gen.pick(64, word[25:15]);
          skew = tr_gen.pick(0, early + late);
          $display("[%0d] draw frame entry %0d release %0d.%09d bytes %0d skew %0d", u_ptp.cycle,
                   i, longint'(r / NS_PER_SEC_W), longint'(r % NS_PER_SEC_W), bytes,
                   longint'(skew) - longint'(early));
          send_frame(word[3:1], i, word[14:12], bytes, r, longint'(skew) - longint'(early));
          tr_expected += $countones(word[11:4]);
          sent++;
        end
      end
    note($sformatf("queued %0d frames, %0d scheduled starts", sent, tr_expected - expected_before));
  endtask

  // A few frames that must not reach a queue: unmatched, wrong port, inactive, too long and
  // outside the stream gate
  task automatic tr_send_foreign(logic [127:0] from, logic [127:0] to);
    int unsigned count;
    logic [7:0] sched_classes;
    if (to <= from + 128'(4 * TR_CLEAR_NS)) return;
    count = tr_draw("foreign frames", 0, 5);
    sched_classes = '0;
    for (int p = 0; p < PORTS; p++) sched_classes |= model.lcfg.port_cfg[p].sched;
    for (int k = 0; k < count; k++) begin
      int unsigned kind;
      int unsigned port;
      int unsigned i;
      int unsigned cls;
      logic [127:0] sfd;
      logic [63:0] word;
      bit found;
      kind = tr_draw("foreign kind", 0, 5);
      sfd = from + 128'(tr_draw("foreign time", 0, int'(to - from) - 2 * TR_CLEAR_NS));
      port = tr_draw("foreign port", 0, PORTS - 1);

      // Unmatched frames of an unscheduled and of a scheduled class
      if (kind <= 1) begin
        cls = tr_draw("foreign class", 0, 7);
        for (int c = 0; c < 8; c++)
          if (sched_classes[(cls+c)%8] == (kind == 1)) begin
            cls = (cls + c) % 8;
            break;
          end
        send_frame(port, tr_draw("foreign handle", 0, STREAMS - 1), cls,
                   tr_draw("foreign bytes", 64, 1522), sfd, 0, 0);
        continue;
      end

      // Matched frames: a stream that keeps its answer across the boundary, or no stream
      found = 0;
      i = tr_draw("foreign entry", 0, STREAMS - 1);
      for (int step = 0; step < STREAMS; step++) begin
        int unsigned j;
        logic [63:0] old_word;
        logic [63:0] new_word;
        j = (i + step) % STREAMS;
        old_word = tr_ft_old[j];
        new_word = tr_ft_new[j];
        if (kind == 3 ? (old_word[0] || new_word[0])
                      : (!old_word[0] || tr_changed[j] || tr_planted[j] >= 2 || blocked[j]))
          continue;
        i = j;
        found = 1;
        break;
      end
      if (!found) continue;
      word = tr_ft_old[i];
      case (kind)
        2: begin
          if (port == word[3:1]) port = (port + 1) % PORTS;
          send_frame(port, i, word[14:12], word[25:15], sfd, 0);
        end
        3: send_frame(port, i, tr_draw("foreign class", 0, 7), 64, sfd, 0);
        4: begin
          send_frame(word[3:1], i, word[14:12], word[25:15] + tr_draw("foreign excess", 1, 200), sfd,
                     0);
          tr_planted[i]++;
        end
        default: begin
          // SFD past the late edge of an instance, well before the next one
          longint period = 500_000 * (longint'(1) << word[51:49]);
          logic [127:0] r = hypercycle_start(sfd) + 128'(word[48:26]);
          if (r > sfd) r -= 128'(period);
          while (r + 128'(period) <= sfd) r += 128'(period);
          send_frame(word[3:1], i, word[14:12], 64, r,
                     longint'(tr_cfg.arrival_late) + tr_draw("foreign lateness", 1, 3000));
          tr_planted[i]++;
        end
      endcase
    end
  endtask

  // Changed list for a full commit. A list built up by incremental commits need not be
  // accepted by a full commit, so fall back to the first list when no change is.
  function automatic sag_list tr_changed_list(sag_list current, sag_list first, cfg_t c);
    sag_list changed = tr_gen.changed_list(current, c, STREAMS - 1);
    if (sag_list_gen::full_accepts(changed, c)) return changed;
    note("no changed list is accepted, the first list is committed again");
    return first.copy();
  endfunction

  // Read every filter counter, state word and switched count back
  task automatic tr_check_counters();
    logic [31:0] value;
    int unsigned errors = 0;
    for (int i = 0; i < STREAMS; i++) begin
      bench_write(A_RB_ADDR, {4'(RB_COUNTERS), 4'd0, 12'd0, 12'(i)});
      for (int k = 0; k < 7; k++) begin
        bench_read(A_RB_DATA + 16'(4 * k), value);
        if (value != counters[i][k]) begin
          errors++;
          fail($sformatf("stream %0d counter %0d reads %0d, expected %0d", i, k, value,
                         counters[i][k]));
        end
      end
      bench_read(A_RB_DATA + 16'd28, value);
      if (value[19:0] != {11'(counters[i][7]), blocked[i],
                          8'(violations[i] > 255 ? 255 : violations[i])}) begin
        errors++;
        fail($sformatf("stream %0d state 0x%05h, expected switched %0d blocked %0d violations %0d",
                       i, value[19:0], counters[i][7], blocked[i], violations[i]));
      end
    end
    note($sformatf("filter counters of %0d streams read back, %0d differ", STREAMS, errors));
  endtask

  // Whether a step can land at a time. The gates and hold keep their state through the
  // resynchronization, so a landing on a hold or just before its rise would cut the hold lead
  // short under a preemptable frame. No port of the active lists may ask for hold near it.
  function automatic bit tr_quiet_at(logic [127:0] abs_ns);
    int unsigned pos = position_of(abs_ns);
    for (int p = 0; p < PORTS; p++)
      for (longint x = -512; x <= 2048; x += 32)
        if (model.hold_at(p, int'((longint'(pos) + x + CYCLE_NS) % CYCLE_NS))) return 0;
    return 1;
  endfunction

  // Step so that the time lands at least lead_ns before the boundary, when that is ahead
  task automatic tr_step_to(logic [127:0] boundary, longint lead_ns);
    logic [127:0] now_time = ns_at(u_ptp.next_free());
    logic [127:0] target = boundary - 128'(lead_ns);
    int unsigned tries = 0;

    // Move the landing earlier, a slot at a time, to a quiet position
    while (!tr_quiet_at(target) && tries < 2000) begin
      target -= 128'(SLOT_NS);
      tries++;
    end
    if (!tr_quiet_at(target)) note("no quiet landing before the boundary, no step");
    else if (target > now_time + 128'(TR_CLEAR_NS)) begin
      lead_ns = longint'(boundary - target);
      void'(u_ptp.step(longint'(target - now_time)));
      tr_steps++;
      note($sformatf("time stepped forward by %0d ns, %0d ns before the boundary",
                     longint'(target - now_time), lead_ns));
      wait_cycles(TIME_LEAD + 2);
    end
  endtask

  // Random configuration, list, traffic and commits
  task automatic test_traffic_random();
    cfg_t c;
    sag_list master;
    sag_list current;
    sag_list next;
    sag_list empty;
    sag_list first;
    int unsigned pool[$];
    commit_result_t r;
    int unsigned count;
    int unsigned disabled;
    int unsigned commits;
    int unsigned full_at;
    int unsigned step_at;
    int unsigned step_kind;
    int unsigned preempt_ports;
    longint lead_ns;
    longint post_ns;
    logic [127:0] boundary;
    logic [127:0] traffic_end;
    logic [127:0] from;
    logic [31:0] steps_before;
    logic [31:0] value;

    tr_gen = new(seed);
    tr_expected = 0;
    tr_steps = 0;
    tr_switches = 0;
    tr_late = 0;
    foreach (tr_planted[i]) tr_planted[i] = 0;
    note("traffic_random: start");

    // Configuration
    c = sag_list_gen::base_cfg();
    c.switch_margin = 23'(tr_draw("SWITCH_MARGIN", 4096, 100_000));
    c.hold_advance = 16'(tr_draw("HOLD_ADVANCE", 1280, c.switch_margin > 6001 ? 6000 : c.switch_margin - 1));
    c.start_guard = 11'(tr_draw("START_GUARD", 16, 2047));
    c.arrival_early = 16'(tr_draw("ARRIVAL_EARLY", 0, 5000));
    c.arrival_late = 16'(tr_draw("ARRIVAL_LATE", 0, 3000));
    c.partial = 1'(tr_draw("PARTIAL", 0, 1));
    disabled = tr_draw("ports disabled", 0, 2);
    for (int k = 0; k < disabled; k++) c.port_enable[tr_draw("port disabled", 0, PORTS - 1)] = 1'b0;
    note($sformatf("PORT_ENABLE 0x%02h", c.port_enable));
    tr_cfg = c;

    bench_start(400_000);
    sw.sw_start();
    sw.sw_apply_cfg(c);
    bench_read(A_STEP_COUNT, steps_before);

    // Port models: guard and random preemptable load on the unscheduled classes
    preempt_ports = tr_draw("preemptable ports", 0, (1 << PORTS) - 1);
    for (int p = 0; p < PORTS; p++) begin
      logic [7:0] classes = '0;
      int unsigned bytes = 64;
      if (preempt_ports[p]) begin
        classes = 8'(tr_draw($sformatf("preemptable classes port %0d", p), 1, 255))
            & ~c.port_cfg[p].sched;
        bytes = tr_draw($sformatf("preemptable bytes port %0d", p), 64, 1522);
      end
      tr_port_setup(p, c.start_guard, classes, bytes);
    end

    // List, with a few entries held back for later adds
    count = tr_draw("streams", 12, 40);
    master = tr_gen.placeable_list_on(count, c, STREAMS - 1);
    while (!sag_list_gen::full_accepts(master, c) && count > 1) begin
      count = count * 3 / 4;
      note($sformatf("no accepted list found, %0d streams", count));
      master = tr_gen.placeable_list_on(count, c, STREAMS - 1);
    end
    tr_print_list("list", master);
    current = master.copy();
    for (int i = 0; i < STREAMS; i++)
      if (current.valid(i) && tr_draw($sformatf("hold back entry %0d", i), 0, 7) == 0) begin
        current.invalidate(i);
        pool.push_back(i);
      end
    first = current.copy();

    // Commit sequence: incremental commits with one full commit of a changed list
    commits = tr_draw("commits", 2, 4);
    full_at = tr_draw("full commit at", 1, commits);
    step_kind = tr_draw("step kind", 0, 2);
    step_at = tr_draw("step after commit", 1, commits);

    sw.sw_load_list(current);
    sw.sw_commit_next(MODE_FULL, 0, r);
    if (!r.accept) begin
      fail($sformatf("model rejected the first list with code %0d", r.code));
      return;
    end
    sw.sw_compare_shadow();
    tr_late += switch_late;
    empty = new();
    tr_take_schedules(empty, current);

    for (int k = 0; k <= commits; k++) begin
      mode_e mode;
      int unsigned index;
      logic [127:0] quiet;

      // Traffic across the pending switch, after a step to the lead-in
      boundary = switch_ns;
      lead_ns = longint'(model.lcfg.switch_margin)
          + tr_draw("lead before the boundary", 20_000, 150_000);
      post_ns = tr_draw("traffic after the boundary", 150_000, 350_000);
      tr_step_to(boundary, lead_ns);
      traffic_end = boundary + 128'(post_ns);
      quiet = TR_NEVER;
      if (step_kind != 0 && k == step_at) quiet = boundary + 128'(post_ns / 2);
      tr_send_range(ns_at(u_ptp.cycle) + 128'(TR_CLEAR_NS), traffic_end, boundary, quiet);
      tr_send_foreign(ns_at(u_ptp.cycle) + 128'(TR_CLEAR_NS), quiet != TR_NEVER ? quiet : traffic_end);
      wait_switch();
      tr_switches++;
      tr_take_active(tr_list_new);
      current = tr_list_new;

      // A small step away from the switch, then the rest of the traffic
      if (quiet != TR_NEVER) begin
        longint size = tr_draw("step size", 100, 20_000);
        longint delta;
        logic [127:0] step_from;
        logic [127:0] landing;
        wait_until_ns(quiet);

        // Grow the step a slot at a time until it lands on a quiet position
        step_from = ns_at(u_ptp.next_free());
        for (int tries = 0; tries < 80; tries++) begin
          landing = step_kind == 2 ? step_from - 128'(size) : step_from + 128'(size);
          if (tr_quiet_at(landing)) break;
          size += SLOT_NS;
        end
        delta = step_kind == 2 ? -size : size;
        if (tr_quiet_at(landing)) begin
          void'(u_ptp.step(delta));
          tr_steps++;
          note($sformatf("time stepped by %0d ns after the switch", delta));
        end else begin
          note("no quiet landing near the step, no step");
        end
        wait_cycles(TIME_LEAD + 2);
        from = ns_at(u_ptp.cycle);
        if (from < quiet) from = quiet;
        tr_send_range(from + 128'(TR_CLEAR_NS), traffic_end, TR_NEVER, TR_NEVER);
      end
      if (k == commits) break;

      // Next commit while the traffic runs
      next = current.copy();
      if (k + 1 == full_at) mode = MODE_FULL;
      else if (pool.size() == 0) mode = MODE_REMOVE;
      else mode = tr_draw("add (1) or remove (2)", 1, 2) == 1 ? MODE_ADD : MODE_REMOVE;
      index = 0;
      if (mode == MODE_ADD) begin
        int unsigned slot_in_pool = tr_draw("added pool entry", 0, pool.size() - 1);
        index = pool[slot_in_pool];
        for (int w = 0; w < 4; w++) next.words[index][w] = master.words[index][w];
        sw.sw_write_entry(index, '{next.words[index][0], next.words[index][1],
                                   next.words[index][2], next.words[index][3]});
      end else if (mode == MODE_REMOVE) begin
        int unsigned placed_streams[$];
        for (int i = 0; i < STREAMS; i++) if (model.placed[i]) placed_streams.push_back(i);
        if (placed_streams.size() == 0) begin
          mode = MODE_FULL;
        end else begin
          index = placed_streams[tr_draw("removed placed stream", 0, placed_streams.size() - 1)];
          for (int w = 0; w < 4; w++) master.words[index][w] = current.words[index][w];
          next.invalidate(index);
          sw.sw_write_desc(index, 3, next.words[index][3]);
        end
      end
      if (mode == MODE_FULL) begin
        next = tr_changed_list(current, first, c);
        tr_print_list("changed list", next);
        sw.sw_load_list(next);
      end
      note($sformatf("commit %0d of %0d: mode %0d index %0d", k + 1, commits, mode, index));
      sw.sw_commit_next(mode, index, r);

      // The modified vector keeps a rejected entry, so only a full commit can follow
      if (!r.accept) begin
        note("commit rejected, a full commit of a changed list follows");
        next = tr_changed_list(current, first, c);
        tr_print_list("changed list", next);
        sw.sw_load_list(next);
        sw.sw_commit_next(MODE_FULL, 0, r);
        if (!r.accept) begin
          fail($sformatf("model rejected the changed list with code %0d", r.code));
          return;
        end
      end
      sw.sw_compare_shadow();
      tr_late += switch_late;

      // Held entries: valid in the master copy and invalid in the window
      pool.delete();
      for (int i = 0; i < STREAMS; i++) if (master.valid(i) && !next.valid(i)) pool.push_back(i);

      // Let the traffic of the last switch pass before the next step
      wait_until_ns(traffic_end + 128'(TR_DRAIN_NS));
      tr_take_schedules(current, next);
    end

    // Let the last windows pass, then read every counter
    wait_until_ns(traffic_end + 128'(TR_DRAIN_NS));
    note($sformatf("%0d frames sent, %0d responses, %0d scheduled starts of %0d expected, worst start %0d ns",
                   frames_sent, responses, wire_checked, tr_expected, worst_start_delay));
    note($sformatf("reasons: %0d pass, %0d unmatched, %0d inactive, %0d blocked, %0d wrong port, %0d too long, %0d gate closed, %0d duplicate, %0d switched",
                   reason_seen[R_PASS], reason_seen[R_UNMATCHED], reason_seen[R_INACTIVE],
                   reason_seen[R_BLOCKED], reason_seen[R_WRONG_PORT], reason_seen[R_TOO_LONG],
                   reason_seen[R_GATE_CLOSED], reason_seen[R_DUPLICATE], reason_seen[R_SWITCHED]));
    note($sformatf("%0d windows opened, %0d with a preemptable fragment on the wire", window_opens,
                   fragments_at_open));
    check(responses == frames_sent, $sformatf("%0d responses to %0d frames", responses, frames_sent));
    check(wire_checked == tr_expected,
          $sformatf("%0d scheduled starts, expected %0d", wire_checked, tr_expected));
    check(tr_expected > 0, "no scheduled frame sent");
    check(worst_start_delay <= longint'(c.start_guard),
          $sformatf("a frame started %0d ns after its window start", worst_start_delay));
    check(fragments_at_open == 0, "preemptable fragment on the wire at a window opening");
    expect_no_overrun("random traffic");
    bench_expect(A_SWITCH_COUNT, tr_switches, '1, "SWITCH_COUNT");
    bench_expect(A_LATE_COUNT, tr_late, '1, "LATE_COUNT");
    bench_expect(A_STEP_COUNT, steps_before + tr_steps, '1, "STEP_COUNT");
    for (int p = 0; p < PORTS; p++)
      bench_expect(A_UNMATCHED_DROPS + 16'(4 * p), unmatched_drops[p], '1,
                   $sformatf("UNMATCHED_DROPS[%0d]", p));
    tr_check_counters();
  endtask

  task automatic random_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "traffic_random": test_traffic_random();
      default: found = 0;
    endcase
  endtask
