// gPTP top-level tests

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  localparam int LIMIT_DEFAULT = 4_026_532;

  task automatic wait_until_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // Start a test: compensation of every source and a set time
  task automatic test_start(string what, int comp_ns = 6);
    note($sformatf("%s: start", what));
    wait_cycles(QUIET_CYCLES + 4);
    timestamp_comp_ns = comp_ns;
    for (int s = 0; s < SOURCES; s++) set_comp(s, 16'(comp_ns));
  endtask

  // Read a register and compare it with a value the test states
  task automatic expect_register(logic [11:0] addr, logic [31:0] value, logic [31:0] mask,
                                 string what);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, value));
    else note($sformatf("%s: 0x%08h", what, data & mask));
  endtask

  // Clock

  task automatic t_clock_exact();
    int adjust_values[$];
    test_start("ptp_clock_exact");
    apb_accepted(PR_PPS_WIDTH, 32'd200, "PPS_WIDTH 200");
    adjust_values = '{0, LIMIT_DEFAULT, 0, -LIMIT_DEFAULT, 7_000_000, -7_000_000, 1, -1, 0};

    // Nominal increment across second wraps, then each adjustment
    foreach (adjust_values[i]) begin
      int value;
      value = (i == 0) ? 0 : adjust_values[i];
      if (i != 0) set_adjust(value);
      set_time(48'(100 + i), 30'd999_999_000 - 30'(draw("lead in ns below the wrap", 0, 0, 600)));
      wait_cycles(1300);
      expect_register(PR_ADJUST_IN_FORCE, 32'(clamp(longint'(value), LIMIT_DEFAULT)), '1,
                      $sformatf("adjustment in force for %0d", value));
    end

    // Other nominal increments with their limits
    set_nominal(4'd2, 32'h0000_0000);
    wait_cycles(60);
    expect_register(PR_CLAMP, 32'(limit_of(36'h2_0000_0000)), '1, "limit of 2 ns");
    set_adjust(8_000_000);
    set_time(48'd300, 30'd999_998_500);
    wait_cycles(1200);
    set_nominal(4'd1, 32'hE000_0001);
    wait_cycles(60);
    set_time(48'h0000_FFFF_FFFF, 30'd999_999_000);
    wait_cycles(800);
    set_nominal(4'd1, 32'hE000_0000);
    set_adjust(0);
    wait_cycles(100);
    expect_register(PR_CLAMP, 32'(LIMIT_DEFAULT), '1, "limit of 1.875 ns");

    // Seconds wrap at 2^48
    set_time(48'hFFFF_FFFF_FFFF, 30'd999_999_500);
    wait_cycles(600);
    if (pps_seen < 10) fail($sformatf("only %0d pulses per second seen", pps_seen));
  endtask

  task automatic t_set_step();
    logic [31:0] data;
    logic [7:0] steps_before;
    longint s_sample;
    longint at_ps;
    bit accepted;
    test_start("ptp_set_step");
    apb_accepted(PR_PPS_WIDTH, 32'd30, "PPS_WIDTH 30");

    // Sets and steps across second boundaries, forward and back
    set_time(48'd10, 30'd999_999_900);
    wait_cycles(100);
    step_time(0, 48'd0, 30'd50);
    wait_cycles(40);
    set_time(48'd20, 30'd999_999_950);
    step_time(1, 48'd0, 30'd999_999_999);
    wait_cycles(60);
    step_time(0, 48'd3, 30'd999_999_990);
    wait_cycles(60);
    step_time(1, 48'd0, 30'd0);
    wait_cycles(30);

    // Offset limits and the wrap of the seconds
    set_time(48'd5, 30'd0);
    step_time(0, 48'h7FFF_FFFF_FFFF, 30'd999_999_999);
    wait_cycles(30);
    step_time(1, 48'h7FFF_FFFF_FFFF, 30'd999_999_999);
    wait_cycles(30);
    step_time(1, 48'h7FFF_FFFF_FFFF, 30'd999_999_999);
    wait_cycles(30);
    set_time(48'd0, 30'd100);
    step_time(1, 48'd0, 30'd200);
    wait_cycles(30);

    // Commands that meet: back to back and at the busy limit
    u_apb.idle_cycles = 0;
    apb_write(PR_TIME_NS, 32'd500);
    wait_command_free();
    wait_cycles(2);
    begin
      longint first;
      first = cycle;
      apb_accepted(PR_CLOCK_CMD, 32'(CMD_FORWARD), "step at S");
      wait_until_cycle(first + 9);
      apb_refused(PR_CLOCK_CMD, 32'(CMD_FORWARD), RERR_BUSY, "second step at S + 9");
      wait_cycles(20);
      first = cycle;
      apb_accepted(PR_CLOCK_CMD, 32'(CMD_BACKWARD), "step at S");
      wait_until_cycle(first + 10);
      apb_accepted(PR_CLOCK_CMD, 32'(CMD_FORWARD), "second step at S + 10");
    end
    u_apb.idle_cycles = 1;
    wait_cycles(30);

    // A step during a pulse and one that crosses a second
    set_time(48'd40, 30'd999_999_980);
    wait_cycles(14);
    step_time(0, 48'd0, 30'd10);
    wait_cycles(40);
    set_time(48'd41, 30'd999_999_990);
    step_time(0, 48'd0, 30'd20);
    wait_cycles(40);

    // A servo step that reaches the clock with a software step, and captures around them
    set_time(48'd50, 30'd0);
    set_slave(0, 8'd0);
    apb_accepted(PR_STEP_THRESHOLD, 32'd1, "STEP_THRESHOLD 1");
    servo_enable(1);
    u_gm.start($time, 50, 5000.0, 0.0);
    send_sync(0, 16'd7, at_ps);
    wait_cycles(REPORT_WAIT + 40);
    apb_write(PR_TIME_SEC_LO, 32'd0);
    apb_write(PR_TIME_SEC_HI, 32'd0);
    apb_write(PR_TIME_NS, 32'd1000);
    steps_before = m_clock.steps;
    write_sample(follow_up_of(at_ps, 16'd7, 0), accepted);
    s_sample = last_sample_setup;
    if (!accepted) fail("sample refused");
    wait_until_cycle(s_sample + 40);
    apb_accepted(PR_CLOCK_CMD, 32'(CMD_FORWARD), "software step reaching the clock with the servo step");
    for (int i = 0; i < 6; i++) queue_mixed(i % SOURCES, 2, LINE_RATE_EDGES, 0);
    wait_cycles(80);
    expect_register(PR_STATUS, 32'(steps_before + 2) << 8, 32'hFF00, "step count");
    servo_enable(0);
    pop_while_traffic();
    expect_all_read("set and step");
  endtask

  // Time-stamping

  task automatic t_timestamps_all_ports();
    test_start("ptp_timestamps_all_ports");
    skew_max_ps = 200;
    error_budget_check = 1;
    set_time(48'd1000, 30'd999_000_000);

    // Entry latency with every source at line rate, the FIFO below full
    for (int s = 0; s < SOURCES; s++)
      for (int i = 0; i < (FIFO_DEPTH - 4) / SOURCES; i++)
        frames_to_send[s].push_back(event_frame(s, 4'(2 * (i % 2)), draw_delay(s)));
    measure_entry_latency("line rate");
    drain_records();

    // Mixed traffic read as it comes
    for (int s = 0; s < SOURCES; s++) queue_mixed(s, draw("frames per source", 48, 16, 64), LINE_RATE_EDGES);
    pop_while_traffic();
    expect_all_read("all ports");
    check_miss_counters("all ports");
    note($sformatf("timestamp error %.3f to %.3f ns over %0d records", error_min_ns, error_max_ns,
                   error_count));
  endtask

  task automatic t_report_timing();
    longint delays_ns[$];
    logic [15:0] sweep_seq[SOURCES][$];
    longint sweep_delay[SOURCES][$];
    test_start("ptp_report_timing");
    skew_max_ps = 200;
    error_budget_check = 1;
    set_time(48'd77, 30'd0);
    delays_ns = '{-480, -470, -460, -440, -300, -100, 0, 100, 368, 700, 1000, 1500, 2000};

    // Entry latency at both ends of the sweep
    foreach (delays_ns[d]) begin
      if (d != 0 && d != delays_ns.size() - 1) continue;
      for (int s = 0; s < SOURCES; s++)
        for (int i = 0; i < (FIFO_DEPTH - 4) / SOURCES; i++)
          frames_to_send[s].push_back(event_frame(s, 4'(2 * (i % 2)), delays_ns[d] * 1000));
      measure_entry_latency($sformatf("report %0d ns from the SFD", delays_ns[d]));
      drain_records();
    end

    // Every delay, read as it comes
    foreach (delays_ns[d]) begin
      note($sformatf("report delay %0d ns", delays_ns[d]));
      for (int s = 0; s < SOURCES; s++) begin
        for (int i = 0; i < 3; i++) begin
          frame_t f;
          f = event_frame(s, 4'(2 * (i % 2)), delays_ns[d] * 1000);
          sweep_seq[s].push_back(f.seq_id);
          sweep_delay[s].push_back(delays_ns[d]);
          frames_to_send[s].push_back(f);
        end
        frames_to_send[s].push_back(other_frame(delays_ns[d] * 1000));
      end
    end
    pop_while_traffic();
    for (int s = 0; s < SOURCES; s++)
      note($sformatf("source %0d: %0d records, %0d reports without capture, %0d captures without report",
                     s, m_src[s].records_made, m_src[s].report_miss, m_src[s].capture_miss));

    // No record lost where the report comes at most 256 cycles before its SFD
    foreach (delays_ns[d]) begin
      int unsigned lost;
      lost = 0;
      for (int s = 0; s < SOURCES; s++)
        for (int i = 0; i < sweep_seq[s].size(); i++)
          if (sweep_delay[s][i] == delays_ns[d] &&
              !record_seen.exists($sformatf("%0d:%0d", s, sweep_seq[s][i])))
            lost++;
      note($sformatf("report %0d ns from the SFD: %0d event messages without a record", delays_ns[d],
                     lost));
      if (lost != 0)
        fail($sformatf("report %0d ns from the SFD: %0d records lost", delays_ns[d], lost));
    end
    expect_all_read("report timing");
    check_miss_counters("report timing");
  endtask

  // Sweep the report from 8 cycles before to 8 cycles after its capture in thirds of a cycle,
  // on both sources of the first and last port
  task automatic t_report_same_cycle();
    int sources[$];
    logic [15:0] sweep_seq[SOURCES][$];
    longint lag_ps;
    int unsigned lost;
    test_start("ptp_report_same_cycle");
    skew_max_ps = 200;
    error_budget_check = 1;
    set_time(48'd5, 30'd999_990_000);
    sources = '{0, 1, SOURCES - 2, SOURCES - 1};
    lag_ps = (SYNC_STAGES + 1) * CORE_PERIOD_PS;

    // Queue one event message for each arrival
    foreach (sources[i]) begin
      int s;
      s = sources[i];
      same_cycle_reports[s] = 0;
      for (longint offset = -24; offset <= 24; offset++) begin
        frame_t f;
        f = event_frame(s, 4'(2 * (offset & 1)), lag_ps + offset * CORE_PERIOD_PS / 3, 40);
        sweep_seq[s].push_back(f.seq_id);
        frames_to_send[s].push_back(f);
      end
    end
    pop_while_traffic();

    // Check every record and that the sweep hit the capture cycle on every source
    lost = 0;
    foreach (sources[i]) begin
      int s;
      s = sources[i];
      foreach (sweep_seq[s][n])
        if (!record_seen.exists($sformatf("%0d:%0d", s, sweep_seq[s][n]))) lost++;
      note($sformatf("source %0d: %0d reports taken in the cycle of their capture", s,
                     same_cycle_reports[s]));
      if (same_cycle_reports[s] == 0)
        fail($sformatf("source %0d: no report taken in the cycle of its capture", s));
    end
    if (lost != 0) fail($sformatf("report around the capture: %0d records lost", lost));
    expect_all_read("report around the capture");
    check_miss_counters("report around the capture");
  endtask

  // Bursts of late or missing reports that fill the capture list of a source. Each row gives
  // the frames at line rate, how many lead without a report, the report delay, and what the
  // specification implies: captures dropped, reports without capture, the records of the last
  // frames and the longest the list grows.
  typedef struct {
    string       what;
    int unsigned frames;
    int unsigned unreported;
    longint      delay_ns;
    int unsigned dropped;
    int unsigned unmatched;
    int unsigned kept;
    int unsigned peak;
  } list_burst_t;

  int unsigned list_peak[SOURCES];
  bit          list_watch;

  // Keep the longest capture list of every source in the model
  task automatic watch_capture_lists();
    while (list_watch) begin
      @(negedge clk);
      for (int s = 0; s < SOURCES; s++)
        if (m_src[s].captures.size() > list_peak[s]) list_peak[s] = m_src[s].captures.size();
    end
  endtask

  // Sweep one report around a fifth capture that finds the list full, one group of five frames
  // at line rate for each third of a cycle from 8 cycles before to 8 after. For the oldest
  // frame, the frames between go unreported and the newest is reported 600 ns late, so that
  // its pairing empties the list. For the newest frame, the four ahead go unreported.
  task automatic sweep_full_list(int sources[$], bit newest, inout int unsigned records_total,
                                 inout int unsigned frames_total);
    string what;
    longint lag_ps;
    longint window_ps;
    int unsigned hits_before[SOURCES];
    int unsigned hits_seen[SOURCES];
    int unsigned paired[SOURCES];
    int unsigned unmatched_points[SOURCES];
    what = newest ? "newest report" : "oldest report";
    lag_ps = (SYNC_STAGES + 1) * CORE_PERIOD_PS;
    report_log_on = 1;
    foreach (sources[i]) begin
      hits_before[sources[i]] = full_list_reports[sources[i]];
      hits_seen[sources[i]] = 0;
      paired[sources[i]] = 0;
      unmatched_points[sources[i]] = 0;
    end
    window_ps = draw("start of the phase window of the fifth SFD in ps", newest ? 1000 : 300, 0,
                     CORE_PERIOD_PS - 200 - skew_max_ps - 10);
    note($sformatf("%s swept around a capture on a full list", what));

    for (longint offset = -24; offset <= 24; offset++) begin
      logic [15:0] oldest_seq[SOURCES];
      logic [15:0] newest_seq[SOURCES];
      int unsigned sfd_before[SOURCES];
      longint fifth_ps[SOURCES];
      int unsigned dropped_before[SOURCES];
      int unsigned unmatched_before[SOURCES];
      int unsigned records_before[SOURCES];
      string leads;
      int unsigned point_records;
      int unsigned point_dropped;
      int unsigned point_unmatched;

      // Queue the group on every source at a MAC edge that puts the fifth SFD in the same
      // 200 ps of a core cycle for every point, clear of the synchronizer skew. The capture
      // then stays in one place against the report, and at least two points of each sweep
      // land in its cycle. The first SFD comes at the next MAC edge, and the oldest report is
      // timed from it. The fifth frame has the shortest gap, so that the next group can start
      // at any MAC edge.
      foreach (sources[i]) begin
        int s;
        real period_ps;
        longint first_ps;
        longint phase_ps;
        int unsigned edges;
        s = sources[i];
        period_ps = real'(MAC_PERIOD_PS) * (1.0 + mac_ppm[s] * 1.0e-6);
        edges = 0;
        do begin
          @(posedge mac_clk[s]);
          first_ps = $time + longint'(period_ps);
          fifth_ps[s] = $time + longint'(real'(1 + 4 * LINE_RATE_EDGES) * period_ps);
          edges++;
          phase_ps = (fifth_ps[s] - CORE_FIRST_EDGE_PS) % CORE_PERIOD_PS;
        end while ((phase_ps < window_ps || phase_ps >= window_ps + 200) && edges < 64);
        if (edges >= 64) fail($sformatf("%s, source %0d: no MAC edge in the phase window", what, s));
        sfd_before[s] = sfd_seen[s].size();
        dropped_before[s] = m_src[s].capture_miss;
        unmatched_before[s] = m_src[s].report_miss;
        records_before[s] = m_src[s].records_made;
        for (int f = 0; f < 5; f++) begin
          frame_t frame;
          longint delay_ps;
          if (newest) delay_ps = (f == 4) ? lag_ps + offset * CORE_PERIOD_PS / 3 : 600_000;
          else if (f == 0) delay_ps = fifth_ps[s] - first_ps + lag_ps + offset * CORE_PERIOD_PS / 3;
          else delay_ps = 600_000;
          frame = event_frame(s, 4'(2 * ((f + offset) & 1)), delay_ps, (f == 4) ? 8 : LINE_RATE_EDGES);
          frame.reported = newest ? (f == 4) : (f == 0 || f == 4);
          if (f == 0) oldest_seq[s] = frame.seq_id;
          if (f == 4) newest_seq[s] = frame.seq_id;
          frames_to_send[s].push_back(frame);
        end
      end
      frames_total += 5 * sources.size();

      // Return to the falling core edge, where every register access starts
      @(negedge clk);
      pop_while_traffic();

      // Place the swept report against the fifth capture and check the model's outcome
      leads = "";
      point_records = 0;
      point_dropped = 0;
      point_unmatched = 0;
      foreach (sources[i]) begin
        int s;
        string key;
        report_taken_t taken;
        longint capture_cycle;
        longint lead;
        bit oldest_pairs;
        bit oldest_read;
        bit newest_read;
        int unsigned dropped;
        int unsigned unmatched;
        int unsigned records;
        int unsigned dropped_expected;
        int unsigned unmatched_expected;
        int unsigned records_expected;
        s = sources[i];
        key = $sformatf("%0d:%0d", s, newest ? newest_seq[s] : oldest_seq[s]);
        if (sfd_seen[s].size() != sfd_before[s] + 5 || !reports_taken.exists(key)) begin
          fail($sformatf("%s, source %0d: %0d SFDs and the swept report %s taken", what, s,
                         sfd_seen[s].size() - sfd_before[s], reports_taken.exists(key) ? "" : "not"));
          continue;
        end
        if (sfd_seen[s][sfd_before[s] + 4].at_ps > fifth_ps[s] + 2 ||
            sfd_seen[s][sfd_before[s] + 4].at_ps < fifth_ps[s] - 2)
          fail($sformatf("%s, source %0d: fifth SFD at %0d ps, planned for %0d ps", what, s,
                         sfd_seen[s][sfd_before[s] + 4].at_ps, fifth_ps[s]));
        taken = reports_taken[key];
        capture_cycle = sfd_seen[s][sfd_before[s] + 4].capture_cycle;
        lead = taken.cycle - capture_cycle;
        leads = {leads, $sformatf(" %0d", lead)};
        if (lead == 0) begin
          hits_seen[s]++;
          if (!taken.on_full_list)
            fail($sformatf("%s, source %0d: capture in the cycle of the report did not find the list full",
                           what, s));
        end
        oldest_pairs = !newest && lead < 0;
        dropped = m_src[s].capture_miss - dropped_before[s];
        unmatched = m_src[s].report_miss - unmatched_before[s];
        records = m_src[s].records_made - records_before[s];
        paired[s] += oldest_pairs;
        unmatched_points[s] += unmatched;
        point_records += records;
        point_dropped += dropped;
        point_unmatched += unmatched;
        records_total += records;

        // Expect the newest paired, the oldest paired only ahead of the capture cycle
        records_expected = oldest_pairs ? 2 : 1;
        dropped_expected = oldest_pairs ? 3 : 4;
        unmatched_expected = (newest || oldest_pairs) ? 0 : 1;
        if (records != records_expected || dropped != dropped_expected ||
            unmatched != unmatched_expected)
          fail($sformatf("%s %0d cycles from the fifth capture, source %0d: model made %0d records, dropped %0d captures and missed %0d reports, expected %0d, %0d and %0d",
                         what, lead, s, records, dropped, unmatched, records_expected,
                         dropped_expected, unmatched_expected));
        oldest_read = record_seen.exists($sformatf("%0d:%0d", s, oldest_seq[s]));
        newest_read = record_seen.exists($sformatf("%0d:%0d", s, newest_seq[s]));
        if (oldest_read != oldest_pairs || !newest_read)
          fail($sformatf("%s %0d cycles from the fifth capture, source %0d: oldest frame %s, newest %s",
                         what, lead, s, oldest_read ? "read" : "not read",
                         newest_read ? "read" : "not read"));
        reports_taken.delete(key);
      end
      note($sformatf("%s at %0d thirds: taken%s cycles from the fifth capture, %0d records, %0d captures dropped, %0d reports without capture",
                     what, offset, leads, point_records, point_dropped, point_unmatched));

      // Read the miss counters, which the monitor holds against the model
      foreach (sources[i]) begin
        logic [31:0] value;
        apb_read(PR_MISS + 12'(4 * sources[i]), value);
      end
    end
    report_log_on = 0;

    // Check that every source took the report in the cycle of a capture on a full list
    foreach (sources[i]) begin
      int s;
      int unsigned hits;
      s = sources[i];
      hits = full_list_reports[s] - hits_before[s];
      note($sformatf("%s, source %0d: %0d reports taken with a capture on a full list, %0d oldest paired, %0d reports without capture",
                     what, s, hits, paired[s], unmatched_points[s]));
      if (hits == 0)
        fail($sformatf("%s, source %0d: no report taken in the cycle of a capture on a full list",
                       what, s));
      if (hits != hits_seen[s])
        fail($sformatf("%s, source %0d: %0d reports with a capture on a full list, %0d in the fifth capture's cycle",
                       what, s, hits, hits_seen[s]));
    end
  endtask

  task automatic t_capture_list_full();
    list_burst_t bursts[$];
    int sources[$];
    int unsigned dropped_total[SOURCES];
    int unsigned unmatched_total[SOURCES];
    int unsigned records_total;
    int unsigned frames_total;
    test_start("ptp_capture_list_full");
    skew_max_ps = 200;
    error_budget_check = 1;
    set_time(48'd21, 30'd999_990_000);
    wait_cycles(2 * CLOCK_LAG);
    sources = '{0, 1, SOURCES - 2, SOURCES - 1};
    park_all_but(sources);

    // List the bursts. Of the six captures dropped behind unreported frames, four leave the
    // full list and two go when the first reported frame pairs.
    bursts = '{
        '{"four waiting", 4, 0, 2500, 0, 0, 4, 4},
        '{"one more than the list", 5, 0, 3200, 1, 1, 4, 4},
        '{"four more in a row", 8, 0, 5200, 4, 4, 4, 4},
        '{"full while the reports come", 10, 0, 3000, 6, 6, 4, 4},
        '{"six unreported ahead", 8, 6, 1000, 6, 0, 2, 4},
        '{"line rate after", 6, 0, 1000, 0, 0, 6, 2}};
    foreach (sources[i]) begin
      dropped_total[sources[i]] = m_src[sources[i]].capture_miss;
      unmatched_total[sources[i]] = m_src[sources[i]].report_miss;
    end
    records_total = 0;
    frames_total = 0;
    list_watch = 1;
    fork
      watch_capture_lists();
    join_none

    foreach (bursts[b]) begin
      list_burst_t burst;
      logic [15:0] seq_ids[SOURCES][$];
      int unsigned dropped_before[SOURCES];
      int unsigned unmatched_before[SOURCES];
      int unsigned records_before[SOURCES];
      int unsigned sfd_before[SOURCES];
      burst = bursts[b];
      note($sformatf("burst %0d, %s: %0d frames, %0d without report, reports %0d ns after the SFD",
                     b, burst.what, burst.frames, burst.unreported, burst.delay_ns));

      // Queue the same burst on every source
      foreach (sources[i]) begin
        int s;
        s = sources[i];
        dropped_before[s] = m_src[s].capture_miss;
        unmatched_before[s] = m_src[s].report_miss;
        records_before[s] = m_src[s].records_made;
        sfd_before[s] = sfd_seen[s].size();
        list_peak[s] = 0;
        for (int f = 0; f < burst.frames; f++) begin
          frame_t frame;
          frame = event_frame(s, (f % 3 == 0) ? 4'd0 : (f % 3 == 1) ? 4'd2 : 4'd3,
                              burst.delay_ns * 1000);
          frame.reported = (f >= burst.unreported);
          seq_ids[s].push_back(frame.seq_id);
          frames_to_send[s].push_back(frame);
        end
      end
      frames_total += burst.frames * sources.size();

      // Check the lists between the last capture and the first report, where one lies between
      if (burst.delay_ns * 1000 >
          longint'(burst.frames - 1 - burst.unreported) * LINE_RATE_EDGES * MAC_PERIOD_PS + 100_000) begin
        foreach (sources[i]) begin
          int s;
          s = sources[i];
          while (sfd_seen[s].size() < sfd_before[s] + burst.frames) @(negedge clk);
          wait_until_cycle(sfd_seen[s][$].capture_cycle + 2);
        end
        foreach (sources[i]) begin
          int s;
          int unsigned held;
          int unsigned dropped;
          s = sources[i];
          held = (burst.frames < CAPTURE_SLOTS) ? burst.frames : CAPTURE_SLOTS;
          dropped = (burst.frames > CAPTURE_SLOTS) ? burst.frames - CAPTURE_SLOTS : 0;
          note($sformatf("source %0d after the last capture: %0d waiting, %0d dropped, %0d reports judged",
                         s, m_src[s].captures.size(), m_src[s].capture_miss - dropped_before[s],
                         m_src[s].report_miss - unmatched_before[s] +
                         m_src[s].records_made - records_before[s]));
          if (m_src[s].captures.size() != held || m_src[s].capture_miss - dropped_before[s] != dropped ||
              m_src[s].report_miss != unmatched_before[s] || m_src[s].records_made != records_before[s])
            fail($sformatf("%s, source %0d after the last capture: %0d waiting and %0d dropped, expected %0d and %0d with no report judged",
                           burst.what, s, m_src[s].captures.size(),
                           m_src[s].capture_miss - dropped_before[s], held, dropped));
        end
      end
      pop_while_traffic();

      // Check the model's counts and the records read against the burst
      foreach (sources[i]) begin
        int s;
        int unsigned dropped;
        int unsigned unmatched;
        int unsigned records;
        int unsigned seen;
        int unsigned stray;
        s = sources[i];
        dropped = m_src[s].capture_miss - dropped_before[s];
        unmatched = m_src[s].report_miss - unmatched_before[s];
        records = m_src[s].records_made - records_before[s];
        seen = 0;
        stray = 0;
        for (int f = 0; f < seq_ids[s].size(); f++) begin
          bit popped;
          popped = record_seen.exists($sformatf("%0d:%0d", s, seq_ids[s][f]));
          if (f >= burst.frames - burst.kept) seen += popped;
          else stray += popped;
        end
        note($sformatf("source %0d: list at most %0d, %0d captures dropped, %0d reports without capture, %0d records made, %0d of the last %0d frames read",
                       s, list_peak[s], dropped, unmatched, records, seen, burst.kept));
        if (list_peak[s] != burst.peak)
          fail($sformatf("%s, source %0d: list grew to %0d captures, expected %0d", burst.what, s,
                         list_peak[s], burst.peak));
        if (dropped != burst.dropped || unmatched != burst.unmatched || records != burst.kept)
          fail($sformatf("%s, source %0d: model dropped %0d captures, missed %0d reports and made %0d records, expected %0d, %0d and %0d",
                         burst.what, s, dropped, unmatched, records, burst.dropped, burst.unmatched,
                         burst.kept));
        if (seen != burst.kept || stray != 0)
          fail($sformatf("%s, source %0d: %0d of the last %0d frames read, %0d earlier frames read",
                         burst.what, s, seen, burst.kept, stray));
        dropped_total[s] += burst.dropped;
        unmatched_total[s] += burst.unmatched;
        records_total += records;
      end

      // Read the miss counters
      foreach (sources[i])
        expect_register(PR_MISS + 12'(4 * sources[i]),
                        {16'(dropped_total[sources[i]]), 16'(unmatched_total[sources[i]])}, '1,
                        $sformatf("MISS of source %0d", sources[i]));
    end
    list_watch = 0;

    // Sweep the oldest report, then the newest, around a capture on the full list
    sweep_full_list(sources, 0, records_total, frames_total);
    sweep_full_list(sources, 1, records_total, frames_total);

    // Check that every record was read, and total the counts
    expect_all_read("capture list full");
    check_miss_counters("capture list full");
    begin
      int unsigned dropped;
      int unsigned unmatched;
      dropped = 0;
      unmatched = 0;
      foreach (sources[i]) begin
        dropped += m_src[sources[i]].capture_miss;
        unmatched += m_src[sources[i]].report_miss;
      end
      note($sformatf("%0d frames on %0d sources: %0d captures dropped, %0d reports without capture, %0d records",
                     frames_total, sources.size(), dropped, unmatched, records_total));
    end
  endtask

  task automatic t_fifo_full();
    int unsigned made;
    logic [31:0] data;
    int unsigned overflow_expected;
    longint at_ps;
    bit accepted;
    test_start("ptp_fifo_full");
    overflow_possible = 1;
    set_time(48'd5, 30'd0);
    set_slave(1, 8'd0);
    servo_enable(1);
    u_gm.start($time, 5, 0.0, 0.0);

    // Fill without reading
    for (int s = 0; s < SOURCES; s++) queue_mixed(s, 12, LINE_RATE_EDGES);
    wait_traffic_done();
    send_sync(1, 16'd900, at_ps);
    wait_cycles(REPORT_WAIT + 64);
    made = 0;
    for (int s = 0; s < SOURCES; s++) made += m_src[s].records_made;
    overflow_expected = (made > FIFO_DEPTH) ? made - FIFO_DEPTH : 0;
    note($sformatf("%0d records made into a FIFO of %0d", made, FIFO_DEPTH));
    expect_register(PR_OVERFLOW_COUNT, overflow_expected, '1, "overflow count when full");
    expect_register(PR_STATUS, FIFO_DEPTH << 16, 32'h00FF_0000, "records held");
    expect_register(PR_IRQ_STATUS, 32'h3, 32'h3, "record and overflow interrupts");

    // The Sync table takes the Sync that the full FIFO dropped
    write_sample(follow_up_of(at_ps, 16'd900, 0), accepted);
    wait_cycles(SERVO_LAG + 12);
    expect_register(PR_SERVO_DROPS, 32'd0, '1, "sample of a Sync dropped by the full FIFO");

    // Reads while full and traffic goes on
    for (int s = 0; s < SOURCES; s++) queue_mixed(s, 6, LINE_RATE_EDGES);
    pop_while_traffic();
    made = 0;
    for (int s = 0; s < SOURCES; s++) made += m_src[s].records_made;
    expect_register(PR_OVERFLOW_COUNT, made - records_popped, '1,
                    "overflow count against records made and read");
    if (records_skipped + overflow_expected < records_skipped)
      fail("record count overflow");
    note($sformatf("%0d made, %0d read, %0d skipped as dropped", made, records_popped,
                   records_skipped));
    servo_enable(0);
  endtask

  // Resets

  task automatic wait_window_over(int s, longint limit = 100_000);
    longint start;
    start = cycle;
    while ((reset_requests[s] != 0 || reset_armed[s] ||
            flags_seen[s] < flag_log[s].size()) && cycle - start < limit)
      wait_cycles(8);
    if (reset_requests[s] != 0) fail($sformatf("source %0d reset never started", s));
    if (quiet_windows[s].size() != 0) wait_until_cycle(quiet_windows[s][$].last + 16);
    wait_cycles(16);
  endtask

  task automatic t_mac_reset_alone();
    int counts[$];
    bit popped;
    test_start("ptp_mac_reset_alone");
    skew_max_ps = 1700;
    set_time(48'd3, 30'd0);
    counts = '{1, 5, 15};
    for (int s = 0; s < SOURCES; s++) begin
      foreach (counts[c]) begin
        reset_after_count[s] = counts[c];
        reset_armed[s] = 1;
        reset_requests[s] = 2 + random_below(3);
        note($sformatf("source %0d: reset at count %0d", s, counts[c]));
        while (reset_requests[s] != 0) begin
          for (int q = 0; q < SOURCES; q++)
            if (frames_to_send[q].size() < 4) queue_mixed(q, 8, LINE_RATE_EDGES + random_below(40));
          pop_record(popped);
        end
        wait_window_over(s);
      end
    end

    // Core reset at MAC count 9 of source 0
    for (int q = 0; q < SOURCES; q++) queue_mixed(q, 24, LINE_RATE_EDGES);
    while (g_source[0].u_mac.count != 4'd9) @(negedge clk);
    wait_cycles(6);
    apply_reset(12);
    note("core reset at MAC count 9");
    wait_cycles(QUIET_CYCLES + 2);
    for (int s = 0; s < SOURCES; s++) set_comp(s, 16'(timestamp_comp_ns));
    set_time(48'd4, 30'd0);
    pop_while_traffic();
    expect_all_read("MAC resets");
    check_miss_counters("MAC resets");
  endtask

  task automatic t_reset_midtraffic();
    logic [31:0] data;
    test_start("ptp_reset_midtraffic");
    set_time(48'd9, 30'd0);
    for (int s = 0; s < SOURCES; s++) queue_mixed(s, 30, LINE_RATE_EDGES);
    wait_cycles(draw("cycles of traffic before the core reset", 4000, 1000, 8000));

    // Core reset, then an access in the first cycle after it ends
    @(negedge clk);
    rst_n = 0;
    repeat (10) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    apb_accepted(PR_PPS_WIDTH, 32'd77, "write in the first cycle after the core reset");
    expect_register(PR_PPS_WIDTH, 32'd77, '1, "PPS_WIDTH after the reset");
    for (int s = 0; s < SOURCES; s++) set_comp(s, 16'(timestamp_comp_ns));
    set_time(48'd10, 30'd0);

    // MAC resets alone, each followed by an SFD in the first MAC cycle after it
    for (int s = 0; s < SOURCES; s++) begin
      bit popped;
      longint start;
      start = cycle;
      while ((frames_to_send[s].size() != 0 || !mac_idle[s]) && cycle - start < 100_000)
        pop_record(popped);
      restart_idle[s] = 0;
      reset_requests[s] = 2;
      frames_to_send[s].push_back(event_frame(s, 4'd2, 600_000));
      queue_mixed(s, 3, LINE_RATE_EDGES, 600_000);
      while (reset_requests[s] != 0) pop_record(popped);
      wait_window_over(s);
      restart_idle[s] = 6;
    end
    pop_while_traffic();
    expect_all_read("reset in mid-traffic");
    check_miss_counters("reset in mid-traffic");
  endtask

  // Servo

  task automatic servo_setup(real master_ppm, real away_ns);
    longint msec;
    real mns;
    set_slave(sync_port, 8'd0);
    set_comp(2 * sync_port, 16'(timestamp_comp_ns));
    u_gm.start($time, 2000, 100_000.0, master_ppm);
    u_gm.time_at($time + 60_000, msec, mns);
    set_time(48'(msec), 30'(longint'(mns + away_ns)));
  endtask

  // Status after the last result, and the true offset at the last Sync
  task automatic servo_status(output bit locked, output real offset_ns);
    logic [31:0] status;
    apb_read(PR_STATUS, status);
    locked = status[2];
    offset_ns = (sync_seen_ps.size() != 0) ? true_offset_at(sync_seen_ps[$]) : 0.0;
  endtask

  // Take sample results until lock or the limit, and return how many it took
  task automatic run_until_lock(int unsigned limit, output int unsigned samples);
    bit locked;
    real offset;
    samples = 0;
    locked = 0;
    while (!locked && samples < limit) begin
      wait_results(1);
      wait_cycles(4);
      samples++;
      servo_status(locked, offset);
      note($sformatf("sample %0d: %s, offset %0d ns, true offset at the last Sync %.2f ns, adjustment %0d, locked %b",
                     samples, servo_log[$].kind.name(), servo_log[$].offset_floor, offset,
                     m_servo.adjustment, locked));
    end
  endtask

  task automatic t_servo_lock();
    int unsigned samples;
    real worst;
    bit locked;
    real offset;
    int unsigned first_pi;
    test_start("ptp_servo_lock", 7);
    park_all_but('{0});
    servo_setup(100.0, 500.0);
    servo_enable(1);
    start_syncs();
    run_until_lock(32, samples);
    if (!m_servo.locked) fail("not locked within 32 samples");
    else note($sformatf("locked after %0d samples", samples));

    // Offset bound once locked
    worst = 0.0;
    for (int i = 0; i < 16; i++) begin
      wait_results(1);
      wait_cycles(4);
      servo_status(locked, offset);
      if (offset > worst || -offset > worst) worst = (offset < 0) ? -offset : offset;
      if (!locked) fail("lock lost in the steady state");
    end
    note($sformatf("offset after lock within %.2f ns over 16 samples", worst));
    if (worst > 20.0) fail($sformatf("offset %.2f ns beyond 20 ns after lock", worst));

    // Local clock 100 ns ahead: the first adjustment is negative
    step_time(0, 48'd0, 30'd100);
    first_pi = servo_log.size();
    wait_results(3);
    for (int i = first_pi; i < servo_log.size(); i++) begin
      if (servo_log[i].kind == ref_servo::RESULT_ADJUST) begin
        note($sformatf("first adjustment with the clock 100 ns ahead: %0d at offset %0d ns",
                       servo_log[i].adjustment, servo_log[i].offset_floor));
        if (servo_log[i].adjustment >= 0) fail("first adjustment with the clock ahead is not negative");
        if (servo_log[i].offset_floor < 90) fail("offset with the clock 100 ns ahead below 90 ns");
        break;
      end
    end
    run_until_lock(32, samples);
    note($sformatf("locked again after %0d samples", samples));
    stop_syncs();
    servo_enable(0);
  endtask

  task automatic t_servo_jump();
    real lags[$];
    int unsigned samples;
    int unsigned steps;
    int unsigned start;
    test_start("ptp_servo_jump", 7);
    park_all_but('{0});
    servo_setup(20.0, 300.0);
    servo_enable(1);
    start_syncs();
    lags = '{0.5, 1.3, 2.5};
    foreach (lags[l]) begin
      bit locked;
      real offset;
      int unsigned step_sample;
      sync_lag = lags[l];
      run_until_lock(40, samples);
      if (!m_servo.locked) fail($sformatf("lag %.1f: no lock before the jump", lags[l]));
      wait_cycles(2000);
      start = servo_log.size();
      u_gm.jump($time, 50_000.0);
      note($sformatf("lag %.1f intervals: master jumps 50 us", lags[l]));

      // Samples from the jump until the step and lock again, then three more
      samples = 0;
      step_sample = 0;
      locked = 0;
      while (samples < 40 && !(step_sample != 0 && locked)) begin
        wait_results(1);
        wait_cycles(4);
        samples++;
        if (servo_log[$].kind == ref_servo::RESULT_STEP && step_sample == 0) step_sample = samples;
        servo_status(locked, offset);
        note($sformatf("sample %0d after the jump: %s, offset %0d ns, locked %b", samples,
                       servo_log[$].kind.name(), servo_log[$].offset_floor, locked));
      end
      wait_results(3);
      steps = 0;
      for (int i = start; i < servo_log.size(); i++)
        if (servo_log[i].kind == ref_servo::RESULT_STEP) steps++;
      note($sformatf("lag %.1f: %0d step at sample %0d after the jump, lock after %0d samples, %0d stale samples so far",
                     lags[l], steps, step_sample, samples, m_servo.stale_count));
      if (steps != 1) fail($sformatf("lag %.1f: %0d steps after the jump", lags[l], steps));
      if (!locked || samples - step_sample > 32)
        fail($sformatf("lag %.1f: not locked within 32 samples of the step", lags[l]));
    end
    stop_syncs();
    servo_enable(0);
  endtask

  task automatic t_holdover();
    int unsigned samples;
    test_start("ptp_holdover", 7);
    park_all_but('{0});
    apb_accepted(PR_HOLDOVER_TIMEOUT, 32'd40, "HOLDOVER_TIMEOUT 40");
    apb_accepted(PR_HOLDOVER_LIMIT, 32'd40, "HOLDOVER_LIMIT 40");
    servo_setup(30.0, 100.0);
    servo_enable(1);
    start_syncs();
    run_until_lock(32, samples);

    // Samples stop for twice the holdover limit
    stop_syncs();
    wait_cycles(2 * 1024 * 40 + 1024 * 40 + 2000);
    if (m_clock.valid) fail("time still valid after the holdover limit");
    expect_register(PR_STATUS, 32'h0000_000A, 32'h0000_000F, "holdover, time invalid");
    expect_register(PR_IRQ_STATUS, 32'h0000_0070, 32'h0000_0070, "holdover interrupts");

    // Resumed 200 ns away
    u_gm.jump($time, 200.0);
    start_syncs();
    wait_results(1);
    wait_cycles(12);
    if (!m_clock.valid) fail("time not valid one sample after resuming");
    else note("time valid one sample after resuming");
    run_until_lock(32, samples);
    note($sformatf("locked after %0d samples once resumed", samples + 1));
    if (!m_servo.locked) fail("no lock within 32 samples after holdover");
    stop_syncs();
    servo_enable(0);
  endtask

  task automatic t_servo_mode();
    int unsigned samples;
    test_start("ptp_servo_mode", 7);
    park_all_but('{0});
    servo_setup(0.0, 50.0);

    // Software frequency while off, then on without a jump
    set_adjust(123_456);
    wait_cycles(20);
    set_adjust(-3_000_000);
    wait_cycles(20);
    servo_enable(1);
    apb_refused(PR_ADJUST, 32'd5, RERR_SERVO_ON, "ADJUST with the servo on");
    expect_register(PR_ADJUST_IN_FORCE, 32'(-3_000_000), '1, "adjustment kept when the servo starts");

    // The first sample steps even when small
    start_syncs();
    wait_results(1);
    if (servo_log[$].kind != ref_servo::RESULT_STEP) fail("first sample did not step");
    else note($sformatf("first sample stepped by %0d ns", servo_log[$].offset_floor));
    run_until_lock(32, samples);

    // Off keeps the adjustment, on again starts from it
    stop_syncs();
    wait_cycles(40_000);
    servo_enable(0);
    expect_register(PR_ADJUST_IN_FORCE, 32'(m_servo.adjustment), '1, "adjustment kept when off");
    set_adjust(2_000);
    wait_cycles(30);
    servo_enable(1);
    start_syncs();
    wait_results(3);

    // Off while a sample is in progress abandons it
    while (!sample_live) @(negedge clk);
    wait_cycles(10);
    servo_enable(0);
    stop_syncs();
    wait_cycles(80);
    expect_register(PR_STATUS, 32'h0, 32'h0000_000E, "servo off, unlocked, no holdover");
  endtask

  task automatic t_servo_open_loop();
    longint at_ps;
    bit accepted;
    int unsigned rounds;
    test_start("ptp_servo_open_loop", 7);
    park_all_but('{0});
    set_slave(0, 8'd0);
    set_time(48'd600, 30'd999_990_000);
    u_gm.start($time, 600, 999_990_000.0, 0.0);
    servo_enable(1);
    rounds = draw("samples", 40, 20, 60);
    for (int i = 0; i < rounds; i++) begin
      follow_up_t f;
      longint shift_ns;
      int kind;
      send_sync(0, sync_seq, at_ps);
      wait_cycles(REPORT_WAIT + 40);
      f = follow_up_of(at_ps, sync_seq, int'(random_below(3000)));

      // Draw the offset by moving the origin, and the gains and thresholds
      kind = int'(random_below(8));
      case (kind)
        0: shift_ns = longint'(random_below(20)) - 10;
        1: shift_ns = longint'(random_below(20_000)) - 10_000;
        2: shift_ns = longint'(random_below(2_000_000)) - 1_000_000;
        3: shift_ns = longint'(random_below(4)) * 1_000_000_000 - 2_000_000_000;
        4: shift_ns = 9_999 - longint'(random_below(2));
        5: shift_ns = -9_999 - longint'(random_below(2));
        default: shift_ns = longint'(random_below(400)) - 200;
      endcase

      // Draw a new correction and move the origin by it and by the shift, in 2^-16 ns
      begin
        logic signed [127:0] total;
        logic signed [127:0] origin;
        longint corr_ns;
        total = (128'(f.sec) * 128'(NS_PER_SEC) + 128'(f.ns)) * 65536 +
            128'(f.corr_ns) * 65536 + 128'(f.corr_frac);
        corr_ns = longint'(random_below(2_000_000)) - 1_000_000;
        origin = total - 128'(corr_ns) * 65536 - 128'(shift_ns) * 65536;
        f.corr_ns = corr_ns;
        f.corr_frac = origin[15:0];
        origin = origin >>> 16;
        f.sec = 48'(origin / 128'(NS_PER_SEC));
        f.ns = 30'(origin % 128'(NS_PER_SEC));
      end
      if (random_below(4) == 0)
        apb_accepted(PR_KP, {10'd0, 6'(random_below(48)), 16'(random_below(65536))}, "KP drawn");
      if (random_below(4) == 0)
        apb_accepted(PR_KI, {10'd0, 6'(random_below(48)), 16'(random_below(65536))}, "KI drawn");
      if (random_below(6) == 0) apb_accepted(PR_LOCK_COUNT, 32'(1 + random_below(4)), "LOCK_COUNT");
      if (random_below(8) == 0) f.seq_id = f.seq_id + 16'd1000;
      write_sample(f, accepted);
      wait_cycles(SERVO_LAG + 20);
      if (servo_log.size() != 0)
        note($sformatf("sample %0d: shift %0d ns, result %s, offset %0d ns, adjustment %0d", i,
                       shift_ns, servo_log[$].kind.name(), servo_log[$].offset_floor,
                       servo_log[$].adjustment));
      expect_register(PR_ADJUST_IN_FORCE, 32'(m_clock.adjust_force), '1, "adjustment in force");
      expect_register(PR_LAST_OFFSET, 32'(m_servo.last_offset), '1, "last offset");
      expect_register(PR_SERVO_DROPS, {16'(m_servo.stale_count), 16'(m_servo.miss_count)}, '1,
                      "sample drops");
      if (random_below(10) == 0) begin
        step_time(random_below(2), 48'd0, 30'(random_below(1000)));
        wait_cycles(20);
      end
      sync_seq++;
    end
    expect_register(PR_IRQ_STATUS, {24'd0, m_irq}, 32'hFC, "servo interrupts");
    servo_enable(0);
  endtask

  // Registers

  task automatic t_register_ranges();
    logic [11:0] unmapped[$];
    test_start("ptp_register_ranges");

    // Strobes and addresses
    apb_refused(PR_CTRL, 32'd1, RERR_STRB, "CTRL with strobe 0x7", 4'h7);
    apb_refused(12'h01C, 32'd1, RERR_STRB, "unmapped with strobe 0x1", 4'h1);
    unmapped = '{12'h01C, 12'h054, 12'h05C, 12'h0AC, 12'h0BC, 12'h0D0, 12'h0FC, 12'h140, 12'h17C,
                 12'h1C0, 12'h800, 12'hFFC};
    if (PORTS < 8) begin
      unmapped.push_back(PR_COMP + 12'(8 * PORTS));
      unmapped.push_back(PR_MISS + 12'(8 * PORTS + 4));
    end
    foreach (unmapped[i]) begin
      apb_refused(unmapped[i], 32'd1, RERR_ADDR, $sformatf("write of unmapped 0x%03h", unmapped[i]));
      read_refused(unmapped[i], "unmapped read");
    end

    // Refuse the per-source registers of missing ports, while every present COMP is non-zero
    for (int p = PORTS; p < 8; p++) begin
      for (int d = 0; d < 2; d++) begin
        read_refused(PR_COMP + 12'(8 * p + 4 * d), $sformatf("COMP of missing port %0d", p));
        read_refused(PR_MISS + 12'(8 * p + 4 * d), $sformatf("MISS of missing port %0d", p));
        apb_refused(PR_COMP + 12'(8 * p + 4 * d), 32'd7, RERR_ADDR,
                    $sformatf("write of COMP of missing port %0d", p));
      end
    end
    apb_refused(PR_ID, 32'd1, RERR_ADDR, "write of ID");
    apb_refused(PR_STATUS, 32'd1, RERR_ADDR, "write of STATUS");
    apb_refused(PR_REC0, 32'd1, RERR_ADDR, "write of REC0");
    apb_refused(PR_MISS, 32'd1, RERR_ADDR, "write of MISS");
    apb_refused(PR_CLAMP, 32'd1, RERR_ADDR, "write of CLAMP");

    // Opcode and time ranges
    apb_write(PR_TIME_NS, 32'd999_999_999);
    apb_refused(PR_CLOCK_CMD, 32'd0, RERR_OPCODE, "CLOCK_CMD opcode 0");
    apb_accepted(PR_CLOCK_CMD, 32'(CMD_SET), "set at 999,999,999 ns");
    wait_command_free();
    apb_write(PR_TIME_NS, 32'd1_000_000_000);
    apb_refused(PR_CLOCK_CMD, 32'(CMD_SET), RERR_RANGE, "set at 10^9 ns");
    apb_refused(PR_CLOCK_CMD, 32'd0, RERR_OPCODE, "opcode 0 before the range");
    apb_write(PR_TIME_NS, 32'd0);
    apb_write(PR_TIME_SEC_HI, 32'h0000_8000);
    apb_refused(PR_CLOCK_CMD, 32'(CMD_FORWARD), RERR_RANGE, "step of 2^47 s");
    apb_refused(PR_CLOCK_CMD, 32'(CMD_BACKWARD), RERR_RANGE, "step back of 2^47 s");
    apb_accepted(PR_CLOCK_CMD, 32'(CMD_SET), "set with seconds bit 47");
    wait_command_free();
    apb_write(PR_TIME_SEC_HI, 32'h0000_7FFF);
    apb_accepted(PR_CLOCK_CMD, 32'(CMD_FORWARD), "step of 2^47 - 1 s");
    wait_command_free();
    apb_write(PR_TIME_SEC_HI, 32'h0);

    // Nominal increment
    apb_write(PR_NOMINAL_FRAC, 32'd0);
    apb_refused(PR_NOMINAL_NS, 32'h0000_0010, RERR_RANGE, "nominal zero with bit 4 set");
    apb_accepted(PR_NOMINAL_NS, 32'd2, "nominal 2 ns");
    apb_refused(PR_NOMINAL_NS, 32'd2, RERR_BUSY, "nominal while busy");
    wait_until_cycle(last_nominal_setup + 49);
    apb_refused(PR_NOMINAL_NS, 32'd2, RERR_BUSY, "nominal at S + 49");
    wait_cycles(60);
    apb_write(PR_NOMINAL_FRAC, 32'h0000_0001);
    apb_accepted(PR_NOMINAL_NS, 32'd0, "nominal of 2^-32 ns");
    wait_until_cycle(last_nominal_setup + 50);
    apb_write(PR_NOMINAL_FRAC, 32'hE000_0000);
    wait_until_cycle(last_nominal_setup + 50);
    apb_accepted(PR_NOMINAL_NS, 32'd1, "nominal of 1.875 ns at S + 50 or later");

    // Gains, thresholds and counts at and beyond their limits
    apb_accepted(PR_KP, {10'd0, 6'd47, 16'hFFFF}, "KP shift 47");
    apb_refused(PR_KP, {10'd0, 6'd48, 16'h0001}, RERR_RANGE, "KP shift 48");
    apb_refused(PR_KP, {10'd0, 6'd63, 16'h0001}, RERR_RANGE, "KP shift 63");
    apb_accepted(PR_KI, {10'd0, 6'd47, 16'h0000}, "KI shift 47");
    apb_refused(PR_KI, {10'd0, 6'd48, 16'h0000}, RERR_RANGE, "KI shift 48");
    apb_accepted(PR_STEP_THRESHOLD, 32'h00FF_FFFF, "STEP_THRESHOLD 2^24 - 1");
    apb_accepted(PR_STEP_THRESHOLD, 32'd1, "STEP_THRESHOLD 1");
    apb_refused(PR_STEP_THRESHOLD, 32'h0100_0000, RERR_RANGE, "STEP_THRESHOLD 2^24");
    apb_refused(PR_STEP_THRESHOLD, 32'd0, RERR_RANGE, "STEP_THRESHOLD 0");
    apb_accepted(PR_LOCK_THRESHOLD, 32'h0000_FFFF, "LOCK_THRESHOLD 65,535");
    apb_refused(PR_LOCK_THRESHOLD, 32'h0001_0000, RERR_RANGE, "LOCK_THRESHOLD 65,536");
    apb_accepted(PR_LOCK_THRESHOLD, 32'd1, "LOCK_THRESHOLD 1");
    apb_accepted(PR_LOCK_COUNT, 32'd255, "LOCK_COUNT 255");
    apb_refused(PR_LOCK_COUNT, 32'd256, RERR_RANGE, "LOCK_COUNT 256");
    apb_accepted(PR_LOCK_COUNT, 32'd1, "LOCK_COUNT 1");
    apb_accepted(PR_HOLDOVER_TIMEOUT, 32'h00FF_FFFF, "HOLDOVER_TIMEOUT 2^24 - 1");
    apb_refused(PR_HOLDOVER_TIMEOUT, 32'h0000_0000, RERR_RANGE, "HOLDOVER_TIMEOUT 0");
    apb_accepted(PR_HOLDOVER_LIMIT, 32'd1, "HOLDOVER_LIMIT 1");
    apb_refused(PR_HOLDOVER_LIMIT, 32'h0100_0000, RERR_RANGE, "HOLDOVER_LIMIT 2^24");
    apb_accepted(PR_PPS_WIDTH, 32'd1, "PPS_WIDTH 1");
    apb_accepted(PR_PPS_WIDTH, 32'h00FF_FFFF, "PPS_WIDTH 2^24 - 1");
    apb_refused(PR_PPS_WIDTH, 32'h0100_0000, RERR_RANGE, "PPS_WIDTH 2^24");
    apb_accepted(PR_PPS_WIDTH, 32'd100, "PPS_WIDTH 100");
    apb_accepted(PR_SLAVE, 32'(PORTS - 1), "SLAVE last port");
    if (PORTS < 8) begin
      apb_refused(PR_SLAVE, 32'(PORTS), RERR_RANGE, "SLAVE port PORTS");
      apb_refused(PR_SLAVE, 32'h0000_FF07, RERR_RANGE, "SLAVE port 7");
    end
    apb_accepted(PR_SLAVE, 32'd0, "SLAVE port 0");

    // Samples: servo off, ranges, busy
    apb_write(PR_SAMPLE_NS, 32'd1_000_000_000);
    apb_refused(PR_SAMPLE_SEQ, 32'd1, RERR_RANGE, "sample at 10^9 ns with the servo off");
    apb_write(PR_SAMPLE_NS, 32'd999_999_999);
    apb_refused(PR_SAMPLE_SEQ, 32'd1, RERR_SERVO_OFF, "sample with the servo off");
    servo_enable(1);
    apb_refused(PR_ADJUST, 32'd1, RERR_SERVO_ON, "ADJUST with the servo on");
    apb_write(PR_SAMPLE_DELAY_NS, 32'd1_000_000_000);
    apb_refused(PR_SAMPLE_SEQ, 32'd1, RERR_RANGE, "delay of 10^9 ns");
    apb_write(PR_SAMPLE_DELAY_NS, 32'd999_999_999);
    apb_write(PR_SAMPLE_CORR_NS, 32'(1_000_000_000));
    apb_refused(PR_SAMPLE_SEQ, 32'd1, RERR_RANGE, "correction of 10^9 ns");
    apb_write(PR_SAMPLE_CORR_NS, 32'(-1_000_000_000));
    apb_refused(PR_SAMPLE_SEQ, 32'd1, RERR_RANGE, "correction of -10^9 ns");
    apb_write(PR_SAMPLE_CORR_NS, 32'(-999_999_999));
    apb_accepted(PR_SAMPLE_SEQ, 32'd1, "sample at the range limits");
    wait_until_cycle(last_sample_setup + 41);
    apb_refused(PR_SAMPLE_SEQ, 32'd2, RERR_BUSY, "sample in the result cycle of the last");
    apb_write(PR_SAMPLE_CORR_NS, 32'(999_999_999));
    wait_cycles(50);
    apb_accepted(PR_SAMPLE_SEQ, 32'd3, "sample");
    wait_until_cycle(last_sample_setup + 42);
    apb_accepted(PR_SAMPLE_SEQ, 32'd4, "sample in the cycle after the result cycle");
    apb_refused(PR_SAMPLE_SEQ, 32'd5, RERR_BUSY, "sample while busy");
    wait_cycles(50);
    servo_enable(0);
    wait_cycles(50);
    expect_register(PR_SERVO_DROPS, 32'h0000_0003, '1, "three samples counted missing");

    // Every register readable once more, against the model
    for (int a = 0; a < 12'h0D0; a += 4) begin
      logic [31:0] data;
      bit writable;
      if ({a[11:2], 2'b00} == PR_REC0) continue;
      if (register_mapped(12'(a), writable)) apb_read(12'(a), data);
    end
  endtask

  // Random

  task automatic t_random();
    int unsigned rounds;
    bit popped;
    test_start("ptp_random");
    skew_max_ps = draw("skew in ps", 1700, 0, 1800);
    set_time(48'(draw("start second", 12, 0, 1_000_000)), 30'(draw("start ns", 5, 0, 999_999_999)));
    rounds = draw("rounds", 6, 4, 10);
    for (int r = 0; r < rounds; r++) begin
      int action;
      for (int s = 0; s < SOURCES; s++)
        queue_mixed(s, draw("frames", 6, 0, 12), LINE_RATE_EDGES + draw("gap", 0, 0, 200));
      action = draw("action", r % 5, 0, 4);
      case (action)
        0: step_time(draw("step back", 0, 0, 1), 48'(draw("step seconds", 0, 0, 3)),
                     30'(draw("step ns", 777, 0, 999_999_999)));
        1: set_adjust(draw("adjustment", 100_000, -5_000_000, 5_000_000));
        2: begin
          int s;
          s = draw("source to reset", 1, 0, SOURCES - 1);
          reset_requests[s] = draw("reset edges", 2, 1, 5);
          while (reset_requests[s] != 0) pop_record(popped);
          wait_window_over(s);
        end
        3: set_comp(draw("source", 0, 0, SOURCES - 1), 16'(draw("COMP", 6, 0, 2000)));
        default: apb_accepted(PR_PPS_WIDTH, 32'(draw("PPS_WIDTH", 9, 1, 1000)), "PPS_WIDTH");
      endcase
      pop_while_traffic();
    end
    timestamp_comp_ns = 6;
    expect_all_read("random");
    check_miss_counters("random");
  endtask

  task automatic run_test(string name, output bit found);
    found = 1;
    case (name)
      "ptp_clock_exact": t_clock_exact();
      "ptp_set_step": t_set_step();
      "ptp_timestamps_all_ports": t_timestamps_all_ports();
      "ptp_report_timing": t_report_timing();
      "ptp_report_same_cycle": t_report_same_cycle();
      "ptp_capture_list_full": t_capture_list_full();
      "ptp_fifo_full": t_fifo_full();
      "ptp_mac_reset_alone": t_mac_reset_alone();
      "ptp_servo_open_loop": t_servo_open_loop();
      "ptp_servo_lock": t_servo_lock();
      "ptp_servo_jump": t_servo_jump();
      "ptp_holdover": t_holdover();
      "ptp_servo_mode": t_servo_mode();
      "ptp_register_ranges": t_register_ranges();
      "ptp_reset_midtraffic": t_reset_midtraffic();
      "ptp_random": t_random();
      default: found = 0;
    endcase
  endtask
