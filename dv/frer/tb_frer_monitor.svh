// FRER model state, response monitors and scoreboard

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  typedef struct {
    logic [7:0]  tag;
    int unsigned stream;
    bit          has_seq;
    logic [15:0] seq;
    longint      accept;
    longint      issue;
  } request_t;

  typedef struct {
    int unsigned port;
    int unsigned stream;
    bit          has_seq;
    logic [15:0] seq;
    frer_answer_t answer;
    longint      at;
  } answer_log_t;

  // Defined fields of the staging word CFG0
  localparam logic [31:0] CFG0_FIELDS = 32'h000f_3f1f;

  // Reference state of every stream and of the registers
  frer_cfg_t      m_cfg[STREAMS];
  frer_state_t    m_state[STREAMS];
  frer_counters_t m_cnt[STREAMS];
  logic [31:0]    m_unconf;
  logic [31:0]    m_ctrl;
  logic [31:0]    m_tick_cycles;
  logic [31:0]    m_irq_enable;
  logic [IRQ_BITS-1:0] m_irq_status;
  logic [31:0]    m_cmd_reg;
  logic [31:0]    m_stage[CFG_WORDS];
  logic [7:0]     m_latent_stream;
  bit             m_overrun;
  int unsigned    m_latent_fails;
  int unsigned    latent_fail_sweep[$];
  int unsigned    latent_fail_stream[$];

  // Command in flight
  bit          cmd_pending;
  frer_cmd_e   cmd_op;
  int unsigned cmd_handle;
  frer_cfg_t   cmd_cfg;
  longint      cmd_write_cycle;
  longint      cmd_done_cycle = -10;
  longint      max_cmd_cycles;
  logic [31:0] rb_expect[RB_WORDS];

  // Reset and initialisation
  bit     rst_prev = 1;
  bit     init_done;
  longint reset_release_cycle;
  longint init_done_cycle;
  bit     init_late_reported;
  int unsigned resets_seen;

  // Ticks and sweep windows
  bit     tick_on;
  longint tick_next;
  longint windows[$];
  bit     quiet_enable = 1;
  int unsigned sweeps_applied;

  // Scoreboard
  request_t    outstanding[PORTS][$];
  bit          await_issue[PORTS];
  bit          expect_low[PORTS];
  longint      ready_low_run[PORTS];
  bit          irq_prev;
  logic        irq_seen;
  longint      last_answer_cycle = -10;
  longint      answers;
  longint      max_latency;
  longint      max_ready_low;
  int unsigned latency_budget;
  int unsigned ready_low_budget;
  int unsigned stimulus_faults;
  bit          used[STREAMS];

  // Answers seen, for the tests' own expectations
  int unsigned pass_seen[int];
  int unsigned drop_seen[int];
  int unsigned reason_seen[STREAMS][8];
  bit          log_answers;
  longint      counter_totals[COUNTERS];
  bit          trace = 0;
  answer_log_t answer_log[$];

  // o_irq of every cycle, kept while a test raises interrupts other than CMD_DONE
  bit          irq_watch;
  logic        irq_log[longint];

  function automatic int seq_key(int unsigned stream, logic [15:0] seq);
    return int'(stream) * 65536 + int'(seq);
  endfunction

  function automatic int unsigned passes_of(int unsigned stream, logic [15:0] seq);
    int key;
    key = seq_key(stream, seq);
    return pass_seen.exists(key) ? pass_seen[key] : 0;
  endfunction

  function automatic int unsigned drops_of(int unsigned stream, logic [15:0] seq);
    int key;
    key = seq_key(stream, seq);
    return drop_seen.exists(key) ? drop_seen[key] : 0;
  endfunction

  // Clear the tallies of the answers
  function automatic void clear_tallies();
    pass_seen.delete();
    drop_seen.delete();
    answer_log.delete();
    for (int s = 0; s < STREAMS; s++) for (int r = 0; r < 8; r++) reason_seen[s][r] = 0;
    for (int i = 0; i < COUNTERS; i++) counter_totals[i] = 0;
  endfunction

  // Return the model to the state after the initialisation walk
  function automatic void model_reset();
    for (int s = 0; s < STREAMS; s++) begin
      m_cfg[s] = '0;
      m_state[s] = ref_state_init();
      m_cnt[s] = '0;
    end
    m_unconf = '0;
    m_ctrl = 32'h1;
    m_tick_cycles = TICK_CYCLES_RESET;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_cmd_reg = '0;
    for (int w = 0; w < CFG_WORDS; w++) m_stage[w] = '0;
    m_latent_stream = '0;
    m_overrun = 0;
    m_latent_fails = 0;
    latent_fail_sweep.delete();
    latent_fail_stream.delete();
    cmd_pending = 0;
    tick_on = 0;
    windows.delete();
    for (int p = 0; p < PORTS; p++) begin
      outstanding[p].delete();
      await_issue[p] = 0;
      expect_low[p] = 0;
      ready_low_run[p] = 0;
    end
    init_done = 0;
    init_late_reported = 0;
    irq_watch = 0;
    irq_log.delete();
  endfunction

  // Read-back words of one stream
  function automatic void stream_words(int unsigned s, output logic [31:0] words[RB_WORDS]);
    frer_state_t view;
    view = ref_state_view(m_cfg[s], m_state[s]);
    for (int w = 0; w < CFG_WORDS; w++) words[w] = m_cfg[s][32*w+:32];
    for (int w = 0; w < STATE_WORDS; w++) words[CFG_WORDS+w] = view[32*w+:32];
    for (int w = 0; w < COUNTERS; w++) words[CFG_WORDS+STATE_WORDS+w] = m_cnt[s][w];
  endfunction

  // Sweep windows
  function automatic bit near_tick(longint c, longint lead, longint tail);
    if (tick_on && c >= tick_next - lead && c <= tick_next + tail) return 1;
    foreach (windows[i]) if (c >= windows[i] - lead && c <= windows[i] + tail) return 1;
    return 0;
  endfunction

  function automatic bit in_window(longint c);
    return near_tick(c, WINDOW_GUARD, SWEEP_MAX + WINDOW_GUARD);
  endfunction

  function automatic bit in_quiet(longint c);
    return near_tick(c, quiet_lead, SWEEP_MAX + WINDOW_GUARD);
  endfunction

  // Restart the tick count at the given cycle
  function automatic void tick_restart(longint c);
    tick_on = init_done && m_ctrl[0];
    tick_next = c + longint'(m_tick_cycles);
  endfunction

  // An operation on a recover stream must stay out of the sweep window, whose order is free
  function automatic void window_check(int unsigned s, frer_mode_e mode_before, string what);
    if ((mode_before == MODE_RECOVER || m_cfg[s].mode == MODE_RECOVER) && in_window(cycle)) begin
      stimulus_faults++;
      fail($sformatf("stimulus: %s on recover stream %0d inside a sweep window", what, s));
    end
  endfunction

  // Apply the visits of one tick
  function automatic void apply_sweep(longint at);
    frer_op_t op;
    frer_answer_t answer;
    frer_counters_t counters_before;
    frer_state_t state_before;
    op = '0;
    op.kind = OPK_VISIT;
    for (int s = 0; s < STREAMS; s++) begin
      op.handle = HANDLE_W'(s);
      counters_before = m_cnt[s];
      state_before = m_state[s];
      answer = ref_apply(op, '0, PORTS, m_cfg[s], m_state[s], m_cnt[s]);
      cover_visit(m_cfg[s], state_before, counters_before, m_cnt[s], answer.latent_fail);
      for (int i = CNT_RESETS; i < COUNTERS; i++)
        counter_totals[i] += longint'(m_cnt[s][i] - counters_before[i]);
      if (answer.latent_fail) begin
        m_irq_status[IRQ_LATENT] = 1'b1;
        m_latent_stream = 8'(s);
        m_latent_fails++;
        latent_fail_sweep.push_back(sweeps_applied);
        latent_fail_stream.push_back(s);
        note($sformatf("model: latent error on stream %0d at the tick of cycle %0d", s, at));
      end
    end
    sweeps_applied++;
  endfunction

  // Apply the command in flight, which took effect in the cycle before o_irq rose
  function automatic void apply_command();
    frer_op_t op;
    frer_mode_e mode_before;
    op = '0;
    op.kind = OPK_CMD;
    op.cmd = cmd_op;
    op.handle = HANDLE_W'(cmd_handle);
    mode_before = m_cfg[cmd_handle].mode;
    cover_command(cmd_op, cmd_handle);
    void'(ref_apply(op, cmd_cfg, PORTS, m_cfg[cmd_handle], m_state[cmd_handle],
                    m_cnt[cmd_handle]));
    window_check(cmd_handle, mode_before, $sformatf("command %0d", cmd_op));
    if (cmd_op == CMD_READ) stream_words(cmd_handle, rb_expect);
    cmd_pending = 0;
    cmd_done_cycle = cycle - 1;
    if (last_answer_cycle >= cmd_done_cycle - 1)
      fail($sformatf("answer at cycle %0d next to the command's slot at cycle %0d",
                     last_answer_cycle, cmd_done_cycle));
    m_irq_status[IRQ_CMD_DONE] = 1'b1;
    if (cmd_done_cycle - cmd_write_cycle > max_cmd_cycles)
      max_cmd_cycles = cmd_done_cycle - cmd_write_cycle;
  endfunction

  function automatic string answer_text(frer_answer_t a);
    return $sformatf("pass %0d edit %0d seq %0d split 0x%02h rtag 0x%02h reason %0d", a.pass,
                     a.edit, a.seq, a.split, a.rtag, a.reason);
  endfunction

  // Check one answer against the model
  function automatic void take_answer(int unsigned p);
    request_t req;
    frer_op_t op;
    frer_answer_t expected;
    frer_answer_t seen;
    frer_mode_e mode_before;
    frer_counters_t counters_before;
    frer_state_t state_before;
    longint latency;
    answer_log_t entry;

    if (outstanding[p].size() == 0) begin
      fail($sformatf("port %0d: answer with tag 0x%02h and no request", p, rsp_tag[p]));
      return;
    end
    req = outstanding[p].pop_front();
    if (trace) note($sformatf("port %0d: answer tag 0x%02h pass %b reason %0d seq %0d", p,
                              rsp_tag[p], rsp_pass[p], rsp_reason[p], rsp_seq[p]));
    if (rsp_tag[p] !== req.tag)
      fail($sformatf("port %0d: answer tag 0x%02h, oldest request has tag 0x%02h", p, rsp_tag[p],
                     req.tag));
    if (req.issue >= 0 && cycle != req.issue + OP_ANSWER_LAG)
      fail($sformatf("port %0d: answer %0d cycles after the issue, expected %0d", p,
                     cycle - req.issue, OP_ANSWER_LAG));
    latency = cycle - req.accept;
    if (latency > max_latency) max_latency = latency;
    if (latency > LATENCY_ANY)
      fail($sformatf("port %0d: latency %0d cycles, above %0d at any load", p, latency,
                     LATENCY_ANY));
    if (req.issue >= 0 && (req.issue - init_done_cycle) % 2 != 0)
      fail($sformatf("port %0d: issue in cycle %0d, odd counted from the walk's end in %0d", p,
                     req.issue, init_done_cycle));
    if (latency_budget != 0 && latency > latency_budget)
      fail($sformatf("port %0d: latency %0d cycles, budget %0d", p, latency, latency_budget));

    // Model
    op = '0;
    op.kind = OPK_FRAME;
    op.handle = HANDLE_W'(req.stream);
    op.channel = 3'(p);
    op.tag = req.tag;
    op.has_seq = req.has_seq;
    op.seq = req.seq;
    mode_before = m_cfg[req.stream].mode;
    counters_before = m_cnt[req.stream];
    state_before = m_state[req.stream];
    expected = ref_apply(op, '0, PORTS, m_cfg[req.stream], m_state[req.stream],
                         m_cnt[req.stream]);
    for (int i = 0; i < COUNTERS; i++)
      counter_totals[i] += longint'(m_cnt[req.stream][i] - counters_before[i]);
    window_check(req.stream, mode_before, "frame");
    if (expected.unconf) m_unconf++;

    // Compare every field
    seen = '0;
    seen.pass = rsp_pass[p];
    seen.edit = rsp_edit[p];
    seen.seq = rsp_seq[p];
    seen.split = 8'(rsp_split[p]);
    seen.rtag = 8'(rsp_rtag[p]);
    seen.reason = frer_reason_e'(rsp_reason[p]);
    expected.unconf = 0;
    expected.latent_fail = 0;
    if (seen !== expected)
      fail($sformatf("port %0d stream %0d seq %0d%s: answer %s, expected %s", p, req.stream,
                     req.seq, req.has_seq ? "" : " untagged", answer_text(seen),
                     answer_text(expected)));
    else cover_frame(m_cfg[req.stream], state_before, req.has_seq, req.seq, expected);

    // Tallies
    answers++;
    if (req.has_seq) begin
      if (seen.pass) pass_seen[seq_key(req.stream, req.seq)]++;
      else drop_seen[seq_key(req.stream, req.seq)]++;
    end
    reason_seen[req.stream][seen.reason]++;
    if (log_answers) begin
      entry.port = p;
      entry.stream = req.stream;
      entry.has_seq = req.has_seq;
      entry.seq = req.seq;
      entry.answer = seen;
      entry.at = cycle;
      answer_log.push_back(entry);
    end
  endfunction

  // Outputs of a channel without an answer are zero
  function automatic void check_idle_answer(int unsigned p);
    if (rsp_pass[p] !== 0 || rsp_edit[p] !== 0 || rsp_seq[p] !== 0 || rsp_split[p] !== 0
        || rsp_rtag[p] !== 0 || rsp_reason[p] !== 0)
      fail($sformatf("port %0d: answer fields not zero without an answer", p));
  endfunction

  // Outputs held in reset
  function automatic void check_reset_outputs();
    if (pready !== 0 || irq !== 0 || req_ready !== '0 || rsp_valid !== '0)
      fail($sformatf("outputs in reset: pready %b irq %b ready %b answer %b", pready, irq,
                     req_ready, rsp_valid));
    for (int p = 0; p < PORTS; p++) check_idle_answer(p);
  endfunction

  // One rising edge out of reset
  function automatic void monitor_edge();
    bit answered;

    // Initialisation walk
    if (!init_done) begin
      if (req_ready !== '0) begin
        if (req_ready !== '1)
          fail($sformatf("channels ready %b, expected all in the same cycle", req_ready));
        init_done = 1;
        init_done_cycle = cycle;
        if (cycle - reset_release_cycle > INIT_CYCLES_MAX)
          fail($sformatf("channels ready %0d cycles after reset", cycle - reset_release_cycle));
        else note($sformatf("channels ready %0d cycles after reset", cycle - reset_release_cycle));
        tick_restart(cycle);
      end else if (cycle - reset_release_cycle > INIT_CYCLES_MAX && !init_late_reported) begin
        init_late_reported = 1;
        fail($sformatf("channels not ready %0d cycles after reset", INIT_CYCLES_MAX));
      end
    end

    // Command completion
    if (trace && psel && !penable)
      note($sformatf("APB setup %s 0x%03h data 0x%08h", pwrite ? "write" : "read", paddr[11:0],
                     pwdata));
    if (trace && irq !== irq_seen) note($sformatf("o_irq %b", irq));
    irq_seen = irq;
    if (irq_watch) irq_log[cycle] = irq;
    if (irq === 1'b1 && !irq_prev) begin
      if (cmd_pending) apply_command();
      else if (!irq_watch) fail("o_irq rose without a command in flight");
    end
    irq_prev = irq === 1'b1;

    // Answers, at most one every second cycle
    answered = 0;
    for (int p = 0; p < PORTS; p++) begin
      if (rsp_valid[p] === 1'b1) begin
        if (answered) fail($sformatf("two answers in cycle %0d", cycle));
        else if (cycle - last_answer_cycle < OP_SPACING)
          fail($sformatf("port %0d: answer %0d cycle after the previous one", p,
                         cycle - last_answer_cycle));
        if (cycle <= cmd_done_cycle + 1)
          fail($sformatf("port %0d: answer next to the command's slot at cycle %0d", p,
                         cmd_done_cycle));
        answered = 1;
        last_answer_cycle = cycle;
        take_answer(p);
      end else begin
        if (rsp_valid[p] !== 1'b0) fail($sformatf("port %0d: answer valid is %b", p, rsp_valid[p]));
        check_idle_answer(p);
      end
    end

    // Ready after an acceptance, and the issue cycle
    for (int p = 0; p < PORTS; p++) begin
      if (expect_low[p] && req_ready[p] !== 1'b0)
        fail($sformatf("port %0d: ready high in the cycle after an acceptance", p));
      expect_low[p] = 0;
      if (await_issue[p] && req_ready[p] === 1'b1) begin
        outstanding[p][outstanding[p].size()-1].issue = cycle - 1;
        await_issue[p] = 0;
      end
      if (init_done && req_ready[p] !== 1'b1) begin
        ready_low_run[p]++;
        if (ready_low_run[p] > max_ready_low) max_ready_low = ready_low_run[p];
        if (ready_low_budget != 0 && ready_low_run[p] == ready_low_budget + 1)
          fail($sformatf("port %0d: ready low for more than %0d cycles", p, ready_low_budget));
      end else begin
        ready_low_run[p] = 0;
      end
    end

    // Acceptances
    for (int p = 0; p < PORTS; p++) begin
      if (req_valid[p] && req_ready[p] === 1'b1) begin
        request_t req;
        if (!init_done) fail($sformatf("port %0d: request accepted before the walk ended", p));
        req.tag = req_tag[p];
        req.stream = int'(req_stream[p]);
        req.has_seq = req_has_seq[p];
        req.seq = req_seq[p];
        req.accept = cycle;
        req.issue = -1;
        outstanding[p].push_back(req);
        if (trace) note($sformatf("port %0d: accept tag 0x%02h stream %0d seq %0d%s", p, req.tag,
                                  req.stream, req.seq, req.has_seq ? "" : " untagged"));
        await_issue[p] = 1;
        expect_low[p] = 1;
      end
    end

    // Ticks, applied to the model once the tick is surely past
    if (tick_on && cycle == tick_next + WINDOW_GUARD) begin
      apply_sweep(tick_next);
      windows.push_back(tick_next);
      tick_next += longint'(m_tick_cycles);
    end
    while (windows.size() > 0 && cycle > windows[0] + SWEEP_MAX + quiet_lead)
      void'(windows.pop_front());
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_prev) check_reset_outputs();
      rst_prev = 0;
      irq_prev = 0;
    end else begin
      if (!rst_prev) begin
        rst_prev = 1;
        reset_release_cycle = cycle;
      end
      monitor_edge();
    end
    hold <= quiet_enable && in_quiet(cycle + 1);
  end
