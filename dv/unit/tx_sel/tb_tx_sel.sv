// Transmission selection testbench

`timescale 1ps / 1ps

// Model arithmetic runs in plain integers and narrows on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_tx_sel;
  import sag_pkg::*;

  localparam int unsigned PERIOD_PS = 1876;
  localparam int unsigned WATCHDOG = 600_000;

  logic                     clk;
  logic                     rst_n;
  logic [ 7:0]              gate;
  logic                     hold;
  logic [15:0]              close_sched;
  logic [15:0]              close_other;
  logic [ 7:0]              next_inc;
  logic [ 7:0]              sched;
  logic [ 7:0]              express;
  logic [15:0]              hold_advance;
  logic [15:0]              hold_wait;
  logic [ 7:0]              q_valid;
  logic [ 7:0][BYTES_W-1:0] q_len;
  logic [ 7:0]              q_pop;
  logic                     tx_express;
  logic                     mm_exp_busy;
  logic                     mm_pre_busy;
  logic                     overrun;

  sag_tx_sel u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_gate       (gate),
      .i_hold       (hold),
      .i_close_sched(close_sched),
      .i_close_other(close_other),
      .i_next_inc   (next_inc),
      .i_sched      (sched),
      .i_express    (express),
      .i_hold_advance(hold_advance),
      .i_hold_wait   (hold_wait),
      .i_q_valid    (q_valid),
      .i_q_len      (q_len),
      .o_q_pop      (q_pop),
      .o_tx_express (tx_express),
      .i_mm_exp_busy(mm_exp_busy),
      .i_mm_pre_busy(mm_pre_busy),
      .o_overrun    (overrun)
  );

  initial clk = 1'b0;
  always #(PERIOD_PS / 2) clk = !clk;

  // Reference model state, pipelined as the specification states: heads registered, the
  // decision taken one cycle before the pop
  int unsigned       errors;
  int unsigned       cycles;
  int unsigned       n_exp_pops;
  int unsigned       n_pre_pops;
  int unsigned       n_overruns;
  int unsigned       n_fit_refused;
  int unsigned       n_stale_refused;
  int unsigned       n_wait_refused;
  int unsigned       n_hold_exempt;
  int unsigned       n_hold_short;
  bit          [7:0] m_head_valid;
  int unsigned       m_head_wire[8];
  int unsigned       m_inc;
  bit          [7:0] m_pop;
  bit                m_exp;
  bit          [7:0] m_popped;
  bit                m_exp_prev;
  bit                m_pre_prev;
  bit                m_in_flight;
  bit                m_reported;
  logic        [2:0] m_class;
  bit                m_overrun_due;
  int unsigned       m_held_ns;

  // Time until close at the first bit, which leaves at the end of the cycle of the pop
  function automatic int unsigned close_at_pop(int c);
    int unsigned close = sched[c] ? 32'(close_sched) : 32'(close_other);
    return (close > m_inc + int'(next_inc)) ? close - m_inc - int'(next_inc) : 0;
  endfunction

  // A scheduled class is exempt once the cycles of its hold run, this one included, span the
  // wait value
  function automatic bit hold_exempt(int c);
    return sched[c] && hold && longint'(m_held_ns) + longint'(m_inc) >= longint'(hold_wait);
  endfunction

  // Wire time plus the allowance for a preemptable remainder ahead of the frame
  function automatic int unsigned wire_needed(int c);
    bit pre_in_progress = mm_pre_busy || (m_pop != 0 && !m_exp) || m_pre_prev;
    return m_head_wire[c] + ((pre_in_progress && !(sched[c] && hold)) ? int'(hold_advance) : 0);
  endfunction

  // A scheduled class waits behind a preemptable frame while hold is high but not yet exempt
  function automatic bit hold_waits(int c);
    bit pre_in_progress = mm_pre_busy || (m_pop != 0 && !m_exp) || m_pre_prev;
    return sched[c] && hold && pre_in_progress && !hold_exempt(c);
  endfunction

  // Selection decided in this cycle for the next one
  function automatic void model_pick(output logic [7:0] pop, output bit is_exp);
    bit [7:0] fresh = ~(m_pop | m_popped);
    pop = '0;
    is_exp = 0;
    for (int c = 7; c >= 0; c--) begin
      if (m_head_valid[c] && fresh[c] && gate[c] && express[c] && !mm_exp_busy && !m_exp
          && !m_exp_prev && !hold_waits(c) && wire_needed(c) <= close_at_pop(c)) begin
        pop[c] = 1'b1;
        is_exp = 1;
        return;
      end
    end
    for (int c = 7; c >= 0; c--) begin
      if (m_head_valid[c] && fresh[c] && gate[c] && !express[c] && !hold && !mm_pre_busy
          && !(m_pop != 0 && !m_exp) && !m_pre_prev) begin
        pop[c] = 1'b1;
        return;
      end
    end
  endfunction

  // Compare just before each rising edge and advance the model
  always begin
    logic [7:0] next_pop;
    bit         next_exp;
    bit         exp_overrun_now;
    @(negedge clk);
    #(PERIOD_PS / 2 - 50);
    if (!rst_n) begin
      m_head_valid  <= '0;
      m_inc         <= 0;
      m_pop         <= '0;
      m_exp         <= 0;
      m_popped      <= '0;
      m_exp_prev    <= 0;
      m_pre_prev    <= 0;
      m_in_flight   <= 0;
      m_reported    <= 0;
      m_class       <= 0;
      m_overrun_due <= 0;
      m_held_ns     <= 0;
    end else begin
      cycles++;
      if (q_pop !== m_pop || (m_pop != 0 && tx_express !== m_exp) || (m_pop == 0 && tx_express)) begin
        errors++;
        $display("gate %b valid %b exp %b sched %b cs %0d co %0d inc %0d busy %b", gate,
                 m_head_valid, express, sched, close_sched, close_other, m_inc, mm_exp_busy);
        $error("cycle %0d: pop %b express %b, model %b express %b", cycles, q_pop, tx_express,
               m_pop, m_exp);
      end
      if (overrun !== m_overrun_due) begin
        errors++;
        $error("cycle %0d: overrun %b, model %b", cycles, overrun, m_overrun_due);
      end
      if (m_pop != 0) begin
        if (m_exp) n_exp_pops++;
        else n_pre_pops++;
      end
      if (m_overrun_due) n_overruns++;

      model_pick(next_pop, next_exp);
      for (int c = 0; c < 8; c++) begin
        if (m_head_valid[c] && gate[c] && express[c] && !mm_exp_busy && !m_exp && !m_exp_prev) begin
          if (m_pop[c] || m_popped[c]) n_stale_refused++;
          else if (m_head_wire[c] > close_at_pop(c)) n_fit_refused++;
          else if (hold_waits(c)) begin
            n_wait_refused++;
            n_hold_short++;
          end else if (wire_needed(c) > close_at_pop(c)) n_wait_refused++;
          else if (hold_exempt(c) && m_head_wire[c] + int'(hold_advance) > close_at_pop(c)
                       && (mm_pre_busy || (m_pop != 0 && !m_exp) || m_pre_prev)) begin
            n_hold_exempt++;
          end
        end
      end

      // A frame in flight overruns when its gate is shut while the channel is busy
      exp_overrun_now = m_in_flight && !m_reported && mm_exp_busy && !gate[m_class];
      m_overrun_due <= exp_overrun_now;
      if (m_exp) begin
        m_in_flight <= 1;
        m_reported  <= 0;
        for (int c = 0; c < 8; c++) if (m_pop[c]) m_class <= c;
      end else begin
        if (!mm_exp_busy && !m_exp_prev) m_in_flight <= 0;
        if (exp_overrun_now) m_reported <= 1;
      end
      m_exp_prev <= m_exp;
      m_pre_prev <= m_pop != 0 && !m_exp;
      m_held_ns     <= hold ? m_held_ns + m_inc : 0;
      m_popped   <= m_pop;
      m_pop      <= next_pop;
      m_exp      <= next_exp;
    end
    for (int c = 0; c < 8; c++) m_head_wire[c] <= 8 * (int'(q_len[c]) + 20);
    m_head_valid <= rst_n ? q_valid : '0;
    m_inc        <= rst_n ? int'(next_inc) : 0;
  end

  // Stimulus helpers
  task automatic idle_inputs();
    gate        = '0;
    hold        = 1'b0;
    close_sched = 16'hFFFF;
    close_other = 16'hFFFF;
    next_inc    = 8'd2;
    sched       = '0;
    express     = '0;
    hold_advance = 16'd1024;
    hold_wait    = 16'd1024;
    q_valid     = '0;
    q_len       = '{default: 11'd64};
    mm_exp_busy = 1'b0;
    mm_pre_busy = 1'b0;
  endtask

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Let the pipeline drain with no head valid
  task automatic flush();
    q_valid = '0;
    step(4);
  endtask

  // Heads set after a falling edge are popped two cycles later
  task automatic expect_pop(logic [7:0] pop, bit is_exp, string what, int after = 2);
    step(after);
    #1;
    if (q_pop !== pop || (pop != 0 && tx_express !== is_exp)) begin
      errors++;
      $error("%s: pop %b express %b, wanted %b express %b", what, q_pop, tx_express, pop, is_exp);
    end
  endtask

  task automatic test_length_limit();
    int unsigned lens[4] = '{64, 65, 1000, 1522};
    int unsigned incs[2] = '{1, 3};
    $display("length_limit: exact limit on scheduled and other close times at the first bit");
    foreach (lens[i]) begin
      foreach (incs[j]) begin
        automatic int unsigned wire_ns = 8 * (lens[i] + 20);
        idle_inputs();
        next_inc = 8'(incs[j]);
        express  = 8'hC0;
        sched    = 8'h80;
        gate     = 8'hFF;
        q_len[7] = 11'(lens[i]);
        q_len[6] = 11'(lens[i]);
        step(1);

        // Scheduled class against the scheduled close time
        close_sched = 16'(wire_ns + 2 * incs[j]);
        close_other = 16'd0;
        q_valid = 8'h80;
        expect_pop(8'h80, 1, $sformatf("len %0d inc %0d at the limit", lens[i], incs[j]));
        flush();
        close_sched = 16'(wire_ns + 2 * incs[j] - 1);
        q_valid = 8'h80;
        expect_pop(8'h00, 0, $sformatf("len %0d inc %0d one ns short", lens[i], incs[j]));
        flush();

        // Unscheduled express class against the other close time
        close_sched = 16'd0;
        close_other = 16'(wire_ns + 2 * incs[j]);
        q_valid = 8'h40;
        expect_pop(8'h40, 1, $sformatf("len %0d inc %0d other at the limit", lens[i], incs[j]));
        flush();
        close_other = 16'(wire_ns + 2 * incs[j] - 1);
        q_valid = 8'h40;
        expect_pop(8'h00, 0, $sformatf("len %0d inc %0d other one ns short", lens[i], incs[j]));
        flush();
      end
    end
  endtask

  task automatic test_express_vs_pre();
    $display("express_vs_pre: express wins, preemptable follows, popped heads wait");
    idle_inputs();
    express = 8'h80;
    sched   = 8'h80;
    gate    = 8'hFF;
    q_valid = 8'h81;
    expect_pop(8'h80, 1, "express over preemptable");
    expect_pop(8'h01, 0, "preemptable in the cycle after the express start", 1);
    expect_pop(8'h00, 0, "no express in the two cycles after one, preemptable popped", 1);
    expect_pop(8'h80, 1, "express again once its head is new", 1);
    expect_pop(8'h01, 0, "preemptable three cycles after its last pop", 1);
    expect_pop(8'h00, 0, "nothing while both heads are old", 1);
    flush();

    // Preemptable frames alone, one every three cycles
    q_valid = 8'h01;
    expect_pop(8'h01, 0, "preemptable alone");
    expect_pop(8'h00, 0, "no preemptable in the next cycle", 1);
    expect_pop(8'h00, 0, "popped head not yet new", 1);
    expect_pop(8'h01, 0, "preemptable with its new head", 1);
    flush();

    // Busy channels
    q_valid = 8'h81;
    mm_exp_busy = 1'b1;
    expect_pop(8'h01, 0, "preemptable while express busy");
    mm_pre_busy = 1'b1;
    expect_pop(8'h00, 0, "nothing while both busy", 3);
    mm_exp_busy = 1'b0;
    expect_pop(8'h80, 1, "express in the cycle after the channel is idle", 1);
    flush();
  endtask

  task automatic test_pre_spacing();
    $display("pre_spacing: a second preemptable frame waits for busy raised two cycles late");
    idle_inputs();
    gate    = 8'hFF;
    q_valid = 8'h03;
    expect_pop(8'h02, 0, "class 1 first");
    q_valid = 8'h01;
    expect_pop(8'h00, 0, "nothing in the cycle after the pop", 1);
    expect_pop(8'h00, 0, "class 0 waits while busy is not yet up", 1);
    mm_pre_busy = 1'b1;
    expect_pop(8'h00, 0, "class 0 waits while the channel is busy", 4);
    mm_pre_busy = 1'b0;
    expect_pop(8'h01, 0, "class 0 once the channel is free", 1);
    flush();
  endtask

  task automatic test_hold();
    $display("hold: hold stops preemptable frames, not express ones");
    idle_inputs();
    express = 8'h20;
    gate    = 8'hFF;
    hold    = 1'b1;
    q_valid = 8'h13;
    expect_pop(8'h00, 0, "preemptable held");
    expect_pop(8'h00, 0, "preemptable still held", 3);
    q_valid = 8'h33;
    expect_pop(8'h20, 1, "express under hold");
    q_valid = 8'h13;
    hold = 1'b0;
    expect_pop(8'h10, 0, "preemptable in the cycle after release", 1);
    flush();
    gate = 8'hEF;
    q_valid = 8'h33;
    expect_pop(8'h20, 1, "express with class 4 closed");
    expect_pop(8'h02, 0, "closed gate skips class 4", 1);
    flush();
  endtask

  task automatic test_overrun();
    $display("overrun: gate closes under a busy express frame");
    idle_inputs();
    express = 8'h40;
    sched   = 8'h40;
    gate    = 8'hFF;
    q_valid = 8'h40;
    expect_pop(8'h40, 1, "express start");
    q_valid = 8'h00;
    step(1);
    mm_exp_busy = 1'b1;
    step(3);
    gate = 8'hBF;
    step(6);
    gate = 8'hFF;
    step(2);
    gate = 8'hBF;
    step(3);
    mm_exp_busy = 1'b0;
    gate = 8'hFF;
    step(4);

    // Second frame ends before the gate closes
    q_valid = 8'h40;
    expect_pop(8'h40, 1, "second express start");
    q_valid = 8'h00;
    step(1);
    mm_exp_busy = 1'b1;
    step(4);
    mm_exp_busy = 1'b0;
    step(1);
    gate = 8'hBF;
    step(4);
  endtask

  task automatic test_priority();
    $display("priority: highest eligible class wins");
    idle_inputs();
    gate = 8'hFF;
    for (int c = 7; c >= 0; c--) begin
      q_valid = 8'hFF >> (7 - c);
      expect_pop(8'(1 << c), 0, $sformatf("preemptable class %0d", c));
      flush();
    end
    express = 8'h0F;
    close_other = 16'd702;
    q_len = '{default: 11'd64};
    q_len[3] = 11'd100;
    q_valid = 8'h0F;
    expect_pop(8'h04, 1, "class 3 too long, class 2 fits");
    expect_pop(8'h00, 0, "no express in the next cycle", 1);
    flush();
  endtask

  task automatic test_remainder();
    int unsigned wire_ns = 8 * (400 + 20);
    int unsigned need_ns = wire_ns + 1024 + 2 * 2;
    int unsigned lead_cycles = (1024 + 1) / 2;
    $display("remainder: express frames allow HOLD_ADVANCE for a preemptable frame in progress");
    idle_inputs();
    express  = 8'hA0;
    sched    = 8'h80;
    gate     = 8'hFF;
    q_len[7] = 11'd400;
    q_len[5] = 11'd400;
    step(1);

    // Unscheduled express class behind a busy preemptable channel
    mm_pre_busy = 1'b1;
    close_other = 16'(need_ns);
    q_valid = 8'h20;
    expect_pop(8'h20, 1, "other class with the allowance at the limit");
    flush();
    close_other = 16'(need_ns - 1);
    q_valid = 8'h20;
    expect_pop(8'h00, 0, "other class one ns short of the allowance");
    hold = 1'b1;
    expect_pop(8'h00, 0, "other class short while hold is high", 1);
    hold = 1'b0;
    mm_pre_busy = 1'b0;
    expect_pop(8'h20, 1, "other class without a preemptable frame", 1);
    flush();

    // Preemptable frame started before busy rises
    close_other = 16'(need_ns - 1);
    q_valid = 8'h01;
    expect_pop(8'h01, 0, "preemptable start");
    q_valid = 8'h21;
    expect_pop(8'h00, 0, "express waits in the cycle after the preemptable start", 1);
    expect_pop(8'h00, 0, "express waits two cycles after the preemptable start", 1);
    expect_pop(8'h20, 1, "express once the start is three cycles old", 1);
    flush();

    // Scheduled class exempt only once hold has been high for HOLD_ADVANCE
    mm_pre_busy = 1'b1;
    close_other = 16'd0;
    close_sched = 16'(need_ns - 1);
    hold = 1'b1;
    q_valid = 8'h80;
    expect_pop(8'h00, 0, "scheduled class under a new hold waits");
    expect_pop(8'h00, 0, "scheduled class one cycle short of the hold lead", lead_cycles - 3);
    expect_pop(8'h80, 1, "scheduled class after the hold lead needs no allowance", 1);
    flush();

    // Scheduled class waits under a new hold even where the allowance would fit
    hold = 1'b0;
    step(1);
    close_sched = 16'(need_ns + 4000);
    hold = 1'b1;
    q_valid = 8'h80;
    expect_pop(8'h00, 0, "scheduled class under a new hold waits with room for the allowance");
    expect_pop(8'h00, 0, "scheduled class still waits one cycle short of the lead", lead_cycles - 3);
    expect_pop(8'h80, 1, "scheduled class after the hold lead", 1);
    flush();
    close_sched = 16'(need_ns - 1);
    hold = 1'b0;
    q_valid = 8'h80;
    expect_pop(8'h00, 0, "scheduled class without hold needs the allowance");
    close_sched = 16'(need_ns);
    expect_pop(8'h80, 1, "scheduled class without hold at the limit", 1);
    flush();
  endtask

  // Open a window of scheduled class 7 behind a busy preemptable channel, with hold raised
  // lead cycles before it, and give the window cycle whose decision popped the head, or -1.
  // With drop set, hold is low in the cycle before the window.
  task automatic run_late_window(int unsigned advance, int unsigned lead, bit drop,
                                 int unsigned len, int unsigned window_ns, output int popped_at);
    idle_inputs();
    hold_advance = 16'(advance);
    hold_wait    = 16'(advance);
    express      = 8'h80;
    sched        = 8'h80;
    close_sched  = 16'd0;
    close_other  = 16'd0;
    q_len[7]     = 11'(len);
    q_valid      = 8'h80;
    mm_pre_busy  = 1'b1;
    step(4);

    // Raise hold ahead of the window
    hold = 1'b1;
    step(lead);
    if (drop) begin
      hold = 1'b0;
      step(1);
      hold = 1'b1;
    end

    // Count down the time until close while the gate is open
    popped_at = -1;
    for (int w = 0; 2 * w < window_ns; w++) begin
      gate = 8'h80;
      close_sched = 16'(window_ns - 2 * w);
      step(1);
      #1;
      if (q_pop != '0) begin
        if (popped_at < 0) popped_at = w;
        q_valid = '0;
      end
    end
    gate = '0;
    close_sched = '0;
    hold = 1'b0;
    mm_pre_busy = 1'b0;
    flush();
  endtask

  task automatic test_late_hold();
    int unsigned len = 138;
    int          wire_ns = 8 * (len + 20);
    int          windows[2] = '{1280, 4000};
    int unsigned advances[3] = '{1280, 1275, 65535};
    $display("late_hold: a scheduled class is exempt from the remainder allowance only after a full hold lead");
    foreach (windows[v])
    foreach (advances[a]) begin
      int window_ns = windows[v];
      int unsigned advance = advances[a];
      int unsigned full_lead = (advance + 1) / 2 - 1;
      int unsigned leads[7] = '{0, 3, 20, full_lead - 1, full_lead, full_lead + 20, full_lead + 20};
      foreach (leads[i]) begin
        int popped_at;
        int wanted;
        int close_at_first_bit;
        int needed;
        int held;
        bit exempt;
        bit drop = i == 6;

        // Find the first window cycle in which hold has been high for HOLD_ADVANCE at 2 ns a
        // cycle and the head ends by the close. Until then the class waits behind the
        // preemptable frame.
        wanted = -1;
        for (int w = 0; 2 * w < window_ns; w++) begin
          close_at_first_bit = window_ns - 2 * w - 2 * 2;
          held = drop ? w + 1 : leads[i] + w + 1;
          exempt = 2 * held >= advance;
          needed = wire_ns;
          if (exempt && needed <= close_at_first_bit) begin
            wanted = w;
            break;
          end
        end

        run_late_window(advance, leads[i], drop, len, window_ns, popped_at);
        $display("late_hold: window %0d ns, HOLD_ADVANCE %0d, hold %0d cycles ahead%s, popped in window cycle %0d, wanted %0d",
                 window_ns, advance, leads[i], drop ? " and dropped before" : "", popped_at, wanted);
        if (popped_at != wanted) begin
          errors++;
          $error("late_hold: window %0d ns, HOLD_ADVANCE %0d, hold %0d cycles ahead%s, pop in window cycle %0d, wanted %0d",
                 window_ns, advance, leads[i], drop ? " and dropped before" : "", popped_at, wanted);
        end
      end
    end
  endtask

  task automatic test_random(int unsigned n);
    int unsigned lead_cycles;
    int unsigned hold_left = 0;
    $display("random: %0d cycles against the model", n);
    idle_inputs();
    hold_advance = 16'(64 + $urandom % 4000);
    hold_wait = ($urandom % 2 == 0) ? hold_advance : 16'(64 + $urandom % 4000);
    lead_cycles = (hold_wait + 1) / 2;
    repeat (n) begin
      step(1);
      gate        = 8'($urandom);

      // Keep hold high for short runs and for runs around the hold lead
      if (hold_left == 0) begin
        hold = !hold;
        if ($urandom % 2 == 0) hold_left = 1 + $urandom % 4;
        else hold_left = 1 + $urandom % (2 * lead_cycles);
      end
      hold_left--;
      sched       = 8'($urandom);
      express     = sched | 8'($urandom & $urandom);
      close_sched = 16'($urandom % 14000);
      close_other = ($urandom % 8 == 0) ? 16'hFFFF : 16'($urandom % 14000);
      next_inc    = 8'(1 + $urandom % 3);
      q_valid     = 8'($urandom);
      for (int c = 0; c < 8; c++) begin
        int unsigned len;
        len = $urandom % 1459;
        q_len[c] = 11'(len + 64);
      end
      mm_exp_busy = ($urandom % 3) == 0;
      mm_pre_busy = ($urandom % 3) == 0;
    end
  endtask

  // Watchdog
  initial begin
    #(longint'(PERIOD_PS) * WATCHDOG);
    $display("RESULT FAIL watchdog");
    $finish;
  end

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    errors = 0;
    cycles = 0;
    n_exp_pops = 0;
    n_pre_pops = 0;
    n_overruns = 0;
    n_fit_refused = 0;
    n_stale_refused = 0;
    n_wait_refused = 0;
    n_hold_exempt = 0;
    n_hold_short = 0;
    void'($urandom(seed));
    $display("tb_tx_sel: test %s seed %0d", test, seed);
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    step(1);
    case (test)
      "length_limit":   test_length_limit();
      "express_vs_pre": test_express_vs_pre();
      "hold":           test_hold();
      "pre_spacing":    test_pre_spacing();
      "overrun":        test_overrun();
      "priority":       test_priority();
      "remainder":      test_remainder();
      "late_hold":      test_late_hold();
      "random":         test_random(50_000);
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    step(2);
    $display(
        "tb_tx_sel: %0d cycles, %0d express, %0d preemptable, %0d overruns, %0d refused by length, %0d by the remainder (%0d under a short hold), %0d by a popped head, %0d fit by a full hold lead",
        cycles, n_exp_pops, n_pre_pops, n_overruns, n_fit_refused, n_wait_refused, n_hold_short,
        n_stale_refused, n_hold_exempt);
    if (errors == 0 && test == "overrun" && n_overruns != 1) begin
      errors++;
      $error("overrun: %0d pulses, wanted 1", n_overruns);
    end
    if (errors == 0 && test == "random" && (n_exp_pops == 0 || n_pre_pops == 0
        || n_overruns == 0 || n_fit_refused == 0 || n_wait_refused == 0
        || n_stale_refused == 0 || n_hold_short == 0 || n_hold_exempt == 0)) begin
      errors++;
      $error("random: a case was never reached");
    end
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

endmodule
