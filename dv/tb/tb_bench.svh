// Testbench register, reset and commit helpers

  // Reset every model and the DUT
  task automatic apply_reset(int unsigned cycles = 16);
    @(negedge clk);
    rst_n = 0;
    model.reset();
    monitor_reset();
    for (int p = 0; p < PORTS; p++) begin
      case (p)
        0: begin g_port[0].u_qm.clear(); g_port[0].u_parser.clear(); g_port[0].u_mm.reset_state(); end
        1: begin g_port[1].u_qm.clear(); g_port[1].u_parser.clear(); g_port[1].u_mm.reset_state(); end
        2: begin g_port[PORT_ARM[2]].u_qm.clear(); g_port[PORT_ARM[2]].u_parser.clear(); g_port[PORT_ARM[2]].u_mm.reset_state(); end
        3: begin g_port[PORT_ARM[3]].u_qm.clear(); g_port[PORT_ARM[3]].u_parser.clear(); g_port[PORT_ARM[3]].u_mm.reset_state(); end
        4: begin g_port[PORT_ARM[4]].u_qm.clear(); g_port[PORT_ARM[4]].u_parser.clear(); g_port[PORT_ARM[4]].u_mm.reset_state(); end
        5: begin g_port[PORT_ARM[5]].u_qm.clear(); g_port[PORT_ARM[5]].u_parser.clear(); g_port[PORT_ARM[5]].u_mm.reset_state(); end
        6: begin g_port[PORT_ARM[6]].u_qm.clear(); g_port[PORT_ARM[6]].u_parser.clear(); g_port[PORT_ARM[6]].u_mm.reset_state(); end
        default: begin g_port[PORT_ARM[7]].u_qm.clear(); g_port[PORT_ARM[7]].u_parser.clear(); g_port[PORT_ARM[7]].u_mm.reset_state(); end
      endcase
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    reset_release_cycle = u_ptp.cycle;
    resync_window(u_ptp.cycle, u_ptp.cycle + TIME_LEAD + RESYNC_CYCLES + RESYNC_SLACK, "reset");
  endtask

  // Reflect a register write in the reference model
  function automatic void mirror(logic [15:0] addr, logic [31:0] data);
    int p;
    if (addr >= A_DESC && addr < A_DESC + 16 * STREAMS) begin
      model.write_desc_word((addr - A_DESC) / 16, ((addr - A_DESC) % 16) / 4, data);
      return;
    end
    p = (addr[4:0]) / 4;
    case (addr)
      A_CTRL: model.cfg.partial = data[0];
      A_PORT_ENABLE: model.cfg.port_enable = data[7:0];
      A_ARRIVAL_EARLY: model.cfg.arrival_early = data[15:0];
      A_ARRIVAL_LATE: model.cfg.arrival_late = data[15:0];
      A_FWD_LATENCY: model.cfg.fwd_latency = data[15:0];
      A_START_GUARD: model.cfg.start_guard = data[10:0];
      A_HOLD_ADVANCE: model.cfg.hold_advance = data[15:0];
      A_SWITCH_MARGIN: model.cfg.switch_margin = data[22:0];
      A_BASE_NS: model.cfg.base_ns = data[29:0];
      A_NOMINAL_INC: model.cfg.nominal_inc = data;
      A_INC_RANGE: begin
        model.cfg.inc_min = data[7:0];
        model.cfg.inc_max = data[15:8];
      end
      A_HOLDOVER: model.cfg.holdover = data;
      A_BLOCK_THRESHOLD: model.cfg.block_threshold = data[7:0];
      default: begin
        // Registers of ports at or above PORTS ignore writes
        if (addr >= A_PORT_CFG && addr < A_PORT_CFG + 32 && p < PORTS) model.cfg.port_cfg[p] = data;
        if (addr >= A_LOAD_CEILING && addr < A_LOAD_CEILING + 32 && p < PORTS)
          model.cfg.load_ceiling[p] = data[SLOT_W-1:0];
      end
    endcase
  endfunction

  // Write that must be accepted
  task automatic bench_write(logic [15:0] addr, logic [31:0] data);
    logic err;
    u_apb.write(addr, data, err);
    last_apb_addr = addr;
    if (err) fail($sformatf("write 0x%04h refused", addr));
    else mirror(addr, data);
  endtask

  task automatic bench_read(logic [15:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    if (err) fail($sformatf("read 0x%04h refused", addr));
  endtask

  task automatic bench_expect(logic [15:0] addr, logic [31:0] value, logic [31:0] mask = '1,
                              string what = "");
    logic [31:0] data;
    bench_read(addr, data);
    if ((data & mask) !== (value & mask))
      fail($sformatf("%s 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr, data,
                     value, mask));
  endtask

  // Access that must be refused with a reason
  task automatic bench_refused(logic write, logic [15:0] addr, logic [31:0] data, apb_err_e reason,
                               string what);
    logic err;
    logic [31:0] value;
    if (write) u_apb.write(addr, data, err);
    else u_apb.read(addr, value, err);
    if (!err) begin
      fail($sformatf("%s: access to 0x%04h not refused", what, addr));
      if (write) mirror(addr, data);
      return;
    end
    u_apb.read(A_APB_ERR, value, err);
    last_refusal = value[7:0];
    if (value[7:0] != reason)
      fail($sformatf("%s: APB_ERR %0d, expected %0d", what, value[7:0], reason));
    else note($sformatf("%s refused with code %0d", what, reason));
  endtask

  // Descriptor of one stream
  function automatic void stream_words(int unsigned id, int unsigned egress, int unsigned ingress,
                                       int unsigned cls, int unsigned period_us,
                                       int unsigned bytes, int unsigned crit,
                                       int unsigned offset, int unsigned bound,
                                       output logic [31:0] w[4]);
    w[0] = {1'b0, cls[2:0], 1'b0, ingress[2:0], egress[7:0], id[15:0]};
    w[1] = {1'b0, crit[2:0], 1'b0, bytes[10:0], 2'b00, period_us[13:0]};
    w[2] = {9'd0, offset[22:0]};
    w[3] = {1'b1, 11'd0, bound[19:0]};
  endfunction

  task automatic load_stream(int unsigned index, int unsigned id, int unsigned egress,
                             int unsigned ingress, int unsigned cls, int unsigned period_us,
                             int unsigned bytes, int unsigned crit, int unsigned offset,
                             int unsigned bound);
    logic [31:0] w[4];
    stream_words(id, egress, ingress, cls, period_us, bytes, crit, offset, bound, w);
    for (int k = 0; k < 4; k++) bench_write(A_DESC + 16'(16 * index + 4 * k), w[k]);
  endtask

  // Bound with a given slack over the minimum
  function automatic int unsigned bound_for(int unsigned bytes, int unsigned slack);
    return int'(model.cfg.arrival_late) + int'(model.cfg.fwd_latency) + 8 * (bytes + 8)
        + window_len(bytes, model.cfg.start_guard) * SLOT_NS + slack;
  endfunction

  // Schedule classes 6 and 7 express on every port
  task automatic configure_ports(logic [7:0] sched = 8'hC0, logic [7:0] safe = 8'h00);
    for (int p = 0; p < PORTS; p++)
      bench_write(A_PORT_CFG + 16'(4 * p), {sched, sched, safe, 8'hFF});
  endtask

  // Absolute ns of an output cycle, and positions
  function automatic logic [127:0] ns_at(longint k);
    return u_ptp.whole_ns(u_ptp.time_at(k));
  endfunction

  function automatic int unsigned position_of(logic [127:0] abs_ns);
    logic [127:0] a = ((abs_ns % NS_PER_SEC_W) + NS_PER_SEC_W - 128'(model.cfg.base_ns % NS_PER_SEC))
        % NS_PER_SEC_W;
    return int'(a % 128'(CYCLE_NS));
  endfunction

  // Next boundary at least lead_ns after output cycle k
  function automatic logic [127:0] boundary_after(longint k, longint lead_ns);
    logic [127:0] t = ns_at(k) + 128'(lead_ns);
    int unsigned pos = position_of(t);
    return pos == 0 ? t : t + 128'(CYCLE_NS - pos);
  endfunction

  // Restart the time so that the next boundary is lead_ns away
  function automatic void time_before_boundary(longint lead_ns);
    longint base = longint'(model.cfg.base_ns % CYCLE_NS);
    longint ns = (base - lead_ns % CYCLE_NS + 2 * CYCLE_NS) % CYCLE_NS + 3 * longint'(CYCLE_NS);
    u_ptp.set_time(1000, ns);
  endfunction

  // Commit and wait for the result
  task automatic commit(mode_e mode, int unsigned index, logic [127:0] change_ns, output bit accepted,
                        input bit expect_accept = 1);
    commit_result_t expected;
    logic [31:0] status;
    logic [31:0] value;
    logic [15:0] generation;
    int polls;
    generation = model.last_gen + 16'd1;
    bench_write(A_COMMIT_CRC, model.crc32_list());
    bench_write(A_CHANGE_NS, 32'(change_ns % NS_PER_SEC_W));
    bench_write(A_CHANGE_SEC_LO, 32'(change_ns / NS_PER_SEC_W));
    bench_write(A_CHANGE_SEC_HI, 32'((change_ns / NS_PER_SEC_W) >> 32));
    bench_write(A_IRQ_STATUS, 32'h3F);
    bench_write(A_IRQ_ENABLE, 32'h01);
    expected = model.commit(mode, index, generation, model.crc32_list());
    irq_rise_cycle = -1;
    commit_write_cycle = u_ptp.cycle;
    bench_write(A_COMMIT, {generation, 8'(index), 6'd0, 2'(mode)});
    polls = 0;
    do begin
      bench_read(A_STATUS, status);
      polls++;
    end while (status[0] && polls < 20000);
    bench_read(A_COMMIT_CYCLES, value);
    accepted = status[1];
    accept_cycle = irq_rise_cycle >= 0 ? irq_rise_cycle : u_ptp.cycle;
    note($sformatf("commit gen %0d mode %0d: status 0x%08h, %0d cycles, model %s code %0d",
                   generation, mode, status, value, expected.accept ? "accepts" : "rejects",
                   expected.code));
    if (status[0]) fail("commit still busy after 20000 polls");
    if (accepted != expected.accept)
      fail($sformatf("commit gen %0d accepted %0d, model %0d (code %0d)", generation, accepted,
                     expected.accept, expected.code));
    if (!accepted && expected.accept == 0 && status[23:16] != expected.code)
      fail($sformatf("commit fault code %0d, model %0d", status[23:16], expected.code));
    if (accepted && expected.accept) expect_switch(change_ns);
    if (expect_accept && !accepted) fail($sformatf("commit gen %0d not accepted", generation));
  endtask

  task automatic commit_full(logic [127:0] change_ns);
    bit accepted;
    commit(MODE_FULL, 0, change_ns, accepted);
  endtask

  // Wait until the monitor has seen the expected switch
  task automatic wait_switch(longint limit = 20_000_000);
    longint start = u_ptp.cycle;
    while (switch_pending && u_ptp.cycle - start < limit) @(negedge clk);
    if (switch_pending) fail("switch did not happen in time");
    else note($sformatf("switch at cycle %0d", switch_cycle));
  endtask
