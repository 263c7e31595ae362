// gPTP core reference model

// The model computes in 64- and 128-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package sag_ptp_ref_pkg;

  // Constants of the specification
  localparam longint NS_PER_SEC = 64'd1_000_000_000;
  localparam int CLOCK_LAG = 8;
  localparam int NOMINAL_LAG = 48;
  localparam int SERVO_LAG = 40;
  localparam int REPORT_WAIT = 264;
  localparam int CAPTURE_SLOTS = 4;
  localparam longint CLAMP_FACTOR = 64'd2_147_484;
  localparam logic [35:0] NOMINAL_RESET = 36'h1_E000_0000;
  localparam int unsigned MISS_MAX = 65_535;

  // Register offsets
  localparam logic [11:0] PR_ID = 12'h000;
  localparam logic [11:0] PR_CTRL = 12'h004;
  localparam logic [11:0] PR_STATUS = 12'h008;
  localparam logic [11:0] PR_APB_ERR = 12'h00C;
  localparam logic [11:0] PR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] PR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] PR_PARAMS = 12'h018;
  localparam logic [11:0] PR_TIME_SEC_LO = 12'h020;
  localparam logic [11:0] PR_TIME_SEC_HI = 12'h024;
  localparam logic [11:0] PR_TIME_NS = 12'h028;
  localparam logic [11:0] PR_CLOCK_CMD = 12'h02C;
  localparam logic [11:0] PR_NOMINAL_FRAC = 12'h030;
  localparam logic [11:0] PR_NOMINAL_NS = 12'h034;
  localparam logic [11:0] PR_ADJUST = 12'h038;
  localparam logic [11:0] PR_ADJUST_IN_FORCE = 12'h03C;
  localparam logic [11:0] PR_CLAMP = 12'h040;
  localparam logic [11:0] PR_NOW_NS = 12'h044;
  localparam logic [11:0] PR_NOW_SEC_LO = 12'h048;
  localparam logic [11:0] PR_NOW_SEC_HI = 12'h04C;
  localparam logic [11:0] PR_PPS_WIDTH = 12'h050;
  localparam logic [11:0] PR_KP = 12'h060;
  localparam logic [11:0] PR_KI = 12'h064;
  localparam logic [11:0] PR_STEP_THRESHOLD = 12'h068;
  localparam logic [11:0] PR_LOCK_THRESHOLD = 12'h06C;
  localparam logic [11:0] PR_LOCK_COUNT = 12'h070;
  localparam logic [11:0] PR_HOLDOVER_TIMEOUT = 12'h074;
  localparam logic [11:0] PR_HOLDOVER_LIMIT = 12'h078;
  localparam logic [11:0] PR_SLAVE = 12'h07C;
  localparam logic [11:0] PR_SAMPLE_SEC_LO = 12'h080;
  localparam logic [11:0] PR_SAMPLE_SEC_HI = 12'h084;
  localparam logic [11:0] PR_SAMPLE_NS = 12'h088;
  localparam logic [11:0] PR_SAMPLE_CORR_NS = 12'h08C;
  localparam logic [11:0] PR_SAMPLE_CORR_FRAC = 12'h090;
  localparam logic [11:0] PR_SAMPLE_DELAY_NS = 12'h094;
  localparam logic [11:0] PR_SAMPLE_DELAY_FRAC = 12'h098;
  localparam logic [11:0] PR_SAMPLE_SEQ = 12'h09C;
  localparam logic [11:0] PR_OVERFLOW_COUNT = 12'h0A0;
  localparam logic [11:0] PR_SERVO_DROPS = 12'h0A4;
  localparam logic [11:0] PR_LAST_OFFSET = 12'h0A8;
  localparam logic [11:0] PR_REC0 = 12'h0C0;
  localparam logic [11:0] PR_REC1 = 12'h0C4;
  localparam logic [11:0] PR_REC2 = 12'h0C8;
  localparam logic [11:0] PR_REC3 = 12'h0CC;
  localparam logic [11:0] PR_COMP = 12'h100;
  localparam logic [11:0] PR_MISS = 12'h180;

  // Refusal codes
  typedef enum logic [3:0] {
    RERR_NONE      = 4'd0,
    RERR_BUSY      = 4'd1,
    RERR_OPCODE    = 4'd2,
    RERR_RANGE     = 4'd3,
    RERR_STRB      = 4'd4,
    RERR_ADDR      = 4'd5,
    RERR_SERVO_ON  = 4'd6,
    RERR_SERVO_OFF = 4'd7
  } ref_err_e;

  // Interrupt bits
  localparam int IRQ_RECORD = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_STEP = 2;
  localparam int IRQ_LOCK_GAINED = 3;
  localparam int IRQ_LOCK_LOST = 4;
  localparam int IRQ_HOLDOVER = 5;
  localparam int IRQ_INVALID = 6;
  localparam int IRQ_DROP = 7;

  // Clock command opcodes
  localparam logic [1:0] CMD_SET = 2'd1;
  localparam logic [1:0] CMD_FORWARD = 2'd2;
  localparam logic [1:0] CMD_BACKWARD = 2'd3;

  typedef struct {
    logic [47:0] sec;
    logic [29:0] ns;
    logic [31:0] frac;
  } ref_time_t;

  typedef struct {
    int unsigned port;
    bit          tx;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq_id;
    logic [47:0] sec;
    logic [29:0] ns;
    logic [7:0]  steps;
    logic [15:0] comp;
    longint      capture_cycle;
    longint      ready_cycle;
  } ref_record_t;

  // Time arithmetic

  function automatic logic [127:0] time_total_ns(logic [47:0] sec, logic [29:0] ns);
    return 128'(sec) * 128'(NS_PER_SEC) + 128'(ns);
  endfunction

  // Add the increment in 2^-32 ns, with the carries into ns and seconds
  function automatic ref_time_t time_add_inc(ref_time_t t, logic [35:0] inc);
    logic [63:0] sum;
    ref_time_t r;
    sum = {2'b0, t.ns, t.frac} + 64'(inc);
    r.frac = sum[31:0];
    r.sec = t.sec;
    if (sum[63:32] >= 32'(NS_PER_SEC)) begin
      r.ns = 30'(sum[63:32] - 32'(NS_PER_SEC));
      r.sec = t.sec + 48'd1;
    end else begin
      r.ns = 30'(sum[63:32]);
    end
    return r;
  endfunction

  // Add or subtract whole seconds and nanoseconds, seconds taken modulo 2^48
  function automatic ref_time_t time_add_ns(ref_time_t t, bit negative, logic [47:0] sec,
                                            logic [29:0] ns);
    logic [127:0] total;
    logic [127:0] delta;
    logic [127:0] span;
    ref_time_t r;
    span = 128'(1) << 48;
    span = span * 128'(NS_PER_SEC);
    total = time_total_ns(t.sec, t.ns);
    delta = time_total_ns(sec, ns) % span;
    if (negative) total = (total + span - delta) % span;
    else total = (total + delta) % span;
    r.sec = 48'(total / 128'(NS_PER_SEC));
    r.ns = 30'(total % 128'(NS_PER_SEC));
    r.frac = t.frac;
    return r;
  endfunction

  // Limit of a nominal increment, 500 ppm rounded down
  function automatic longint limit_of(logic [35:0] nominal);
    logic [127:0] product;
    product = 128'(nominal) * 128'(CLAMP_FACTOR);
    return longint'(product >> 32);
  endfunction

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Compensated capture time
  function automatic void compensate(logic [47:0] sec, logic [29:0] ns, logic [15:0] comp,
                                     output logic [47:0] out_sec, output logic [29:0] out_ns);
    longint value;
    value = longint'(ns) - longint'(comp);
    out_sec = sec;
    if (value < 0) begin
      value += NS_PER_SEC;
      out_sec = sec - 48'd1;
    end
    out_ns = 30'(value);
  endfunction

  function automatic string time_text(logic [47:0] sec, logic [29:0] ns);
    return $sformatf("%0d.%09d", sec, ns);
  endfunction

  // Clock
  class ref_clock;
    typedef struct {
      longint      at;
      logic [35:0] nominal;
      longint      limit;
    } nominal_change_t;

    typedef struct {
      longint at;
      longint value;
    } adjust_change_t;

    typedef struct {
      longint      at;
      bit          set;
      bit          negative;
      logic [47:0] sec;
      logic [29:0] ns;
      bit          servo;
    } event_t;

    localparam int HISTORY = 65536;

    ref_time_t       now;
    longint          cycle;
    bit              valid;
    logic [7:0]      steps;
    logic [35:0]     nominal;
    longint          limit;
    longint          adjust_counting;
    longint          adjust_register;
    longint          adjust_force;
    nominal_change_t nominal_changes[$];
    adjust_change_t  adjust_changes[$];
    adjust_change_t  register_changes[$];
    event_t          events[$];
    longint          invalidate_at;
    int unsigned     pps_width;
    int unsigned     pps_left;
    bit              pps;
    bit              shown_event;

    // History of the last cycles
    ref_time_t       time_history[HISTORY];
    bit              valid_history[HISTORY];
    logic [7:0]      steps_history[HISTORY];
    longint          force_history[HISTORY];
    longint          limit_history[HISTORY];

    function new();
      reset(0);
    endfunction

    // Core reset, with cycle the first cycle that shows time zero
    function void reset(longint first_cycle);
      now = '{sec: '0, ns: '0, frac: '0};
      cycle = first_cycle;
      valid = 0;
      steps = '0;
      nominal = NOMINAL_RESET;
      limit = limit_of(NOMINAL_RESET);
      adjust_counting = 0;
      adjust_register = 0;
      adjust_force = 0;
      nominal_changes.delete();
      adjust_changes.delete();
      register_changes.delete();
      events.delete();
      invalidate_at = -1;
      pps_width = 53_333;
      pps_left = 0;
      pps = 0;
      shown_event = 0;
      record_history();
    endfunction

    function void record_history();
      int slot;
      slot = int'(cycle % HISTORY);
      time_history[slot] = now;
      valid_history[slot] = valid;
      steps_history[slot] = steps;
      force_history[slot] = adjust_force;
      limit_history[slot] = limit;
    endfunction

    function bit has_history(longint n);
      return n <= cycle && n > cycle - HISTORY;
    endfunction

    function ref_time_t time_of(longint n);
      return time_history[int'(n % HISTORY)];
    endfunction

    function bit valid_of(longint n);
      return valid_history[int'(n % HISTORY)];
    endfunction

    function logic [7:0] steps_of(longint n);
      return steps_history[int'(n % HISTORY)];
    endfunction

    function longint force_of(longint n);
      return force_history[int'(n % HISTORY)];
    endfunction

    function longint limit_of_cycle(longint n);
      return limit_history[int'(n % HISTORY)];
    endfunction

    // Inputs, each given with the cycle X in which it reaches the clock

    function void software_command(longint x, logic [1:0] op, logic [47:0] sec, logic [29:0] ns);
      event_t e;
      e.at = x + CLOCK_LAG;
      e.set = (op == CMD_SET);
      e.negative = (op == CMD_BACKWARD);
      e.sec = sec;
      e.ns = ns;
      e.servo = 0;
      insert_event(e);
    endfunction

    // A servo step yields the cycle to a software command that reaches the clock with it
    function void servo_step(longint x, bit negative, logic [47:0] sec, logic [29:0] ns);
      event_t e;
      e.at = x + CLOCK_LAG;
      foreach (events[i]) if (events[i].at == e.at && !events[i].servo) e.at++;
      e.set = 0;
      e.negative = negative;
      e.sec = sec;
      e.ns = ns;
      e.servo = 1;
      insert_event(e);
    endfunction

    function void insert_event(event_t e);
      int i;
      i = 0;
      while (i < events.size() && events[i].at <= e.at) i++;
      events.insert(i, e);
    endfunction

    function void adjust(longint x, longint value);
      adjust_changes.push_back('{at: x + CLOCK_LAG - 1, value: value});
      register_changes.push_back('{at: x, value: value});
    endfunction

    function void set_nominal(longint x, logic [35:0] value);
      nominal_changes.push_back('{at: x + NOMINAL_LAG - 1, nominal: value,
                                 limit: limit_of(value)});
    endfunction

    function void invalidate(longint x);
      invalidate_at = x + 1;
    endfunction

    function void set_pps_width(int unsigned width);
      pps_width = width;
    endfunction

    // Limit in force in cycle n, with the nominal writes still to count
    function longint limit_in(longint n);
      longint value;
      value = limit;
      foreach (nominal_changes[i]) if (nominal_changes[i].at <= n) value = nominal_changes[i].limit;
      return value;
    endfunction

    // Busy flags of the clock inputs, as cycles still to run
    function bit command_pending();
      foreach (events[i]) if (!events[i].servo) return 1;
      return 0;
    endfunction

    // Advance from T(cycle) to T(cycle + 1)
    function void advance();
      logic [35:0] inc;
      ref_time_t previous;
      bit stepped;
      bit crossed;

      // Take the values that count in this cycle
      while (nominal_changes.size() != 0 && nominal_changes[0].at <= cycle) begin
        nominal = nominal_changes[0].nominal;
        limit = nominal_changes[0].limit;
        void'(nominal_changes.pop_front());
      end
      while (adjust_changes.size() != 0 && adjust_changes[0].at <= cycle) begin
        adjust_counting = adjust_changes[0].value;
        void'(adjust_changes.pop_front());
      end
      while (register_changes.size() != 0 && register_changes[0].at < cycle) begin
        adjust_register = register_changes[0].value;
        void'(register_changes.pop_front());
      end

      // Run the increment
      inc = nominal + 36'(clamp(adjust_counting, limit));
      previous = now;
      now = time_add_inc(now, inc);
      crossed = (now.sec != previous.sec);

      // Adjustment in force of the next cycle: the adjustment that reached the clock two
      // cycles before it, clamped by the limit of this cycle's increment
      adjust_force = clamp(adjust_register, limit);
      cycle++;

      // Show a set or step of this cycle
      stepped = 0;
      if (events.size() != 0 && events[0].at == cycle) begin
        event_t e;
        e = events.pop_front();
        if (e.set) begin
          now.sec = e.sec;
          now.ns = e.ns;
        end else begin
          now = time_add_ns(now, e.negative, e.sec, e.ns);
        end
        steps++;
        valid = 1;
        stepped = 1;
      end
      if (!stepped && invalidate_at == cycle) valid = 0;
      if (invalidate_at == cycle) invalidate_at = -1;

      // Pulse per second
      if (pps_left > 0) pps_left--;
      if (pps_left == 0 && crossed && valid && !stepped) pps_left = pps_width;
      pps = (pps_left > 0);
      shown_event = stepped;
      record_history();
    endfunction
  endclass

  // Time-stamp unit of one source
  class ref_source;
    typedef struct {
      logic [3:0]  number;
      logic [47:0] sec;
      logic [29:0] ns;
      logic [7:0]  steps;
      logic [15:0] comp;
      longint      cycle;
    } capture_t;

    typedef struct {
      logic [3:0]  event_number;
      bit          is_event;
      logic [3:0]  msg_type;
      logic [7:0]  domain;
      logic [15:0] seq_id;
      longint      cycle;
    } report_t;

    int unsigned port;
    bit          tx;
    logic [3:0]  copy;
    capture_t    captures[$];
    bit          waiting;
    report_t     waiting_report;
    int unsigned report_miss;
    int unsigned capture_miss;
    ref_record_t expected[$];
    ref_record_t made[$];
    bit          ready;
    int unsigned records_made;
    int unsigned pairs_without_record;

    function new(int unsigned p, bit t);
      port = p;
      tx = t;
      reset();
    endfunction

    function void reset();
      copy = '0;
      captures.delete();
      waiting = 0;
      report_miss = 0;
      capture_miss = 0;
      expected.delete();
      ready = 1;
      records_made = 0;
      pairs_without_record = 0;
    endfunction

    function void count_report_miss();
      if (report_miss < MISS_MAX) report_miss++;
    endfunction

    function void count_capture_miss();
      if (capture_miss < MISS_MAX) capture_miss++;
    endfunction

    // Pair a report with a capture
    function void pair(report_t report, capture_t capture, longint at);
      ref_record_t record;
      if (!report.is_event) begin
        pairs_without_record++;
        return;
      end
      record.port = port;
      record.tx = tx;
      record.msg_type = report.msg_type;
      record.domain = report.domain;
      record.seq_id = report.seq_id;
      compensate(capture.sec, capture.ns, capture.comp, record.sec, record.ns);
      record.comp = capture.comp;
      record.steps = capture.steps;
      record.capture_cycle = capture.cycle;
      record.ready_cycle = (at > capture.cycle) ? at : capture.cycle;
      if (report.cycle > record.ready_cycle) record.ready_cycle = report.cycle;
      expected.push_back(record);
      made.push_back(record);
      records_made++;
    endfunction

    // Drop the waiting captures older than event number e, each counted
    function void drop_older(logic [3:0] e);
      int i;
      i = 0;
      while (i < captures.size()) begin
        logic [3:0] age;
        age = e - captures[i].number;
        if (age >= 4'd1 && age <= 4'd7) begin
          captures.delete(i);
          count_capture_miss();
        end else begin
          i++;
        end
      end
    endfunction

    // Run one cycle: quiet window, capture, report wait, accepted report, in that order
    function void step(longint at, bit quiet, bit quiet_first, bit quiet_last,
                       logic [3:0] reload, bit capture_valid, capture_t capture,
                       bit report_valid, report_t report);
      if (quiet) begin
        if (quiet_first) begin
          captures.delete();
          if (waiting) begin
            waiting = 0;
            count_report_miss();
          end
        end
        if (report_valid) count_report_miss();
        if (quiet_last) copy = reload;
        ready = !waiting;
        return;
      end

      // Capture
      if (capture_valid) begin
        copy = capture.number;
        if (waiting && capture.number == waiting_report.event_number) begin
          pair(waiting_report, capture, at);
          waiting = 0;
        end else if (waiting) begin
          count_capture_miss();
        end else begin
          captures.push_back(capture);
          if (captures.size() > CAPTURE_SLOTS) begin
            void'(captures.pop_front());
            count_capture_miss();
          end
        end
      end

      // Report wait limit
      if (waiting && at >= waiting_report.cycle + REPORT_WAIT) begin
        waiting = 0;
        count_report_miss();
      end

      // Judge an accepted report
      if (report_valid) begin
        logic [3:0] d;
        int found;
        d = report.event_number - copy;
        if (d >= 4'd1 && d <= 4'd7) begin
          drop_older(report.event_number);
          waiting = 1;
          waiting_report = report;
        end else begin
          found = -1;
          foreach (captures[i]) if (captures[i].number == report.event_number && found < 0) found = i;
          if (found >= 0) begin
            capture_t taken;
            taken = captures[found];
            captures.delete(found);
            pair(report, taken, at);
          end else begin
            count_report_miss();
          end
          drop_older(report.event_number);
        end
      end
      ready = !waiting;
    endfunction
  endclass

  // Servo
  class ref_servo;
    typedef struct {
      bit          valid;
      logic [15:0] seq_id;
      logic [47:0] sec;
      logic [29:0] ns;
      logic [7:0]  steps;
    } slot_t;

    typedef struct {
      logic [47:0] sec;
      logic [29:0] ns;
      longint      corr_ns;
      logic [15:0] corr_frac;
      logic [29:0] delay_ns;
      logic [15:0] delay_frac;
      logic [15:0] seq_id;
    } sample_t;

    typedef enum int {
      RESULT_NONE,
      RESULT_MISS,
      RESULT_STALE,
      RESULT_STEP,
      RESULT_ADJUST
    } result_e;

    typedef struct {
      result_e     kind;
      longint      start;
      longint      at;
      logic [127:0] offset_q16;
      longint      offset_floor;
      bit          negative;
      logic [47:0] step_sec;
      logic [29:0] step_ns;
      longint      adjustment;
      longint      integral;
      longint      p_term;
      longint      i_term;
      longint      lock_threshold;
      int unsigned lock_count;
    } result_t;

    int unsigned slots_count;
    slot_t       slots[$];
    int unsigned pointer;
    longint      clear_cycle;
    bit          enabled;
    bit          first_sample;
    longint      integral;
    longint      adjustment;
    bit          locked;
    bit          holdover;
    int unsigned run_count;
    longint      restart_cycle;
    bit          timer_running;
    int unsigned miss_count;
    int unsigned stale_count;
    longint      last_offset;
    bit          busy;
    result_t     pending;
    result_t     results[$];

    // Configuration as the registers hold it
    logic [15:0] kp_mant;
    logic [5:0]  kp_shift;
    logic [15:0] ki_mant;
    logic [5:0]  ki_shift;
    longint      step_threshold;
    longint      lock_threshold;
    int unsigned lock_count;
    longint      holdover_timeout;
    longint      holdover_limit;
    int unsigned slave_port;
    logic [7:0]  slave_domain;

    // Events for the interrupt status, as cycles
    longint      step_events[$];
    longint      gained_events[$];
    longint      lost_events[$];
    longint      holdover_events[$];
    longint      invalid_events[$];
    longint      drop_events[$];

    function new(int unsigned sync_slots);
      slots_count = sync_slots;
      reset();
    endfunction

    function void reset();
      slots.delete();
      for (int i = 0; i < slots_count; i++) slots.push_back('{valid: 0, default: '0});
      pointer = 0;
      clear_cycle = -1000;
      enabled = 0;
      first_sample = 1;
      integral = 0;
      adjustment = 0;
      locked = 0;
      holdover = 0;
      run_count = 0;
      restart_cycle = 0;
      timer_running = 0;
      miss_count = 0;
      stale_count = 0;
      last_offset = 0;
      busy = 0;
      results.delete();
      kp_mant = 16'd32_212;
      kp_shift = 6'd14;
      ki_mant = 16'd12_885;
      ki_shift = 6'd15;
      step_threshold = 10_000;
      lock_threshold = 16;
      lock_count = 8;
      holdover_timeout = 128;
      holdover_limit = 520_834;
      slave_port = 0;
      slave_domain = '0;
      step_events.delete();
      gained_events.delete();
      lost_events.delete();
      holdover_events.delete();
      invalid_events.delete();
      drop_events.delete();
    endfunction

    // Write a record that the store takes in its ready cycle into the Sync table. A record
    // taken in the cycle of a clear goes with the table, whichever call comes first.
    function void table_write(ref_record_t record);
      if (record.port != slave_port || record.tx || record.msg_type != 4'd0 ||
          record.domain != slave_domain || record.ready_cycle == clear_cycle)
        return;
      foreach (slots[i]) begin
        if (slots[i].valid && slots[i].seq_id == record.seq_id) begin
          slots[i] = '{valid: 1, seq_id: record.seq_id, sec: record.sec, ns: record.ns,
                       steps: record.steps};
          return;
        end
      end
      slots[pointer] = '{valid: 1, seq_id: record.seq_id, sec: record.sec, ns: record.ns,
                         steps: record.steps};
      pointer = (pointer + 1) % slots_count;
    endfunction

    // Clear the table in cycle at, the cycle after a SLAVE write
    function void table_clear(longint at);
      foreach (slots[i]) slots[i].valid = 0;
      pointer = 0;
      clear_cycle = at;
    endfunction

    function void lose_lock(longint at);
      if (locked) lost_events.push_back(at);
      locked = 0;
    endfunction

    // Servo on or off from cycle at, with the adjustment in force of that cycle
    function void enable(longint at, bit on, longint force_value);
      if (on && !enabled) begin
        enabled = 1;
        first_sample = 1;
        integral = force_value;
        restart_cycle = at;
        timer_running = 1;
      end else if (!on && enabled) begin
        enabled = 0;
        busy = 0;

        // Pulse lock lost with the fall of o_locked, a cycle after the servo goes off
        lose_lock(at + 1);
        holdover = 0;
        run_count = 0;
        timer_running = 0;
      end
    endfunction

    // Compute a sample that starts in cycle x, with the clock's step count, validity and limit
    function result_t compute(sample_t sample, longint x, logic [7:0] clock_steps,
                              bit time_valid, longint limit);
      result_t r;
      int found;
      logic signed [127:0] x_q16;
      logic signed [127:0] ds;
      logic signed [127:0] offset;
      logic signed [127:0] magnitude;
      logic [47:0] ds_raw;
      r.kind = RESULT_NONE;
      r.start = x;
      r.at = x + SERVO_LAG;
      r.lock_threshold = lock_threshold;
      r.lock_count = lock_count;
      found = -1;
      foreach (slots[i]) if (slots[i].valid && slots[i].seq_id == sample.seq_id && found < 0)
        found = i;
      if (found < 0) begin
        r.kind = RESULT_MISS;
        return r;
      end
      if (slots[found].steps != clock_steps) begin
        r.kind = RESULT_STALE;
        return r;
      end

      // Offset in 2^-16 ns
      x_q16 = (128'(signed'({1'b0, slots[found].ns})) - 128'(signed'({1'b0, sample.ns}))) * 65536;
      x_q16 = x_q16 - (128'(signed'(sample.corr_ns)) * 65536 + 128'(signed'({1'b0, sample.corr_frac})));
      x_q16 = x_q16 - (128'(signed'({1'b0, sample.delay_ns})) * 65536 +
                       128'(signed'({1'b0, sample.delay_frac})));
      ds_raw = slots[found].sec - sample.sec;
      ds = 128'(signed'(ds_raw));
      offset = ds * 128'(NS_PER_SEC) * 65536 + x_q16;
      r.offset_q16 = offset;
      r.offset_floor = 0;
      begin
        logic signed [127:0] fl;
        fl = offset >>> 16;
        if (fl > 128'sd2147483647) r.offset_floor = 2147483647;
        else if (fl < -128'sd2147483648) r.offset_floor = -2147483648;
        else r.offset_floor = longint'(fl);
      end
      magnitude = (offset < 0) ? -offset : offset;

      // Step
      if (magnitude >= 128'(step_threshold) * 65536 || first_sample || !time_valid) begin
        logic signed [127:0] fl;
        logic [127:0] amount;
        fl = offset >>> 16;
        r.kind = RESULT_STEP;
        r.negative = (fl > 0);
        amount = (fl < 0) ? -fl : fl;
        r.step_sec = 48'(amount / 128'(NS_PER_SEC));
        r.step_ns = 30'(amount % 128'(NS_PER_SEC));
        r.adjustment = adjustment;
        r.integral = integral;
        return r;
      end

      // PI loop
      begin
        longint o;
        longint new_integral;
        o = longint'(offset);
        r.p_term = (o * longint'(kp_mant)) >>> kp_shift;
        r.i_term = (o * longint'(ki_mant)) >>> ki_shift;
        new_integral = clamp(integral - r.i_term, limit);
        r.integral = new_integral;
        r.adjustment = clamp(new_integral - r.p_term, limit);
        r.kind = RESULT_ADJUST;
      end
      return r;
    endfunction

    // Apply a result in its result cycle, with the lock settings of its start cycle
    function void apply(result_t r);
      case (r.kind)
        RESULT_MISS: begin
          if (miss_count < MISS_MAX) miss_count++;
          drop_events.push_back(r.at);
        end
        RESULT_STALE: begin
          if (stale_count < MISS_MAX) stale_count++;
          drop_events.push_back(r.at);
        end
        RESULT_STEP: begin
          last_offset = r.offset_floor;
          first_sample = 0;
          step_events.push_back(r.at);
          lose_lock(r.at);
          run_count = 0;
          holdover = 0;
          restart_cycle = r.at;
          timer_running = 1;
        end
        RESULT_ADJUST: begin
          longint magnitude;
          last_offset = r.offset_floor;
          first_sample = 0;
          integral = r.integral;
          adjustment = r.adjustment;
          holdover = 0;
          restart_cycle = r.at;
          timer_running = 1;
          magnitude = (r.offset_q16[127]) ? -longint'(r.offset_q16) : longint'(r.offset_q16);
          if (magnitude < r.lock_threshold * 65536) begin
            if (run_count < 255) run_count++;
          end else begin
            run_count = 0;
            lose_lock(r.at);
          end
          if (!locked && run_count >= r.lock_count && magnitude < r.lock_threshold * 65536) begin
            locked = 1;
            gained_events.push_back(r.at);
          end
        end
        default: ;
      endcase
      results.push_back(r);
    endfunction

    // Holdover timer in cycle at, 1 when the clock must be invalidated in the next cycle. An
    // entry or the limit reached in the cycle before the result cycle of a sample that is not
    // dropped is ignored, which the caller tells with result_next.
    function bit tick(longint at, bit result_next);
      longint value;
      if (!enabled || !timer_running) return 0;
      value = at - restart_cycle;
      if (!holdover && value >= 1024 * holdover_timeout) begin
        if (result_next) return 0;
        holdover = 1;
        holdover_events.push_back(at + 1);
        if (locked) lost_events.push_back(at + 1);
        locked = 0;
        run_count = 0;
        restart_cycle = at + 1;
        return 0;
      end
      if (holdover && value >= 1024 * holdover_limit) begin
        if (result_next) return 0;
        invalid_events.push_back(at + 1);
        timer_running = 0;
        return 1;
      end
      return 0;
    endfunction
  endclass

endpackage
