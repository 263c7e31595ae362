// Full-load babbler tests

  localparam int unsigned BABBLE_PORT = 3;
  localparam int unsigned LOAD_CLUSTERS = 7;
  localparam int unsigned LOAD_PER_PORT = 26;
  localparam int unsigned LOAD_SILENT_FIRST = 8 + 8 * LOAD_PER_PORT;
  localparam int unsigned LOAD_OWN_STREAM = LOAD_SILENT_FIRST;
  localparam int unsigned LOAD_FOREIGN_STREAM = 8 + 5 * LOAD_PER_PORT + 4;

  typedef enum int {
    BABBLE_OWN,
    BABBLE_FOREIGN,
    BABBLE_UNMATCHED
  } babble_kind_e;

  // Clusters per egress port: streams, period in us, frame bytes, class, criticality and
  // offset in us. Each byte count makes the frame end 64 ns before its window end, or
  // 144 ns for 1,522 bytes, and every cluster repeats inside the first 500 us.
  typedef struct {
    int unsigned streams;
    int unsigned period_us;
    int unsigned bytes;
    int unsigned cls;
    int unsigned crit;
    int unsigned offset_us;
  } cluster_t;

  function automatic cluster_t load_cluster(int unsigned k);
    case (k)
      0: return '{4, 500, 100, 7, 6, 40};
      1: return '{4, 1000, 484, 6, 5, 80};
      2: return '{4, 2000, 996, 7, 4, 130};
      3: return '{4, 4000, 1508, 6, 3, 200};
      4: return '{4, 8000, 1522, 7, 2, 290};
      5: return '{3, 1000, 228, 7, 3, 380};
      default: return '{3, 8000, 1380, 6, 0, 420};
    endcase
  endfunction

  // Ingress ports of the healthy streams, never the egress port or the babbler
  function automatic int unsigned load_ingress(int unsigned egress, int unsigned pick);
    int unsigned candidates[$];
    for (int p = 0; p < PORTS; p++) if (p != egress && p != BABBLE_PORT) candidates.push_back(p);
    return candidates[pick % candidates.size()];
  endfunction

  // Sprayer list at full load on every port. Entries 0 to 7 are a 500 us stream from
  // each port to all others; each egress port then has seven clusters, the last of
  // criticality 0 present only on ports 0 to 3 in list 0 and on ports 4 to 7 in list 1;
  // the last four entries come from the babbling port and join the 1 ms clusters.
  function automatic sag_list load_list(int unsigned variant);
    sag_list l = new();
    cfg_t c = model.cfg;
    int unsigned index = 8;
    for (int p = 0; p < PORTS; p++)
      l.set_stream(p, 16'h7000 + p, 8'hFF & ~(8'h1 << p), p, 7, 500, 64, 7, 10_000,
                   sag_list_gen::bound_for(64, 500, c, 8 * 256 * window_len(64, 64) + 20_000));
    for (int e = 0; e < PORTS; e++)
      for (int k = 0; k < LOAD_CLUSTERS; k++) begin
        cluster_t cl = load_cluster(k);
        int unsigned members = cl.streams + ((k == 5 && e != BABBLE_PORT && e >= 4) ? 1 : 0);
        for (int m = 0; m < cl.streams; m++) begin
          l.set_stream(index, 16'h7000 + index, 8'h1 << e, load_ingress(e, e + k + m), cl.cls,
                       cl.period_us, cl.bytes, cl.crit, 1000 * cl.offset_us + 3000 * e,
                       sag_list_gen::bound_for(cl.bytes, cl.period_us, c,
                                               members * 256 * window_len(cl.bytes, 64) + 20_000));
          if (k == LOAD_CLUSTERS - 1 && (e < 4) == (variant == 1)) l.zero(index);
          index++;
        end
      end

    // Streams of the babbling port, each one more member of a 1 ms cluster
    for (int s = 0; s < 4; s++) begin
      cluster_t cl = load_cluster(5);
      int unsigned e = 4 + s;
      l.set_stream(LOAD_SILENT_FIRST + s, 16'h7000 + LOAD_SILENT_FIRST + s, 8'h1 << e, BABBLE_PORT,
                   cl.cls, cl.period_us, cl.bytes, cl.crit, 1000 * cl.offset_us + 3000 * e,
                   sag_list_gen::bound_for(cl.bytes, cl.period_us, c,
                                           (cl.streams + 1) * 256 * window_len(cl.bytes, 64) + 20_000));
    end
    return l;
  endfunction

  // Write the entries that differ from the model's window
  task automatic load_write_list(sag_list l);
    int unsigned written = 0;
    for (int i = 0; i < STREAMS; i++) begin
      bit differs = 0;
      for (int w = 0; w < 4; w++) if (model.desc[i][w] !== l.words[i][w]) differs = 1;
      if (!differs) continue;
      for (int w = 0; w < 4; w++) bench_write(A_DESC + 16'(16 * i + 4 * w), l.words[i][w]);
      written++;
    end
    note($sformatf("wrote %0d entries, %0d valid", written, l.count_valid()));
  endtask

  // On-time frames of the healthy streams of a list with releases in [from, to), and of
  // streams that the other list lacks only when their deadline is clear of the switch
  task automatic load_send(sag_list l, sag_list other, logic [127:0] from, logic [127:0] to,
                           logic [127:0] boundary, ref bit healthy[STREAMS],
                           ref int unsigned expected);
    logic [127:0] start = hypercycle_start(from);
    for (int i = 0; i < STREAMS; i++) begin
      sag_ref_pkg::stream_t s;
      bit shared;
      if (!l.valid(i)) continue;
      s = decode(l.words[i][0], l.words[i][1], l.words[i][2], l.words[i][3]);
      if (s.ingress == BABBLE_PORT) continue;
      shared = other.valid(i);
      for (int w = 0; w < 4; w++) if (other.words[i][w] !== l.words[i][w]) shared = 0;
      healthy[i] = 1;
      for (logic [127:0] r = start + 128'(s.offset); r < to; r += 128'(1000 * s.period_us)) begin
        if (r < from) continue;
        if (!shared && r < boundary && r + 128'(s.bound) + 128'd20_000 > boundary) continue;
        if (!shared && r >= boundary && r < boundary + 128'd20_000) continue;
        send_frame(s.ingress, i, s.cls, s.bytes, r, 0);
        expected += $countones(s.egress);
      end
    end
  endtask

  // Scheduled starts on the wire of the healthy streams
  function automatic int unsigned healthy_starts(ref bit healthy[STREAMS]);
    int unsigned count = 0;
    for (int p = 0; p < PORTS; p++)
      for (int i = 0; i < wire_start_count(p); i++) begin
        int stream;
        int pop_index;
        case (p)
          0: pop_index = g_port[0].u_mm.starts[i].pop_index;
          1: pop_index = g_port[1].u_mm.starts[i].pop_index;
          2: pop_index = g_port[PORT_ARM[2]].u_mm.starts[i].pop_index;
          3: pop_index = g_port[PORT_ARM[3]].u_mm.starts[i].pop_index;
          4: pop_index = g_port[PORT_ARM[4]].u_mm.starts[i].pop_index;
          5: pop_index = g_port[PORT_ARM[5]].u_mm.starts[i].pop_index;
          6: pop_index = g_port[PORT_ARM[6]].u_mm.starts[i].pop_index;
          default: pop_index = g_port[PORT_ARM[7]].u_mm.starts[i].pop_index;
        endcase
        case (p)
          0: stream = g_port[0].u_qm.popped[pop_index].scheduled ? g_port[0].u_qm.popped[pop_index].stream : -1;
          1: stream = g_port[1].u_qm.popped[pop_index].scheduled ? g_port[1].u_qm.popped[pop_index].stream : -1;
          2: stream = g_port[PORT_ARM[2]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[2]].u_qm.popped[pop_index].stream : -1;
          3: stream = g_port[PORT_ARM[3]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[3]].u_qm.popped[pop_index].stream : -1;
          4: stream = g_port[PORT_ARM[4]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[4]].u_qm.popped[pop_index].stream : -1;
          5: stream = g_port[PORT_ARM[5]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[5]].u_qm.popped[pop_index].stream : -1;
          6: stream = g_port[PORT_ARM[6]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[6]].u_qm.popped[pop_index].stream : -1;
          default: stream = g_port[PORT_ARM[7]].u_qm.popped[pop_index].scheduled ? g_port[PORT_ARM[7]].u_qm.popped[pop_index].stream : -1;
        endcase
        if (stream >= 0 && healthy[stream]) count++;
      end
    return count;
  endfunction

  // Check the counters and block flag of a stream
  task automatic load_check_counters(int unsigned i);
    logic [31:0] value;
    bench_write(A_RB_ADDR, {4'(RB_COUNTERS), 4'd0, 12'd0, 12'(i)});
    for (int k = 0; k < 7; k++)
      bench_expect(A_RB_DATA + 16'(4 * k), counters[i][k], '1, $sformatf("stream %0d counter %0d", i, k));
    bench_read(A_RB_DATA + 16'(28), value);
    note($sformatf("stream %0d: violation count reads %0d, %0d violations seen, block flag %0d", i,
                   value[7:0], violations[i], value[8]));
    check(value[8] == blocked[i], $sformatf("stream %0d block flag %0d, expected %0d", i, value[8],
                                            blocked[i]));
    check(value[7:0] == 8'(violations[i] > 255 ? 255 : violations[i]),
          $sformatf("stream %0d violation count %0d, expected %0d", i, value[7:0], violations[i]));
  endtask

  // Babbler on one port through a whole hypercycle and a switch, every port loaded
  task automatic test_babble_full(babble_kind_e kind);
    sag_list first;
    sag_list second;
    bit accepted;
    bit healthy[STREAMS];
    int unsigned expected = 0;
    int unsigned starts;
    int unsigned target;
    logic [127:0] boundary;
    logic [127:0] finish;
    logic [31:0] value;
    sag_ref_pkg::stream_t s;

    bench_start(800_000);
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_00FF);
    bench_write(A_HOLD_ADVANCE, 1280);
    bench_write(A_IRQ_STATUS, 32'h3F);

    // Load and switch to the first list
    first = load_list(0);
    second = load_list(1);
    load_write_list(first);
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 500_000), accepted);
    for (int p = 0; p < PORTS; p++)
      note($sformatf("port %0d: %0d list entries", p, model.shadow_count(p)));
    wait_switch();
    boundary = switch_ns + 128'(CYCLE_NS);
    finish = boundary + 128'd2_000_000;

    // Flood, babble and send every healthy frame of both lists
    flood_best_effort(1522);
    target = kind == BABBLE_OWN ? LOAD_OWN_STREAM : LOAD_FOREIGN_STREAM;
    s = decode(first.words[target][0], first.words[target][1], first.words[target][2],
               first.words[target][3]);
    case (kind)
      BABBLE_OWN: g_port[PORT_ARM[BABBLE_PORT]].u_parser.babble(1, 1, target, s.cls, 64);
      BABBLE_FOREIGN: g_port[PORT_ARM[BABBLE_PORT]].u_parser.babble(1, 1, target, s.cls, 64);
      default: g_port[PORT_ARM[BABBLE_PORT]].u_parser.babble(1, 0, 0, 7, 64);
    endcase
    note($sformatf("port %0d babbling, stream %0d with ingress %0d targeted", BABBLE_PORT,
                   kind == BABBLE_UNMATCHED ? -1 : int'(target), s.ingress));
    load_send(first, second, ns_at(u_ptp.cycle) + 128'd20_000, boundary, boundary, healthy,
              expected);
    load_send(second, first, boundary, finish, boundary, healthy, expected);
    note($sformatf("%0d frames queued, %0d scheduled starts expected", frames_sent, expected));

    // Block of the babbling stream, before the next commit clears IRQ_STATUS
    wait_cycles(500_000);
    if (kind == BABBLE_OWN) begin
      check(blocked[target], $sformatf("babbling stream %0d not blocked", target));
      bench_read(A_IRQ_STATUS, value);
      check(value[5], $sformatf("IRQ_STATUS 0x%08h without the block bit", value));
    end

    // Second list, committed for the next boundary while the babbler runs
    load_write_list(second);
    commit(MODE_FULL, 0, boundary, accepted);
    for (int i = 0; i < STREAMS; i++) begin
      if (!first.valid(i) || !second.valid(i)) continue;
      for (int p = 0; p < PORTS; p++)
        for (int n = 0; n < MAX_INST; n++)
          if (model.record_defined(p, i, n) && model.rec_shadow[p][16*i+n] != model.rec_active[p][16*i+n])
            fail($sformatf("stream %0d moved on port %0d between the lists", i, p));
    end
    sw.sw_compare_shadow();
    check(!switch_late, "second switch expected late");
    wait_switch();

    // Babble past the switch, then let the last windows pass
    wait_until_ns(finish);
    g_port[PORT_ARM[BABBLE_PORT]].u_parser.babble(0, 0, 0, 0, 64);
    wait_until_ns(finish + 128'd200_000);

    // Results
    starts = healthy_starts(healthy);
    note($sformatf("babbler sent %0d frames, %0d responses, reasons: %0d unmatched, %0d wrong port, %0d gate closed, %0d blocked",
                   g_port[PORT_ARM[BABBLE_PORT]].u_parser.babble_sent, responses, reason_seen[R_UNMATCHED],
                   reason_seen[R_WRONG_PORT], reason_seen[R_GATE_CLOSED], reason_seen[R_BLOCKED]));
    note($sformatf("healthy streams: %0d scheduled starts of %0d expected, worst start %0d ns after the window start",
                   starts, expected, worst_start_delay));
    note($sformatf("%0d windows opened, %0d with a preemptable fragment on the wire", window_opens,
                   fragments_at_open));
    check(starts == expected, $sformatf("%0d healthy scheduled starts, expected %0d", starts, expected));
    check(worst_start_delay <= longint'(model.active_cfg.start_guard),
          $sformatf("a frame started %0d ns after its window start", worst_start_delay));
    check(window_opens > 0, "no window opened");
    check(fragments_at_open == 0, "preemptable fragment on the wire at a window opening");
    expect_no_overrun("full load");
    bench_expect(A_SWITCH_COUNT, 2, '1, "SWITCH_COUNT");

    // Effect on the targeted stream
    case (kind)
      BABBLE_OWN: load_check_counters(target);
      BABBLE_FOREIGN: begin
        check(!blocked[target] && violations[target] == 0,
              $sformatf("stream %0d took %0d violations from another port", target, violations[target]));
        check(counters[target][R_WRONG_PORT-1] > 0, "no wrong-port drop counted");
        check_counters(target);
      end
      default: begin
        check(unmatched_drops[BABBLE_PORT] > 0, "no unmatched drop");
        bench_expect(A_UNMATCHED_DROPS + 16'(4 * BABBLE_PORT), unmatched_drops[BABBLE_PORT], '1,
                     "UNMATCHED_DROPS of the babbling port");
      end
    endcase
  endtask

  task automatic load_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "target_babble_full_own": test_babble_full(BABBLE_OWN);
      "target_babble_full_foreign": test_babble_full(BABBLE_FOREIGN);
      "target_babble_full_unmatched": test_babble_full(BABBLE_UNMATCHED);
      default: found = 0;
    endcase
  endtask
