// gPTP servo unit testbench
`timescale 1ps / 1ps

module tb_ptp_servo;
  import sag_ptp_pkg::*;
  import sag_ptp_ref_pkg::ref_servo;
  import sag_ptp_ref_pkg::ref_clock;
  import sag_ptp_ref_pkg::ref_record_t;
  import sag_ptp_ref_pkg::limit_of;
  import sag_ptp_ref_pkg::NOMINAL_RESET;

  localparam int unsigned CLOCK_PERIOD = 1876;
  localparam int unsigned WIDE_SLOTS = SYNC_SLOTS_DEFAULT;
  localparam int unsigned NARROW_SLOTS = 2;
  localparam longint WATCHDOG = 8_000_000;
  localparam longint LAG = longint'(SERVO_LAG);
  localparam longint Q16 = 64'sd65536;
  localparam longint NS = 64'sd1_000_000_000;
  localparam longint CORR_MAX = 64'sd999_999_999;
  localparam logic [47:0] SEC_TOP = 48'hFFFF_FFFF_FFFF;

  typedef longint unsigned ulong_t;
  typedef int unsigned uint_t;
  typedef ref_servo::result_t result_t;
  typedef ref_servo::sample_t model_sample_t;

  // Expected outputs that follow the servo state
  typedef struct {
    bit          locked;
    bit          holdover;
    int unsigned miss;
    int unsigned stale;
    longint      last_offset;
  } view_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // Inputs as the registers, the record store and the clock give them
  logic                                 enable;
  ptp_servo_cfg_t                       cfg;
  logic                                 slave_write;
  logic                                 sample_valid;
  ptp_sample_t                          sample;
  logic                                 grant_valid;
  ptp_record_t                          grant;
  logic             [ STEP_COUNT_W-1:0] step_count;
  logic             [             31:0] clamp;
  logic signed      [        ADJ_W-1:0] adjust_in_force;
  logic                                 time_valid;

  // Outputs of the instance under test
  logic                                 step_valid;
  ptp_step_t                            step;
  logic                                 adjust_valid;
  logic signed      [        ADJ_W-1:0] adjust;
  logic                                 invalidate;
  logic                                 busy;
  logic                                 locked;
  logic                                 holdover;
  logic             [ DROP_COUNT_W-1:0] miss_count;
  logic             [ DROP_COUNT_W-1:0] stale_count;
  logic signed      [LAST_OFFSET_W-1:0] last_offset;
  ptp_servo_event_t                     events;

  // Outputs at SYNC_SLOTS 4 and 2
  logic                                 wide_step_valid;
  ptp_step_t                            wide_step;
  logic                                 wide_adjust_valid;
  logic signed      [        ADJ_W-1:0] wide_adjust;
  logic                                 wide_invalidate;
  logic                                 wide_busy;
  logic                                 wide_locked;
  logic                                 wide_holdover;
  logic             [ DROP_COUNT_W-1:0] wide_miss_count;
  logic             [ DROP_COUNT_W-1:0] wide_stale_count;
  logic signed      [LAST_OFFSET_W-1:0] wide_last_offset;
  ptp_servo_event_t                     wide_events;
  logic                                 narrow_step_valid;
  ptp_step_t                            narrow_step;
  logic                                 narrow_adjust_valid;
  logic signed      [        ADJ_W-1:0] narrow_adjust;
  logic                                 narrow_invalidate;
  logic                                 narrow_busy;
  logic                                 narrow_locked;
  logic                                 narrow_holdover;
  logic             [ DROP_COUNT_W-1:0] narrow_miss_count;
  logic             [ DROP_COUNT_W-1:0] narrow_stale_count;
  logic signed      [LAST_OFFSET_W-1:0] narrow_last_offset;
  ptp_servo_event_t                     narrow_events;
  bit                                   narrow;

  sag_ptp_servo #(
      .SYNC_SLOTS(WIDE_SLOTS)
  ) u_wide (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_enable         (enable),
      .i_cfg            (cfg),
      .i_slave_write    (slave_write),
      .i_sample_valid   (sample_valid),
      .i_sample         (sample),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_step_count     (step_count),
      .i_clamp          (clamp),
      .i_adjust_in_force(adjust_in_force),
      .i_time_valid     (time_valid),
      .o_step_valid     (wide_step_valid),
      .o_step           (wide_step),
      .o_adjust_valid   (wide_adjust_valid),
      .o_adjust         (wide_adjust),
      .o_invalidate     (wide_invalidate),
      .o_busy           (wide_busy),
      .o_locked         (wide_locked),
      .o_holdover       (wide_holdover),
      .o_miss_count     (wide_miss_count),
      .o_stale_count    (wide_stale_count),
      .o_last_offset    (wide_last_offset),
      .o_event          (wide_events)
  );

  sag_ptp_servo #(
      .SYNC_SLOTS(NARROW_SLOTS)
  ) u_narrow (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_enable         (enable),
      .i_cfg            (cfg),
      .i_slave_write    (slave_write),
      .i_sample_valid   (sample_valid),
      .i_sample         (sample),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_step_count     (step_count),
      .i_clamp          (clamp),
      .i_adjust_in_force(adjust_in_force),
      .i_time_valid     (time_valid),
      .o_step_valid     (narrow_step_valid),
      .o_step           (narrow_step),
      .o_adjust_valid   (narrow_adjust_valid),
      .o_adjust         (narrow_adjust),
      .o_invalidate     (narrow_invalidate),
      .o_busy           (narrow_busy),
      .o_locked         (narrow_locked),
      .o_holdover       (narrow_holdover),
      .o_miss_count     (narrow_miss_count),
      .o_stale_count    (narrow_stale_count),
      .o_last_offset    (narrow_last_offset),
      .o_event          (narrow_events)
  );

  // Check the instance that the test names, while the other runs on the same inputs
  assign step_valid = narrow ? narrow_step_valid : wide_step_valid;
  assign step = narrow ? narrow_step : wide_step;
  assign adjust_valid = narrow ? narrow_adjust_valid : wide_adjust_valid;
  assign adjust = narrow ? narrow_adjust : wide_adjust;
  assign invalidate = narrow ? narrow_invalidate : wide_invalidate;
  assign busy = narrow ? narrow_busy : wide_busy;
  assign locked = narrow ? narrow_locked : wide_locked;
  assign holdover = narrow ? narrow_holdover : wide_holdover;
  assign miss_count = narrow ? narrow_miss_count : wide_miss_count;
  assign stale_count = narrow ? narrow_stale_count : wide_stale_count;
  assign last_offset = narrow ? narrow_last_offset : wide_last_offset;
  assign events = narrow ? narrow_events : wide_events;

  // Models: the clock stands in for the real one and takes the expected servo outputs
  ref_clock                           m_clock;
  ref_servo                           m_servo;

  // Run state
  string                              test;
  string                              base_test;
  int unsigned                        seed;
  int unsigned                        rng;
  longint                             cycle;
  int unsigned                        faults;
  longint                             checked;
  ptp_record_t                        grant_queue          [$];
  view_t                              shown;
  bit                                 enable_prev;
  int unsigned                        missing;
  int unsigned                        show_faults;
  int unsigned                        slots;
  bit                                 quiet;
  logic        [               191:0] noise;

  // Sample in flight
  result_t                            pending;
  bit                                 live;
  longint                             last_start;
  longint                             abandon_cycle;
  result_t                            last_result;
  bit                                 have_result;

  // Spacing of the clock inputs as the registers enforce it
  longint                             last_command;
  longint                             last_nominal;

  // Tallies of what the run reached
  int unsigned                        hits                 [string];

  // Count a scenario
  function automatic void note(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function automatic int unsigned seen(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function automatic void fault(string text);
    faults++;
    if (faults <= show_faults) $display("tb_ptp_servo: cycle %0d: FAULT %s", cycle, text);
  endfunction

  // Stop on a stimulus that the registers would have refused
  task automatic stimulus_error(string text);
    $display("tb_ptp_servo: cycle %0d: stimulus breaks a register rule: %s", cycle, text);
    $display("RESULT FAIL %s", test);
    $finish;
  endtask

  // Draws from a xorshift generator seeded by SEED, each printed

  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic longint unsigned draw(string what, longint unsigned lo, longint unsigned hi);
    longint unsigned value;
    longint unsigned span;
    value = {next_random(), next_random()};
    span  = hi - lo + 1;
    if (span != 0) value = lo + value % span;
    $display("[%0d] draw %s %0d", cycle, what, value);
    return value;
  endfunction

  function automatic longint draw_signed(string what, longint lo, longint hi);
    longint value;
    value = lo + longint'(draw({what, " (from low)"}, 0, ulong_t'(hi - lo)));
    return value;
  endfunction

  function automatic int unsigned draw_index(string what, int unsigned count);
    return uint_t'(draw(what, 0, count - 1));
  endfunction

  // Reset values of the servo registers
  function automatic ptp_servo_cfg_t reset_cfg();
    ptp_servo_cfg_t c;
    c.kp_mant = KP_MANT_RESET;
    c.kp_shift = KP_SHIFT_RESET;
    c.ki_mant = KI_MANT_RESET;
    c.ki_shift = KI_SHIFT_RESET;
    c.step_threshold = STEP_THRESHOLD_RESET;
    c.lock_threshold = LOCK_THRESHOLD_RESET;
    c.lock_count = LOCK_COUNT_RESET;
    c.holdover_timeout = HOLDOVER_TIMEOUT_RESET;
    c.holdover_limit = HOLDOVER_LIMIT_RESET;
    c.slave_port = '0;
    c.slave_domain = '0;
    return c;
  endfunction

  function automatic view_t reset_view();
    return '{locked: 0, holdover: 0, miss: 0, stale: 0, last_offset: 0};
  endfunction

  function automatic model_sample_t model_sample(ptp_sample_t s);
    model_sample_t m;
    m.sec = s.origin_sec;
    m.ns = s.origin_ns;
    m.corr_ns = longint'(signed'(s.corr[CORR_W-1:Q16_W]));
    m.corr_frac = s.corr[Q16_W-1:0];
    m.delay_ns = s.delay[DELAY_W-1:Q16_W];
    m.delay_frac = s.delay[Q16_W-1:0];
    m.seq_id = s.seq_id;
    return m;
  endfunction

  function automatic ref_record_t model_record(ptp_record_t g);
    ref_record_t r;
    r.port = uint_t'(g.port);
    r.tx = g.tx;
    r.msg_type = g.msg_type;
    r.domain = g.domain;
    r.seq_id = g.seq_id;
    r.sec = g.sec;
    r.ns = g.ns;
    r.steps = g.step_count;
    r.comp = '0;
    r.capture_cycle = cycle;
    r.ready_cycle = cycle;
    return r;
  endfunction

  function automatic string kind_text(result_t r);
    case (r.kind)
      ref_servo::RESULT_MISS: return "miss";
      ref_servo::RESULT_STALE: return "stale";
      ref_servo::RESULT_STEP: return "step";
      ref_servo::RESULT_ADJUST: return "adjust";
      default: return "none";
    endcase
  endfunction

  // Take the events of cycle k out of one model queue
  function automatic bit take_event(ref longint queue[$], input longint k);
    bit found;
    int i;
    found = 0;
    i = 0;
    while (i < queue.size()) begin
      if (queue[i] <= k) begin
        if (queue[i] < k)
          $display("tb_ptp_servo: cycle %0d: model event of cycle %0d left over", k, queue[i]);
        queue.delete(i);
        found = 1;
      end else begin
        i++;
      end
    end
    return found;
  endfunction

  // Servo model of cycle k, from the inputs of cycle k
  function automatic void model_cycle(longint k, output result_t result_now, output bit has_now);
    bit turn_off;
    bit result_next;
    has_now = 0;
    result_now = pending;

    // Configure from the registers of this cycle
    m_servo.kp_mant = cfg.kp_mant;
    m_servo.kp_shift = cfg.kp_shift;
    m_servo.ki_mant = cfg.ki_mant;
    m_servo.ki_shift = cfg.ki_shift;
    m_servo.step_threshold = longint'(cfg.step_threshold);
    m_servo.lock_threshold = longint'(cfg.lock_threshold);
    m_servo.lock_count = uint_t'(cfg.lock_count);
    m_servo.holdover_timeout = longint'(cfg.holdover_timeout);
    m_servo.holdover_limit = longint'(cfg.holdover_limit);
    m_servo.slave_port = uint_t'(cfg.slave_port);
    m_servo.slave_domain = cfg.slave_domain;
    if (slave_write) m_servo.table_clear(k);

    // Turn on or off
    turn_off = 0;
    if (enable && !m_servo.enabled) m_servo.enable(k, 1, m_clock.adjust_force);
    else if (!enable && m_servo.enabled) turn_off = 1;

    // Start a sample
    if (sample_valid) begin
      pending = m_servo.compute(model_sample(sample), k, m_clock.steps, m_clock.valid,
                                m_clock.limit_in(k));
      live = 1;
      last_start = k;
      if (pending.kind == ref_servo::RESULT_STEP) begin
        if (!m_clock.valid) note("step with the time invalid");
        else if (m_servo.first_sample) note("first sample step");
      end
      if (!quiet)
        $display(
            "[%0d] sample seq %0d starts: %s, offset %0d ns, step %s%0d.%09d, adjust %0d",
            k,
            sample.seq_id,
            kind_text(
                pending
            ),
            pending.offset_floor,
            pending.negative ? "-" : "+",
            pending.step_sec,
            pending.step_ns,
            pending.adjustment
        );
    end

    // Apply a result
    if (live && pending.at == k) begin
      live = 0;
      m_servo.apply(pending);
      result_now = pending;
      has_now = 1;
      last_result = pending;
      have_result = 1;
      note({"result ", kind_text(pending)});
      case (pending.kind)
        ref_servo::RESULT_STEP:
        m_clock.servo_step(k, pending.negative, pending.step_sec, pending.step_ns);
        ref_servo::RESULT_ADJUST: begin
          m_clock.adjust(k, pending.adjustment);
          if (pending.adjustment == m_clock.limit_in(pending.start)) note("adjust at +L");
          if (pending.adjustment == -m_clock.limit_in(pending.start)) note("adjust at -L");
          if (pending.integral == m_clock.limit_in(pending.start)) note("integral at +L");
          if (pending.integral == -m_clock.limit_in(pending.start)) note("integral at -L");
        end
        default: ;
      endcase
    end

    // Turn off, abandoning a sample in progress
    if (turn_off) begin
      if (has_now) note("result in the cycle the servo turns off");
      m_servo.enable(k, 0, 0);
      if (live) begin
        abandon_cycle = k;
        note("abandoned");
        $display("[%0d] sample of cycle %0d abandoned", k, pending.start);
      end
      live = 0;
    end

    // Run the holdover timer
    result_next = live && pending.at == k + 1 &&
        (pending.kind == ref_servo::RESULT_STEP ||
         pending.kind == ref_servo::RESULT_ADJUST);
    if (m_servo.tick(k, result_next)) m_clock.invalidate(k + 1);
    if (result_next && m_servo.enabled && m_servo.timer_running &&
        ((!m_servo.holdover && k - m_servo.restart_cycle >= 1024 * m_servo.holdover_timeout) ||
         (m_servo.holdover && k - m_servo.restart_cycle >= 1024 * m_servo.holdover_limit)))
      note("timer reached before a result");

    // Write the Sync table with a record taken in this cycle
    if (grant_valid) m_servo.table_write(model_record(grant));
  endfunction

  // Compare the outputs of cycle k
  function automatic void check_outputs(longint k, result_t r, bit has_r, logic [5:0] expected);
    bit want_step;
    bit want_adjust;
    bit want_busy;
    bit busy_free;
    logic [5:0] got;
    checked++;
    busy_free   = 0;
    want_step   = has_r && r.kind == ref_servo::RESULT_STEP;
    want_adjust = has_r && r.kind == ref_servo::RESULT_ADJUST;
    want_busy   = last_start >= 0 && k >= last_start + 1 && k <= last_start + LAG;

    // The specification gives busy for every sample and does not say whether an abandoned one
    // keeps it, so busy is not checked from the cycle after the abandon to the start plus LAG.
    if (abandon_cycle > last_start && k > abandon_cycle && k <= last_start + LAG) busy_free = 1;
    got = {
      events.step,
      events.lock_gained,
      events.lock_lost,
      events.holdover,
      events.invalid,
      events.drop
    };

    // The sign of a step of zero is not defined, so either is taken
    if (step_valid !== want_step)
      fault($sformatf("o_step_valid %b, expected %b", step_valid, want_step));
    else if (want_step && ((step.negative !== r.negative && (r.step_sec != 0 || r.step_ns != 0)) ||
                           step.sec !== r.step_sec || step.ns !== r.step_ns))
      fault($sformatf(
            "step %s%0d.%09d, expected %s%0d.%09d",
            step.negative ? "-" : "+",
            step.sec,
            step.ns,
            r.negative ? "-" : "+",
            r.step_sec,
            r.step_ns
            ));
    if (adjust_valid !== want_adjust)
      fault($sformatf("o_adjust_valid %b, expected %b", adjust_valid, want_adjust));
    else if (want_adjust && adjust !== 32'(r.adjustment))
      fault($sformatf("adjustment %0d, expected %0d", adjust, r.adjustment));
    if (invalidate !== expected[1])
      fault($sformatf("o_invalidate %b, expected %b", invalidate, expected[1]));
    if (got !== expected)
      fault($sformatf("events step,gained,lost,holdover,invalid,drop %b, expected %b", got, expected
            ));
    if (!busy_free && busy !== want_busy)
      fault($sformatf("o_busy %b, expected %b", busy, want_busy));
    if (locked !== shown.locked) fault($sformatf("o_locked %b, expected %b", locked, shown.locked));
    if (holdover !== shown.holdover)
      fault($sformatf("o_holdover %b, expected %b", holdover, shown.holdover));
    if (miss_count !== 16'(shown.miss))
      fault($sformatf("o_miss_count %0d, expected %0d", miss_count, shown.miss));
    if (stale_count !== 16'(shown.stale))
      fault($sformatf("o_stale_count %0d, expected %0d", stale_count, shown.stale));
    if (last_offset !== 32'(shown.last_offset))
      fault($sformatf("o_last_offset %0d, expected %0d", last_offset, shown.last_offset));
  endfunction

  // Run one cycle with the inputs that the tests have set, then clear the pulses
  task automatic run_cycle();
    result_t r;
    bit has_r;
    logic [5:0] expected;
    longint k;
    k = cycle;
    if (k > WATCHDOG) begin
      $display("tb_ptp_servo: cycle watchdog at %0d", k);
      $display("RESULT FAIL %s", test);
      $finish;
    end

    if (!rst_n) begin
      // Hold the models and the register side in reset
      m_clock.reset(k);
      m_servo.reset();
      live = 0;
      have_result = 0;
      last_start = -1000;
      abandon_cycle = -1000;
      last_command = -1000;
      last_nominal = -1000;
      grant_queue.delete();
      enable = 1'b0;
      cfg = reset_cfg();
      slave_write = 1'b0;
      sample_valid = 1'b0;
      grant_valid = 1'b0;
      step_count = m_clock.steps;
      time_valid = m_clock.valid;
      adjust_in_force = 32'(m_clock.adjust_force);
      clamp = 32'(m_clock.limit_in(k));
      shown = reset_view();
      enable_prev = 0;
    end else begin
      // Advance the clock to this cycle
      while (m_clock.cycle < k) m_clock.advance();
      step_count = m_clock.steps;
      time_valid = m_clock.valid;
      adjust_in_force = 32'(m_clock.adjust_force);
      clamp = 32'(m_clock.limit_in(k));

      // Offer the next record
      if (grant_queue.size() != 0) begin
        grant_valid = 1'b1;
        grant = grant_queue.pop_front();
      end else begin
        grant_valid = 1'b0;
        noise = {next_random(), next_random(), next_random(), next_random(), 64'd0};
        grant = noise[191-:$bits(ptp_record_t)];
      end

      model_cycle(k, r, has_r);
      expected[5] = take_event(m_servo.step_events, k);
      expected[4] = take_event(m_servo.gained_events, k);
      expected[3] = take_event(m_servo.lost_events, k);
      expected[2] = take_event(m_servo.holdover_events, k);
      expected[1] = take_event(m_servo.invalid_events, k);
      expected[0] = take_event(m_servo.drop_events, k);
      if (expected[4]) $display("[%0d] lock gained", k);
      if (expected[3]) $display("[%0d] lock lost", k);
      if (expected[2]) $display("[%0d] holdover entered", k);
      if (expected[1]) $display("[%0d] holdover limit, invalidate", k);
      if (expected[4]) note("lock gained");
      if (expected[3]) note("lock lost");
      if (expected[2]) note("holdover");
      if (expected[1]) note("invalid");
      check_outputs(k, r, has_r, expected);

      // Keep the outputs of the next cycle
      shown.locked = m_servo.locked;
      shown.holdover = m_servo.holdover;
      shown.miss = m_servo.miss_count;
      shown.stale = m_servo.stale_count;
      shown.last_offset = m_servo.last_offset;
      enable_prev = enable;
    end

    @(negedge clk);
    cycle++;
    slave_write = 1'b0;
    sample_valid = 1'b0;
    noise = {
      next_random(), next_random(), next_random(), next_random(), next_random(), next_random()
    };
    sample = noise[191-:$bits(ptp_sample_t)];
  endtask

  task automatic idle(longint count);
    repeat (count) run_cycle();
  endtask

  task automatic idle_until(longint target);
    while (cycle < target) run_cycle();
  endtask

  // Core reset for a few cycles
  task automatic core_reset(int unsigned length);
    $display("[%0d] core reset for %0d cycles", cycle, length);
    rst_n = 1'b0;
    repeat (length) run_cycle();
    rst_n = 1'b1;
    note("core reset");
  endtask

  // Register writes: each reaches the servo in its effect cycle and the next write comes two
  // cycles later at the earliest, as an APB transfer takes two.

  task automatic write_end();
    run_cycle();
    run_cycle();
  endtask

  task automatic write_cfg(ptp_servo_cfg_t value);
    if (value.kp_shift > GAIN_SHIFT_MAX || value.ki_shift > GAIN_SHIFT_MAX ||
        value.step_threshold == 0 || value.lock_threshold == 0 || value.lock_count == 0 ||
        value.holdover_timeout == 0 || value.holdover_limit == 0)
      stimulus_error("servo setting out of range");
    if (value.slave_port != cfg.slave_port || value.slave_domain != cfg.slave_domain)
      stimulus_error("SLAVE changed without its write");
    cfg = value;
    write_end();
  endtask

  task automatic write_slave(logic [PORT_W-1:0] port, logic [DOMAIN_W-1:0] domain);
    $display("[%0d] SLAVE port %0d domain %0d", cycle, port, domain);
    cfg.slave_port = port;
    cfg.slave_domain = domain;
    slave_write = 1'b1;
    note("slave write");
    write_end();
  endtask

  task automatic write_ctrl(bit on);
    $display("[%0d] servo %s", cycle, on ? "on" : "off");
    enable = on;
    write_end();
  endtask

  // ADJUST reaches the clock while the servo is off
  task automatic write_adjust(longint value);
    if (enable_prev || enable) stimulus_error("ADJUST with the servo on");
    $display("[%0d] ADJUST %0d", cycle, value);
    m_clock.adjust(cycle, value);
    note("adjust write");
    write_end();
  endtask

  // CLOCK_CMD: 1 set, 2 step forward, 3 step backward
  task automatic write_clock_command(logic [1:0] op, logic [47:0] sec, logic [29:0] ns);
    if (ns >= 30'(NS) || (op != 2'd1 && sec[47])) stimulus_error("clock command out of range");
    while (cycle < last_command + 10) run_cycle();
    $display("[%0d] clock command %0d %0d.%09d", cycle, op, sec, ns);
    m_clock.software_command(cycle, op, sec, ns);
    last_command = cycle;
    note("clock command");
    write_end();
  endtask

  task automatic write_nominal(logic [35:0] value);
    if (value == 0) stimulus_error("nominal zero");
    while (cycle < last_nominal + 50) run_cycle();
    $display("[%0d] nominal 0x%09h, limit %0d", cycle, value, limit_of(value));
    m_clock.set_nominal(cycle, value);
    last_nominal = cycle;
    note("nominal write");
    write_end();
  endtask

  // SAMPLE_SEQ, written as soon as the registers accept it
  task automatic write_sample(ptp_sample_t value);
    while (cycle - 1 < last_start + LAG + 1) run_cycle();
    if (!enable || !enable_prev) stimulus_error("SAMPLE_SEQ with the servo off");
    if (value.origin_ns >= 30'(NS) || value.delay[DELAY_W-1:Q16_W] >= 30'(NS) ||
        longint'(signed'(value.corr[CORR_W-1:Q16_W])) > CORR_MAX ||
        longint'(signed'(value.corr[CORR_W-1:Q16_W])) < -CORR_MAX)
      stimulus_error("sample out of range");
    sample = value;
    sample_valid = 1'b1;
    write_end();
  endtask

  // Record store

  function automatic ptp_record_t sync_record(logic [15:0] seq, logic [47:0] sec, logic [29:0] ns);
    ptp_record_t g;
    g.port = cfg.slave_port;
    g.tx = 1'b0;
    g.msg_type = MSG_SYNC;
    g.domain = cfg.slave_domain;
    g.seq_id = seq;
    g.sec = sec;
    g.ns = ns;
    g.step_count = m_clock.steps;
    return g;
  endfunction

  task automatic offer(ptp_record_t g);
    $display("[%0d] record port %0d tx %0d type %0d domain %0d seq %0d time %0d.%09d steps %0d",
             cycle, g.port, g.tx, g.msg_type, g.domain, g.seq_id, g.sec, g.ns, g.step_count);
    grant_queue.push_back(g);
  endtask

  // Wait until no set or step waits in the clock, so a Sync taken now is not stale
  task automatic settle();
    while (m_clock.events.size() != 0 || (live && pending.kind == ref_servo::RESULT_STEP))
      run_cycle();
  endtask

  // Sample construction

  function automatic logic [127:0] total_ns(logic [47:0] sec, logic [29:0] ns);
    return 128'(sec) * 128'(NS) + 128'(ns);
  endfunction

  // Origin that gives an offset of exactly target (2^-16 ns) for the Sync time (s2, n2). The
  // delay's fraction gives way, so the origin is whole ns.
  function automatic ptp_sample_t sample_for(longint target, logic [47:0] s2, logic [29:0] n2,
                                             longint corr, longint delay, logic [15:0] seq);
    ptp_sample_t s;
    longint whole;
    logic [127:0] span;
    logic [127:0] origin;
    delay = delay - ((target + corr + delay) & 64'hFFFF);
    if (delay < 0) delay += Q16;
    whole  = (target + corr + delay) >>> 16;
    span   = 128'(1) << 48;
    span   = span * 128'(NS);
    origin = total_ns(s2, n2) + span;
    if (whole >= 0) origin = (origin - 128'(whole)) % span;
    else origin = (origin + 128'(-whole)) % span;
    s.origin_sec = 48'(origin / 128'(NS));
    s.origin_ns = 30'(origin % 128'(NS));
    s.corr = CORR_W'(corr);
    s.delay = DELAY_W'(delay);
    s.seq_id = seq;
    return s;
  endfunction

  // Correction and delay in 2^-16 ns, often at their limits
  function automatic longint draw_corr();
    case (draw_index(
        "correction kind", 5
    ))
      0: return 0;
      1: return CORR_MAX * Q16 + 64'sd65535;
      2: return -CORR_MAX * Q16;
      3: return draw_signed("correction", -CORR_MAX * Q16, CORR_MAX * Q16 + 64'sd65535);
      default: return draw_signed("small correction", -64'sd100_000_000, 64'sd100_000_000);
    endcase
  endfunction

  function automatic longint draw_delay();
    case (draw_index(
        "delay kind", 4
    ))
      0: return 0;
      1: return (NS - 1) * Q16 + 64'sd65535;
      2: return longint'(draw("delay", 0, (NS - 1) * Q16 + 64'sd65535));
      default: return longint'(draw("small delay", 0, 64'sd50_000_000));
    endcase
  endfunction

  function automatic logic [47:0] draw_sec();
    case (draw_index(
        "seconds kind", 4
    ))
      0: return '0;
      1: return SEC_TOP;
      2: return 48'(draw("seconds", 0, 64'hFFFF_FFFF_FFFF));
      default: return 48'(draw("low seconds", 0, 1000));
    endcase
  endfunction

  function automatic logic [29:0] draw_ns();
    case (draw_index(
        "ns kind", 4
    ))
      0: return '0;
      1: return 30'(NS - 1);
      2: return 30'(draw("ns near a second", NS - 200, NS - 1));
      default: return 30'(draw("ns", 0, NS - 1));
    endcase
  endfunction

  // Grant a Sync for seq and sample it for an offset near target
  task automatic sync_sample(longint target, logic [15:0] seq);
    logic [47:0] s2;
    logic [29:0] n2;
    settle();
    s2 = draw_sec();
    n2 = draw_ns();
    offer(sync_record(seq, s2, n2));
    run_cycle();
    write_sample(sample_for(target, s2, n2, draw_corr(), draw_delay(), seq));
  endtask

  // Sample whose every word is drawn freely within range
  task automatic raw_sample(logic [15:0] seq);
    ptp_sample_t s;
    logic [47:0] s2;
    logic [29:0] n2;
    settle();
    s2 = draw_sec();
    n2 = draw_ns();
    offer(sync_record(seq, s2, n2));
    run_cycle();
    s.origin_sec = draw_sec();
    s.origin_ns = draw_ns();
    s.corr = CORR_W'(draw_corr());
    s.delay = DELAY_W'(draw_delay());
    s.seq_id = seq;
    write_sample(s);
  endtask

  // Wait for the result of the last sample
  task automatic wait_result();
    while (live) run_cycle();
    run_cycle();
  endtask

  // Start the clock and the servo
  task automatic bring_up(ptp_servo_cfg_t value);
    core_reset(4);
    idle(2);
    write_slave(value.slave_port, value.slave_domain);
    write_cfg(value);
    write_clock_command(2'd1, 48'(draw("start seconds", 0, 64'hFFFF_FFFF_FFFF)), 30'(draw(
                        "start ns", 0, NS - 1)));
    settle();
    write_ctrl(1);
  endtask

  // Target offsets

  function automatic longint threshold_q16();
    return longint'(cfg.step_threshold) * Q16;
  endfunction

  function automatic longint draw_pi_target();
    case (draw_index(
        "PI target kind", 4
    ))
      0: return draw_signed("PI offset", -(threshold_q16() - 1), threshold_q16() - 1);
      1: return draw_signed("small PI offset", -64'sd1_048_576, 64'sd1_048_576);
      2: return (draw_index("sign", 2) == 0) ? threshold_q16() - 1 : -(threshold_q16() - 1);
      default: return draw_signed("tiny PI offset", -64'sd3, 64'sd3);
    endcase
  endfunction

  // Tests

  task automatic test_offsets();
    ptp_servo_cfg_t c;
    int unsigned rounds;
    c = reset_cfg();
    c.step_threshold = 24'hFF_FFFF;
    bring_up(c);
    rounds = 160;
    for (int unsigned n = 0; n < rounds; n++) begin
      case (draw_index(
          "offset case", 7
      ))
        0, 1: raw_sample(16'(n));
        2, 3: sync_sample(draw_pi_target(), 16'(n));
        4: sync_sample((draw_index("sign", 2) == 0) ? threshold_q16() : -threshold_q16(), 16'(n));
        5:
        sync_sample(draw_signed("second crossing offset", -64'sd1_000_000, 64'sd1_000_000), 16'(n));
        default: begin
          c = cfg;
          c.step_threshold = 24'(draw("step threshold", 1, 24'hFF_FFFF));
          write_cfg(c);
          sync_sample(draw_pi_target(), 16'(n));
        end
      endcase
    end
    wait_result();
    require("result step", 8);
    require("result adjust", 8);
  endtask

  task automatic test_saturation();
    ptp_servo_cfg_t c;
    logic [35:0] nominals[4];
    nominals[0] = 36'hF_FFFF_FFFF;
    nominals[1] = 36'h0_0000_0001;
    nominals[2] = 36'h1_0000_0000;
    nominals[3] = NOMINAL_RESET;
    c = reset_cfg();
    c.step_threshold = 24'd1000;
    bring_up(c);
    sync_sample(64'sd5 * Q16, 16'd1);
    for (int unsigned n = 0; n < 80; n++) begin
      c = cfg;
      case (draw_index(
          "gain case", 6
      ))
        0: begin
          c.kp_mant  = 16'hFFFF;
          c.kp_shift = 6'd0;
          c.ki_mant  = 16'hFFFF;
          c.ki_shift = 6'd0;
        end
        1: begin
          c.kp_mant  = 16'hFFFF;
          c.kp_shift = 6'd47;
          c.ki_mant  = 16'hFFFF;
          c.ki_shift = 6'd47;
        end
        2: begin
          c.kp_mant  = 16'(draw("kp", 0, 16'hFFFF));
          c.kp_shift = 6'(draw("kp shift", 0, 47));
          c.ki_mant  = 16'(draw("ki", 0, 16'hFFFF));
          c.ki_shift = 6'(draw("ki shift", 0, 47));
        end
        3: begin
          c.kp_mant  = 16'd0;
          c.ki_mant  = 16'hFFFF;
          c.ki_shift = 6'(draw("ki shift", 0, 20));
        end
        4: c.step_threshold = (draw_index("threshold", 2) == 0) ? 24'hFF_FFFF : 24'd1;
        default: ;
      endcase
      if (c != cfg) write_cfg(c);
      if (n % 8 == 4) write_nominal(nominals[draw_index("nominal", 4)]);
      case (draw_index(
          "saturation offset", 5
      ))
        0: sync_sample(threshold_q16() - 1, 16'(n + 2));
        1: sync_sample(-(threshold_q16() - 1), 16'(n + 2));
        2: sync_sample(draw_signed("tiny offset", -64'sd2, 64'sd2), 16'(n + 2));
        3: sync_sample(draw_pi_target(), 16'(n + 2));
        default: begin
          // Change the limit while the sample runs
          sync_sample(draw_pi_target(), 16'(n + 2));
          write_nominal(nominals[draw_index("nominal in flight", 4)]);
        end
      endcase
    end
    wait_result();
    require("adjust at +L", 2);
    require("adjust at -L", 2);
    require("integral at +L", 1);
    require("integral at -L", 1);
    require("nominal write", 4);
  endtask

  task automatic test_table();
    ptp_servo_cfg_t c;
    ptp_record_t g;
    logic [47:0] s2;
    logic [29:0] n2;
    logic [15:0] base;
    c = reset_cfg();
    c.slave_port = 3'(draw("slave port", 0, 7));
    c.slave_domain = 8'(draw("slave domain", 0, 255));
    bring_up(c);
    base = 16'(draw("first sequenceId", 0, 16'hFFFF));
    sync_sample(64'sd40 * Q16, base - 16'd1);
    settle();

    // Fill the table and hit every slot, oldest first
    for (int unsigned n = 0; n < slots; n++)
      offer(sync_record(base + 16'(n), 48'd100, 30'(n * 1000)));
    idle(slots + 1);
    for (int unsigned n = 0; n < slots; n++)
      write_sample(sample_for(
                   draw_signed(
                       "offset", -64'sd50 * Q16, 64'sd50 * Q16
                   ),
                   48'd100,
                   30'(n * 1000),
                   0,
                   0,
                   base + 16'(n)
                   ));

    // Replace the oldest, which then misses
    offer(sync_record(base + 16'(slots), 48'd101, 30'd5));
    idle(2);
    write_sample(sample_for(0, 48'd100, 30'd0, 0, 0, base));
    write_sample(sample_for(64'sd7 * Q16, 48'd101, 30'd5, 0, 0, base + 16'(slots)));

    // Overwrite a sequenceId in place, twice back to back
    offer(sync_record(base + 16'd2, 48'd102, 30'd10));
    offer(sync_record(base + 16'd2, 48'd102, 30'd20));
    idle(3);
    write_sample(sample_for(-64'sd3 * Q16, 48'd102, 30'd20, 0, 0, base + 16'd2));
    write_sample(sample_for(64'sd1 * Q16, 48'd101, 30'd5, 0, 0, base + 16'(slots)));

    // Offer records that the table must ignore
    for (int unsigned variant = 0; variant < 6; variant++) begin
      g = sync_record(base + 16'd100 + 16'(variant), 48'd103, 30'd50);
      case (variant)
        0: g.port = cfg.slave_port + 3'(draw("other port", 1, 7));
        1: g.tx = 1'b1;
        2: g.msg_type = MSG_PDELAY_REQ;
        3: g.msg_type = MSG_PDELAY_RESP;
        4: g.msg_type = 4'(draw("other messageType", 4, 15));
        default: g.domain = cfg.slave_domain + 8'(draw("other domain", 1, 255));
      endcase
      offer(g);
      idle(2);
      write_sample(sample_for(0, 48'd103, 30'd50, 0, 0, base + 16'd100 + 16'(variant)));
    end

    // Clear every slot by a SLAVE write
    offer(sync_record(base + 16'd200, 48'd104, 30'd1));
    idle(2);
    write_slave(cfg.slave_port, cfg.slave_domain);
    write_sample(sample_for(0, 48'd104, 30'd1, 0, 0, base + 16'd200));

    // Move to another slave port
    write_slave(cfg.slave_port + 3'd1, cfg.slave_domain + 8'd1);
    offer(sync_record(base + 16'd300, 48'd105, 30'd0));
    g = sync_record(base + 16'd301, 48'd105, 30'd0);
    g.port = g.port - 3'd1;
    g.domain = g.domain - 8'd1;
    offer(g);
    idle(3);
    write_sample(sample_for(64'sd4 * Q16, 48'd105, 30'd0, 0, 0, base + 16'd300));
    write_sample(sample_for(0, 48'd105, 30'd0, 0, 0, base + 16'd301));

    // Make samples stale by the record's own step count and by a clock step
    g = sync_record(base + 16'd400, 48'd106, 30'd0);
    g.step_count = g.step_count - 8'd1;
    offer(g);
    idle(2);
    write_sample(sample_for(0, 48'd106, 30'd0, 0, 0, base + 16'd400));
    offer(sync_record(base + 16'd401, 48'd106, 30'd0));
    idle(2);
    write_clock_command(2'd2, 48'd0, 30'd0);
    settle();
    write_sample(sample_for(0, 48'd106, 30'd0, 0, 0, base + 16'd401));

    // Offer a record in the start cycle, which is not seen, and one a cycle earlier
    settle();
    while (cycle - 1 < last_start + LAG + 1) run_cycle();
    offer(sync_record(base + 16'd500, 48'd107, 30'd0));
    write_sample(sample_for(0, 48'd107, 30'd0, 0, 0, base + 16'd500));
    while (cycle - 1 < last_start + LAG + 1) run_cycle();
    offer(sync_record(base + 16'd501, 48'd107, 30'd0));
    run_cycle();
    write_sample(sample_for(64'sd6 * Q16, 48'd107, 30'd0, 0, 0, base + 16'd501));

    // Overwrite the sampled sequenceId in the cycle before the start
    offer(sync_record(base + 16'd600, 48'd108, 30'd0));
    while (cycle - 1 < last_start + LAG + 1) run_cycle();
    offer(sync_record(base + 16'd600, 48'd108, 30'd777));
    run_cycle();
    write_sample(sample_for(64'sd2 * Q16, 48'd108, 30'd777, 0, 0, base + 16'd600));

    // Offer a burst of records, one per cycle, with repeats, and sample some
    for (int unsigned n = 0; n < 16; n++) begin
      g = sync_record(base + 16'd700 + 16'(draw("burst sequenceId", 0, 5)), 48'd109, 30'(n));
      if (draw_index("burst record foreign", 4) == 0) g.tx = 1'b1;
      offer(g);
    end
    idle(18);
    for (int unsigned n = 0; n < 6; n++)
      write_sample(sample_for(
                   0, 48'd109, 30'(draw("burst ns", 0, 15)), 0, 0, base + 16'd700 + 16'(n)));

    // Offer a record in the cycle of a SLAVE write, which is cleared with the table
    offer(sync_record(base + 16'd800, 48'd110, 30'd2));
    write_slave(cfg.slave_port, cfg.slave_domain);
    write_sample(sample_for(64'sd2 * Q16, 48'd110, 30'd2, 0, 0, base + 16'd800));
    wait_result();
    require("result miss", 10);
    require("result stale", 2);
    require("result adjust", 6);
    require("slave write", 3);
  endtask

  task automatic test_lock_holdover();
    ptp_servo_cfg_t c;
    longint mark;
    c = reset_cfg();
    c.lock_count = 8'(draw("lock count", 2, 5));
    c.holdover_timeout = 24'd1;
    c.holdover_limit = 24'd2;
    bring_up(c);
    sync_sample(64'sd300 * Q16, 16'd1);

    // Lock, then lose it by a large PI sample
    for (int unsigned n = 0; n < cfg.lock_count; n++)
      sync_sample(draw_signed("locking offset", -64'sd15 * Q16, 64'sd15 * Q16), 16'(10 + n));
    sync_sample(64'sd500 * Q16, 16'd20);

    // Lock, then lose it by a step
    for (int unsigned n = 0; n < cfg.lock_count; n++)
      sync_sample(draw_signed("locking offset", -64'sd16 * Q16 + 1, 64'sd16 * Q16 - 1),
                  16'(30 + n));
    sync_sample(-64'sd20_000 * Q16, 16'd40);

    // Lock again with the threshold lowered during the last sample
    for (int unsigned n = 0; n < cfg.lock_count; n++) begin
      sync_sample(64'sd10 * Q16, 16'(50 + n));
      if (n + 1 == cfg.lock_count) begin
        c = cfg;
        c.lock_threshold = 16'd8;
        write_cfg(c);
        note("lock threshold changed in flight");
      end
    end
    wait_result();
    c = cfg;
    c.lock_threshold = 16'd16;
    write_cfg(c);

    // Wait for holdover and the invalid pulse, then step because the time is invalid
    idle(1024 + 2048 + 8);
    settle();
    sync_sample(64'sd3 * Q16, 16'd60);
    wait_result();

    // Give a result in the cycle after the timeout is reached, which ignores it
    sync_sample(64'sd2 * Q16, 16'd61);
    wait_result();
    mark = last_result.at;
    offer(sync_record(16'd62, 48'd7, 30'd0));
    idle_until(mark + 1024 + 1 - LAG);
    write_sample(sample_for(64'sd1 * Q16, 48'd7, 30'd0, 0, 0, 16'd62));
    wait_result();

    // Give a result in the cycle after the limit is reached, which ignores it too
    mark = last_result.at;
    idle_until(mark + 1024 + 1);
    mark = cycle;
    offer(sync_record(16'd63, 48'd8, 30'd0));
    idle_until(mark + 2048 + 1 - LAG);
    write_sample(sample_for(64'sd1 * Q16, 48'd8, 30'd0, 0, 0, 16'd63));
    wait_result();

    // Write a timeout below the elapsed time
    c = cfg;
    c.holdover_timeout = 24'd4;
    write_cfg(c);
    idle(1500);
    c.holdover_timeout = 24'd1;
    write_cfg(c);
    idle(4);

    // Stop the timer by turning the servo off
    sync_sample(64'sd2 * Q16, 16'd64);
    wait_result();
    write_ctrl(0);
    idle(3000);
    write_ctrl(1);
    idle(1024 + 16);
    require("lock gained", 3);
    require("lock lost", 3);
    require("holdover", 3);
    require("invalid", 1);
    require("timer reached before a result", 2);
    require("step with the time invalid", 1);
    require("lock threshold changed in flight", 1);
  endtask

  task automatic test_enable();
    ptp_servo_cfg_t c;
    longint limit;
    c = reset_cfg();
    bring_up(c);
    write_ctrl(0);

    // Start the integral from the adjustment in force
    for (int unsigned round = 0; round < 4; round++) begin
      limit = m_clock.limit_in(cycle);
      write_adjust(draw_signed("adjust", -limit * (1 + round / 2), limit * (1 + round / 2)));
      write_ctrl(1);
      sync_sample(64'sd2 * Q16, 16'(round * 10));
      sync_sample(draw_signed("offset", -64'sd40 * Q16, 64'sd40 * Q16), 16'(round * 10 + 1));
      sync_sample(draw_signed("offset", -64'sd40 * Q16, 64'sd40 * Q16), 16'(round * 10 + 2));
      wait_result();
      write_ctrl(0);
    end

    // Disable at the boundary: applied in the result cycle, abandoned a cycle earlier
    for (int unsigned round = 0; round < 4; round++) begin
      write_ctrl(1);
      sync_sample(64'sd5 * Q16, 16'(100 + round));
      sync_sample(64'sd3 * Q16, 16'(110 + round));
      case (round)
        0: idle_until(last_start + LAG);
        1: idle_until(last_start + LAG - 1);
        2: idle_until(last_start + 2);
        default: idle_until(last_start + LAG + 1);
      endcase
      write_ctrl(0);
      idle(LAG);
    end

    // Turn off while locked and while in holdover
    c = cfg;
    c.lock_count = 8'd2;
    c.holdover_timeout = 24'd1;
    write_cfg(c);
    write_ctrl(1);
    for (int unsigned n = 0; n < 4; n++) sync_sample(64'sd4 * Q16, 16'(200 + n));
    wait_result();
    write_ctrl(0);
    write_ctrl(1);
    for (int unsigned n = 0; n < 4; n++) sync_sample(64'sd4 * Q16, 16'(210 + n));
    wait_result();
    idle(1100);
    write_ctrl(0);
    idle(4);
    require("abandoned", 2);
    require("result in the cycle the servo turns off", 1);
    require("first sample step", 8);
    require("adjust write", 4);
  endtask

  // Saturate both drop counters
  task automatic test_drop_saturation();
    ptp_record_t g;
    bring_up(reset_cfg());
    g = sync_record(16'd2, 48'd1, 30'd1);
    g.step_count = g.step_count + 8'd1;
    offer(g);
    idle(2);
    quiet = 1;
    $display("[%0d] 65,540 samples that miss, then 65,540 that are stale, printed every 8,192",
             cycle);
    for (int unsigned n = 0; n < 2 * 65_540; n++) begin
      if (n % 8192 == 0) $display("[%0d] drop sample %0d", cycle, n);
      write_sample(sample_for(0, 48'd1, 30'd1, 0, 0, (n < 65_540) ? 16'd1 : 16'd2));
    end
    quiet = 0;
    wait_result();
    require("result miss", 65_540);
    require("result stale", 65_540);
  endtask

  // Drawn sequences of every kind of input
  task automatic test_random();
    ptp_servo_cfg_t c;
    int unsigned operations;
    logic [15:0] seq;
    logic [35:0] nominal;
    c = reset_cfg();
    c.slave_port = 3'(draw("slave port", 0, 7));
    c.slave_domain = 8'(draw("slave domain", 0, 255));
    c.lock_count = 8'(draw("lock count", 1, 6));
    c.holdover_timeout = 24'(draw("holdover timeout", 1, 3));
    c.holdover_limit = 24'(draw("holdover limit", 1, 3));
    bring_up(c);
    operations = 400;
    seq = 16'(draw("first sequenceId", 0, 16'hFFFF));
    for (int unsigned n = 0; n < operations; n++) begin
      seq++;
      case (draw_index(
          "operation", 20
      ))
        0, 1, 2, 3: begin
          if (!enable) write_ctrl(1);
          sync_sample(draw_signed("offset", -64'sd30 * Q16, 64'sd30 * Q16), seq);
        end
        4, 5: begin
          if (!enable) write_ctrl(1);
          sync_sample(draw_pi_target(), seq);
        end
        6: begin
          if (!enable) write_ctrl(1);
          raw_sample(seq);
        end
        7: begin
          // Sample a sequenceId that the table may or may not hold
          if (!enable) write_ctrl(1);
          write_sample(sample_for(0, 48'd0, 30'd0, 0, 0, seq - 16'(draw("sequenceId back", 0, 6))));
        end
        8: begin
          // Offer foreign and repeated records
          repeat (draw(
              "records", 1, 6
          )) begin
            ptp_record_t g;
            g = sync_record(
                seq - 16'(draw(
                    "sequenceId back", 0, 4
                )),
                48'(draw(
                    "seconds", 0, 3
                )),
                30'(draw(
                    "ns", 0, NS - 1))
            );
            case (draw_index(
                "record kind", 6
            ))
              0: g.port = 3'(draw("port", 0, 7));
              1: g.tx = 1'b1;
              2: g.msg_type = 4'(draw("messageType", 0, 15));
              3: g.domain = 8'(draw("domain", 0, 255));
              4: g.step_count = 8'(draw("step count", 0, 255));
              default: ;
            endcase
            offer(g);
          end
        end
        9, 10: begin
          c = cfg;
          case (draw_index(
              "register", 7
          ))
            0: begin
              c.kp_mant  = 16'(draw("kp", 0, 16'hFFFF));
              c.kp_shift = 6'(draw("kp shift", 0, 47));
            end
            1: begin
              c.ki_mant  = 16'(draw("ki", 0, 16'hFFFF));
              c.ki_shift = 6'(draw("ki shift", 0, 47));
            end
            2: c.step_threshold = 24'(draw("step threshold", 1, 20_000));
            3: c.lock_threshold = 16'(draw("lock threshold", 1, 40));
            4: c.lock_count = 8'(draw("lock count", 1, 6));
            5: c.holdover_timeout = 24'(draw("holdover timeout", 1, 3));
            default: c.holdover_limit = 24'(draw("holdover limit", 1, 3));
          endcase
          write_cfg(c);
        end
        11:
        write_slave(3'(draw("slave port", 0, 7)), (draw_index("same domain", 2
                    ) == 0) ? cfg.slave_domain : 8'(draw("slave domain", 0, 255)));
        12:
        write_clock_command(2'(draw("clock opcode", 1, 3)), 48'(draw("clock seconds", 0, 3)),
                            30'(draw("clock ns", 0, NS - 1)));
        13: begin
          nominal = 36'(draw("nominal", 1, 36'hF_FFFF_FFFF));
          if (draw_index("nominal near reset", 2) == 0)
            nominal = NOMINAL_RESET + 36'(draw("nominal offset", 0, 64'hFFFF)) - 36'h8000;
          write_nominal(nominal);
        end
        14: begin
          if (enable) write_ctrl(0);
          if (draw_index("adjust while off", 2) == 0)
            write_adjust(draw_signed("adjust", -64'sd2_147_483_648, 64'sd2_147_483_647));
          if (draw_index("on again", 3) != 0) write_ctrl(1);
        end
        15: idle(draw("idle", 1, 60));
        16: idle(draw("long idle", 500, 4500));
        17: begin
          // Disable at a drawn cycle of a sample in flight
          if (live) begin
            idle_until(last_start + longint'(draw("disable after start", 1, LAG + 2)));
            write_ctrl(0);
          end
        end
        18:
        if (draw_index("core reset", 6) == 0) begin
          core_reset(3);
          c = reset_cfg();
          c.slave_port = 3'(draw("slave port", 0, 7));
          c.slave_domain = 8'(draw("slave domain", 0, 255));
          c.holdover_timeout = 24'(draw("holdover timeout", 1, 3));
          write_slave(c.slave_port, c.slave_domain);
          write_cfg(c);
          write_clock_command(2'd1, 48'(draw("seconds", 0, 100)), 30'(draw("ns", 0, NS - 1)));
          write_ctrl(1);
        end
        default: begin
          // Sample a Sync that is stale or missing
          if (!enable) write_ctrl(1);
          if (draw_index("stale", 2) == 0) begin
            offer(sync_record(seq, 48'd3, 30'd3));
            write_clock_command(2'd2, 48'd0, 30'(draw("clock step ns", 0, 1000)));
            settle();
          end
          write_sample(sample_for(0, 48'd3, 30'd3, 0, 0, seq));
        end
      endcase
    end
    wait_result();
    require("result adjust", 10);
    require("result step", 5);
    require("result miss", 3);
  endtask

  // Fail a test that did not reach its scenario
  function automatic void require(string name, int unsigned least);
    if (seen(name) < least) begin
      $display("tb_ptp_servo: %s reached %0d times, at least %0d needed", name, seen(name), least);
      missing++;
    end
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "servo_offsets";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SHOW_FAULTS=%d", show_faults)) show_faults = 12;
    narrow = 0;
    quiet = 0;
    base_test = test;
    if (test.len() > 7 && test.substr(test.len() - 7, test.len() - 1) == "_slots2") begin
      narrow = 1;
      base_test = test.substr(0, test.len() - 8);
    end
    rng = seed ^ 32'h5A17_C3E5;
    if (rng == 0) rng = 1;
    $display("tb_ptp_servo: test %s seed %0d, SYNC_SLOTS %0d", test, seed,
             narrow ? NARROW_SLOTS : WIDE_SLOTS);
    m_clock = new();
    slots = narrow ? NARROW_SLOTS : WIDE_SLOTS;
    m_servo = new(slots);
    cycle = 0;
    faults = 0;
    checked = 0;
    missing = 0;
    live = 0;
    last_start = -1000;
    abandon_cycle = -1000;
    enable = 1'b0;
    cfg = reset_cfg();
    slave_write = 1'b0;
    sample_valid = 1'b0;
    sample = '0;
    grant_valid = 1'b0;
    grant = '0;
    @(negedge clk);

    case (base_test)
      "servo_offsets": test_offsets();
      "servo_saturation": test_saturation();
      "servo_table": test_table();
      "servo_lock_holdover": test_lock_holdover();
      "servo_enable": test_enable();
      "servo_random": test_random();
      "servo_drop_saturation": test_drop_saturation();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    idle(4);

    foreach (hits[name]) $display("tb_ptp_servo: %s: %0d", name, hits[name]);
    $display("tb_ptp_servo: %0d of %0d cycles checked, %0d faults", checked, cycle, faults);
    if (faults != 0) $display("RESULT FAIL %s: %0d faults", test, faults);
    else if (missing != 0) $display("RESULT FAIL %s: %0d scenarios not reached", test, missing);
    else $display("RESULT PASS %s", test);
    $finish;
  end

endmodule
