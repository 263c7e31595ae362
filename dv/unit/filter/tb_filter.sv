// Ingress filter testbench

`timescale 1ps / 1ps

// Model arithmetic runs in plain integers and narrows on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_filter;
  import sag_pkg::*;

  localparam int unsigned PERIOD_PS = 1876;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned PORTS = 8;
  localparam int unsigned STREAMS = 256;
  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned REC_W = IDX_W + INST_W;
  localparam longint CYCLE = 8_000_000;
  localparam longint SEC = 1_000_000_000;

  logic                              clk;
  logic                              rst_n;
  cfg_t                              cfg;
  logic      [     15:0]             early;
  logic      [     15:0]             late;
  logic                              active;
  logic      [PORTS-1:0][       7:0] act_sched;
  logic                              bank;
  logic                              rec_bank;
  logic      [PORTS-1:0]             req_valid;
  logic      [PORTS-1:0]             req_ready;
  flt_req_t  [PORTS-1:0]             req;
  logic      [PORTS-1:0]             rsp_valid;
  flt_rsp_t  [PORTS-1:0]             rsp;
  logic                              ft_en;
  logic      [IDX_W-1:0]             ft_addr;
  ft_entry_t                         ft_data;
  logic      [PORTS-1:0]             rec_en;
  logic      [PORTS-1:0][ REC_W-1:0] rec_addr;
  logic      [PORTS-1:0][SLOT_W-1:0] rec_data;
  logic                              unblock_valid;
  logic      [IDX_W-1:0]             unblock_idx;
  logic                              rb_req;
  logic      [IDX_W-1:0]             rb_index;
  logic                              rb_ack;
  logic      [    255:0]             rb_data;
  logic                              blocked_event;
  logic      [PORTS-1:0]             unmatched_drop;
  logic                              sweeping;
  logic                              decided;
  logic                              swap;
  logic      [     15:0]             new_early;
  logic      [     15:0]             new_late;
  logic                              ft_we;
  logic      [IDX_W-1:0]             ft_waddr;
  ft_entry_t                         ft_wdata;

  sag_ingress_filter #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_act_early     (early),
      .i_act_late      (late),
      .i_act_sched     (act_sched),
      .i_active        (active),
      .i_decided       (decided),
      .i_swap          (swap),
      .i_new_early     (new_early),
      .i_new_late      (new_late),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_bank          (bank),
      .o_ft_en         (ft_en),
      .o_ft_addr       (ft_addr),
      .i_ft_data       (ft_data),
      .o_rec_en        (rec_en),
      .o_rec_bank      (rec_bank),
      .o_rec_addr      (rec_addr),
      .i_rec_data      (rec_data),
      .i_ft_we         (ft_we),
      .i_ft_waddr      (ft_waddr),
      .i_ft_wdata      (ft_wdata),
      .i_unblock_valid (unblock_valid),
      .i_unblock_idx   (unblock_idx),
      .i_rb_req        (rb_req),
      .i_rb_index      (rb_index),
      .o_rb_ack        (rb_ack),
      .o_rb_data       (rb_data),
      .o_blocked_event (blocked_event),
      .o_unmatched_drop(unmatched_drop),
      .o_sweeping      (sweeping)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_sched
    assign act_sched[p] = cfg.port_cfg[p].sched;
  end

  initial clk = 1'b0;
  always #(PERIOD_PS / 2) clk = !clk;

  // Filter table and placement records of both banks. The schedule in force
  // is sched, which changes one cycle ahead of the bank select, as at the top.
  ft_entry_t              ft_ram  [2] [STREAMS];
  logic      [SLOT_W-1:0] rec_ram [2] [  PORTS] [STREAMS * 16];
  int                     sched;
  int unsigned            n_old_rec;

  always @(posedge clk) begin
    if (ft_en) ft_data <= ft_ram[bank][ft_addr];
    for (int p = 0; p < PORTS; p++) begin
      if (rec_en[p]) rec_data[p] <= rec_ram[rec_bank][p][rec_addr[p]];
    end
    if (rec_en != '0 && rec_bank != bank) n_old_rec++;
  end

  // Reference model of the per-stream state
  typedef struct {
    int unsigned count[8];
    int unsigned viol;
    bit          block;
    bit          last_valid;
    int          last_hyper;
    int          last_inst;
  } stream_t;

  typedef struct {
    flt_rsp_t rsp;
    bit       blocked;
    int       want_reason;
    int       want_inst;
    int       tag;
    int       handle;
  } expect_t;

  stream_t             st                  [STREAMS];
  expect_t             exp_q               [  PORTS] [$];
  int unsigned         errors;
  int unsigned         cycles;
  int unsigned         n_rsp;
  int unsigned         n_reason            [      9];
  int unsigned         n_blocked_model;
  int unsigned         n_blocked_seen;
  int unsigned         n_rb;
  int unsigned         n_first_after_sweep;
  int unsigned         others_served       [  PORTS];
  logic        [255:0] rb_expect;
  bit                  rb_armed;
  bit                  rb_seen;
  bit                  sweeping_prev;

  function automatic void clear_model();
    foreach (st[i]) begin
      st[i] = '{
          count: '{default: 0},
          viol: 0,
          block: 0,
          last_valid: 0,
          last_hyper: 0,
          last_inst: 0
      };
    end
  endfunction

  function automatic logic [7:0] sched_any();
    logic [7:0] s = '0;
    for (int p = 0; p < PORTS; p++) s |= cfg.port_cfg[p].sched;
    return s;
  endfunction

  // Expected verdict of one frame, applied to the model state
  function automatic expect_t evaluate(flt_req_t r, int chan);
    expect_t   e;
    ft_entry_t ent;
    longint    a;
    longint    v;
    longint    period;
    int        hyper;
    int        inst;
    int        reason;
    int        shift;
    bit        use_new;
    int        inst_new;
    e = '{rsp: '0, blocked: 0, want_reason: -1, want_inst: -1, tag: 0, handle: r.handle};
    if (!r.match) begin
      e.rsp.reason = sched_any()[r.cls] ? R_UNMATCHED : R_PASS;
      e.rsp.pass   = (e.rsp.reason == R_PASS);
      e.rsp.cls    = r.cls;
      return e;
    end
    ent = active ? ft_ram[sched][r.handle] : '0;
    a   = (longint'(r.ts_ns) - longint'(cfg.base_ns)) % SEC;
    if (a < 0) a += SEC;
    hyper = int'(a / CYCLE);
    v = a % CYCLE + longint'(early) - longint'(ent.offset_ns);
    shift = 0;
    if (v < 0) begin
      v += CYCLE;
      hyper = (hyper + 124) % 125;
      shift = -1;
    end else if (v >= CYCLE) begin
      v -= CYCLE;
      hyper = (hyper + 1) % 125;
      shift = 1;
    end
    period = 500_000 * (longint'(1) << ent.pcode);
    inst   = int'(v / period);
    if (!ent.active) reason = R_INACTIVE;
    else if (st[r.handle].block) reason = R_BLOCKED;
    else if (ent.ingress != chan) reason = R_WRONG_PORT;
    else if (r.len > ent.bytes) reason = R_TOO_LONG;
    else if (v - inst * period > longint'(early) + longint'(late)) reason = R_GATE_CLOSED;
    else if (st[r.handle].last_valid && st[r.handle].last_hyper == hyper
             && st[r.handle].last_inst == inst)
      reason = R_DUPLICATE;
    else reason = R_PASS;

    // A pass of the decided stretch with a window at or after the boundary takes the pending
    // schedule, or drops as switched
    use_new = 0;
    if (decided && reason == R_PASS) begin
      bit        later;
      longint    release_ns;
      longint    a_pos;
      longint    v_new;
      longint    period_new;
      int        shift_new;
      int        inst_new_c;
      ft_entry_t nent;
      later = shift > 0;
      release_ns = longint'(ent.offset_ns) + inst * period;
      for (int p = 0; p < PORTS; p++) begin
        if (shift == 0 && ent.egress[p]
            && longint'(rec_ram[sched][p][r.handle*16+inst]) * 256 < release_ns)
          later = 1;
      end
      if (later) begin
        nent = ft_ram[1-sched][r.handle];
        a_pos = a % CYCLE;
        v_new = a_pos + longint'(new_early) - longint'(nent.offset_ns);
        shift_new = 0;
        if (v_new < 0) begin
          v_new += CYCLE;
          shift_new = -1;
        end else if (v_new >= CYCLE) begin
          v_new -= CYCLE;
          shift_new = 1;
        end
        period_new = 500_000 * (longint'(1) << nent.pcode);
        inst_new_c = int'(v_new / period_new);
        use_new = nent.active && nent.ingress == chan && r.len <= nent.bytes
            && v_new - inst_new_c * period_new <= longint'(new_early) + longint'(new_late)
            && shift_new >= 0;
        release_ns = longint'(nent.offset_ns) + inst_new_c * period_new;
        for (int p = 0; p < PORTS; p++) begin
          if (shift_new == 0 && nent.egress[p]
              && longint'(rec_ram[1-sched][p][r.handle*16+inst_new_c]) * 256 >= release_ns)
            use_new = 0;
        end
        inst_new = inst_new_c;
        if (!use_new) reason = R_SWITCHED;
      end
    end

    // Count and track violations
    if (reason == R_PASS || reason == R_SWITCHED) begin
      st[r.handle].count[reason == R_PASS ? 0 : 7]++;
      st[r.handle].last_valid = 1;
      st[r.handle].last_hyper = hyper;
      st[r.handle].last_inst  = inst;
    end else begin
      st[r.handle].count[reason-1]++;
    end
    if (reason inside {R_BLOCKED, R_TOO_LONG, R_GATE_CLOSED, R_DUPLICATE}) begin
      if (st[r.handle].viol < 255) st[r.handle].viol++;
      if (cfg.block_threshold != 0 && st[r.handle].viol >= cfg.block_threshold
          && !st[r.handle].block) begin
        st[r.handle].block = 1;
        e.blocked = 1;
      end
    end

    e.rsp.reason = reason_e'(reason);
    e.rsp.pass = (reason == R_PASS);
    e.rsp.cls = r.cls;
    if (reason == R_PASS && use_new) begin
      e.rsp.egress = ft_ram[1-sched][r.handle].egress;
      e.rsp.cls = ft_ram[1-sched][r.handle].cls;
      for (int p = 0; p < PORTS; p++) begin
        if (e.rsp.egress[p]) e.rsp.elig[p] = rec_ram[1-sched][p][r.handle*16+inst_new];
      end
    end else if (reason == R_PASS) begin
      e.rsp.egress = ent.egress;
      e.rsp.cls = ent.cls;
      for (int p = 0; p < PORTS; p++) begin
        if (ent.egress[p]) e.rsp.elig[p] = rec_ram[sched][p][r.handle*16+inst];
      end
    end
    return e;
  endfunction

  function automatic logic [255:0] model_counters(int idx);
    logic [255:0] w = '0;
    for (int k = 0; k < 7; k++) w[32*k+:32] = st[idx].count[k];
    w[224+:8] = 8'(st[idx].viol);
    w[232] = st[idx].block;
    w[233+:11] = 11'(st[idx].count[7]);
    return w;
  endfunction

  // Accepted requests, for the switch window counts
  typedef struct {
    int unsigned cycle;
    bit          pass;
    bit          elig;
  } accept_t;

  accept_t acc_log[$];

  // Channel drivers
  flt_req_t chan_q  [PORTS][$];
  expect_t  intent_q[PORTS][$];

  always @(negedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      req_valid[p] <= (chan_q[p].size() != 0);
      req[p] <= (chan_q[p].size() != 0) ? chan_q[p][0] : flt_req_t'($urandom);
    end
  end

  // Check just before each rising edge
  always begin
    @(negedge clk);
    #(PERIOD_PS / 2 - 50);
    cycles++;
    if (!rst_n) begin
      foreach (exp_q[p]) exp_q[p].delete();
      clear_model();
      others_served = '{default: 0};
      rb_armed = 0;
      rb_seen = 0;
    end else begin
      // Responses
      for (int p = 0; p < PORTS; p++) begin
        if (unmatched_drop[p] !== (rsp_valid[p] && rsp[p].reason == R_UNMATCHED)) begin
          errors++;
          $error("chan %0d: unmatched drop pulse %b with response %b", p, unmatched_drop[p],
                 rsp_valid[p]);
        end
        if (rsp_valid[p]) begin
          expect_t e;
          n_rsp++;
          if (exp_q[p].size() == 0) begin
            errors++;
            $error("chan %0d: response without request", p);
          end else begin
            e = exp_q[p].pop_front();
            n_reason[e.rsp.reason]++;
            if (rsp[p] !== e.rsp) begin
              errors++;
              $error("chan %0d tag %0d: response %p, model %p", p, e.tag, rsp[p], e.rsp);
            end
            if (e.want_reason >= 0 && int'(rsp[p].reason) != e.want_reason) begin
              errors++;
              $error("chan %0d tag %0d: reason %0d, test wants %0d", p, e.tag, rsp[p].reason,
                     e.want_reason);
            end
            if (e.want_inst >= 0) begin
              for (int q = 0; q < PORTS; q++) begin
                if (rsp[p].egress[q] && rsp[p].elig[q] !== rec_ram[sched][q][e.handle * 16 + e.want_inst]) begin
                  errors++;
                  $error("chan %0d tag %0d: port %0d slot %0d is not instance %0d", p, e.tag, q,
                         rsp[p].elig[q], e.want_inst);
                end
              end
              if (!rsp[p].pass) begin
                errors++;
                $error("chan %0d tag %0d: instance %0d frame dropped", p, e.tag, e.want_inst);
              end
            end
          end
        end
      end
      if (blocked_event) n_blocked_seen++;
      if (n_blocked_seen > n_blocked_model) begin
        errors++;
        $error("blocked event without a model block");
        n_blocked_seen = n_blocked_model;
      end

      // Counter read-back
      if (rb_ack) begin
        n_rb++;
        if (!rb_armed) begin
          errors++;
          $error("read-back acknowledge without a request");
        end else if (rb_data !== rb_expect) begin
          errors++;
          $error("read-back of stream %0d: %h, model %h", rb_index, rb_data, rb_expect);
        end
        rb_armed = 0;
        rb_seen  = 1;
      end

      // Check round-robin fairness
      for (int p = 0; p < PORTS; p++) begin
        if (!req_valid[p] || req_ready[p]) begin
          others_served[p] = 0;
        end else if ((req_valid & req_ready) != 0) begin
          others_served[p]++;
          if (others_served[p] > PORTS) begin
            errors++;
            $error("chan %0d: passed over %0d times", p, others_served[p]);
          end
        end
      end

      // Accepted requests in arrival order
      for (int p = 0; p < PORTS; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          expect_t e;
          expect_t intent;
          if (chan_q[p].size() == 0) begin
            errors++;
            $error("chan %0d: ready without a queued request", p);
            continue;
          end
          if (sweeping_prev) n_first_after_sweep++;
          e = evaluate(chan_q[p][0], p);
          acc_log.push_back('{cycle: cycles, pass: e.rsp.pass, elig: e.rsp.egress != 0});
          intent = intent_q[p].pop_front();
          e.want_reason = intent.want_reason;
          e.want_inst = intent.want_inst;
          e.tag = intent.tag;
          if (e.blocked) n_blocked_model++;
          exp_q[p].push_back(e);
          void'(chan_q[p].pop_front());
        end
      end
      if (unblock_valid) begin
        st[unblock_idx].block = 0;
        st[unblock_idx].viol  = 0;
      end
      if (rb_req && !rb_armed && !rb_seen) begin
        rb_expect = model_counters(rb_index);
        rb_armed  = 1;
      end
      if (!rb_req) rb_seen = 0;
    end
    sweeping_prev = sweeping;
  end

  initial begin
    #(longint'(PERIOD_PS) * WATCHDOG);
    $display("RESULT FAIL watchdog");
    $finish;
  end

  // Stimulus helpers
  function automatic logic [31:0] ts_at(int hyper, longint pos);
    longint a;
    while (pos < 0) begin
      pos += CYCLE;
      hyper--;
    end
    while (pos >= CYCLE) begin
      pos -= CYCLE;
      hyper++;
    end
    hyper = ((hyper % 125) + 125) % 125;
    a = (longint'(hyper) * CYCLE + pos + longint'(cfg.base_ns)) % SEC;
    return 32'(a);
  endfunction

  function automatic longint period_of(int idx);
    return 500_000 * (longint'(1) << ft_ram[sched][idx].pcode);
  endfunction

  // Timestamp of instance inst of stream idx in hypercycle hyper, shifted by delta ns
  function automatic logic [31:0] frame_ts(int idx, int hyper, int inst, longint delta);
    return ts_at(hyper, longint'(ft_ram[sched][idx].offset_ns) + inst * period_of(idx) + delta);
  endfunction

  task automatic setup_stream(int idx, int ingress, logic [7:0] egress, int cls, int bytes,
                              int offset, int pcode);
    ft_ram[sched][idx]           = '0;
    ft_ram[sched][idx].active    = 1'b1;
    ft_ram[sched][idx].ingress   = 3'(ingress);
    ft_ram[sched][idx].egress    = egress;
    ft_ram[sched][idx].cls       = 3'(cls);
    ft_ram[sched][idx].bytes     = 11'(bytes);
    ft_ram[sched][idx].offset_ns = 23'(offset);
    ft_ram[sched][idx].pcode     = 3'(pcode);
  endtask

  task automatic random_streams();
    for (int i = 0; i < STREAMS; i++) begin
      int pcode;
      int ingress;
      logic [7:0] egress;
      pcode   = $urandom % 5;
      ingress = $urandom % PORTS;
      egress  = 8'($urandom) & ~(8'(1) << ingress);
      if (egress == 0) egress = 8'(1) << ((ingress + 1) % PORTS);
      setup_stream(i, ingress, egress, 5 + $urandom % 3, 64 + $urandom % 1459,
                   int'($urandom % (500_000 << pcode)), pcode);
      if ($urandom % 8 == 0) ft_ram[sched][i] = '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int r = 0; r < STREAMS * 16; r++) rec_ram[sched][p][r] = 15'($urandom % SLOTS);
    end
  endtask

  task automatic send(int chan, bit match, int handle, int cls, int len, logic [31:0] ts,
                      int want_reason = -1, int want_inst = -1, int tag = 0);
    flt_req_t r;
    expect_t  intent;
    r.match = match;
    r.handle = 8'(handle);
    r.cls = 3'(cls);
    r.len = 11'(len);
    r.ts_ns = ts;
    intent = '{
        rsp: '0,
        blocked: 0,
        want_reason: want_reason,
        want_inst: want_inst,
        tag: tag,
        handle: handle
    };
    chan_q[chan].push_back(r);
    intent_q[chan].push_back(intent);
  endtask

  task automatic send_wait(int chan, bit match, int handle, int cls, int len, logic [31:0] ts,
                           int want_reason = -1, int want_inst = -1, int tag = 0);
    send(chan, match, handle, cls, len, ts, want_reason, want_inst, tag);
    while (chan_q[chan].size() != 0) @(negedge clk);
  endtask

  // Frame of stream idx on its own port at its own size
  task automatic good_frame(int idx, int hyper, int inst, longint delta, int want_reason = -1,
                            int want_inst = -1, int tag = 0);
    send_wait(ft_ram[sched][idx].ingress, 1, idx, ft_ram[sched][idx].cls, ft_ram[sched][idx].bytes, frame_ts(
              idx, hyper, inst, delta), want_reason, want_inst, tag);
  endtask

  task automatic wait_idle();
    bit busy;
    do begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (chan_q[p].size() != 0 || exp_q[p].size() != 0) busy = 1;
      end
    end while (busy);
    repeat (4) @(negedge clk);
  endtask

  task automatic unblock(int idx);
    @(negedge clk);
    unblock_valid = 1'b1;
    unblock_idx   = IDX_W'(idx);
    @(negedge clk);
    unblock_valid = 1'b0;
  endtask

  task automatic read_back(int idx);
    @(negedge clk);
    rb_req   = 1'b1;
    rb_index = IDX_W'(idx);
    while (!rb_seen) @(negedge clk);
    rb_req = 1'b0;
  endtask

  task automatic expect_state(int idx, int viol, bit block, string what);
    if (st[idx].viol != viol || st[idx].block != block) begin
      errors++;
      $error("%s: model viol %0d block %0d, test wants %0d %0d", what, st[idx].viol, st[idx].block,
             viol, block);
    end
    read_back(idx);
  endtask

  // Random frame, mostly near a release
  task automatic random_frame(int chan_pick, int stream_lo, int stream_hi);
    int idx;
    int chan;
    int len;
    int hyper;
    int inst;
    longint delta;
    logic [31:0] ts;
    idx  = stream_lo + $urandom % (stream_hi - stream_lo + 1);
    chan = (chan_pick >= 0) ? chan_pick : ft_ram[sched][idx].ingress;
    if ($urandom % 10 == 0) chan = $urandom % PORTS;
    len = ft_ram[sched][idx].bytes;
    if ($urandom % 8 == 0) len = len + 1 + $urandom % 4;
    else if ($urandom % 4 == 0) len = 64 + $urandom % (len - 63);
    hyper = ($urandom % 2) ? int'($urandom % 3) : int'($urandom % 125);
    inst = $urandom % (16 >> ft_ram[sched][idx].pcode);
    delta = longint'($urandom % (early + late + 7)) - early - 3;
    ts = frame_ts(idx, hyper, inst, delta);
    if ($urandom % 10 == 0) ts = 32'($urandom % NS_PER_SEC);
    if ($urandom % 12 == 0) send(chan, 0, $urandom % 256, $urandom % 8, len, ts);
    else send(chan, 1, idx, ft_ram[sched][idx].cls, len, ts);
  endtask

  // Tests
  task automatic test_reasons();
    $display("reasons: every drop reason once");
    cfg.block_threshold = 8'd4;
    setup_stream(5, 2, 8'h18, 6, 300, 100_000, 1);
    good_frame(5, 3, 3, 0, R_PASS, 3, 1);
    good_frame(5, 3, 3, 5, R_DUPLICATE, -1, 2);
    send_wait(2, 1, 5, 6, 301, frame_ts(5, 3, 4, 0), R_TOO_LONG, -1, 3);
    send_wait(1, 1, 5, 6, 300, frame_ts(5, 3, 4, 0), R_WRONG_PORT, -1, 4);
    good_frame(5, 3, 5, late + 1, R_GATE_CLOSED, -1, 5);
    send_wait(0, 1, 9, 6, 300, frame_ts(5, 3, 4, 0), R_INACTIVE, -1, 6);
    send_wait(4, 0, 0, 6, 100, 32'd12345, R_UNMATCHED, -1, 7);
    send_wait(4, 0, 0, 2, 100, 32'd12345, R_PASS, -1, 8);
    good_frame(5, 3, 6, -early - 1, R_GATE_CLOSED, -1, 9);
    good_frame(5, 3, 7, 0, R_BLOCKED, -1, 10);
    wait_idle();
    expect_state(5, 5, 1, "reasons");
    read_back(9);
  endtask

  task automatic test_precedence();
    $display("precedence: several causes at once");
    cfg.block_threshold = 8'd1;
    setup_stream(20, 3, 8'h01, 7, 200, 0, 0);
    good_frame(20, 0, 2, 0, R_PASS, 2, 1);
    send_wait(5, 1, 20, 7, 500, frame_ts(20, 0, 2, late + 9), R_WRONG_PORT, -1, 2);
    send_wait(3, 1, 20, 7, 500, frame_ts(20, 0, 2, late + 9), R_TOO_LONG, -1, 3);
    send_wait(5, 1, 20, 7, 500, frame_ts(20, 0, 2, late + 9), R_BLOCKED, -1, 4);
    unblock(20);
    good_frame(20, 0, 2, late + 9, R_GATE_CLOSED, -1, 5);
    unblock(20);
    good_frame(20, 0, 2, 0, R_DUPLICATE, -1, 6);
    unblock(20);
    wait_idle();
    cfg.block_threshold = 8'd0;
    send_wait(3, 1, 20, 7, 500, frame_ts(20, 0, 2, 0), R_TOO_LONG, -1, 7);
    good_frame(20, 0, 2, late + 1, R_GATE_CLOSED, -1, 8);
    ft_ram[sched][21] = '0;
    ft_ram[sched][21].ingress = 3'd3;
    send_wait(5, 1, 21, 7, 900, frame_ts(20, 0, 2, late + 9), R_INACTIVE, -1, 9);
    send_wait(3, 0, 20, 7, 200, frame_ts(20, 0, 2, 0), R_UNMATCHED, -1, 10);
    wait_idle();
    read_back(20);
    read_back(21);
  endtask

  task automatic test_gate_edges();
    $display("gate_edges: exactly at the early and late limits");
    early = 16'd700;
    late  = 16'd300;
    setup_stream(30, 1, 8'h06, 6, 128, 1_234_567, 0);
    good_frame(30, 1, 4, -700, R_PASS, 4, 1);
    good_frame(30, 2, 4, -701, R_GATE_CLOSED, -1, 2);
    good_frame(30, 3, 4, 300, R_PASS, 4, 3);
    good_frame(30, 4, 4, 301, R_GATE_CLOSED, -1, 4);

    // Early edge of instance 0 lies in the previous hypercycle
    setup_stream(31, 1, 8'h06, 6, 128, 200, 0);
    good_frame(31, 10, 0, -700, R_PASS, 0, 5);
    good_frame(31, 10, 0, 300, R_DUPLICATE, -1, 6);
    good_frame(31, 0, 0, -700, R_PASS, 0, 7);
    good_frame(31, 124, 15, 0, R_PASS, 15, 8);

    // Late edge of the last instance lies in the next hypercycle
    setup_stream(32, 1, 8'h06, 6, 128, 499_800, 0);
    good_frame(32, 20, 15, 300, R_PASS, 15, 9);
    good_frame(32, 20, 15, -700, R_DUPLICATE, -1, 10);
    good_frame(32, 124, 15, 300, R_PASS, 15, 11);
    good_frame(32, 0, 0, 0, R_PASS, 0, 12);
    wait_idle();
    read_back(30);
  endtask

  task automatic test_early_instance();
    $display("early_instance: an early frame belongs to its own instance");
    setup_stream(40, 4, 8'hE0, 5, 1000, 1_500_000, 2);
    for (int n = 0; n < 4; n++) begin
      good_frame(40, 7, n, -early, R_PASS, n, n);
    end
    for (int n = 0; n < 4; n++) begin
      good_frame(40, 8, n, -early + 1, R_PASS, n, 10 + n);
    end
    wait_idle();
    read_back(40);
  endtask

  task automatic test_duplicate();
    $display("duplicate: one pass per hypercycle and instance");
    setup_stream(50, 6, 8'h01, 7, 700, 3_000_000, 3);
    good_frame(50, 10, 1, 0, R_PASS, 1, 1);
    good_frame(50, 10, 1, 100, R_DUPLICATE, -1, 2);
    good_frame(50, 11, 1, 0, R_PASS, 1, 3);
    good_frame(50, 11, 0, 0, R_PASS, 0, 4);
    good_frame(50, 11, 0, -early, R_DUPLICATE, -1, 5);
    good_frame(50, 10, 1, 0, R_PASS, 1, 6);
    good_frame(50, 10 + 125, 1, 0, R_DUPLICATE, -1, 7);
    wait_idle();
    read_back(50);
  endtask

  task automatic test_stream_8ms();
    $display("stream_8ms: an 8 ms stream passes in every hypercycle");
    setup_stream(60, 0, 8'h80, 7, 1522, 7_999_999, 4);
    for (int h = 0; h < 260; h++) begin
      longint delta;
      delta = longint'($urandom % (early + late + 1)) - early;
      good_frame(60, h, 0, delta, R_PASS, 0, h);
    end
    wait_idle();
    read_back(60);
  endtask

  task automatic test_block_unblock();
    $display("block_unblock: block at the threshold, then unblock");
    cfg.block_threshold = 8'd3;
    setup_stream(70, 5, 8'h03, 6, 256, 250_000, 0);
    for (int i = 0; i < 3; i++) begin
      send_wait(5, 1, 70, 6, 257, frame_ts(70, 1, i, 0), R_TOO_LONG, -1, i);
      wait_idle();
      expect_state(70, i + 1, i == 2, "violation");
    end
    good_frame(70, 1, 5, 0, R_BLOCKED, -1, 3);
    wait_idle();
    expect_state(70, 4, 1, "blocked");
    unblock(70);
    good_frame(70, 1, 6, 0, R_PASS, 6, 4);
    wait_idle();
    expect_state(70, 0, 0, "unblocked");

    // Threshold 0 never blocks
    cfg.block_threshold = 8'd0;
    for (int i = 0; i < 300; i++) begin
      good_frame(70, 2, 0, late + 1 + i, R_GATE_CLOSED, -1, 100 + i);
    end
    wait_idle();
    expect_state(70, 255, 0, "threshold 0");

    // Lowered threshold blocks at the next violation
    cfg.block_threshold = 8'd10;
    good_frame(70, 2, 1, late + 1, R_GATE_CLOSED, -1, 500);
    wait_idle();
    expect_state(70, 255, 1, "lowered threshold");
    if (n_blocked_seen != 2 || n_blocked_model != 2) begin
      errors++;
      $error("block_unblock: %0d events seen, model %0d, test wants 2", n_blocked_seen,
             n_blocked_model);
    end
  endtask

  task automatic test_wrong_port();
    $display("wrong_port: frames from other ports never block the stream");
    cfg.block_threshold = 8'd2;
    setup_stream(80, 2, 8'h10, 6, 512, 10_000, 1);
    for (int i = 0; i < 64; i++) begin
      int chan;
      chan = (2 + 1 + $urandom % 7) % 8;
      send(chan, 1, 80, 6, 1400, frame_ts(80, 5, i % 8, late + 50), R_WRONG_PORT, -1, i);
    end
    wait_idle();
    good_frame(80, 5, 3, 0, R_PASS, 3, 99);
    wait_idle();
    expect_state(80, 0, 0, "wrong port");
  endtask

  task automatic test_burst();
    $display("burst: all channels at once");
    cfg.block_threshold = 8'd40;
    random_streams();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < 30; i++) random_frame(p, 0, 15);
        for (int i = 0; i < 30; i++) random_frame(-1, 0, 15);
      end
      wait_idle();
    end
    for (int i = 0; i < 16; i++) read_back(i);
  endtask

  task automatic test_readback();
    $display("readback: counters read while the same streams see traffic");
    cfg.block_threshold = 8'd20;
    random_streams();
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          random_frame(-1, 100, 103);
          if ($urandom % 3 == 0) @(negedge clk);
        end
      end
      begin
        for (int i = 0; i < 150; i++) begin
          read_back(100 + $urandom % 4);
          repeat ($urandom % 5) @(negedge clk);
          if ($urandom % 10 == 0) unblock(100 + $urandom % 4);
        end
      end
    join
    wait_idle();
    for (int i = 100; i < 104; i++) read_back(i);
  endtask

  task automatic test_reset_mid();
    $display("reset_mid: reset under traffic, then the sweep");
    random_streams();
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < 30; i++) random_frame(p, 0, 7);
    end
    repeat (40) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_idle();
    if (n_first_after_sweep != 1) begin
      errors++;
      $error("reset_mid: %0d requests taken in the first cycle after the sweep, wanted 1",
             n_first_after_sweep);
    end
    for (int i = 0; i < 8; i++) read_back(i);

    // One request, then a one-cycle reset five cycles after its acceptance
    $display("reset_mid: reset five cycles after an accepted request");
    setup_stream(3, 1, 8'h04, 6, 200, 20_000, 0);
    good_frame(3, 2, 1, 0);
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);
    while (sweeping !== 1'b0) @(negedge clk);
    good_frame(3, 2, 1, 0, R_PASS, 1, 1);
    wait_idle();
    read_back(3);
  endtask

  // Counter read-back and unblock in the first cycle after reset, during the sweep
  task automatic test_sweep_access();
    int unsigned start;
    $display("sweep_access: read-back and unblock in the first cycle after reset");
    cfg.block_threshold = 8'd1;
    setup_stream(9, 4, 8'h01, 7, 300, 40_000, 0);
    send_wait(4, 1, 9, 7, 301, frame_ts(9, 1, 0, 0), R_TOO_LONG, -1, 1);
    wait_idle();
    expect_state(9, 1, 1, "blocked before reset");
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    rb_req  = 1'b1;
    rb_index = IDX_W'(9);
    unblock_valid = 1'b1;
    unblock_idx   = IDX_W'(9);
    start = cycles;
    @(negedge clk);
    unblock_valid = 1'b0;
    while (!rb_seen) @(negedge clk);
    rb_req = 1'b0;
    $display("sweep_access: read-back answered after %0d cycles, sweeping %b", cycles - start,
             sweeping);
    if (cycles - start > 40 || sweeping !== 1'b1) begin
      errors++;
      $error("sweep_access: read-back took %0d cycles or waited for the sweep", cycles - start);
    end
    while (sweeping !== 1'b0) @(negedge clk);
    good_frame(9, 1, 0, 0, R_PASS, 0, 2);
    wait_idle();
    expect_state(9, 0, 0, "after the sweep");
  endtask

  // Unblock written while requests of the same stream are in the pipeline
  task automatic test_unblock_inflight();
    $display("unblock_inflight: unblock against requests in flight on the same stream");
    setup_stream(12, 2, 8'h30, 6, 400, 70_000, 0);
    for (int k = 0; k < 24; k++) begin
      cfg.block_threshold = 8'd2;
      for (int i = 0; i < 12; i++) begin
        if (i % 3 == 0) send(2, 1, 12, 6, 400, frame_ts(12, k, i % 16, 0));
        else send(2, 1, 12, 6, 401, frame_ts(12, k, i % 16, 0));
      end
      repeat (8 + k) @(negedge clk);
      unblock(12);
      wait_idle();
      read_back(12);
    end
  endtask

  // Scheduled classes change every few cycles while unmatched frames are in flight
  task automatic test_unmatched_sched();
    $display("unmatched_sched: scheduled classes sampled at acceptance");
    for (int p = 0; p < PORTS; p++) cfg.port_cfg[p].sched = '0;
    for (int i = 0; i < 400; i++) begin
      send(i % PORTS, 0, 0, i % 8, 100, 32'(i * 1000));
      if (i % 3 == 0) begin
        @(negedge clk);
        cfg.port_cfg[0].sched = 8'($urandom);
      end
    end
    wait_idle();
  endtask

  task automatic test_random();
    $display("random: mixed traffic, unblocks and read-backs");
    cfg.block_threshold = 8'd6;
    random_streams();
    fork
      begin
        for (int i = 0; i < 4000; i++) begin
          random_frame(($urandom % 2) ? -1 : int'($urandom % PORTS), 0, 31);
          if ($urandom % 2 == 0) @(negedge clk);
        end
      end
      begin
        for (int i = 0; i < 200; i++) begin
          repeat ($urandom % 20) @(negedge clk);
          if ($urandom % 2) read_back($urandom % 32);
          else unblock($urandom % 32);
        end
      end
    join
    wait_idle();
    for (int i = 0; i < 32; i++) read_back(i);
  endtask

  // Fill one bank with a schedule whose entries and windows all differ from the other bank
  task automatic make_schedule(int b);
    for (int i = 0; i < STREAMS; i++) begin
      int pcode;
      int ingress;
      logic [7:0] egress;
      pcode   = $urandom % 5;
      ingress = i % PORTS;
      egress  = 8'($urandom) & ~(8'(1) << ingress);
      if (egress == 0) egress = 8'(1) << ((ingress + 1) % PORTS);
      ft_ram[b][i]           = '0;
      ft_ram[b][i].active    = ($urandom % 8) != 0;
      ft_ram[b][i].ingress   = 3'(ingress);
      ft_ram[b][i].egress    = egress;
      ft_ram[b][i].cls       = 3'(5 + $urandom % 3);
      ft_ram[b][i].bytes     = 11'(64 + $urandom % 1459);
      ft_ram[b][i].offset_ns = 23'($urandom % (500_000 << pcode));
      ft_ram[b][i].pcode     = 3'(pcode);
      if (!ft_ram[b][i].active) ft_ram[b][i] = '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int r = 0; r < STREAMS * 16; r++) begin
        rec_ram[b][p][r] = 15'($urandom % SLOTS);
        if (rec_ram[b][p][r] == rec_ram[1-b][p][r]) rec_ram[b][p][r] = 15'((rec_ram[b][p][r] + 1) % SLOTS);
      end
    end
  endtask

  // Frame on channel chan near a release of one of its streams in schedule b, half of
  // them on a gate edge of either schedule
  task automatic switch_frame(int chan, int b, int edges[4]);
    int idx;
    int hyper;
    int inst;
    longint delta;
    longint period;
    logic [31:0] ts;
    idx    = chan + PORTS * int'($urandom % 8);
    period = 500_000 * (longint'(1) << ft_ram[b][idx].pcode);
    hyper  = $urandom % 125;
    inst   = $urandom % (16 >> ft_ram[b][idx].pcode);
    delta  = longint'($urandom % (edges[0] + edges[1] + 7)) - edges[0] - 3;
    if ($urandom % 2) begin
      case ($urandom % 4)
        0: delta = -edges[0] - $urandom % 2;
        1: delta = edges[1] + $urandom % 2;
        2: delta = -edges[2] - $urandom % 2;
        default: delta = edges[3] + $urandom % 2;
      endcase
    end
    ts     = ts_at(hyper, longint'(ft_ram[b][idx].offset_ns) + inst * period + delta);
    if ($urandom % 10 == 0) send(chan, 0, $urandom % 256, $urandom % 8, 100, ts);
    else send(chan, 1, idx, ft_ram[b][idx].cls, ft_ram[b][idx].bytes, ts);
  endtask

  // Switch as the switchover does, the schedule first and the bank select one cycle later
  task automatic test_switch();
    int unsigned old_total;
    int unsigned new_total;
    int unsigned old_pass;
    int unsigned new_pass;
    $display("switch: requests in every slot from 32 cycles before to 32 after each switch");
    cfg.block_threshold = 8'd0;
    active = 1'b0;
    make_schedule(0);
    make_schedule(1);
    old_total = 0;
    new_total = 0;
    old_pass  = 0;
    new_pass  = 0;
    for (int k = 0; k < 8; k++) begin
      int          new_sched;
      int unsigned swap_cycle;
      int unsigned slots;
      int          new_early;
      int          new_late;
      new_sched = 1 - bank;
      if (k != 0) make_schedule(new_sched);
      new_early = 200 + $urandom % 3000;
      new_late  = 200 + $urandom % 3000;
      acc_log.delete();

      // Keep every channel busy well past the window
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < 16; i++) begin
          if ($urandom % 2) switch_frame(p, new_sched, '{new_early, new_late, early, late});
          else switch_frame(p, 1 - new_sched, '{early, late, new_early, new_late});
        end
      end
      repeat (80 + k) @(negedge clk);
      swap_cycle = cycles + 1;
      active = 1'b1;
      sched  = new_sched;
      early  = 16'(new_early);
      late   = 16'(new_late);
      @(negedge clk);
      bank = !bank;
      wait_idle();

      // Count the requests of the window and the schedule that answered each
      slots = 0;
      foreach (acc_log[i]) begin
        if (acc_log[i].cycle + 32 >= swap_cycle && acc_log[i].cycle <= swap_cycle + 32) begin
          slots++;
          if (acc_log[i].cycle < swap_cycle) begin
            old_total++;
            if (acc_log[i].pass && acc_log[i].elig) old_pass++;
          end else begin
            new_total++;
            if (acc_log[i].pass && acc_log[i].elig) new_pass++;
          end
        end
      end
      $display("switch %0d: %0d requests in the 65-cycle window", k, slots);
      if (slots < 32) begin
        errors++;
        $error("switch %0d: only %0d requests in the window, wanted one every other cycle", k,
               slots);
      end
    end
    $display("switch: %0d requests before and %0d after, %0d and %0d passed with slots",
             old_total, new_total, old_pass, new_pass);
    $display("switch: %0d record reads of the previous bank", n_old_rec);
    if (old_pass == 0 || new_pass == 0 || n_old_rec == 0) begin
      errors++;
      $error("switch: no pass with slots on one side of a switch, or no late read of the old bank");
    end
  endtask

  // Write table b as the compiler does, into the filter's copy of the pending table
  task automatic load_pending(int b);
    for (int i = 0; i < STREAMS; i++) begin
      @(negedge clk);
      ft_we    = 1'b1;
      ft_waddr = IDX_W'(i);
      ft_wdata = ft_ram[b][i];
    end
    @(negedge clk);
    ft_we = 1'b0;
  endtask

  // Set the window of instance inst of stream idx on port p in table b
  task automatic set_record(int b, int p, int idx, int inst, int slot);
    rec_ram[b][p][idx*16+inst] = 15'(slot);
  endtask

  // Frames of the decided stretch whose old windows start at or after the boundary
  task automatic test_across();
    $display("across: frames of the decided stretch with windows at or after the boundary");
    cfg.block_threshold = 8'd16;
    new_early = 16'd800;
    new_late  = 16'd600;

    // Old schedule 0 and pending schedule 1, one case a stream
    sched = 1;
    for (int i = 20; i < 30; i++) setup_stream(i, 0, 8'h04, 7, 200, 7_990_000, 4);
    setup_stream(24, 0, 8'h04, 7, 200, 0, 0);
    setup_stream(25, 0, 8'h04, 7, 200, 7_000_000, 4);
    setup_stream(26, 0, 8'h0C, 7, 200, 7_990_000, 4);
    setup_stream(27, 0, 8'h0C, 6, 300, 7_990_000, 4);
    ft_ram[1][21] = '0;
    sched = 0;
    for (int i = 20; i < 30; i++) setup_stream(i, 0, 8'h04, 7, 200, 7_990_000, 4);
    setup_stream(24, 0, 8'h04, 7, 200, 0, 0);
    setup_stream(26, 0, 8'h0C, 7, 200, 7_990_000, 4);
    setup_stream(27, 0, 8'h0C, 7, 200, 7_990_000, 4);
    setup_stream(28, 0, 8'h04, 7, 200, 7_999_900, 4);
    for (int i = 20; i < 30; i++) begin
      set_record(0, 2, i, 0, 18 + i);
      set_record(1, 2, i, 0, 60 + i);
    end
    set_record(1, 2, 22, 0, 31_240);
    set_record(0, 2, 23, 0, 31_230);
    set_record(0, 3, 26, 0, 31_200);
    set_record(1, 3, 26, 0, 7);
    set_record(1, 3, 27, 0, 31_245);
    load_pending(1);
    @(negedge clk);
    decided = 1'b1;

    // New window after the boundary, removed, before the boundary, old window before it
    good_frame(20, 5, 0, 0, R_PASS);
    good_frame(21, 5, 0, 0, R_SWITCHED);
    good_frame(22, 5, 0, 0, R_SWITCHED);
    good_frame(23, 5, 0, 0, R_PASS);

    // Instance of the next hypercycle, gate closed in the pending schedule, multicast
    good_frame(24, 5, 16, -200, R_PASS);
    good_frame(25, 5, 0, 100, R_SWITCHED);
    good_frame(26, 5, 0, -100, R_PASS);
    good_frame(27, 5, 0, 0, R_SWITCHED);

    // Instance of the previous hypercycle, and second frames of an instance
    good_frame(28, 6, 0, -8_000_000 + 100, R_PASS);
    good_frame(21, 5, 0, 50, R_DUPLICATE);
    good_frame(20, 5, 0, 50, R_DUPLICATE);
    wait_idle();
    for (int i = 20; i < 29; i++) read_back(i);

    // Random frames of both schedules at full rate, after a new pending table
    decided = 1'b0;
    random_streams();
    sched = 1;
    make_schedule(1);
    sched = 0;
    load_pending(1);
    @(negedge clk);
    decided = 1'b1;
    fork
      begin
        for (int i = 0; i < 600; i++) random_frame(-1, 0, 31);
      end
      begin
        for (int i = 0; i < 60; i++) begin
          read_back($urandom % 32);
          repeat ($urandom % 5) @(negedge clk);
        end
      end
    join
    wait_idle();
    for (int i = 0; i < 32; i++) read_back(i);
    decided = 1'b0;
  endtask

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    errors = 0;
    cycles = 0;
    n_rsp = 0;
    n_blocked_model = 0;
    n_blocked_seen = 0;
    n_rb = 0;
    n_first_after_sweep = 0;
    void'($urandom(seed));
    $display("tb_filter: test %s seed %0d", test, seed);

    // Configuration
    cfg = '0;
    cfg.base_ns = 30'(123_456_789 + seed * 7_777);
    cfg.block_threshold = 8'd16;
    cfg.port_cfg[0].sched = 8'hC0;
    cfg.port_cfg[3].sched = 8'h20;
    early = 16'd500;
    late = 16'd500;
    active = 1'b1;
    bank = 1'b0;
    sched = 0;
    n_old_rec = 0;
    foreach (ft_ram[b, i]) ft_ram[b][i] = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int r = 0; r < STREAMS * 16; r++) rec_ram[0][p][r] = 15'((p * 4096 + r) % SLOTS);
    end
    unblock_valid = 1'b0;
    unblock_idx = '0;
    rb_req = 1'b0;
    rb_index = '0;
    decided = 1'b0;
    swap = 1'b0;
    new_early = '0;
    new_late = '0;
    ft_we = 1'b0;
    ft_waddr = '0;
    ft_wdata = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (sweeping !== 1'b0) @(negedge clk);
    n_first_after_sweep = 0;

    case (test)
      "reasons":        test_reasons();
      "precedence":     test_precedence();
      "gate_edges":     test_gate_edges();
      "early_instance": test_early_instance();
      "duplicate":      test_duplicate();
      "stream_8ms":     test_stream_8ms();
      "block_unblock":  test_block_unblock();
      "wrong_port":     test_wrong_port();
      "burst":          test_burst();
      "readback":       test_readback();
      "reset_mid":      test_reset_mid();
      "sweep_access":   test_sweep_access();
      "unblock_inflight": test_unblock_inflight();
      "unmatched_sched": test_unmatched_sched();
      "random":         test_random();
      "switch":         test_switch();
      "across":         test_across();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    wait_idle();
    $display("tb_filter: %0d cycles, %0d responses, %0d read-backs, %0d blocks", cycles, n_rsp,
             n_rb, n_blocked_seen);
    $display(
        "tb_filter: reasons pass %0d unmatched %0d inactive %0d blocked %0d wrong %0d long %0d closed %0d dup %0d switched %0d",
        n_reason[0], n_reason[1], n_reason[2], n_reason[3], n_reason[4], n_reason[5], n_reason[6],
        n_reason[7], n_reason[8]);
    if (n_blocked_seen != n_blocked_model) begin
      errors++;
      $error("%0d blocked events, model %0d", n_blocked_seen, n_blocked_model);
    end
    if (n_rsp == 0) begin
      errors++;
      $error("no responses");
    end
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

endmodule
