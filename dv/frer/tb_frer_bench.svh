// FRER register, command, stream and traffic helpers

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  // Reset the DUT, the model and the parsers
  task automatic apply_reset(int unsigned cycles = 8, bit wait_walk = 1);
    @(negedge clk);
    rst_n = 0;
    model_reset();
    for (int p = 0; p < PORTS; p++) port_clear(p);
    resets_seen++;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    if (wait_walk) wait_init();
  endtask

  task automatic wait_init();
    int unsigned waited;
    waited = 0;
    while (!init_done && waited < INIT_CYCLES_MAX + 50) begin
      @(negedge clk);
      waited++;
    end
    if (!init_done) fail("initialisation walk did not end");
  endtask

  // Register access through one server process, so that the simulator builds the bus
  // transfer once and not at every call site
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int unsigned  apb_issued = 0;
  int unsigned  apb_served = 0;
  logic [31:0]  apb_reply_data;
  logic         apb_reply_err;
  int unsigned  apb_reply_waits;

  initial begin
    forever begin
      apb_request_t request;
      wait (apb_requests.size() != 0);
      request = apb_requests.pop_front();
      if (request.write) u_apb.write({4'd0, request.addr}, request.data, apb_reply_err);
      else u_apb.read({4'd0, request.addr}, apb_reply_data, apb_reply_err);
      apb_reply_waits = u_apb.last_waits;
      apb_served++;
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] reply, output logic err,
                            output int unsigned waits);
    int unsigned ticket;
    apb_requests.push_back('{write, addr, data});
    ticket = ++apb_issued;
    wait (apb_served == ticket);
    reply = apb_reply_data;
    err = apb_reply_err;
    waits = apb_reply_waits;
  endtask

  // Set the master's idle cycles and write strobes
  function automatic void apb_pace(int unsigned idle_cycles, logic [3:0] strobe);
    u_apb.idle_cycles = idle_cycles;
    u_apb.write_strobe = strobe;
  endfunction

  function automatic logic [3:0] apb_strobe();
    return u_apb.write_strobe;
  endfunction

  // Map a test's handle into the streams of this size, unchanged at full size
  function automatic int unsigned stream_handle(int unsigned handle);
    return handle % STREAMS;
  endfunction

  // Refuse a port or handle that this size does not have
  function automatic bit port_legal(int unsigned p, int unsigned stream);
    if (p < PORTS && stream < STREAMS) return 1;
    fail($sformatf("stimulus: port %0d or stream %0d outside %0d ports and %0d streams", p, stream,
                   PORTS, STREAMS));
    stimulus_faults++;
    return 0;
  endfunction

  // Parser access by port number
  function automatic void port_send(int unsigned p, int unsigned stream, bit has_seq,
                                    logic [15:0] seq, longint when);
    if (!port_legal(p, stream)) return;
    used[stream] = 1;
    case (p)
      0: g_port[0].u_parser.send(stream, has_seq, seq, when);
      1: g_port[1].u_parser.send(stream, has_seq, seq, when);
      2: g_port[2].u_parser.send(stream, has_seq, seq, when);
      3: g_port[3].u_parser.send(stream, has_seq, seq, when);
      4: g_port[4].u_parser.send(stream, has_seq, seq, when);
      5: g_port[5].u_parser.send(stream, has_seq, seq, when);
      6: g_port[6].u_parser.send(stream, has_seq, seq, when);
      default: g_port[7].u_parser.send(stream, has_seq, seq, when);
    endcase
  endfunction

  function automatic void port_clear(int unsigned p);
    case (p)
      0: g_port[0].u_parser.clear();
      1: g_port[1].u_parser.clear();
      2: g_port[2].u_parser.clear();
      3: g_port[3].u_parser.clear();
      4: g_port[4].u_parser.clear();
      5: g_port[5].u_parser.clear();
      6: g_port[6].u_parser.clear();
      default: g_port[7].u_parser.clear();
    endcase
  endfunction

  function automatic bit port_idle(int unsigned p);
    case (p)
      0: return g_port[0].u_parser.idle();
      1: return g_port[1].u_parser.idle();
      2: return g_port[2].u_parser.idle();
      3: return g_port[3].u_parser.idle();
      4: return g_port[4].u_parser.idle();
      5: return g_port[5].u_parser.idle();
      6: return g_port[6].u_parser.idle();
      default: return g_port[7].u_parser.idle();
    endcase
  endfunction

  function automatic int unsigned port_backlog(int unsigned p);
    case (p)
      0: return g_port[0].u_parser.backlog();
      1: return g_port[1].u_parser.backlog();
      2: return g_port[2].u_parser.backlog();
      3: return g_port[3].u_parser.backlog();
      4: return g_port[4].u_parser.backlog();
      5: return g_port[5].u_parser.backlog();
      6: return g_port[6].u_parser.backlog();
      default: return g_port[7].u_parser.backlog();
    endcase
  endfunction

  // Frames queued on one port and their digest
  function automatic void port_tally(int unsigned p, output int unsigned frames,
                                     output logic [31:0] digest);
    case (p)
      0: {frames, digest} = {g_port[0].u_parser.sent, g_port[0].u_parser.digest};
      1: {frames, digest} = {g_port[1].u_parser.sent, g_port[1].u_parser.digest};
      2: {frames, digest} = {g_port[2].u_parser.sent, g_port[2].u_parser.digest};
      3: {frames, digest} = {g_port[3].u_parser.sent, g_port[3].u_parser.digest};
      4: {frames, digest} = {g_port[4].u_parser.sent, g_port[4].u_parser.digest};
      5: {frames, digest} = {g_port[5].u_parser.sent, g_port[5].u_parser.digest};
      6: {frames, digest} = {g_port[6].u_parser.sent, g_port[6].u_parser.digest};
      default: {frames, digest} = {g_port[7].u_parser.sent, g_port[7].u_parser.digest};
    endcase
  endfunction

  // Start or stop babbling on one port, kind 0 repeated, 1 future, 2 random numbers
  function automatic void port_babble(int unsigned p, bit on, int kind, int unsigned stream,
                                      logic [15:0] seq, int unsigned step, real gap);
    if (!port_legal(p, stream)) return;
    used[stream] = 1;
    case (p)
      0: g_port[0].u_parser.babble(on, kind, stream, seq, step, gap);
      1: g_port[1].u_parser.babble(on, kind, stream, seq, step, gap);
      2: g_port[2].u_parser.babble(on, kind, stream, seq, step, gap);
      3: g_port[3].u_parser.babble(on, kind, stream, seq, step, gap);
      4: g_port[4].u_parser.babble(on, kind, stream, seq, step, gap);
      5: g_port[5].u_parser.babble(on, kind, stream, seq, step, gap);
      6: g_port[6].u_parser.babble(on, kind, stream, seq, step, gap);
      default:
      g_port[7].u_parser.babble(on, kind, stream, seq, step, gap);
    endcase
  endfunction

  // Register, command, stream and traffic steps of the tests, as methods so that the
  // simulator does not inline them at every call site
  class frer_bench;

    // Reset, enable the command interrupt and clear the statistics
    task bench_start(string what);
      note($sformatf("%s: start", what));
      apply_reset();
      apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE));
      clear_tallies();
      max_latency = 0;
      max_ready_low = 0;
    endtask

    // Refusal the specification gives for an access
    function frer_apb_err_e expected_refusal(bit write, logic [11:0] addr,
                                             logic [31:0] data, logic [3:0] strobe);
      bit mapped;
      bit writable;
      frer_cfg_t staged;
      mapped = 1;
      writable = 0;
      case (addr)
        FA_ID, FA_STATUS, FA_APB_ERR, FA_UNCONF_COUNT, FA_LATENT_STREAM, FA_SIZES: writable = 0;
        FA_CTRL, FA_TICK_CYCLES, FA_CMD, FA_IRQ_STATUS, FA_IRQ_ENABLE: writable = 1;
        default: begin
          if (addr >= FA_CFG && addr < FA_CFG + 4 * CFG_WORDS && addr[1:0] == 0) writable = 1;
          else if (addr >= FA_RB && addr < FA_RB + 4 * RB_WORDS && addr[1:0] == 0) writable = 0;
          else mapped = 0;
        end
      endcase
      if (write && strobe != 4'hf) return FERR_STRB;
      if (!mapped || (write && !writable)) return FERR_ADDR;
      if (!write) return FERR_NONE;
      if (addr == FA_TICK_CYCLES && data < TICK_CYCLES_MIN) return FERR_RANGE;
      if (addr != FA_CMD) return FERR_NONE;
      if (!init_done || cmd_pending) return FERR_BUSY;
      if (data[2:0] == 3'd0 || data[2:0] > 3'd5 || int'(data[15:8]) >= STREAMS) return FERR_OPCODE;
      for (int w = 0; w < CFG_WORDS; w++) staged[32*w+:32] = m_stage[w];
      if (data[2:0] == CMD_WRITE_CFG && !ref_cfg_legal(staged, PORTS)) return FERR_RANGE;
      return FERR_NONE;
    endfunction

    // Reflect an accepted write in the model
    function void mirror(logic [11:0] addr, logic [31:0] data, longint at);
      case (addr)
        FA_CTRL: begin
          m_ctrl = {31'd0, data[0]};
          tick_restart(at);
        end
        FA_TICK_CYCLES: begin
          m_tick_cycles = data;
          tick_restart(at);
        end
        FA_CMD: m_cmd_reg = {16'd0, data[15:8], 5'd0, data[2:0]};
        FA_IRQ_STATUS: m_irq_status = m_irq_status & ~data[IRQ_BITS-1:0];
        FA_IRQ_ENABLE: m_irq_enable = {29'd0, data[IRQ_BITS-1:0]};
        FA_CFG: m_stage[0] = data & CFG0_FIELDS;
        FA_CFG + 12'h4:
        m_stage[1] = data & {16'hffff, ref_port_mask(PORTS), ref_port_mask(PORTS)};
        default:
        if (addr >= FA_CFG && addr < FA_CFG + 4 * CFG_WORDS) m_stage[(addr-FA_CFG)/4] = data;
      endcase
    endfunction

    // Write whose outcome comes from the model
    task apb_write(logic [11:0] addr, logic [31:0] data, string what = "");
      logic err;
      logic [31:0] unused;
      int unsigned waits;
      logic [31:0] code;
      logic read_err;
      frer_apb_err_e expected;
      longint at;
      expected = expected_refusal(1, addr, data, apb_strobe());
      if (addr == FA_CMD && expected == FERR_NONE) begin
        cmd_pending = 1;
        cmd_op = frer_cmd_e'(data[2:0]);
        cmd_handle = int'(data[15:8]);
        for (int w = 0; w < CFG_WORDS; w++) cmd_cfg[32*w+:32] = m_stage[w];
        cmd_write_cycle = cycle + 1;
      end
      at = cycle + 1;
      apb_access(1, addr, data, unused, err, waits);
      if (waits != 0)
        fail($sformatf("%s write to 0x%03h: PREADY after %0d wait cycles", what, addr, waits));
      if (expected == FERR_NONE) begin
        if (err) begin
          fail($sformatf("%s write 0x%08h to 0x%03h refused", what, data, addr));
          if (addr == FA_CMD) cmd_pending = 0;
        end else begin
          mirror(addr, data, at);
        end
        return;
      end
      if (!err) begin
        fail($sformatf("%s write 0x%08h to 0x%03h accepted, expected refusal %0d", what, data, addr,
                       expected));
        mirror(addr, data, at);
        return;
      end
      apb_access(0, FA_APB_ERR, 0, code, read_err, waits);
      if (read_err || code !== 32'(expected))
        fail($sformatf("%s write 0x%08h to 0x%03h: APB_ERR %0d, expected %0d", what, data, addr,
                       code, expected));
      else begin
        note($sformatf("%s write to 0x%03h refused with code %0d", what, addr, expected));
        cover_refusal(1, addr, expected);
      end
    endtask

    task apb_read(logic [11:0] addr, output logic [31:0] data, input string what = "");
      logic err;
      int unsigned waits;
      logic [31:0] code;
      logic read_err;
      frer_apb_err_e expected;
      expected = expected_refusal(0, addr, 0, 4'h0);
      apb_access(0, addr, 0, data, err, waits);
      if (waits != 0)
        fail($sformatf("%s read of 0x%03h: PREADY after %0d wait cycles", what, addr, waits));
      if (err !== (expected != FERR_NONE))
        fail($sformatf("%s read of 0x%03h: error %b, expected refusal %0d", what, addr, err,
                       expected));
      if (expected != FERR_NONE) begin
        if (data !== '0) fail($sformatf("%s refused read of 0x%03h reads 0x%08h", what, addr,
                                        data));
        apb_access(0, FA_APB_ERR, 0, code, read_err, waits);
        if (code !== 32'(expected))
          fail($sformatf("%s read of 0x%03h: APB_ERR %0d, expected %0d", what, addr, code,
                         expected));
        else cover_refusal(0, addr, expected);
      end
    endtask

    task apb_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1,
                    string what = "");
      logic [31:0] data;
      apb_read(addr, data, what);
      if ((data & mask) !== (value & mask))
        fail($sformatf("%s 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr,
                       data,
                       value, mask));
    endtask

    // Wait until the sweep windows leave room for an operation on a recover stream
    task wait_window_clear();
      int unsigned waited;
      waited = 0;
      while (quiet_enable && in_quiet(cycle + 4) && waited < 100_000) begin
        wait_cycles(1);
        waited++;
      end
    endtask

    // Wait until the next span cycles are free of sweep windows
    function bit room_for(longint span);
      if (!quiet_enable || !tick_on) return 1;
      return !in_quiet(cycle) && tick_next - quiet_lead > cycle + span;
    endfunction

    task wait_room(longint span);
      longint waited;
      waited = 0;
      while (!room_for(span) && waited < 200_000) begin
        wait_cycles(1);
        waited++;
      end
      if (!room_for(span)) fail($sformatf("no room of %0d cycles between sweep windows", span));
    endtask

    // Wait for the model to take the next tick
    task wait_sweep();
      int unsigned sweeps_before;
      longint waited;
      sweeps_before = sweeps_applied;
      waited = 0;
      while (sweeps_applied == sweeps_before && waited < 2_000_000) begin
        wait_cycles(1);
        waited++;
      end
      if (sweeps_applied == sweeps_before) fail("no tick");
    endtask

    // Wait until no tick is close, so that a restart of the count leaves no tick in doubt
    task wait_tick_clear();
      while (tick_on && cycle + 8 >= tick_next - WINDOW_GUARD
             && cycle <= tick_next + WINDOW_GUARD + 1)
        wait_cycles(1);
    endtask

    // Set the tick period and enable
    task set_ticks(int unsigned tick_cycles, bit enable);
      wait_tick_clear();
      apb_write(FA_TICK_CYCLES, tick_cycles, "TICK_CYCLES");
      apb_write(FA_CTRL, {31'd0, enable}, "CTRL");
    endtask

    // Write CMD; completion is taken from o_irq by the monitor
    task cmd_start(frer_cmd_e op, int unsigned handle, string what = "");
      int unsigned waited;
      waited = 0;
      while (irq === 1'b1 && waited < 100) begin
        wait_cycles(1);
        waited++;
      end
      if (irq === 1'b1) fail("o_irq still high before a command");
      wait_window_clear();
      apb_write(FA_CMD, {16'd0, 8'(handle), 5'd0, 3'(op)}, what);
    endtask

    // Wait for the command in flight and clear its interrupt
    task cmd_finish(output bit done);
      int unsigned waited;
      waited = 0;
      while (cmd_pending && waited < CMD_TIMEOUT) begin
        wait_cycles(1);
        waited++;
      end
      if (cmd_pending) begin
        logic [31:0] status;
        logic [31:0] irq_status;
        logic err;
        int unsigned waits;
        apb_access(0, FA_STATUS, 0, status, err, waits);
        apb_access(0, FA_IRQ_STATUS, 0, irq_status, err, waits);
        fail($sformatf({"command %0d on stream %0d not done after %0d cycles, ",
                        "STATUS 0x%0h IRQ_STATUS 0x%0h"},
                       cmd_op, cmd_handle, CMD_TIMEOUT, status, irq_status));
        cmd_pending = 0;
        done = 0;
      end else begin
        done = 1;
      end
      apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE), "IRQ_STATUS");
    endtask

    task run_cmd(frer_cmd_e op, int unsigned handle, string what = "");
      bit done;
      cmd_start(op, handle, what);
      if (cmd_pending) cmd_finish(done);
    endtask

    // Stage and write one stream's configuration
    task stage_cfg(frer_cfg_t cfg);
      for (int w = 0; w < CFG_WORDS; w++) apb_write(FA_CFG + 12'(4 * w), cfg[32*w+:32], "CFG");
    endtask

    task set_cfg(int unsigned handle, frer_cfg_t cfg);
      used[handle] = 1;
      stage_cfg(cfg);
      run_cmd(CMD_WRITE_CFG, handle, $sformatf("configuration of stream %0d", handle));
    endtask

    function frer_cfg_t make_cfg(frer_mode_e mode, frer_alg_e alg = ALG_VECTOR,
                                 int unsigned history = 8, int unsigned paths = 2,
                                 logic [7:0] split = 8'h0f, logic [7:0] tag = 8'h03,
                                 int unsigned reset_ticks = 65535);
      frer_cfg_t cfg;
      cfg = '0;
      cfg.mode = mode;
      cfg.alg = alg;
      cfg.history = HIST_LEN_W'(history);
      cfg.paths = PATHS_W'(paths);
      cfg.split_mask = split;
      cfg.tag_mask = tag;
      cfg.reset_ticks = TICKS_W'(reset_ticks);
      return cfg;
    endfunction

    function frer_cfg_t with_latent(frer_cfg_t base, int unsigned test_ticks,
                                    int unsigned reset_ticks, int unsigned diff);
      frer_cfg_t cfg;
      cfg = base;
      cfg.latent_en = 1'b1;
      cfg.latent_test_ticks = TICKS_W'(test_ticks);
      cfg.latent_reset_ticks = TICKS_W'(reset_ticks);
      cfg.latent_diff = diff;
      return cfg;
    endfunction

    // Read a stream back and compare it with the model at the read's effect
    task read_stream(int unsigned handle, string what = "");
      logic [31:0] data;
      string names[RB_WORDS];
      bit done;
      names = '{"CFG0", "CFG1", "CFG2", "CFG3", "ST0 (rec_seq, take_any, latent, fill)",
                "ST1 (history)", "ST2 (remaining, gen_seq)", "ST3 (base_diff)",
                "ST4 (test, reset counts)", "passed", "discarded", "out of order", "rogue", "lost",
                "tagless", "resets", "latent resets"};
      cmd_start(CMD_READ, handle, $sformatf("read of stream %0d", handle));
      if (!cmd_pending) return;
      cmd_finish(done);
      if (!done) return;
      for (int w = 0; w < RB_WORDS; w++) begin
        apb_read(FA_RB + 12'(4 * w), data, "RB");
        if (data !== rb_expect[w])
          fail($sformatf("%s stream %0d RB%0d %s reads 0x%08h, model 0x%08h", what, handle, w,
                         names[w], data, rb_expect[w]));
      end
    endtask

    // Frames of one path: numbers first to first+count-1, one every gap cycles from start plus the
    // path's skew, with loss, swaps of neighbours and duplicates in percent
    function void plan_path(int unsigned p, int unsigned stream, logic [15:0] first,
                            int unsigned count, longint start, real gap, longint skew,
                            int unsigned loss = 0, int unsigned reorder = 0,
                            int unsigned dup = 0);
      longint when[$];
      for (int k = 0; k < count; k++) when.push_back(start + skew + longint'(real'(k) * gap));

      // Swap neighbours
      for (int k = 0; k + 1 < count; k++) begin
        if ($urandom_range(99) < reorder) begin
          longint t;
          t = when[k];
          when[k] = when[k+1];
          when[k+1] = t;
          k++;
        end
      end
      for (int k = 0; k < count; k++) begin
        if ($urandom_range(99) < loss) continue;
        port_send(p, stream, 1'b1, first + 16'(k), when[k]);
        if ($urandom_range(99) < dup) port_send(p, stream, 1'b1, first + 16'(k), when[k] + 1);
      end
    endfunction

    function bit all_idle();
      for (int p = 0; p < PORTS; p++) begin
        if (!port_idle(p) || outstanding[p].size() != 0) return 0;
      end
      return 1;
    endfunction

    // Wait until every queued frame is answered
    task wait_drain(longint limit = 400_000);
      longint waited;
      waited = 0;
      while (!all_idle() && waited < limit) begin
        wait_cycles(1);
        waited++;
      end
      if (!all_idle()) begin
        for (int p = 0; p < PORTS; p++)
          if (!port_idle(p) || outstanding[p].size() != 0)
            fail($sformatf("port %0d not drained: %0d queued, %0d unanswered", p, port_backlog(p),
                           outstanding[p].size()));
      end
      wait_cycles(16);
    endtask

    // Read back every used stream
    task read_used(string what);
      for (int s = 0; s < STREAMS; s++) if (used[s]) read_stream(s, what);
    endtask

    // Read back every used stream and the global registers
    task check_all(string what);
      int unsigned count;
      wait_drain();
      wait_window_clear();
      count = 0;
      for (int s = 0; s < STREAMS; s++) begin
        if (!used[s]) continue;
        read_stream(s, what);
        count++;
      end
      check_globals(what);
      note($sformatf("%s: %0d streams read back", what, count));
    endtask

    task check_globals(string what);
      wait_window_clear();
      for (int w = 0; w < CFG_WORDS; w++)
        apb_expect(FA_CFG + 12'(4 * w), m_stage[w], '1, {what, " staging word"});
      apb_expect(FA_CMD, m_cmd_reg, '1, {what, " CMD"});
      apb_expect(FA_UNCONF_COUNT, m_unconf, '1, {what, " UNCONF_COUNT"});
      apb_expect(FA_IRQ_STATUS, {29'd0, m_irq_status}, 32'h6, {what, " IRQ_STATUS"});
      apb_expect(FA_STATUS, {28'd0, m_overrun, 3'b001}, 32'hb, {what, " STATUS"});
      if (m_latent_fails != 0) apb_expect(FA_LATENT_STREAM, {24'd0, m_latent_stream}, 32'hff,
                                          {what, " LATENT_STREAM"});
    endtask

    // Print one of the test's own random choices and return it
    function int unsigned drawn(string what, int unsigned value);
      note($sformatf("draw %s %0d", what, value));
      return value;
    endfunction

    // Print the frames queued on every port and their digest, which the seed chose
    function void report_stimulus();
      int unsigned frames;
      logic [31:0] digest;
      for (int p = 0; p < PORTS; p++) begin
        port_tally(p, frames, digest);
        note($sformatf("draw port%0d_frames %0d", p, frames));
        note($sformatf("draw port%0d_digest %0d", p, digest));
      end
    endfunction

    // End of every test
    task final_checks();
      if (!rst_n || !init_done) return;
      check_all("final");
      if (stimulus_faults != 0) note($sformatf("%0d stimulus faults", stimulus_faults));
      note($sformatf("answers %0d, largest latency %0d, longest ready low %0d, sweeps %0d",
                     answers, max_latency, max_ready_low, sweeps_applied));
    endtask

  endclass
