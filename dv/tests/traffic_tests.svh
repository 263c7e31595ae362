// Stream traffic, filter and MAC merge tests

  int unsigned frames_sent;

  // Send on-time frames of streams first to first + count - 1
  task automatic start_frames(int unsigned first, int unsigned count, int unsigned instances,
                              longint skew_ns = 0);
    logic [127:0] now_time = ns_at(u_ptp.cycle);
    logic [127:0] start = hypercycle_start(now_time);
    for (int unsigned i = first; i < first + count; i++) begin
      sag_ref_pkg::stream_t s = decode(model.desc[i][0], model.desc[i][1], model.desc[i][2],
                                       model.desc[i][3]);
      longint period = 1000 * longint'(s.period_us);
      int unsigned sent = 0;
      for (longint r = s.offset; sent < instances && r < 3 * longint'(CYCLE_NS); r += period) begin
        logic [127:0] release_ns = start + 128'(r);
        if (release_ns < now_time + 20_000) continue;
        send_frame(s.ingress, i, s.cls, s.bytes, release_ns, skew_ns);
        sent++;
      end
    end
  endtask

  // One stream frame with its SFD skew_ns after the release
  task automatic send_frame(int unsigned port, int unsigned handle, int unsigned cls,
                            int unsigned bytes, logic [127:0] release_ns, longint skew_ns,
                            bit match = 1);
    flt_req_t req;
    logic [127:0] sfd = skew_ns < 0 ? release_ns - 128'(-skew_ns) : release_ns + 128'(skew_ns);
    longint at = cycle_of_ns(sfd + 128'(8 * (bytes + 8)));
    req = '0;
    req.match = match;
    req.handle = 8'(handle);
    req.cls = 3'(cls);
    req.len = BYTES_W'(bytes);
    req.ts_ns = 32'(sfd % NS_PER_SEC_W);
    case (port)
      0: g_port[0].u_parser.send(req, at, 0);
      1: g_port[1].u_parser.send(req, at, 0);
      2: g_port[PORT_ARM[2]].u_parser.send(req, at, 0);
      3: g_port[PORT_ARM[3]].u_parser.send(req, at, 0);
      4: g_port[PORT_ARM[4]].u_parser.send(req, at, 0);
      5: g_port[PORT_ARM[5]].u_parser.send(req, at, 0);
      6: g_port[PORT_ARM[6]].u_parser.send(req, at, 0);
      default: g_port[PORT_ARM[7]].u_parser.send(req, at, 0);
    endcase
    frames_sent++;
  endtask

  function automatic int unsigned pops_total();
    int unsigned total = 0;
    for (int p = 0; p < PORTS; p++) total += model_pops[p];
    return total;
  endfunction

  // Fill every best-effort class of every port with preemptable frames
  function automatic void flood_best_effort(int unsigned bytes);
    for (int c = 0; c < 6; c++) begin
      g_port[0].u_qm.keep_class_full(c, bytes);
      g_port[1].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[2]].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[3]].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[4]].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[5]].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[6]].u_qm.keep_class_full(c, bytes);
      g_port[PORT_ARM[7]].u_qm.keep_class_full(c, bytes);
    end
  endfunction

  // Keep every best-effort class of one port full
  function automatic void flood_port(int unsigned port, int unsigned bytes);
    for (int c = 0; c < 6; c++) begin
      case (port)
        0: g_port[0].u_qm.keep_class_full(c, bytes);
        1: g_port[1].u_qm.keep_class_full(c, bytes);
        2: g_port[PORT_ARM[2]].u_qm.keep_class_full(c, bytes);
        3: g_port[PORT_ARM[3]].u_qm.keep_class_full(c, bytes);
        4: g_port[PORT_ARM[4]].u_qm.keep_class_full(c, bytes);
        5: g_port[PORT_ARM[5]].u_qm.keep_class_full(c, bytes);
        6: g_port[PORT_ARM[6]].u_qm.keep_class_full(c, bytes);
        default: g_port[PORT_ARM[7]].u_qm.keep_class_full(c, bytes);
      endcase
    end
  endfunction

  // Fill every best-effort class of every port, with a drawn frame size per port. Selection
  // takes the highest full class, so a size per class would vary nothing. Return the size when
  // every port has the same one, else 0.
  function automatic int unsigned flood_drawn(int unsigned directed_bytes);
    int unsigned common = 0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      int unsigned bytes = draw($sformatf("flood port %0d bytes", p), directed_bytes, 64, 1522);
      flood_port(p, bytes);
      if (p == 0) common = bytes;
      else if (bytes != common) common = 0;
    end
    return common;
  endfunction

  function automatic string flood_text(int unsigned common);
    return common != 0 ? $sformatf("%0d-byte", common) : "mixed-size";
  endfunction

  // Start or stop line-rate babbling on one ingress port
  function automatic void babble_port(int unsigned port, bit on, logic match, int handle, int cls,
                                      int bytes);
    case (port)
      0: g_port[0].u_parser.babble(on, match, handle, cls, bytes);
      1: g_port[1].u_parser.babble(on, match, handle, cls, bytes);
      2: g_port[PORT_ARM[2]].u_parser.babble(on, match, handle, cls, bytes);
      3: g_port[PORT_ARM[3]].u_parser.babble(on, match, handle, cls, bytes);
      4: g_port[PORT_ARM[4]].u_parser.babble(on, match, handle, cls, bytes);
      5: g_port[PORT_ARM[5]].u_parser.babble(on, match, handle, cls, bytes);
      6: g_port[PORT_ARM[6]].u_parser.babble(on, match, handle, cls, bytes);
      default: g_port[PORT_ARM[7]].u_parser.babble(on, match, handle, cls, bytes);
    endcase
  endfunction

  function automatic int unsigned babble_sent_of(int unsigned port);
    case (port)
      0: return g_port[0].u_parser.babble_sent;
      1: return g_port[1].u_parser.babble_sent;
      2: return g_port[PORT_ARM[2]].u_parser.babble_sent;
      3: return g_port[PORT_ARM[3]].u_parser.babble_sent;
      4: return g_port[PORT_ARM[4]].u_parser.babble_sent;
      5: return g_port[PORT_ARM[5]].u_parser.babble_sent;
      6: return g_port[PORT_ARM[6]].u_parser.babble_sent;
      default: return g_port[PORT_ARM[7]].u_parser.babble_sent;
    endcase
  endfunction

  // Scheduled starts seen on the wire
  task automatic expect_starts(int unsigned expected, string what);
    note($sformatf("%s: %0d frames sent, %0d scheduled starts, worst start %0d ns after window start",
                   what, frames_sent, wire_checked, worst_start_delay));
    check(wire_checked == expected, $sformatf("%s: %0d scheduled starts, expected %0d", what,
                                              wire_checked, expected));
    check(worst_start_delay <= longint'(model.active_cfg.start_guard),
          $sformatf("%s: a frame started %0d ns after its window start", what, worst_start_delay));
  endtask

  // Draw the phase of the SFD in the acceptance window, as a skew from the release
  function automatic longint draw_skew(string what);
    return longint'(draw({"SFD skew ns plus ARRIVAL_EARLY", what}, model.cfg.arrival_early, 0,
                         model.cfg.arrival_early + model.cfg.arrival_late))
        - longint'(model.cfg.arrival_early);
  endfunction

  // Streams of one size end to end. The egress port is drawn as a rotation from the ingress
  // port, so that it never is the ingress port.
  task automatic test_stream_size(int unsigned bytes);
    int unsigned first;
    int unsigned step;
    int unsigned rotation;
    int unsigned slack;
    longint skew;
    bench_start();
    configure_ports();
    first = draw("first stream offset", 30_000, 10_000, 50_000);
    step = draw("stream offset step", 61_000, 40_000, 100_000);
    rotation = draw("egress port rotation", 1, 1, PORTS - 1);
    slack = draw("bound slack ns", 3000, 256, 20_000);
    skew = draw_skew("");
    for (int unsigned i = 0; i < 4; i++)
      load_stream(i, 300 + i, 8'h1 << ((i + rotation) % PORTS), i % PORTS, 7 - (i % 2), 500,
                  bytes, 1, first + step * i, bound_for(bytes, slack));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    start_frames(0, 4, 2, skew);
    wait_cycles(2 * 500_000 * 1000 / 1876 + 40_000);
    expect_starts(frames_sent, $sformatf("%0d-byte streams", bytes));
  endtask

  // Offset whose earliest queue time is slot aligned
  function automatic int unsigned aligned_offset(int unsigned bytes, int unsigned near);
    longint lag = longint'(model.cfg.arrival_late) + longint'(model.cfg.fwd_latency)
        + 8 * longint'(bytes + 8);
    longint e = ((longint'(near) + lag + SLOT_NS - 1) / SLOT_NS) * SLOT_NS;
    return int'(e - lag);
  endfunction

  task automatic test_zero_slack();
    int unsigned sizes[3] = '{76, 108, 1516};
    bench_start();
    configure_ports();
    foreach (sizes[i])
      load_stream(i, 400 + i, 8'h1 << (i + 1), 0, 7, 4000, sizes[i], 1,
                  aligned_offset(sizes[i], 40_000 + 50_000 * i), bound_for(sizes[i], 0));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    foreach (sizes[i])
      note($sformatf("%0d bytes: window at slot %0d, %0d slots", sizes[i], model.rec_active[i+1][16*i],
                     window_len(sizes[i], 64)));
    start_frames(0, 3, 1);
    wait_cycles(4_000_000 * 1000 / 1876 + 40_000);
    expect_starts(frames_sent, "zero-slack streams");
  endtask

  // Two streams whose windows abut on port 1
  task automatic test_inversion(bit cross_class);
    int unsigned offset = 50_000;
    int unsigned la = window_len(300, 64);
    bench_start();
    configure_ports();
    load_stream(0, 500, 8'h02, 0, 6, 500, 300, 2, offset, bound_for(300, 2000));
    load_stream(1, 501, 8'h02, 2, cross_class ? 7 : 6, 500, 300, 1, offset,
                bound_for(300, la * SLOT_NS + 2000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    note($sformatf("windows at slots %0d and %0d, %0d slots each", model.rec_active[1][0],
                   model.rec_active[1][16], la));
    check(model.rec_active[1][16] == model.rec_active[1][0] + la, "windows do not abut");
    start_frames(0, 2, 3);
    wait_cycles(3 * 500_000 * 1000 / 1876 + 40_000);
    expect_starts(frames_sent, cross_class ? "abutting windows across classes" : "abutting class-6 windows");
  endtask

  // Streams on several ports for the loaded cases. Every port carries streams i, i + 7 and
  // i + 14, so the default step of 29 us keeps their windows far apart.
  task automatic load_target_list(int unsigned large_bytes = 1522, int unsigned small_bytes = 64,
                                  int unsigned middle_bytes = 700, int unsigned first = 7_000,
                                  int unsigned step = 29_000);
    for (int p = 0; p < PORTS; p++) bench_write(A_PORT_CFG + 16'(4 * p), 32'hC0C0_00FF);
    for (int unsigned i = 0; i < 16; i++) begin
      int unsigned bytes = (i % 3 == 0) ? large_bytes : (i % 3 == 1) ? small_bytes : middle_bytes;
      load_stream(i, 600 + i, 8'h1 << ((i % 7) + 1), 0, 6 + (i % 2), 500, bytes, 1,
                  first + step * i, bound_for(bytes, 6000));
    end
  endtask

  // Draw the sizes and offsets of the target list and load it
  task automatic load_target_list_drawn();
    int unsigned large_bytes = draw("large stream bytes", 1522, 1024, 1522);
    int unsigned small_bytes = draw("small stream bytes", 64, 64, 128);
    int unsigned middle_bytes = draw("middle stream bytes", 700, 129, 1023);
    int unsigned first = draw("first stream offset", 7_000, 2_000, 12_000);
    int unsigned step = draw("stream offset step", 29_000, 24_000, 30_000);
    load_target_list(large_bytes, small_bytes, middle_bytes, first, step);
  endtask

  // One port babbling, every best-effort queue full. Port 0 carries every stream, so the
  // babbler is drawn from the other ports. Unmatched frames of every class are legal babble,
  // and the filter monitor checks each answer, UNMATCHED of classes 6 and 7 included.
  task automatic test_target();
    int unsigned cut;
    int unsigned hold_advance;
    int unsigned babbler;
    int unsigned babble_cls;
    int unsigned babble_bytes;
    int unsigned babble_delay_us;
    longint run_cycles = 2 * 500_000 * 1000 / 1876 + 40_000;
    longint delay_cycles;
    longint skew;
    bench_start();

    // Draw the registers, the list and the babble
    hold_advance = draw("HOLD_ADVANCE", 1280, 1280, 8192);
    babbler = draw("babbling port", 3 % PORTS, 1, PORTS - 1);
    babble_cls = draw("babble class", 0, 0, 7);
    babble_bytes = draw("babble bytes", 64, 64, 1522);
    babble_delay_us = draw("babble start us after the switch", 0, 0, 500);
    skew = draw_skew("");
    delay_cycles = longint'(babble_delay_us) * 1_000_000 / 1876;
    bench_write(A_HOLD_ADVANCE, hold_advance);
    load_target_list_drawn();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();

    // Flood, babble and send two instances of every stream
    void'(flood_drawn(1522));
    if (delay_cycles == 0) babble_port(babbler, 1, 0, 0, babble_cls, babble_bytes);
    start_frames(0, 16, 2, skew);
    if (delay_cycles > 0) begin
      wait_cycles(delay_cycles);
      note($sformatf("port %0d starts babbling %0d-byte unmatched frames of class %0d", babbler,
                     babble_bytes, babble_cls));
      babble_port(babbler, 1, 0, 0, babble_cls, babble_bytes);
    end
    wait_cycles(run_cycles - delay_cycles);
    babble_port(babbler, 0, 0, 0, babble_cls, babble_bytes);
    cut = 0;
    for (int p = 1; p < PORTS; p++) cut += model_preemptions[p];
    note($sformatf("babbler sent %0d frames, %0d fragments cut by hold or express",
                   babble_sent_of(babbler), cut));
    note($sformatf("target: %0d windows opened, %0d with a preemptable fragment on the wire",
                   window_opens, fragments_at_open));
    expect_starts(frames_sent, "target case");
    check(window_opens > 0, "no window opened");
  endtask

  // A stream babbling inside its own gate. Each copy beyond the first of one instance is a
  // duplicate, so copies of one more than BLOCK_THRESHOLD block the stream.
  task automatic test_babbler_own_gate();
    logic [127:0] start;
    int unsigned threshold;
    int unsigned copies;
    int unsigned bytes;
    int unsigned first;
    int unsigned step;
    longint copy_skew[$];
    bench_start();
    configure_ports();
    threshold = draw("BLOCK_THRESHOLD", 4, 1, 7);
    copies = draw("copies of stream 0", 6, threshold + 1, 8);
    bytes = draw("stream bytes", 200, 64, 1522);
    first = draw("first stream offset", 40_000, 20_000, 60_000);
    step = draw("stream offset step", 53_000, 40_000, 100_000);
    for (int k = 0; k < copies; k++)
      copy_skew.push_back(longint'(draw($sformatf("copy %0d SFD skew ns plus ARRIVAL_EARLY", k),
                                        model.cfg.arrival_early + 100 + 50 * k, 0,
                                        model.cfg.arrival_early + model.cfg.arrival_late))
                          - longint'(model.cfg.arrival_early));
    bench_write(A_BLOCK_THRESHOLD, threshold);
    for (int unsigned i = 0; i < 4; i++)
      load_stream(i, 700 + i, 8'h1 << (i + 2), i, 7, 500, bytes, 1, first + step * i,
                  bound_for(bytes, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    start_frames(0, 4, 2);
    start = hypercycle_start(ns_at(u_ptp.cycle));

    // Copies of stream 0 inside its own arrival window
    for (int k = 0; k < copies; k++) begin
      logic [127:0] r = start + 128'(first + 500_000);
      if (r < ns_at(u_ptp.cycle) + 20_000) r += 128'(CYCLE_NS);
      send_frame(0, 0, 7, bytes, r, copy_skew[k]);
    end
    frames_sent -= copies;
    wait_cycles(2 * 500_000 * 1000 / 1876 + 40_000);
    note($sformatf("stream 0 violations %0d blocked %0d", violations[0], blocked[0]));
    check(blocked[0] || violations[0] >= threshold, "babbler not blocked");
    expect_starts(wire_checked, "healthy streams");
    check(wire_checked >= frames_sent - 2, $sformatf("%0d of %0d frames started", wire_checked, frames_sent));
  endtask

  // Read the filter counters of a stream and compare
  task automatic check_counters(int unsigned i);
    logic [31:0] value;
    bench_write(A_RB_ADDR, {4'(RB_COUNTERS), 4'd0, 12'd0, 12'(i)});
    for (int k = 0; k < 7; k++)
      bench_expect(A_RB_DATA + 16'(4 * k), counters[i][k], '1, $sformatf("stream %0d counter %0d", i, k));
    bench_expect(A_RB_DATA + 16'(28), {23'd0, blocked[i], 8'(violations[i] > 255 ? 255 : violations[i])}, 32'h1FF,
                 $sformatf("stream %0d state", i));
  endtask

  // Every drop reason, blocking, unblocking and read-back
  task automatic test_filter(int unsigned part);
    // Port 2 is foreign to stream 0, as is port 1 with two ports. Entry 200, or 8 with 16
    // streams, stays invalid.
    int unsigned wrong_port = PORTS > 2 ? 2 : 1;
    int unsigned unused = 200 % STREAMS;
    logic [127:0] start;
    logic [127:0] r;
    logic [31:0] value;
    bench_start();
    configure_ports();
    bench_write(A_BLOCK_THRESHOLD, 5);
    load_stream(0, 800, 8'h02, 0, 7, 500, 256, 1, 60_000, bound_for(256, 3000));
    load_stream(1, 801, 8'(1 << (2 % PORTS)), 1, 6, 1000, 128, 1, 90_000, bound_for(128, 3000));
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    bench_write(A_IRQ_STATUS, 32'h3F);
    bench_write(A_IRQ_ENABLE, 32'h20);
    start = hypercycle_start(ns_at(u_ptp.cycle)) + 128'(CYCLE_NS);
    wait_until_ns(start - 50_000);
    r = start + 128'(60_000);

    // Pass, duplicate and each drop reason of stream 0
    send_frame(0, 0, 7, 256, r, 0);
    send_frame(0, 0, 7, 256, r, 200);
    send_frame(wrong_port, 0, 7, 256, r, 0);
    send_frame(0, 0, 7, 300, r, 0);
    send_frame(0, 0, 7, 256, r, 2_000);
    send_frame(0, unused, 7, 256, r, 0);
    send_frame(0, 0, 7, 64, r, 0, 0);
    send_frame(0, 0, 0, 64, r, 0, 0);
    send_frame(1, 1, 6, 128, start + 128'(90_000), -400);
    frames_sent = 2;
    wait_until_ns(r + 128'(100_000));
    for (int r2 = 1; r2 < 8; r2++)
      check(reason_seen[r2] > 0 || r2 == R_BLOCKED, $sformatf("reason %0d never seen", r2));
    bench_expect(A_UNMATCHED_DROPS, unmatched_drops[0], '1, "UNMATCHED_DROPS[0]");
    if (part >= 1) begin
      // Violations up to the block
      for (int k = 0; k < 3; k++) send_frame(0, 0, 7, 256, r + 128'(500_000), 3_000 + 100 * k);
      wait_until_ns(r + 128'(600_000));
      check(blocked[0], "model did not block stream 0");
      bench_read(A_IRQ_STATUS, value);
      check(value[5] && irq, $sformatf("IRQ_STATUS 0x%08h irq %0d after block", value, irq));
      send_frame(0, 0, 7, 256, r + 128'(1_000_000), 0);
      wait_until_ns(r + 128'(1_100_000));
      check(reason_seen[R_BLOCKED] > 0, "blocked stream passed");
      check_counters(0);

      // Unblock and pass again
      bench_write(A_UNBLOCK, 0);
      blocked[0] = 0;
      violations[0] = 0;
      send_frame(0, 0, 7, 256, r + 128'(1_500_000), 0);
      frames_sent++;
      wait_until_ns(r + 128'(1_600_000));
      check_counters(0);
    end
    if (part >= 2) begin
      check_counters(1);
      check_counters(unused);
    end
    wait_cycles(20_000);
  endtask

  // Hold advance too small for the preemptable remainder
  task automatic test_overrun();
    logic [31:0] value;
    int unsigned total = 0;
    bench_start();
    bench_write(A_HOLD_ADVANCE, 64);
    load_target_list();
    commit_full(boundary_after(u_ptp.cycle, 300_000));
    wait_switch();
    flood_best_effort(1522);
    start_frames(0, 16, 2);
    expect_overruns = 1;
    wait_cycles(2 * 500_000 * 1000 / 1876 + 40_000);
    for (int p = 0; p < PORTS; p++) begin
      bench_read(A_OVERRUN_COUNT + 16'(4 * p), value);
      note($sformatf("port %0d: OVERRUN_COUNT %0d, testbench %0d", p, value, overruns_seen[p]));
      check(value == overruns_seen[p], $sformatf("port %0d OVERRUN_COUNT %0d, expected %0d", p, value,
                                                 overruns_seen[p]));
      total += value;
    end
    note($sformatf("%0d fragments on the wire at a window start", fragments_at_open));
    check(total > 0, "no overrun provoked");
  endtask

  // A rejected commit leaves every filter entry inactive
  task automatic test_filter_after_reject();
    bit accepted;
    logic [127:0] start;
    bench_start();
    configure_ports();
    load_stream(0, 900, 8'h02, 0, 7, 1000, 76, 1, 40_000, bound_for(76, 0));
    commit(MODE_FULL, 0, boundary_after(u_ptp.cycle, 300_000), accepted, 0);
    check(!accepted, "zero-slack stream of 1 ms was placed");
    start = hypercycle_start(ns_at(u_ptp.cycle)) + 128'(CYCLE_NS);
    wait_until_ns(start - 20_000);
    send_frame(0, 0, 7, 76, start + 128'(40_000), 0);
    send_frame(0, 0, 7, 76, start + 128'(1_040_000), 0);
    wait_until_ns(start + 128'(1_100_000));
    check(responses == 2, $sformatf("%0d responses, expected 2", responses));
    check(reason_seen[R_INACTIVE] == 2, "matched frames not dropped as inactive");
  endtask

  task automatic traffic_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "stream_64": test_stream_size(64);
      "stream_1522": test_stream_size(1522);
      "zero_slack": test_zero_slack();
      "inversion_same_class": test_inversion(0);
      "inversion_cross_class": test_inversion(1);
      "target_babble_flood": test_target();
      "babbler_own_gate": test_babbler_own_gate();
      "filter_reasons": test_filter(0);
      "block_unblock": test_filter(1);
      "counter_readback": test_filter(2);
      "overrun_hold_advance": test_overrun();
      "filter_after_reject": test_filter_after_reject();
      default: found = 0;
    endcase
  endtask
