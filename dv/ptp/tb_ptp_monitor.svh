// gPTP model state, monitors and scoreboard

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  typedef struct {
    longint      cycle;
    logic [3:0]  number;
    int          sfd_index;
  } capture_plan_t;

  typedef struct {
    longint first;
    longint last;
  } window_t;

  // SFD of a source with what the bench derived from it
  typedef struct {
    longint      at_ps;
    logic [3:0]  number;
    frame_t      frame;
    longint      capture_cycle;
    logic [47:0] local_sec;
    logic [29:0] local_ns;
    real         local_extra_ns;
    logic [7:0]  local_steps;
    bit          local_known;
  } sfd_seen_t;

  // Event report accepted, with the model's view of its cycle
  typedef struct {
    longint cycle;
    bit     on_full_list;
  } report_taken_t;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strobe;
    longint      setup;
    ref_err_e    expected_err;
    logic [31:0] expected_data;
    logic [31:0] expected_mask;
    logic [31:0] defined;
  } apb_expect_t;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
  } write_effect_t;

  bit            overflow_possible;
  bit            record_irq_unknown;
  bit            ctrl_pending;
  bit            servo_trace = 1;
  bit            ctrl_value;

  // Models
  ref_clock      m_clock;
  ref_source     m_src[SOURCES];
  ref_servo      m_servo;

  // Register mirror
  logic [31:0]   m_ctrl;
  logic [31:0]   m_irq_enable;
  logic [7:0]    m_irq;
  logic [3:0]    m_apb_err;
  logic [31:0]   m_stage_sec_lo;
  logic [15:0]   m_stage_sec_hi;
  logic [29:0]   m_stage_ns;
  logic [1:0]    m_clock_cmd;
  logic [31:0]   m_nominal_frac;
  logic [3:0]    m_nominal_ns;
  logic [31:0]   m_adjust;
  logic [23:0]   m_pps_width;
  logic [21:0]   m_kp;
  logic [21:0]   m_ki;
  logic [23:0]   m_step_threshold;
  logic [15:0]   m_lock_threshold;
  logic [7:0]    m_lock_count;
  logic [23:0]   m_holdover_timeout;
  logic [23:0]   m_holdover_limit;
  logic [31:0]   m_slave;
  logic [31:0]   m_sample_words[8];
  logic [15:0]   m_comp[SOURCES];
  logic [47:0]   m_now_sec;
  longint        last_cmd_setup;
  longint        last_nominal_setup;
  longint        last_sample_setup;
  longint        sample_start;
  ref_servo::sample_t sample_latched;
  bit            sample_live;
  ref_servo::result_t sample_result;
  longint        last_record_cycle;
  longint        last_irq_write;

  // Monitor state
  bit            rst_prev;
  bit            in_reset;
  longint        reset_end_cycle;
  apb_expect_t   apb_now;
  bit            apb_live;
  write_effect_t effects[$];
  capture_plan_t captures_due[SOURCES][$];
  sfd_seen_t     sfd_seen[SOURCES][$];
  window_t       quiet_windows[SOURCES][$];
  logic [3:0]    sync_value[SOURCES];
  int unsigned   flags_seen[SOURCES];
  int unsigned   same_cycle_reports[SOURCES];
  int unsigned   full_list_reports[SOURCES];
  bit            report_log_on;
  report_taken_t reports_taken[string];
  bit            check_time;
  bit            check_ready;
  int unsigned   time_mismatches;
  int unsigned   reset_faults;
  int unsigned   ready_mismatches;
  longint        cycles_checked;
  int unsigned   pps_seen;
  int unsigned   steps_seen;
  bit            pps_prev;

  // Record reads
  logic [31:0]   rec_words[4];
  longint        rec0_setup;
  longint        last_empty_pop;
  bit            latency_check;
  longint        latency_worst;
  longint        latency_proven;
  int unsigned   records_popped;
  int unsigned   records_skipped;
  real           error_min_ns;
  real           error_max_ns;
  int unsigned   error_count;
  bit            pairing_check;

  // Servo results seen, for the tests
  ref_servo::result_t servo_log[$];

  function automatic void model_init();
    m_clock = new();
    for (int s = 0; s < SOURCES; s++) m_src[s] = new(s / 2, s % 2);
    m_servo = new(SYNC_SLOTS);
    registers_reset();
    rst_prev = 0;
    in_reset = 1;
    reset_end_cycle = 0;
    apb_live = 0;
    check_time = 1;
    check_ready = 1;
    latency_check = 1;
    pairing_check = 1;
    latency_worst = 0;
    latency_proven = 0;
    error_min_ns = 1.0e9;
    error_max_ns = -1.0e9;
    error_count = 0;
    for (int s = 0; s < SOURCES; s++) begin
      sync_value[s] = '0;
      flags_seen[s] = 0;
      same_cycle_reports[s] = 0;
      full_list_reports[s] = 0;
    end
    report_log_on = 0;
  endfunction

  function automatic void registers_reset();
    m_ctrl = '0;
    m_irq_enable = '0;
    m_irq = '0;
    m_apb_err = '0;
    m_stage_sec_lo = '0;
    m_stage_sec_hi = '0;
    m_stage_ns = '0;
    m_clock_cmd = '0;
    m_nominal_frac = 32'hE000_0000;
    m_nominal_ns = 4'd1;
    m_adjust = '0;
    m_pps_width = 24'd53_333;
    m_kp = {6'd14, 16'd32_212};
    m_ki = {6'd15, 16'd12_885};
    m_step_threshold = 24'd10_000;
    m_lock_threshold = 16'd16;
    m_lock_count = 8'd8;
    m_holdover_timeout = 24'd128;
    m_holdover_limit = 24'd520_834;
    m_slave = '0;
    foreach (m_sample_words[i]) m_sample_words[i] = '0;
    foreach (m_comp[i]) m_comp[i] = '0;
    m_now_sec = '0;
    last_cmd_setup = -1000;
    last_nominal_setup = -1000;
    last_sample_setup = -1000;
    sample_start = -1;
    sample_live = 0;
    last_record_cycle = -1000;
    last_irq_write = -1000;
    record_irq_unknown = 0;
    effects.delete();
    ctrl_pending = 0;
  endfunction

  // Register map

  function automatic bit source_register(logic [11:0] addr, logic [11:0] base, output int source);
    source = (int'(addr) - int'(base)) / 4;
    return addr >= base && addr < base + 12'h040 && source < SOURCES;
  endfunction

  function automatic bit register_mapped(logic [11:0] addr, output bit writable);
    int source;
    writable = 0;
    case (addr)
      PR_ID, PR_STATUS, PR_APB_ERR, PR_PARAMS, PR_ADJUST_IN_FORCE, PR_CLAMP, PR_NOW_NS,
      PR_NOW_SEC_LO, PR_NOW_SEC_HI, PR_OVERFLOW_COUNT, PR_SERVO_DROPS, PR_LAST_OFFSET, PR_REC0,
      PR_REC1, PR_REC2, PR_REC3:
      return 1;
      PR_CTRL, PR_IRQ_STATUS, PR_IRQ_ENABLE, PR_TIME_SEC_LO, PR_TIME_SEC_HI, PR_TIME_NS,
      PR_CLOCK_CMD, PR_NOMINAL_FRAC, PR_NOMINAL_NS, PR_ADJUST, PR_PPS_WIDTH, PR_KP, PR_KI,
      PR_STEP_THRESHOLD, PR_LOCK_THRESHOLD, PR_LOCK_COUNT, PR_HOLDOVER_TIMEOUT,
      PR_HOLDOVER_LIMIT, PR_SLAVE, PR_SAMPLE_SEC_LO, PR_SAMPLE_SEC_HI, PR_SAMPLE_NS,
      PR_SAMPLE_CORR_NS, PR_SAMPLE_CORR_FRAC, PR_SAMPLE_DELAY_NS, PR_SAMPLE_DELAY_FRAC,
      PR_SAMPLE_SEQ: begin
        writable = 1;
        return 1;
      end
      default: ;
    endcase
    if (source_register({addr[11:2], 2'b00}, PR_COMP, source) && addr[1:0] == 0) begin
      writable = 1;
      return 1;
    end
    if (source_register({addr[11:2], 2'b00}, PR_MISS, source) && addr[1:0] == 0) return 1;
    return 0;
  endfunction

  function automatic bit sample_in_range();
    longint corr;
    corr = longint'(signed'(m_sample_words[3]));
    if (m_sample_words[2][29:0] >= 30'd1_000_000_000) return 0;
    if (m_sample_words[5][29:0] >= 30'd1_000_000_000) return 0;
    if (corr > 999_999_999 || corr < -999_999_999) return 0;
    return 1;
  endfunction

  // Refusal that the specification gives for an access in setup cycle s
  function automatic ref_err_e expected_refusal(bit write, logic [11:0] addr, logic [31:0] data,
                                                logic [3:0] strobe, longint s);
    bit writable;
    bit mapped;
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    mapped = register_mapped(word, writable);
    if (write && strobe != 4'hf) return RERR_STRB;
    if (!mapped || (write && !writable)) return RERR_ADDR;
    if (!write) return RERR_NONE;
    case (word)
      PR_CLOCK_CMD: begin
        if (s - last_cmd_setup <= 9) return RERR_BUSY;
        if (data[1:0] == 2'd0) return RERR_OPCODE;
        if (m_stage_ns >= 30'd1_000_000_000) return RERR_RANGE;
        if (data[1:0] != CMD_SET && m_stage_sec_hi[15]) return RERR_RANGE;
      end
      PR_NOMINAL_NS: begin
        if (s - last_nominal_setup <= 49) return RERR_BUSY;
        if (data[3:0] == 4'd0 && m_nominal_frac == '0) return RERR_RANGE;
      end
      PR_SAMPLE_SEQ: begin
        if (s <= last_sample_setup + 41) return RERR_BUSY;
        if (!sample_in_range()) return RERR_RANGE;
        if (!m_ctrl[0]) return RERR_SERVO_OFF;
      end
      PR_KP, PR_KI: if (data[21:16] > 6'd47) return RERR_RANGE;
      PR_STEP_THRESHOLD, PR_HOLDOVER_TIMEOUT, PR_HOLDOVER_LIMIT, PR_PPS_WIDTH:
      if (data[23:0] == '0) return RERR_RANGE;
      PR_LOCK_THRESHOLD: if (data[15:0] == '0) return RERR_RANGE;
      PR_LOCK_COUNT: if (data[7:0] == '0) return RERR_RANGE;
      PR_SLAVE: if (int'(data[2:0]) >= PORTS) return RERR_RANGE;
      PR_ADJUST: if (m_ctrl[0]) return RERR_SERVO_ON;
      default: ;
    endcase
    return RERR_NONE;
  endfunction

  // IRQ bits whose setting time the model knows only to the record budget
  function automatic logic [7:0] irq_unsure(longint s);
    logic [7:0] unsure;
    unsure = '0;
    if (s <= last_record_cycle + RECORD_BUDGET + 4 || overflow_possible || record_irq_unknown)
      unsure[IRQ_RECORD] = 1;
    if (overflow_possible) unsure[IRQ_OVERFLOW] = 1;
    if (!overflow_possible && !m_irq[IRQ_OVERFLOW]) unsure[IRQ_OVERFLOW] = 0;
    return unsure;
  endfunction

  function automatic logic [31:0] status_value(longint s, output logic [31:0] mask);
    logic [31:0] value;
    value = '0;
    value[0] = m_clock.valid;
    value[1] = m_servo.enabled;
    value[2] = m_servo.locked;
    value[3] = m_servo.holdover;
    value[4] = (s >= last_cmd_setup + 2 && s <= last_cmd_setup + 9);
    value[5] = (s >= last_nominal_setup + 2 && s <= last_nominal_setup + 49);
    value[6] = (s >= last_sample_setup + 2 && s <= last_sample_setup + 41) && sample_live;
    value[15:8] = m_clock.steps;
    mask = 32'h0000_FF7F;
    if (s >= last_sample_setup + 2 && s <= last_sample_setup + 41 && !sample_live) mask[6] = 0;
    return value;
  endfunction

  // Value and defined mask of a read in setup cycle s
  function automatic logic [31:0] read_value(logic [11:0] addr, longint s, output logic [31:0] mask);
    int source;
    mask = '1;
    case ({addr[11:2], 2'b00})
      PR_ID: return 32'h5054_0100;
      PR_CTRL: return m_ctrl;
      PR_STATUS: return status_value(s, mask);
      PR_APB_ERR: return {28'd0, m_apb_err};
      PR_IRQ_STATUS: begin
        mask = ~32'(irq_unsure(s));
        return {24'd0, m_irq};
      end
      PR_IRQ_ENABLE: return m_irq_enable;
      PR_PARAMS: return {12'd0, 4'(SYNC_SLOTS), 12'(FIFO_DEPTH), 4'(PORTS)};
      PR_TIME_SEC_LO: return m_stage_sec_lo;
      PR_TIME_SEC_HI: return {16'd0, m_stage_sec_hi};
      PR_TIME_NS: return {2'd0, m_stage_ns};
      PR_CLOCK_CMD: return {30'd0, m_clock_cmd};
      PR_NOMINAL_FRAC: return m_nominal_frac;
      PR_NOMINAL_NS: return {28'd0, m_nominal_ns};
      PR_ADJUST: return m_adjust;
      PR_ADJUST_IN_FORCE: return 32'(m_clock.adjust_force);
      PR_CLAMP: return 32'(m_clock.limit_in(s));
      PR_NOW_NS: begin
        m_now_sec = m_clock.now.sec;
        return {2'd0, m_clock.now.ns};
      end
      PR_NOW_SEC_LO: return m_now_sec[31:0];
      PR_NOW_SEC_HI: return {16'd0, m_now_sec[47:32]};
      PR_PPS_WIDTH: return {8'd0, m_pps_width};
      PR_KP: return {10'd0, m_kp};
      PR_KI: return {10'd0, m_ki};
      PR_STEP_THRESHOLD: return {8'd0, m_step_threshold};
      PR_LOCK_THRESHOLD: return {16'd0, m_lock_threshold};
      PR_LOCK_COUNT: return {24'd0, m_lock_count};
      PR_HOLDOVER_TIMEOUT: return {8'd0, m_holdover_timeout};
      PR_HOLDOVER_LIMIT: return {8'd0, m_holdover_limit};
      PR_SLAVE: return m_slave;
      PR_SAMPLE_SEC_LO: return m_sample_words[0];
      PR_SAMPLE_SEC_HI: return m_sample_words[1];
      PR_SAMPLE_NS: return m_sample_words[2];
      PR_SAMPLE_CORR_NS: return m_sample_words[3];
      PR_SAMPLE_CORR_FRAC: return m_sample_words[4];
      PR_SAMPLE_DELAY_NS: return m_sample_words[5];
      PR_SAMPLE_DELAY_FRAC: return m_sample_words[6];
      PR_SAMPLE_SEQ: return m_sample_words[7];
      PR_OVERFLOW_COUNT: begin
        mask = '0;
        return '0;
      end
      PR_SERVO_DROPS: return {16'(m_servo.stale_count), 16'(m_servo.miss_count)};
      PR_LAST_OFFSET: return 32'(m_servo.last_offset);
      PR_REC0, PR_REC1, PR_REC2, PR_REC3: begin
        mask = '0;
        return '0;
      end
      default: begin
        if (source_register({addr[11:2], 2'b00}, PR_COMP, source)) return {16'd0, m_comp[source]};
        if (source_register({addr[11:2], 2'b00}, PR_MISS, source))
          return {16'(m_src[source].capture_miss), 16'(m_src[source].report_miss)};
      end
    endcase
    mask = '0;
    return '0;
  endfunction

  // List the bits that a field covers, the others read as zero
  function automatic logic [31:0] defined_bits(logic [11:0] addr);
    case ({addr[11:2], 2'b00})
      PR_STATUS: return 32'h00FF_FF7F;
      PR_IRQ_STATUS: return 32'h0000_00FF;
      PR_REC2: return 32'h0001_FFFF;
      PR_REC3: return 32'h3FFF_FFFF;
      default: return '1;
    endcase
  endfunction

  // Register an accepted write, with its effect from cycle s + 1
  function automatic void accept_write(logic [11:0] addr, logic [31:0] data, longint s);
    case ({addr[11:2], 2'b00})
      PR_CTRL: m_ctrl = {31'd0, data[0]};
      PR_IRQ_ENABLE: m_irq_enable = {24'd0, data[7:0]};
      PR_IRQ_STATUS: last_irq_write = s;
      PR_TIME_SEC_LO: m_stage_sec_lo = data;
      PR_TIME_SEC_HI: m_stage_sec_hi = data[15:0];
      PR_TIME_NS: m_stage_ns = data[29:0];
      PR_CLOCK_CMD: begin
        m_clock_cmd = data[1:0];
        last_cmd_setup = s;
      end
      PR_NOMINAL_FRAC: m_nominal_frac = data;
      PR_NOMINAL_NS: begin
        m_nominal_ns = data[3:0];
        last_nominal_setup = s;
      end
      PR_ADJUST: m_adjust = data;
      PR_PPS_WIDTH: m_pps_width = data[23:0];
      PR_KP: m_kp = data[21:0];
      PR_KI: m_ki = data[21:0];
      PR_STEP_THRESHOLD: m_step_threshold = data[23:0];
      PR_LOCK_THRESHOLD: m_lock_threshold = data[15:0];
      PR_LOCK_COUNT: m_lock_count = data[7:0];
      PR_HOLDOVER_TIMEOUT: m_holdover_timeout = data[23:0];
      PR_HOLDOVER_LIMIT: m_holdover_limit = data[23:0];
      PR_SLAVE: m_slave = {16'd0, data[15:8], 5'd0, data[2:0]};
      PR_SAMPLE_SEC_LO: m_sample_words[0] = data;
      PR_SAMPLE_SEC_HI: m_sample_words[1] = {16'd0, data[15:0]};
      PR_SAMPLE_NS: m_sample_words[2] = {2'd0, data[29:0]};
      PR_SAMPLE_CORR_NS: m_sample_words[3] = data;
      PR_SAMPLE_CORR_FRAC: m_sample_words[4] = {16'd0, data[15:0]};
      PR_SAMPLE_DELAY_NS: m_sample_words[5] = {2'd0, data[29:0]};
      PR_SAMPLE_DELAY_FRAC: m_sample_words[6] = {16'd0, data[15:0]};
      PR_SAMPLE_SEQ: begin
        m_sample_words[7] = {16'd0, data[15:0]};
        last_sample_setup = s;
        sample_latched.sec = {m_sample_words[1][15:0], m_sample_words[0]};
        sample_latched.ns = m_sample_words[2][29:0];
        sample_latched.corr_ns = longint'(signed'(m_sample_words[3]));
        sample_latched.corr_frac = m_sample_words[4][15:0];
        sample_latched.delay_ns = m_sample_words[5][29:0];
        sample_latched.delay_frac = m_sample_words[6][15:0];
        sample_latched.seq_id = data[15:0];
        sample_start = s + 1;
      end
      default: ;
    endcase
    effects.push_back('{addr: {addr[11:2], 2'b00}, data: data});
  endfunction

  // Apply the writes of the previous cycle to the models, in cycle k
  function automatic void apply_effects(longint k);
    int source;
    while (effects.size() != 0) begin
      write_effect_t e;
      e = effects.pop_front();
      case (e.addr)
        PR_CTRL: begin
          ctrl_pending = 1;
          ctrl_value = e.data[0];
        end
        PR_CLOCK_CMD:
        m_clock.software_command(k, e.data[1:0], {m_stage_sec_hi, m_stage_sec_lo}, m_stage_ns);
        PR_NOMINAL_NS: m_clock.set_nominal(k, {e.data[3:0], m_nominal_frac});
        PR_ADJUST: m_clock.adjust(k, longint'(signed'(e.data)));
        PR_PPS_WIDTH: m_clock.set_pps_width(e.data[23:0]);
        PR_KP: begin
          m_servo.kp_mant = e.data[15:0];
          m_servo.kp_shift = e.data[21:16];
        end
        PR_KI: begin
          m_servo.ki_mant = e.data[15:0];
          m_servo.ki_shift = e.data[21:16];
        end
        PR_STEP_THRESHOLD: m_servo.step_threshold = longint'(e.data[23:0]);
        PR_LOCK_THRESHOLD: m_servo.lock_threshold = longint'(e.data[15:0]);
        PR_LOCK_COUNT: m_servo.lock_count = e.data[7:0];
        PR_HOLDOVER_TIMEOUT: m_servo.holdover_timeout = longint'(e.data[23:0]);
        PR_HOLDOVER_LIMIT: m_servo.holdover_limit = longint'(e.data[23:0]);
        PR_SLAVE: begin
          m_servo.slave_port = e.data[2:0];
          m_servo.slave_domain = e.data[15:8];
          m_servo.table_clear(k);
        end
        default:
        if (source_register(e.addr, PR_COMP, source)) m_comp[source] = e.data[15:0];
      endcase
    end
  endfunction

  // Servo of cycle k: turning on, sample start and result, turning off, holdover timer. A
  // result in the cycle after the CTRL write that clears SERVO_EN is still applied.
  function automatic void servo_cycle(longint k, output logic [7:0] events);
    bit turn_off;
    bit result_next;
    events = '0;
    turn_off = 0;
    if (ctrl_pending) begin
      ctrl_pending = 0;
      if (ctrl_value && !m_servo.enabled) m_servo.enable(k, 1, m_clock.adjust_force);
      else if (!ctrl_value && m_servo.enabled) turn_off = 1;
    end
    if (sample_start == k && m_servo.enabled && !turn_off) begin
      sample_result = m_servo.compute(sample_latched, k, m_clock.steps, m_clock.valid,
                                      m_clock.limit_in(k));
      sample_live = 1;
    end
    if (sample_start <= k) sample_start = -1;
    if (sample_live && sample_result.at == k) begin
      sample_live = 0;
      m_servo.apply(sample_result);
      servo_log.push_back(sample_result);
      if (servo_trace)
        note($sformatf("servo result %s, offset %0d ns, %s", sample_result.kind.name(),
                       sample_result.offset_floor, (sample_result.kind == ref_servo::RESULT_STEP) ?
                       $sformatf("step %s%s", sample_result.negative ? "-" : "+",
                                 time_text(sample_result.step_sec, sample_result.step_ns)) :
                       $sformatf("adjustment %0d", sample_result.adjustment)));
      case (sample_result.kind)
        ref_servo::RESULT_STEP:
        m_clock.servo_step(k, sample_result.negative, sample_result.step_sec,
                           sample_result.step_ns);
        ref_servo::RESULT_ADJUST: m_clock.adjust(k, sample_result.adjustment);
        default: ;
      endcase
    end
    if (turn_off) begin
      m_servo.enable(k, 0, 0);
      sample_live = 0;
    end
    result_next = sample_live && sample_result.at == k + 1 &&
        (sample_result.kind == ref_servo::RESULT_STEP ||
         sample_result.kind == ref_servo::RESULT_ADJUST);
    if (m_servo.tick(k, result_next)) m_clock.invalidate(k + 1);

    // Gather the interrupt events of this cycle
    while (m_servo.step_events.size() != 0 && m_servo.step_events[0] <= k) begin
      void'(m_servo.step_events.pop_front());
      events[IRQ_STEP] = 1;
    end
    while (m_servo.gained_events.size() != 0 && m_servo.gained_events[0] <= k) begin
      void'(m_servo.gained_events.pop_front());
      events[IRQ_LOCK_GAINED] = 1;
    end
    while (m_servo.lost_events.size() != 0 && m_servo.lost_events[0] <= k) begin
      void'(m_servo.lost_events.pop_front());
      events[IRQ_LOCK_LOST] = 1;
    end
    while (m_servo.holdover_events.size() != 0 && m_servo.holdover_events[0] <= k) begin
      void'(m_servo.holdover_events.pop_front());
      events[IRQ_HOLDOVER] = 1;
    end
    while (m_servo.invalid_events.size() != 0 && m_servo.invalid_events[0] <= k) begin
      void'(m_servo.invalid_events.pop_front());
      events[IRQ_INVALID] = 1;
    end
    while (m_servo.drop_events.size() != 0 && m_servo.drop_events[0] <= k) begin
      void'(m_servo.drop_events.pop_front());
      events[IRQ_DROP] = 1;
    end
  endfunction

  // Local time at t_ps, from the model time of the cycle that holds it
  function automatic bit local_time_at(longint t_ps, output logic [47:0] sec,
                                       output logic [29:0] ns, output real extra_ns);
    longint k;
    ref_time_t t;
    k = core_edge_after(t_ps) - 1;
    if (!m_clock.has_history(k)) return 0;
    t = m_clock.time_of(k);
    sec = t.sec;
    ns = t.ns;
    extra_ns = real'(t.frac) / 4294967296.0 +
        real'(t_ps - core_edge_ps(k)) / real'(CORE_PERIOD_PS) * 1.875;
    return 1;
  endfunction

  // Take the SFDs and reset flags that the MAC models logged
  function automatic void collect_mac_events(int s);
    while (sfd_log[s].size() != 0) begin
      sfd_t entry;
      sfd_seen_t seen;
      capture_plan_t plan;
      entry = sfd_log[s].pop_front();
      seen.at_ps = entry.at_ps;
      seen.number = entry.number;
      seen.frame = entry.frame;
      seen.capture_cycle = sync_catch_edge(entry.at_ps) + SYNC_STAGES + 1;
      seen.local_known = 0;
      seen.local_steps = '0;
      sfd_seen[s].push_back(seen);
      plan.cycle = seen.capture_cycle;
      plan.number = entry.number;
      plan.sfd_index = sfd_seen[s].size() - 1;
      captures_due[s].push_back(plan);
    end
    while (flags_seen[s] < flag_log[s].size() && flag_log[s][flags_seen[s]].fall_ps >= 0) begin
      flag_t flag;
      window_t window;
      longint first;
      longint last;
      flag = flag_log[s][flags_seen[s]];
      flags_seen[s]++;
      first = sync_catch_edge(flag.rise_ps) + SYNC_STAGES;
      last = sync_catch_edge(flag.fall_ps) + SYNC_STAGES + QUIET_CYCLES - 1;
      window.first = first;
      window.last = last;
      quiet_windows[s].push_back(window);
      blackouts[s].push_back('{first: first - 4, last: first + 4});
      blackouts[s].push_back('{first: last - 4, last: last + 4});
      note($sformatf("source %0d: MAC reset, quiet window %0d to %0d", s, first, last));
    end
  endfunction

  // Unclosed reset flag of a source, whose window starts before its end is known
  function automatic bit flag_open(int s, output longint first);
    if (flags_seen[s] < flag_log[s].size() && flag_log[s][flags_seen[s]].fall_ps < 0) begin
      first = sync_catch_edge(flag_log[s][flags_seen[s]].rise_ps) + SYNC_STAGES;
      return 1;
    end
    return 0;
  endfunction

  function automatic bit near_blackout(int s, longint k);
    for (int i = 0; i < blackouts[s].size(); i++)
      if (k >= blackouts[s][i].first && k <= blackouts[s][i].last) return 1;
    return 0;
  endfunction

  // Run the time-stamp unit model of one source for cycle k
  function automatic void source_cycle(int s, longint k, bit report_valid, ptp_report_t report);
    bit quiet;
    bit quiet_first;
    bit quiet_last;
    bit capture_valid;
    ref_source::capture_t capture;
    ref_source::report_t model_report;
    longint open_first;
    int made_before;
    bit full;

    // Quiet window after the core reset or a MAC reset
    quiet = (k >= reset_end_cycle && k < reset_end_cycle + QUIET_CYCLES);
    quiet_first = (k == reset_end_cycle);
    quiet_last = (k == reset_end_cycle + QUIET_CYCLES - 1);
    for (int i = 0; i < quiet_windows[s].size(); i++) begin
      if (k >= quiet_windows[s][i].first && k <= quiet_windows[s][i].last) begin
        quiet = 1;
        if (k == quiet_windows[s][i].first) quiet_first = 1;
        if (k == quiet_windows[s][i].last) quiet_last = 1;
      end
    end
    if (flag_open(s, open_first) && k >= open_first) begin
      quiet = 1;
      if (k == open_first) quiet_first = 1;
    end
    if (quiet_first && k != reset_end_cycle) sync_value[s] = '0;

    // Capture due in this cycle
    capture_valid = 0;
    while (captures_due[s].size() != 0 && captures_due[s][0].cycle <= k) begin
      capture_plan_t plan;
      plan = captures_due[s].pop_front();
      if (plan.cycle < k) continue;
      sync_value[s] = plan.number;
      capture_valid = 1;
      capture.number = plan.number;
      capture.sec = m_clock.now.sec;
      capture.ns = m_clock.now.ns;
      capture.steps = m_clock.steps;
      capture.comp = m_comp[s];
      capture.cycle = k;
      begin
        sfd_seen_t seen;
        seen = sfd_seen[s][plan.sfd_index];
        seen.local_known = local_time_at(seen.at_ps, seen.local_sec, seen.local_ns,
                                         seen.local_extra_ns);
        seen.local_steps = m_clock.steps_of(core_edge_after(seen.at_ps) - 1);
        sfd_seen[s][plan.sfd_index] = seen;
      end
    end

    model_report.event_number = report.event_num;
    model_report.is_event = report.is_event;
    model_report.msg_type = report.msg_type;
    model_report.domain = report.domain;
    model_report.seq_id = report.seq_id;
    model_report.cycle = k;
    if (capture_valid && report_valid) same_cycle_reports[s]++;

    // Count a report taken with a capture that finds the list full, before the model runs
    full = capture_valid && !quiet && !m_src[s].waiting && m_src[s].captures.size() >= CAPTURE_SLOTS;
    if (full && report_valid) full_list_reports[s]++;
    if (report_log_on && report_valid && report.is_event)
      reports_taken[$sformatf("%0d:%0d", s, report.seq_id)] = '{cycle: k, on_full_list: full};
    if (!quiet && !capture_valid && !report_valid && !m_src[s].waiting) return;
    made_before = m_src[s].made.size();
    m_src[s].step(k, quiet, quiet_first, quiet_last, sync_value[s], capture_valid, capture,
                  report_valid, model_report);
    while (m_src[s].made.size() != 0) begin
      ref_record_t record;
      record = m_src[s].made.pop_front();
      last_record_cycle = k;
      m_irq[IRQ_RECORD] = 1;
      m_servo.table_write(record);
    end
  endfunction

  // Monitor of every cycle
  logic [7:0] irq_prev;
  logic [7:0] enable_prev;

  always @(posedge clk) begin
    longint k;
    bit reset_now;
    logic [7:0] servo_events;
    logic [7:0] clear_bits;
    logic [31:0] unused_mask;
    k = cycle;
    reset_now = !rst_prev;
    rst_prev = rst_n;

    if (reset_now) begin
      // Hold every model in its reset state
      if (!in_reset) note("core reset");
      in_reset = 1;
      m_clock.reset(k);
      for (int s = 0; s < SOURCES; s++) begin
        m_src[s].reset();
        collect_mac_events(s);
        while (captures_due[s].size() != 0 && captures_due[s][0].cycle <= k) begin
          sync_value[s] = captures_due[s][0].number;
          void'(captures_due[s].pop_front());
        end
      end
      m_servo.reset();
      registers_reset();
      reset_end_cycle = k + 1;
      // Cycle 0 has no edge before it, so its outputs are not yet reset
      if (reset_faults < 4 && k > 0) begin
        if (ptp_valid !== 1'b0 || pps !== 1'b0 || ptp_sec !== '0 || ptp_ns !== '0) begin
          fail($sformatf("in reset: time %0d.%09d valid %b pps %b, expected zero", ptp_sec,
                         ptp_ns, ptp_valid, pps));
          reset_faults++;
        end
        if ((rx_report_ready | tx_report_ready) !== '0) begin
          fail("report ready high in reset");
          reset_faults++;
        end
        if (pready !== 1'b0) begin
          fail("o_pready high in reset");
          reset_faults++;
        end
      end
      irq_prev = '0;
      enable_prev = '0;
    end else begin
      if (in_reset) note($sformatf("core reset ends, first cycle %0d", k));
      in_reset = 0;

      // Writes of the previous cycle, then the clock to this cycle
      apply_effects(k);
      while (m_clock.cycle < k) m_clock.advance();
      cycles_checked++;
      if (check_time && (ptp_sec !== m_clock.now.sec || ptp_ns !== {2'b00, m_clock.now.ns} ||
                         ptp_valid !== m_clock.valid || pps !== m_clock.pps)) begin
        time_mismatches++;
        if (time_mismatches <= 4)
          fail($sformatf("time %0d.%09d valid %b pps %b, model %s valid %b pps %b", ptp_sec, ptp_ns,
                         ptp_valid, pps, time_text(m_clock.now.sec, m_clock.now.ns),
                         m_clock.valid, m_clock.pps));
      end
      if (pps && !pps_prev) pps_seen++;
      pps_prev = pps;
      if (m_clock.shown_event) steps_seen++;

      // Interrupt output follows the status of the previous cycle
      if (((enable_prev & 8'h03) == 0) && irq !== |(irq_prev & enable_prev))
        fail($sformatf("o_irq %b, expected %b from status 0x%02h and enable 0x%02h", irq,
                       |(irq_prev & enable_prev), irq_prev, enable_prev));

      // APB setup: predict from the state of this cycle
      if (psel && !penable) begin
        apb_now.write = pwrite;
        apb_now.addr = paddr[11:0];
        apb_now.data = pwdata;
        apb_now.strobe = pstrb;
        apb_now.setup = k;
        apb_now.expected_err = expected_refusal(pwrite, paddr[11:0], pwdata, pstrb, k);
        apb_now.expected_mask = '0;
        apb_now.expected_data = '0;
        apb_now.defined = '0;
        if (!pwrite && apb_now.expected_err == RERR_NONE) begin
          apb_now.expected_data = read_value(paddr[11:0], k, apb_now.expected_mask);
          apb_now.defined = defined_bits(paddr[11:0]);
        end
        apb_live = 1;
      end

      servo_cycle(k, servo_events);

      // Interrupt status of the next cycle
      clear_bits = '0;
      if (psel && !penable && apb_now.expected_err == RERR_NONE) begin
        if (pwrite) begin
          if ({paddr[11:2], 2'b00} == PR_IRQ_STATUS) begin
            clear_bits = pwdata[7:0];
            if (clear_bits[IRQ_RECORD])
              record_irq_unknown = (k <= last_record_cycle + RECORD_BUDGET + 4) || overflow_possible;
          end
          accept_write(paddr[11:0], pwdata, k);
        end
      end
      if (psel && !penable && apb_now.expected_err != RERR_NONE) m_apb_err = apb_now.expected_err;
      irq_prev = m_irq;
      enable_prev = m_irq_enable[7:0];
      m_irq = (m_irq & ~clear_bits) | servo_events;

      // Sources
      for (int s = 0; s < SOURCES; s++) begin
        bit valid;
        bit ready;
        ptp_report_t report;
        collect_mac_events(s);
        ready = (s % 2) ? tx_report_ready[s/2] : rx_report_ready[s/2];
        valid = (s % 2) ? tx_report_valid[s/2] : rx_report_valid[s/2];
        report = (s % 2) ? tx_report[s/2] : rx_report[s/2];
        if (check_ready && ready !== m_src[s].ready && !near_blackout(s, k)) begin
          ready_mismatches++;
          if (ready_mismatches <= 4)
            fail($sformatf("source %0d report ready %b, model %b", s, ready, m_src[s].ready));
        end
        source_cycle(s, k, valid && ready, report);
      end
    end

    // APB answer
    if (psel && penable && pready && apb_live) begin
      apb_live = 0;
      if (pslverr !== (apb_now.expected_err != RERR_NONE))
        fail($sformatf("%s 0x%03h: PSLVERR %b, expected refusal %0d", apb_now.write ? "write" :
                       "read", apb_now.addr, pslverr, apb_now.expected_err));
      else if (apb_now.write && prdata !== '0)
        fail($sformatf("%s write of 0x%03h answers 0x%08h on PRDATA, expected zero",
                       (apb_now.expected_err != RERR_NONE) ? "refused" : "accepted", apb_now.addr,
                       prdata));
      else if (!apb_now.write && apb_now.expected_err != RERR_NONE && prdata !== '0)
        fail($sformatf("refused read of 0x%03h returns 0x%08h", apb_now.addr, prdata));
      else if (!apb_now.write && (prdata & ~apb_now.defined) !== '0)
        fail($sformatf("read 0x%03h in cycle %0d: undefined bits 0x%08h not zero", apb_now.addr,
                       apb_now.setup, prdata & ~apb_now.defined));
      else if (!apb_now.write &&
               (prdata & apb_now.expected_mask) !== (apb_now.expected_data & apb_now.expected_mask))
        fail($sformatf("read 0x%03h in cycle %0d: 0x%08h, model 0x%08h under mask 0x%08h",
                       apb_now.addr, apb_now.setup, prdata, apb_now.expected_data,
                       apb_now.expected_mask));
    end
  end
