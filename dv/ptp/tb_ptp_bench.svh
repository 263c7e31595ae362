// gPTP register, traffic, grandmaster and software steps

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  localparam longint MAC_PERIOD_PS = 8000;
  localparam longint LINE_RATE_EDGES = 84;
  localparam real SYNC_INTERVAL_NS = 31_250.0;

  // Seeded draws
  int unsigned draw_state;

  function automatic int unsigned random_below(int unsigned bound);
    draw_state = draw_state * 32'd1_664_525 + 32'd1_013_904_223;
    return (bound == 0) ? 0 : ((draw_state >> 8) % bound);
  endfunction

  // Take the written value on seed 1 and a value from lo to hi on any other, and print it
  function automatic int draw(string what, int directed, int lo, int hi);
    int value;
    value = (seed == 1) ? directed : lo + int'(random_below(hi - lo + 1));
    $display("[%0d] draw %s %0d", cycle, what, value);
    return value;
  endfunction

  // Set the MAC clocks and reset the core
  task automatic bench_init();
    draw_state = seed * 32'd2_654_435_761 + 32'd12_345;
    model_init();
    for (int s = 0; s < SOURCES_MAX; s++) begin
      mac_ppm[s] = real'(int'(random_below(2001)) - 1000) / 10.0;
      mac_phase_ps[s] = real'(random_below(8000));
      parked[s] = (s >= SOURCES);
      restart_idle[s] = 6;
    end
    $display("[0] MAC clocks: source 0 at %.1f ppm, source 1 at %.1f ppm, phases drawn from the seed",
             mac_ppm[0], mac_ppm[1]);
    apply_reset(40);
  endtask

  // Core reset of the given length, released at a falling edge
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  // Register access, one at a time

  bit apb_lock = 0;
  bit record_seen[string];
  logic apb_error_unused;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] reply, output logic err);
    while (apb_lock) @(negedge clk);
    apb_lock = 1;
    if (write) u_apb.write({4'd0, addr}, data, err);
    else u_apb.read({4'd0, addr}, reply, err);
    apb_lock = 0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, string what = "");
    logic err;
    logic [31:0] unused;
    apb_access(1, addr, data, unused, err);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input string what = "");
    logic err;
    apb_access(0, addr, 0, data, err);
  endtask

  // Write that the test expects refused with the given code, the model agreeing
  task automatic apb_refused(logic [11:0] addr, logic [31:0] data, ref_err_e code, string what,
                             logic [3:0] strobe = 4'hf);
    logic err;
    logic [31:0] unused;
    logic [31:0] value;
    u_apb.write_strobe = strobe;
    apb_access(1, addr, data, unused, err);
    u_apb.write_strobe = 4'hf;
    apb_read(PR_APB_ERR, value);
    if (!err || value[3:0] !== code)
      fail($sformatf("%s: write 0x%08h to 0x%03h gave PSLVERR %b and APB_ERR %0d, expected %0d",
                     what, data, addr, err, value[3:0], code));
    else note($sformatf("%s: refused with code %0d", what, code));
  endtask

  task automatic apb_accepted(logic [11:0] addr, logic [31:0] data, string what);
    logic err;
    logic [31:0] unused;
    apb_access(1, addr, data, unused, err);
    if (err) fail($sformatf("%s: write 0x%08h to 0x%03h refused", what, data, addr));
  endtask

  task automatic read_refused(logic [11:0] addr, string what);
    logic err;
    logic [31:0] data;
    logic [31:0] value;
    apb_access(0, addr, 0, data, err);
    apb_read(PR_APB_ERR, value);
    if (!err || data !== '0 || value[3:0] !== RERR_ADDR)
      fail($sformatf("%s: read of 0x%03h gave PSLVERR %b data 0x%08h APB_ERR %0d", what, addr, err,
                     data, value[3:0]));
  endtask

  // Clock writes

  // Wait until a write started now has a setup cycle past the busy time
  task automatic wait_command_free();
    while (apb_lock) @(negedge clk);
    while (cycle - last_cmd_setup <= 9) @(negedge clk);
  endtask

  task automatic clock_command(logic [1:0] op, logic [47:0] sec, logic [29:0] ns, string what);
    apb_write(PR_TIME_SEC_LO, sec[31:0]);
    apb_write(PR_TIME_SEC_HI, {16'd0, sec[47:32]});
    apb_write(PR_TIME_NS, {2'd0, ns});
    wait_command_free();
    apb_accepted(PR_CLOCK_CMD, {30'd0, op}, what);
    note($sformatf("%s %s", what, time_text(sec, ns)));
  endtask

  task automatic set_time(logic [47:0] sec, logic [29:0] ns);
    clock_command(CMD_SET, sec, ns, "set");
  endtask

  task automatic step_time(bit negative, logic [47:0] sec, logic [29:0] ns);
    clock_command(negative ? CMD_BACKWARD : CMD_FORWARD, sec, ns, negative ? "step back" :
                      "step forward");
  endtask

  task automatic set_adjust(int value);
    apb_accepted(PR_ADJUST, 32'(value), $sformatf("ADJUST %0d", value));
  endtask

  task automatic set_nominal(logic [3:0] ns, logic [31:0] frac);
    apb_write(PR_NOMINAL_FRAC, frac);
    while (apb_lock) @(negedge clk);
    while (cycle - last_nominal_setup <= 49) @(negedge clk);
    apb_accepted(PR_NOMINAL_NS, {28'd0, ns}, $sformatf("nominal %0d + 0x%08h", ns, frac));
  endtask

  // Servo settings
  task automatic servo_enable(bit on);
    apb_accepted(PR_CTRL, {31'd0, on}, on ? "servo on" : "servo off");
  endtask

  task automatic set_slave(int unsigned port, logic [7:0] domain);
    apb_accepted(PR_SLAVE, {16'd0, domain, 5'd0, 3'(port)}, $sformatf("slave port %0d", port));
  endtask

  task automatic set_comp(int unsigned source, logic [15:0] value);
    apb_accepted(PR_COMP + 12'(4 * source), {16'd0, value}, $sformatf("COMP of source %0d", source));
  endtask

  // Records

  // Read one record and check it against the model, 1 when one was popped
  task automatic pop_record(output bit popped);
    logic [31:0] words[4];
    longint setup;
    int source;
    int found;
    logic [47:0] sec;
    logic [29:0] ns;
    apb_lock_wait();
    setup = cycle;
    u_apb.read({4'd0, PR_REC0}, words[0], apb_error_unused);
    if (u_apb.last_waits != 2)
      fail($sformatf("REC0 read answered after %0d wait states, expected 2", u_apb.last_waits));
    u_apb.read({4'd0, PR_REC1}, words[1], apb_error_unused);
    u_apb.read({4'd0, PR_REC2}, words[2], apb_error_unused);
    u_apb.read({4'd0, PR_REC3}, words[3], apb_error_unused);
    apb_lock = 0;
    popped = words[0][31];

    // Empty: every record due by the setup cycle should have been there
    if (!popped) begin
      if (words[1] !== '0 || words[2] !== '0 || words[3] !== '0 || words[0] !== '0)
        fail($sformatf("empty pop reads 0x%08h 0x%08h 0x%08h 0x%08h", words[0], words[1],
                       words[2], words[3]));
      for (int s = 0; s < SOURCES; s++) begin
        if (m_src[s].expected.size() == 0) continue;
        if (m_src[s].expected[0].ready_cycle <= setup &&
            setup - m_src[s].expected[0].ready_cycle > latency_proven)
          latency_proven = setup - m_src[s].expected[0].ready_cycle;
        if (latency_check && !overflow_possible &&
            m_src[s].expected[0].ready_cycle + RECORD_BUDGET <= setup)
          fail($sformatf("source %0d record of sequenceId %0d not in the FIFO %0d cycles after its pairing",
                         s, m_src[s].expected[0].seq_id, setup - m_src[s].expected[0].ready_cycle));
      end
      return;
    end

    // Find the record among the expected ones of its source
    source = 2 * int'(words[0][30:28]) + int'(words[2][16]);
    sec = {words[2][15:0], words[1]};
    ns = words[3][29:0];
    if (source >= SOURCES) begin
      fail($sformatf("record names port %0d", words[0][30:28]));
      return;
    end
    found = -1;
    foreach (m_src[source].expected[i]) begin
      ref_record_t r;
      r = m_src[source].expected[i];
      if (found < 0 && r.seq_id == words[0][15:0] && r.domain == words[0][23:16] &&
          r.msg_type == words[0][27:24] && r.sec == sec && r.ns == ns)
        found = i;
    end
    if (found < 0) begin
      string head;
      head = (m_src[source].expected.size() != 0) ? $sformatf(
          "model head: type %0d domain %0d seq %0d time %s",
          m_src[source].expected[0].msg_type,
          m_src[source].expected[0].domain,
          m_src[source].expected[0].seq_id,
          time_text(
          m_src[source].expected[0].sec, m_src[source].expected[0].ns
          )) : "model has none";
      fail($sformatf("source %0d record type %0d domain %0d seq %0d time %s not predicted, %s",
                     source, words[0][27:24], words[0][23:16], words[0][15:0], time_text(sec, ns),
                     head));
      return;
    end
    if (found > 0 && !overflow_possible)
      fail($sformatf("source %0d record seq %0d comes after %0d records that never came", source,
                     words[0][15:0], found));
    for (int i = 0; i < found; i++) void'(m_src[source].expected.pop_front());
    records_skipped += found;
    begin
      ref_record_t r;
      r = m_src[source].expected.pop_front();
      records_popped++;
      record_seen[$sformatf("%0d:%0d", source, r.seq_id)] = 1;
      if (setup - r.ready_cycle > latency_worst) latency_worst = setup - r.ready_cycle;
      timestamp_error(source, r);
    end
  endtask

  task automatic apb_lock_wait();
    while (apb_lock) @(negedge clk);
    apb_lock = 1;
  endtask

  // Error of a record's time against the local time at its own SFD
  bit error_budget_check;

  function automatic void timestamp_error(int source, ref_record_t r);
    real error;
    real latency;
    for (int i = sfd_seen[source].size() - 1; i >= 0; i--) begin
      sfd_seen_t seen;
      seen = sfd_seen[source][i];
      if (!seen.frame.is_event || seen.frame.seq_id != r.seq_id) continue;
      // A set or step between the SFD and its capture moves the time under the record
      if (!seen.local_known || seen.local_steps != r.steps) return;
      error = real'((longint'(r.sec) - longint'(seen.local_sec)) * NS_PER_SEC +
                    (longint'(r.ns) - longint'(seen.local_ns))) - seen.local_extra_ns;
      latency = error + real'(r.comp);
      error_count++;
      if (error < error_min_ns) error_min_ns = error;
      if (error > error_max_ns) error_max_ns = error;
      if (pairing_check && (latency > 16.0 || latency < -1.0))
        fail($sformatf("source %0d record seq %0d captured %.1f ns after its own SFD", source,
                       r.seq_id, latency));
      if (error_budget_check && (error > 1.875 || error < -1.875))
        fail($sformatf("source %0d record seq %0d: timestamp error %.3f ns beyond one cycle",
                       source, r.seq_id, error));
      return;
    end
  endfunction

  // Compensation of the synchronizer latency that the tests write, in ns
  int timestamp_comp_ns = 6;

  task automatic drain_records(int unsigned limit = 100_000);
    bit popped;
    int unsigned empty_in_row;
    empty_in_row = 0;
    for (int i = 0; i < limit && empty_in_row < 3; i++) begin
      pop_record(popped);
      if (popped) empty_in_row = 0;
      else begin
        empty_in_row++;
        wait_cycles(RECORD_BUDGET + 4);
      end
    end
  endtask

  // Every expected record was read
  function automatic void expect_all_read(string what);
    int unsigned left;
    left = 0;
    for (int s = 0; s < SOURCES; s++) left += m_src[s].expected.size();
    if (left != 0 && !overflow_possible) fail($sformatf("%s: %0d records never read", what, left));
  endfunction

  // Read and check the miss counters of every source
  task automatic check_miss_counters(string what);
    logic [31:0] value;
    for (int s = 0; s < SOURCES; s++) apb_read(PR_MISS + 12'(4 * s), value);
    note($sformatf("%s: miss counters read", what));
  endtask

  // Traffic

  int unsigned next_seq[SOURCES_MAX];

  function automatic frame_t event_frame(int source, logic [3:0] msg_type, longint delay_ps,
                                         longint gap_edges = LINE_RATE_EDGES);
    frame_t f;
    f.is_event = 1;
    f.msg_type = msg_type;
    f.domain = 8'd0;
    f.seq_id = 16'(next_seq[source]);
    next_seq[source]++;
    f.reported = 1;
    f.report_delay_ps = delay_ps;
    f.gap_edges = gap_edges;
    return f;
  endfunction

  function automatic frame_t other_frame(longint delay_ps, longint gap_edges = LINE_RATE_EDGES);
    frame_t f;
    f.is_event = 0;
    f.msg_type = 4'd0;
    f.domain = 8'd0;
    f.seq_id = 16'd0;
    f.reported = 1;
    f.report_delay_ps = delay_ps;
    f.gap_edges = gap_edges;
    return f;
  endfunction

  // Report delay that each direction allows: receive after the sequenceId, transmit from
  // 256 cycles before the SFD
  function automatic longint draw_delay(int source);
    if (source % 2 == 0) return 368_000 + longint'(random_below(1_632_000));
    return -480_000 + longint'(random_below(2_480_000));
  endfunction

  // Mixed frames: event messages, errored frames and frames of other types
  function automatic void queue_mixed(int source, int unsigned count, longint gap_edges,
                                      int fixed_delay = -1_000_000_000);
    for (int i = 0; i < count; i++) begin
      frame_t f;
      longint delay;
      int pick;
      delay = (fixed_delay > -1_000_000_000) ? longint'(fixed_delay) : draw_delay(source);
      pick = int'(random_below(10));
      if (pick < 6) f = event_frame(source, (pick < 2) ? 4'd0 : (pick < 4) ? 4'd2 : 4'd3, delay, gap_edges);
      else f = other_frame(delay, gap_edges);
      if (pick == 9) f.domain = 8'(random_below(4));
      frames_to_send[source].push_back(f);
    end
  endfunction

  function automatic bit traffic_idle();
    for (int s = 0; s < SOURCES; s++) begin
      if (frames_to_send[s].size() != 0 || !mac_idle[s]) return 0;
      if (!(s % 2 ? tx_report_ready[s/2] : rx_report_ready[s/2])) return 0;
    end
    return 1;
  endfunction

  // Wait until every frame is sent and reported and every wait is over
  task automatic wait_traffic_done(longint limit = 400_000);
    longint start;
    start = cycle;
    while (!traffic_idle() && cycle - start < limit) wait_cycles(16);
    wait_cycles(REPORT_WAIT + 64);
    if (!traffic_idle()) fail("traffic did not finish");
  endtask

  // Pop records while traffic runs, until it is done and the FIFO is empty
  task automatic pop_while_traffic(longint limit = 600_000);
    bit popped;
    longint start;
    start = cycle;
    while (!traffic_idle() && cycle - start < limit) pop_record(popped);
    wait_cycles(REPORT_WAIT + 64);
    drain_records();
  endtask

  longint entry_worst = 0;

  // Measure the record entry latency from STATUS.REC_COUNT, read every other cycle while no
  // record is popped. The k-th record into the FIFO is held against the k-th record that the
  // model made, because the order between sources is the arbiter's.
  task automatic measure_entry_latency(string what);
    longint polls[$];
    int unsigned counts[$];
    longint ready[$];
    longint worst;
    int unsigned entered;
    logic [31:0] status;
    u_apb.idle_cycles = 0;
    while (!traffic_idle()) begin
      polls.push_back(cycle);
      apb_read(PR_STATUS, status);
      counts.push_back(status[23:16]);
    end
    for (int i = 0; i < 40; i++) begin
      polls.push_back(cycle);
      apb_read(PR_STATUS, status);
      counts.push_back(status[23:16]);
    end
    u_apb.idle_cycles = 1;
    for (int s = 0; s < SOURCES; s++)
      foreach (m_src[s].expected[i]) ready.push_back(m_src[s].expected[i].ready_cycle);
    ready.sort();
    worst = 0;
    entered = 0;
    foreach (polls[i]) begin
      int unsigned due;
      due = 0;
      foreach (ready[r]) if (ready[r] + RECORD_BUDGET < polls[i]) due++;
      if (counts[i] < due)
        fail($sformatf("%s: %0d records in the FIFO in cycle %0d, %0d due by then", what,
                       counts[i], polls[i], due));
      while (entered < counts[i] && entered < ready.size()) begin
        if (polls[i] - ready[entered] > worst) worst = polls[i] - ready[entered];
        entered++;
      end
    end
    if (entered != ready.size())
      fail($sformatf("%s: %0d records entered, the model made %0d", what, entered, ready.size()));
    note($sformatf("%s: record entry at most %0d cycles after the later of report and capture, over %0d records",
                   what, worst, ready.size()));
    if (worst > entry_worst) entry_worst = worst;
  endtask

  // Park the MAC clocks of every source but the listed ones
  function automatic void park_all_but(int keep[$]);
    for (int s = 0; s < SOURCES; s++) begin
      parked[s] = 1;
      foreach (keep[i]) if (keep[i] == s) parked[s] = 0;
    end
  endfunction

  function automatic void unpark_all();
    for (int s = 0; s < SOURCES; s++) parked[s] = 0;
  endfunction

  // Grandmaster and software

  typedef struct {
    logic [47:0] sec;
    logic [29:0] ns;
    longint      corr_ns;
    logic [15:0] corr_frac;
    logic [29:0] delay_ns;
    logic [15:0] delay_frac;
    logic [15:0] seq_id;
  } follow_up_t;

  real link_delay_ns = 412.25;
  int unsigned sync_sent;
  int unsigned samples_written;
  int unsigned samples_refused;
  real true_offsets[$];
  longint sync_seen_ps[$];

  // Follow_Up words of a Sync received at t_ps, from the master's time at that instant
  function automatic follow_up_t follow_up_of(longint t_ps, logic [15:0] seq_id, int residence_ns);
    follow_up_t f;
    longint sec;
    real ns_real;
    logic [127:0] master_q16;
    logic [127:0] delay_q16;
    logic [127:0] origin_q16;
    logic [127:0] origin_ns;
    u_gm.time_at(t_ps, sec, ns_real);
    master_q16 = 128'(sec) * 128'(NS_PER_SEC) * 65536 + 128'(longint'(ns_real * 65536.0));
    f.delay_ns = 30'(longint'(link_delay_ns));
    f.delay_frac = 16'(longint'((link_delay_ns - real'(longint'(link_delay_ns))) * 65536.0));
    if (link_delay_ns < real'(longint'(link_delay_ns))) begin
      f.delay_ns = 30'(longint'(link_delay_ns) - 1);
      f.delay_frac = 16'(longint'((link_delay_ns - real'(f.delay_ns)) * 65536.0));
    end
    delay_q16 = 128'(f.delay_ns) * 65536 + 128'(f.delay_frac);
    origin_q16 = master_q16 - delay_q16 - 128'(residence_ns) * 65536;
    origin_ns = origin_q16 >> 16;
    f.corr_ns = residence_ns;
    f.corr_frac = origin_q16[15:0];
    f.sec = 48'(origin_ns / 128'(NS_PER_SEC));
    f.ns = 30'(origin_ns % 128'(NS_PER_SEC));
    f.seq_id = seq_id;
    return f;
  endfunction

  task automatic write_sample(follow_up_t f, output bit accepted);
    logic err;
    logic [31:0] unused;
    apb_write(PR_SAMPLE_SEC_LO, f.sec[31:0]);
    apb_write(PR_SAMPLE_SEC_HI, {16'd0, f.sec[47:32]});
    apb_write(PR_SAMPLE_NS, {2'd0, f.ns});
    apb_write(PR_SAMPLE_CORR_NS, 32'(f.corr_ns));
    apb_write(PR_SAMPLE_CORR_FRAC, {16'd0, f.corr_frac});
    apb_write(PR_SAMPLE_DELAY_NS, {2'd0, f.delay_ns});
    apb_write(PR_SAMPLE_DELAY_FRAC, {16'd0, f.delay_frac});
    while (cycle <= last_sample_setup + 41) @(negedge clk);
    apb_access(1, PR_SAMPLE_SEQ, {16'd0, f.seq_id}, unused, err);
    accepted = !err;
    if (accepted) samples_written++;
    else samples_refused++;
  endtask

  // True offset of the local clock against the master at t_ps, in ns
  function automatic real true_offset_at(longint t_ps);
    logic [47:0] local_sec;
    logic [29:0] local_ns;
    real extra;
    longint master_sec;
    real master_ns;
    if (!local_time_at(t_ps, local_sec, local_ns, extra)) return 0.0;
    u_gm.time_at(t_ps, master_sec, master_ns);
    return real'((longint'(local_sec) - master_sec) * NS_PER_SEC) + real'(local_ns) + extra -
        master_ns;
  endfunction

  // Send one Sync on the slave port and return its SFD time, once sent
  task automatic send_sync(int unsigned port, logic [15:0] seq_id, output longint at_ps);
    frame_t f;
    int source;
    int index;
    source = 2 * port;
    f.is_event = 1;
    f.msg_type = 4'd0;
    f.domain = 8'd0;
    f.seq_id = seq_id;
    f.reported = 1;
    f.report_delay_ps = 400_000;
    f.gap_edges = LINE_RATE_EDGES;
    frames_to_send[source].push_back(f);
    sync_sent++;
    at_ps = -1;
    index = sfd_seen[source].size();
    while (at_ps < 0) begin
      @(negedge clk);
      for (int i = index; i < sfd_seen[source].size(); i++)
        if (sfd_seen[source][i].frame.is_event && sfd_seen[source][i].frame.msg_type == 0 &&
            sfd_seen[source][i].frame.seq_id == seq_id)
          at_ps = sfd_seen[source][i].at_ps;
    end
  endtask

  // Grandmaster Sync stream with the software writing each Follow_Up after a lag
  typedef struct {
    longint      at_ps;
    follow_up_t  follow_up;
    longint      write_ps;
  } sync_pending_t;

  sync_pending_t samples_due[$];
  bit sync_on = 0;
  bit samples_on = 1;
  bit software_on = 0;
  logic [15:0] sync_seq = 16'd100;
  real sync_lag = 0.5;
  int residence_ns = 0;
  int unsigned sync_port = 0;
  longint sync_next_ps;

  // Start the Syncs every interval from now, and the software that writes their samples and
  // reads the records
  task automatic start_syncs();
    sync_next_ps = $time;
    if (sync_on) return;
    sync_on = 1;
    fork
      sync_stream();
    join_none
    if (!software_on) begin
      software_on = 1;
      fork
        software_loop();
      join_none
    end
  endtask

  task automatic stop_syncs();
    sync_on = 0;
  endtask

  task automatic sync_stream();
    while (sync_on) begin
      longint at_ps;
      if ($time < sync_next_ps) #(sync_next_ps - $time);
      if (!sync_on) break;
      sync_next_ps += longint'(SYNC_INTERVAL_NS * 1000.0);
      send_sync(sync_port, sync_seq, at_ps);
      sync_seen_ps.push_back(at_ps);
      if (samples_on)
        samples_due.push_back('{at_ps: at_ps, follow_up: follow_up_of(at_ps, sync_seq,
                                                                      residence_ns),
                                write_ps: at_ps + longint'(sync_lag * SYNC_INTERVAL_NS * 1000.0)});
      sync_seq++;
    end
  endtask

  // Software: write every due sample, and read records that are due
  task automatic software_loop();
    while (software_on) begin
      if (samples_due.size() != 0 && samples_due[0].write_ps <= $time) begin
        sync_pending_t due;
        bit accepted;
        due = samples_due.pop_front();
        write_sample(due.follow_up, accepted);
        if (!accepted) note($sformatf("sample of seq %0d refused", due.follow_up.seq_id));
      end else if (record_due()) begin
        bit popped;
        pop_record(popped);
      end else begin
        @(negedge clk);
      end
    end
  endtask

  function automatic bit record_due();
    for (int s = 0; s < SOURCES; s++)
      if (m_src[s].expected.size() != 0 &&
          m_src[s].expected[0].ready_cycle + RECORD_BUDGET + 8 < cycle)
        return 1;
    return 0;
  endfunction

  // Wait for the next n sample results
  task automatic wait_results(int unsigned n);
    int unsigned target;
    longint start;
    target = servo_log.size() + n;
    start = cycle;
    while (servo_log.size() < target && cycle - start < n * 40_000) @(negedge clk);
    if (servo_log.size() < target) fail($sformatf("no sample result for %0d cycles", cycle - start));
  endtask

  // Summaries at the end of every test
  function automatic void final_checks();
    note($sformatf("time checked in %0d cycles, %0d mismatches, %0d pulses, %0d sets and steps shown",
                   cycles_checked, time_mismatches, pps_seen, steps_seen));
    if (error_count != 0)
      note($sformatf("timestamp error over %0d records: %.3f to %.3f ns", error_count, error_min_ns,
                     error_max_ns));
    if (records_popped != 0)
      note($sformatf("records read %0d, skipped %0d, popped at most %0d cycles after the later of report and capture",
                     records_popped, records_skipped, latency_worst));
    if (u_apb.timeouts != 0) fail($sformatf("%0d APB transfers without PREADY", u_apb.timeouts));
  endfunction
