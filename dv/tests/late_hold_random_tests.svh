// Scheduled express frames after a late hold rise

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam int unsigned LATE_SITES = 4;
  localparam int unsigned LATE_SITE_SLOT[LATE_SITES] = '{9_000, 1_500, 17_000, 24_500};
  localparam int unsigned LATE_SITE_SPREAD = 2_500;
  localparam int unsigned LATE_CASE_OFFSET = 3_000_000;
  localparam int unsigned LATE_CASE_BOUND = 40_000;
  localparam int unsigned LATE_CASE_BYTES = 138;
  localparam longint LATE_JUMP_NS = 5_000;
  localparam longint LATE_SETTLE_NS = 3_000;
  localparam longint LATE_DRAIN_CYCLES = 40_000;

  // Take hold as following the list from 80 output cycles after the landing. A
  // resynchronization ends at most 64 cycles after its cause reaches the input, which is eight
  // cycles ahead of the landing.
  localparam longint LATE_RESYNC_CYCLES = 80;

  typedef enum int unsigned {
    RANDOM_FORWARD_STEP,
    RANDOM_BACKWARD_STEP,
    RANDOM_VALID_RISE,
    RANDOM_BASE_WRITE
  } random_cause_e;

  // Windows of the schedule and of the current round. A window that starts where another one
  // ends holds that one's index in abuts, any other -1.
  typedef struct {
    int unsigned site;
    int unsigned port;
    int unsigned stream;
    int unsigned cls;
    int unsigned bytes;
    int unsigned slot;
    int unsigned slots;
    int          abuts;
  } late_window_t;

  typedef struct {
    int unsigned  window;
    logic [127:0] open_ns;
    logic [127:0] close_ns;
    longint       distance_ns;
    longint       open_cycle;
    bit           full;
  } late_target_t;

  late_window_t late_windows[$];
  late_target_t late_targets[$];
  sag_list_gen  late_gen;
  bit           late_on = 0;
  bit           late_armed = 0;
  longint       late_arm_from;
  longint       late_armed_at;
  longint       late_push_cycle[2] = '{-1, -1};
  int unsigned  late_push_bytes[2];
  longint       late_pushed_at[2];
  logic [31:0]  late_overruns[2];

  // Totals over the rounds
  int unsigned  late_count_windows;
  int unsigned  late_count_full;
  int unsigned  late_count_full_sent;
  int unsigned  late_count_short;
  int unsigned  late_count_short_sent;
  int unsigned  late_count_in_window;
  int unsigned  late_count_past_close;

  function automatic int unsigned late_draw(string what, int unsigned directed, int unsigned lo,
                                            int unsigned hi, bit use_directed);
    int unsigned value = use_directed ? directed : late_gen.pick(lo, hi);
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction

  function automatic int late_draw_signed(string what, int directed, int lo, int hi,
                                          bit use_directed);
    int value = use_directed ? directed : lo + int'(late_gen.pick(0, hi - lo));
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction

  function automatic string late_cause_text(random_cause_e cause);
    case (cause)
      RANDOM_FORWARD_STEP: return "forward step";
      RANDOM_BACKWARD_STEP: return "backward step";
      RANDOM_VALID_RISE: return "rise of i_ptp_valid";
      default: return "BASE_NS write";
    endcase
  endfunction

  // Difference of two times in zeptoseconds, in whole ns
  function automatic longint late_ns_between(logic [127:0] later_zs, logic [127:0] earlier_zs);
    if (later_zs >= earlier_zs) return longint'((later_zs - earlier_zs) / ZS_PER_NS_W);
    return -longint'((earlier_zs - later_zs) / ZS_PER_NS_W);
  endfunction

  // Position of a time under a given base
  function automatic int unsigned late_position(logic [127:0] abs_ns, longint base);
    logic [127:0] a = ((abs_ns % NS_PER_SEC_W) + NS_PER_SEC_W - 128'(base % NS_PER_SEC))
        % NS_PER_SEC_W;
    return int'(a % 128'(CYCLE_NS));
  endfunction

  // Output cycle from k_from on that holds abs_ns in whole ns
  function automatic longint late_cycle_holding(logic [127:0] abs_ns, longint k_from);
    longint k = k_from;
    if (ns_at(k) < abs_ns) k += longint'((abs_ns - ns_at(k)) * 1000 / 1876) - 2;
    if (k < k_from) k = k_from;
    while (k > k_from && ns_at(k) > abs_ns) k--;
    while (ns_at(k + 1) <= abs_ns) k++;
    return k;
  endfunction

  // Hold asked by the active list before a position
  function automatic bit late_lead_listed(int unsigned p, int unsigned pos, int unsigned lead);
    for (int unsigned x = 1; x < lead; x += 16)
      if (!model.hold_at(p, (pos + CYCLE_NS - x) % CYCLE_NS)) return 0;
    return model.hold_at(p, (pos + CYCLE_NS - lead) % CYCLE_NS);
  endfunction

  // Port models of ports 1 and 2
  function automatic void late_push(int unsigned p, int unsigned cls, int unsigned bytes);
    case (p)
      1: g_port[1].u_qm.push(cls, bytes);
      default: g_port[PORT_ARM[2]].u_qm.push(cls, bytes);
    endcase
  endfunction

  function automatic void late_schedule(int unsigned p, int unsigned cls, int unsigned bytes,
                                        int unsigned stream, int unsigned slot);
    case (p)
      1: g_port[1].u_qm.schedule(cls, bytes, stream, 0, slot);
      default: g_port[PORT_ARM[2]].u_qm.schedule(cls, bytes, stream, 0, slot);
    endcase
  endfunction

  function automatic void late_fill(int unsigned p, int unsigned cls, int unsigned bytes);
    case (p)
      1: g_port[1].u_qm.keep_class_full(cls, bytes);
      default: g_port[PORT_ARM[2]].u_qm.keep_class_full(cls, bytes);
    endcase
  endfunction

  function automatic void late_flush(int unsigned p, int unsigned cls);
    case (p)
      1: g_port[1].u_qm.flush_best_effort(cls);
      default: g_port[PORT_ARM[2]].u_qm.flush_best_effort(cls);
    endcase
  endfunction

  // Let flushed classes take frames again
  function automatic void late_release(int unsigned p);
    for (int c = 0; c < 8; c++)
      case (p)
        1: g_port[1].u_qm.drop_best_effort[c] = 0;
        default: g_port[PORT_ARM[2]].u_qm.drop_best_effort[c] = 0;
      endcase
  endfunction

  function automatic void late_guard(int unsigned p, int unsigned ns);
    case (p)
      1: g_port[1].u_qm.guard_ns = ns;
      default: g_port[PORT_ARM[2]].u_qm.guard_ns = ns;
    endcase
  endfunction

  function automatic int unsigned late_discards(int unsigned p);
    case (p)
      1: return g_port[1].u_qm.discards;
      default: return g_port[PORT_ARM[2]].u_qm.discards;
    endcase
  endfunction

  function automatic int unsigned late_frames_late(int unsigned p);
    case (p)
      1: return g_port[1].u_qm.late_frames;
      default: return g_port[PORT_ARM[2]].u_qm.late_frames;
    endcase
  endfunction

  function automatic int unsigned late_held(int unsigned p);
    case (p)
      1: return g_port[1].u_qm.held.size();
      default: return g_port[PORT_ARM[2]].u_qm.held.size();
    endcase
  endfunction

  // No preemptable frame queued or unfinished
  function automatic bit late_quiet(int unsigned p);
    case (p)
      1: begin
        if (g_port[1].u_mm.pre_active) return 0;
        for (int c = 0; c < 6; c++) if (g_port[1].u_qm.queues[c].size() != 0) return 0;
      end
      default: begin
        if (g_port[PORT_ARM[2]].u_mm.pre_active) return 0;
        for (int c = 0; c < 6; c++) if (g_port[PORT_ARM[2]].u_qm.queues[c].size() != 0) return 0;
      end
    endcase
    return 1;
  endfunction

  function automatic int late_pop_count(int unsigned p);
    case (p)
      1: return g_port[1].u_qm.popped.size();
      default: return g_port[PORT_ARM[2]].u_qm.popped.size();
    endcase
  endfunction

  function automatic void late_pop(int unsigned p, int i, output bit scheduled, output int stream,
                                   output int cls);
    case (p)
      1: begin
        scheduled = g_port[1].u_qm.popped[i].scheduled;
        stream = g_port[1].u_qm.popped[i].stream;
        cls = g_port[1].u_qm.popped[i].cls;
      end
      default: begin
        scheduled = g_port[PORT_ARM[2]].u_qm.popped[i].scheduled;
        stream = g_port[PORT_ARM[2]].u_qm.popped[i].stream;
        cls = g_port[PORT_ARM[2]].u_qm.popped[i].cls;
      end
    endcase
  endfunction

  function automatic int late_start_count(int unsigned p);
    case (p)
      1: return g_port[1].u_mm.starts.size();
      default: return g_port[PORT_ARM[2]].u_mm.starts.size();
    endcase
  endfunction

  function automatic void late_start(int unsigned p, int j, output longint cycle,
                                     output int pop_index, output int bytes, output bit express);
    case (p)
      1: begin
        cycle = g_port[1].u_mm.starts[j].cycle;
        pop_index = g_port[1].u_mm.starts[j].pop_index;
        bytes = g_port[1].u_mm.starts[j].bytes;
        express = g_port[1].u_mm.starts[j].express;
      end
      default: begin
        cycle = g_port[PORT_ARM[2]].u_mm.starts[j].cycle;
        pop_index = g_port[PORT_ARM[2]].u_mm.starts[j].pop_index;
        bytes = g_port[PORT_ARM[2]].u_mm.starts[j].bytes;
        express = g_port[PORT_ARM[2]].u_mm.starts[j].express;
      end
    endcase
  endfunction

  // Excuse a preemptable fragment at the opening of a window whose hold lead was cut short, as
  // the specification allows there. Only the two cycles either side of the opening are
  // excused, so every other wire check of the monitors stays in force.
  always @(posedge clk) begin
    if (late_on) begin
      automatic bit excuse = 0;
      foreach (late_targets[t])
        if (!late_targets[t].full && u_ptp.cycle + 2 >= late_targets[t].open_cycle
            && u_ptp.cycle <= late_targets[t].open_cycle + 2)
          excuse = 1;
      expect_overruns = excuse;
    end
  end

  // Show preemptable heads and queue window frames
  always @(negedge clk) begin
    if (late_on) begin
      for (int q = 0; q < 2; q++)
        if (late_push_cycle[q] >= 0 && u_ptp.cycle >= late_push_cycle[q]) begin
          late_push(q + 1, 0, late_push_bytes[q]);
          late_pushed_at[q] = u_ptp.cycle;
          late_push_cycle[q] = -1;
        end
      if (late_armed && u_ptp.cycle >= late_arm_from && cur_slot_valid === 1'b0) begin
        foreach (late_targets[t])
          late_schedule(late_windows[late_targets[t].window].port,
                        late_windows[late_targets[t].window].cls,
                        late_windows[late_targets[t].window].bytes,
                        late_windows[late_targets[t].window].stream,
                        late_windows[late_targets[t].window].slot);
        late_armed = 0;
        late_armed_at = u_ptp.cycle;
      end
    end
  end

  // One 8 ms stream of a drawn size with its window at a slot. A window just long enough has
  // from START_GUARD to START_GUARD + 7 ns to spare. Seed 1 gives the first window of site 0
  // on port 1 a fixed stream of 138-byte frames at offset 3,000,000 ns.
  task automatic late_add_window(int unsigned site, int unsigned port, int unsigned k,
                                 int unsigned slot, int abuts, bit directed, int unsigned guard);
    late_window_t w;
    string name = $sformatf("site %0d port %0d window %0d", site, port, k);
    int unsigned offset;
    int unsigned bound;
    int unsigned id;
    w.site = site;
    w.port = port;
    w.stream = 4 * site + 2 * (port - 1) + k;
    w.abuts = abuts;
    w.cls = late_draw({name, " class"}, 7, 6, 7, directed);
    if (late_draw({name, " just long enough (1 is yes)"}, 1, 0, 1, directed) == 1) begin
      int unsigned slots = late_draw({name, " slots"}, 5,
                                     (8 * (64 + 20) + guard + SLOT_NS - 1) / SLOT_NS,
                                     (8 * (1522 + 20) + guard) / SLOT_NS, directed);
      w.bytes = (SLOT_NS * slots - guard) / 8 - 20;
    end else begin
      w.bytes = late_draw({name, " frame bytes"}, LATE_CASE_BYTES, 64, 1522, directed);
    end
    w.slots = window_len(w.bytes, guard);
    if (directed) begin
      offset = LATE_CASE_OFFSET;
      bound = LATE_CASE_BOUND;
      id = 16'h71;
      w.slot = (offset + 8 * (w.bytes + 8) + SLOT_NS - 1) / SLOT_NS;
    end else begin
      offset = offset_for_slot(slot, w.bytes);
      bound = 8 * (w.bytes + 8) + w.slots * SLOT_NS
          + late_draw({name, " bound slack"}, 0, 0, 4000, 0);
      id = 16'h100 + w.stream;
      w.slot = slot;
    end
    load_stream(w.stream, id, 8'(1 << port), 0, w.cls, 8000, w.bytes, 1, offset, bound);
    note($sformatf("%s: stream %0d id 0x%02h class %0d, %0d-byte frames, %0d slots at slot %0d, %0d ns to spare, offset %0d, bound %0d",
                   name, w.stream, id, w.cls, w.bytes, w.slots, w.slot,
                   w.slots * SLOT_NS - 8 * (w.bytes + 20), offset, bound));
    late_windows.push_back(w);
  endtask

  // An express window and, where drawn, another stream's window that abuts its end
  task automatic late_add_run(int unsigned site, int unsigned port, int unsigned slot, bit directed,
                              int unsigned guard);
    int first;
    late_add_window(site, port, 0, slot, -1, directed, guard);
    first = late_windows.size() - 1;
    if (late_draw($sformatf("site %0d port %0d abutting window (1 is yes)", site, port), 0, 0, 1,
                  directed) == 1)
      late_add_window(site, port, 1, late_windows[first].slot + late_windows[first].slots, first, 0,
                      guard);
  endtask

  // Judge the frames of a round's windows
  function automatic void late_judge(string name, late_target_t targets[$], int pops_before[2],
                                     int starts_before[2], int unsigned discards_before[2]);
    int unsigned unsent[2] = '{0, 0};
    bit sent[$];
    logic [127:0] end_of[$];

    foreach (targets[t]) begin
      late_window_t w = late_windows[targets[t].window];
      logic [127:0] open_zs = targets[t].open_ns * ZS_PER_NS_W;
      logic [127:0] close_zs = targets[t].close_ns * ZS_PER_NS_W;
      logic [127:0] first_zs = '0;
      logic [127:0] end_zs = '0;
      string what = $sformatf("%s port %0d stream %0d", name, w.port, w.stream);
      int pop_index = -1;
      int pops = 0;
      bit on_wire = 0;

      // Find the pop and the first bit
      for (int i = pops_before[w.port-1]; i < late_pop_count(w.port); i++) begin
        bit scheduled;
        int stream;
        int cls;
        late_pop(w.port, i, scheduled, stream, cls);
        if (scheduled && stream == int'(w.stream)) begin
          pops++;
          pop_index = i;
        end
      end
      check(pops <= 1, $sformatf("%s: frame popped %0d times", what, pops));
      if (pop_index >= 0) begin
        for (int j = starts_before[w.port-1]; j < late_start_count(w.port); j++) begin
          longint cycle;
          int index;
          int bytes;
          bit express;
          late_start(w.port, j, cycle, index, bytes, express);
          if (index != pop_index) continue;
          check(express, $sformatf("%s: scheduled frame sent preemptable", what));
          first_zs = u_ptp.time_at(cycle + 1);
          end_zs = first_zs + 128'(8 * (bytes + 20)) * ZS_PER_NS_W;
          on_wire = 1;
          break;
        end
        if (!on_wire) fail($sformatf("%s: frame popped but not on the wire by the end of the round", what));
      end
      sent.push_back(on_wire);
      end_of.push_back(end_zs);
      late_count_windows++;
      if (targets[t].full) late_count_full++;
      else late_count_short++;

      if (!on_wire) begin
        if (pop_index < 0) unsent[w.port-1]++;
        note($sformatf("%s: %s lead, not sent", what, targets[t].full ? "full" : "short"));
        if (targets[t].full)
          fail($sformatf("%s: %0d-byte frame not sent in its %0d-slot window, although hold had its full lead of HOLD_ADVANCE (landing %0d ns before the window)",
                         what, w.bytes, w.slots, targets[t].distance_ns));
        continue;
      end

      // Check the frame against its own window
      note($sformatf("%s: %s lead, first bit %0d ns after the window opens, last bit %0d ns before it closes",
                     what, targets[t].full ? "full" : "short", late_ns_between(first_zs, open_zs),
                     late_ns_between(close_zs, end_zs)));
      if (first_zs < open_zs)
        fail($sformatf("%s: express frame starts %0d ns before its window", what,
                       late_ns_between(open_zs, first_zs)));
      if (end_zs > close_zs) begin
        late_count_past_close++;
        fail($sformatf("%s: %0d-byte express frame ends %0d ns after its %0d-slot window closes, first bit %0d ns after the opening, landing %0d ns before it, %s lead",
                       what, w.bytes, late_ns_between(end_zs, close_zs), w.slots,
                       late_ns_between(first_zs, open_zs), targets[t].distance_ns,
                       targets[t].full ? "full" : "short"));
      end
      if (first_zs >= open_zs && end_zs <= close_zs) begin
        late_count_in_window++;
        if (targets[t].full) late_count_full_sent++;
        else late_count_short_sent++;
      end
    end

    // Check windows behind an overrun
    foreach (targets[t]) begin
      late_window_t w = late_windows[targets[t].window];
      if (w.abuts < 0) continue;
      foreach (targets[a]) begin
        if (targets[a].window != w.abuts || !sent[a]) continue;
        if (end_of[a] > targets[a].close_ns * ZS_PER_NS_W && !sent[t])
          fail($sformatf("%s port %0d stream %0d: frame held up past START_GUARD and discarded, because stream %0d ran %0d ns into its window",
                         name, w.port, w.stream, late_windows[targets[a].window].stream,
                         late_ns_between(end_of[a], targets[a].close_ns * ZS_PER_NS_W)));
      end
    end

    // Check that no other express frame went out, and the discards
    for (int unsigned p = 1; p <= 2; p++) begin
      for (int j = starts_before[p-1]; j < late_start_count(p); j++) begin
        longint cycle;
        int index;
        int bytes;
        bit express;
        bit scheduled;
        int stream;
        int cls;
        bit known = 0;
        late_start(p, j, cycle, index, bytes, express);
        if (!express) continue;
        late_pop(p, index, scheduled, stream, cls);
        foreach (targets[t])
          if (late_windows[targets[t].window].port == p && scheduled
              && int'(late_windows[targets[t].window].stream) == stream)
            known = 1;
        if (!known)
          fail($sformatf("%s port %0d: express frame of class %0d in cycle %0d belongs to no window of the round",
                         name, p, cls, cycle));
      end
      check(late_discards(p) - discards_before[p-1] == unsent[p-1],
            $sformatf("%s port %0d: %0d scheduled frames discarded, %0d windows without a pop",
                      name, p, late_discards(p) - discards_before[p-1], unsent[p-1]));
      check(late_held(p) == 0, $sformatf("%s port %0d: %0d frames still wait for their slot", name,
                                         p, late_held(p)));
    end
  endfunction

  // Read OVERRUN_COUNT of ports 1 and 2
  task automatic late_read_overruns(string name);
    logic [31:0] value;
    for (int unsigned p = 1; p <= 2; p++) begin
      bench_read(A_OVERRUN_COUNT + 16'(4 * p), value);
      if (value != late_overruns[p-1])
        fail($sformatf("%s: OVERRUN_COUNT[%0d] rose from %0d to %0d", name, p,
                       late_overruns[p-1], value));
      late_overruns[p-1] = value;
    end
  endtask

  // Stop the busy classes and wait until no preemptable frame is left
  task automatic late_drain(string name, int unsigned mode[2], int unsigned busy_class[2]);
    longint start = u_ptp.cycle;
    for (int q = 0; q < 2; q++) if (mode[q] == 2) late_flush(q + 1, busy_class[q]);
    while (!(late_quiet(1) && late_quiet(2)) && u_ptp.cycle - start < LATE_DRAIN_CYCLES)
      @(negedge clk);
    check(late_quiet(1) && late_quiet(2),
          $sformatf("%s: preemptable frames still queued after %0d cycles", name,
                    LATE_DRAIN_CYCLES));
    late_release(1);
    late_release(2);
  endtask

  // One resynchronization that ends at a drawn distance before the windows of a site
  task automatic late_round(int unsigned round, bit directed, int unsigned hold_advance);
    string name = $sformatf("round %0d", round);
    int unsigned site;
    random_cause_e cause;
    int unsigned distance;
    bit forward;
    int unsigned low_cycles = 0;
    int unsigned mode[2];
    int unsigned bytes[2];
    int unsigned busy_class[2];
    int delta[2];
    longint lead = 40;
    longint k_land;
    longint k_end;
    logic [127:0] before_zs;
    logic [127:0] before_ns;
    logic [127:0] land_ns;
    logic [127:0] land_zs;
    logic [127:0] lead_from_ns;
    logic [127:0] last_close;
    longint base;
    int unsigned window_pos;
    int unsigned landing_pos;
    int pops_before[2];
    int starts_before[2];
    int unsigned discards_before[2];
    late_target_t targets[$];

    // Draw the round
    site = late_draw({name, " site"}, 0, 0, LATE_SITES - 1, directed);
    cause = random_cause_e'(late_draw({name, " cause (0 forward step, 1 backward step, 2 valid rise, 3 BASE_NS write)"},
                                    0, 0, 3, directed));
    if (!directed && late_draw({name, " landing near the end of the lead (0 is yes)"}, 1, 0, 3, 0) == 0)
      distance = late_draw({name, " landing ns before the window"}, 0, hold_advance,
                           hold_advance + 500, 0);
    else
      distance = late_draw({name, " landing ns before the window"}, 100, 0, hold_advance + 500,
                           directed);
    forward = cause == RANDOM_FORWARD_STEP;
    if (cause == RANDOM_VALID_RISE) begin
      forward = late_draw({name, " valid time returns ahead (1 is yes)"}, 1, 0, 1, 0) == 1;
      low_cycles = late_draw({name, " cycles without valid time"}, 0, 16, 600, 0);
    end
    for (int q = 0; q < 2; q++) begin
      string port_name = $sformatf("%s port %0d", name, q + 1);
      bit case_port = directed && q == 0;
      mode[q] = late_draw({port_name, " preemptable traffic (0 none, 1 one frame, 2 kept busy)"}, 1,
                          0, 2, case_port);
      delta[q] = 0;
      busy_class[q] = 0;
      bytes[q] = 0;
      if (mode[q] == 1) begin
        int span;
        bytes[q] = late_draw({port_name, " preemptable bytes"}, 1522, 64, 1522, case_port);
        span = 8 * (int'(bytes[q]) + 20) * 1000 / 1876;
        delta[q] = late_draw_signed({port_name, " preemptable head from input cycle c plus"}, 20,
                                    -span, 120, case_port);
        if (40 - delta[q] > lead) lead = 40 - delta[q];
      end else if (mode[q] == 2) begin
        bytes[q] = late_draw({port_name, " busy preemptable bytes"}, 1522, 600, 1522, 0);
        busy_class[q] = late_draw({port_name, " busy preemptable class"}, 1, 1, 5, 0);
      end
    end
    if (cause == RANDOM_VALID_RISE && longint'(low_cycles) + 40 > lead) lead = low_cycles + 40;

    // Take the counts and start the busy classes
    for (int q = 0; q < 2; q++) begin
      pops_before[q] = late_pop_count(q + 1);
      starts_before[q] = late_start_count(q + 1);
      discards_before[q] = late_discards(q + 1);
      if (mode[q] == 2) late_fill(q + 1, busy_class[q], bytes[q]);
    end

    // Place the landing before the site's first window on port 1
    foreach (late_windows[i])
      if (late_windows[i].site == site && late_windows[i].port == 1 && late_windows[i].abuts < 0)
        window_pos = late_windows[i].slot * SLOT_NS;
    landing_pos = window_pos - distance;
    k_land = u_ptp.next_free() + lead;
    before_zs = u_ptp.time_at(k_land);
    before_ns = u_ptp.whole_ns(before_zs);
    base = longint'(model.cfg.base_ns);
    if (cause == RANDOM_BASE_WRITE) begin
      base = longint'((before_ns % CYCLE_NS + CYCLE_NS - landing_pos) % CYCLE_NS);
      land_ns = before_ns;
      land_zs = before_zs;
    end else begin
      land_ns = before_ns - position_of(before_ns) + landing_pos;
      if (forward) begin
        while (land_ns < before_ns + LATE_JUMP_NS) land_ns += CYCLE_NS;
      end else begin
        while (land_ns + LATE_JUMP_NS > before_ns) land_ns -= CYCLE_NS;
      end
      land_zs = land_ns * ZS_PER_NS_W;
      if (cause == RANDOM_VALID_RISE) begin
        u_ptp.add_segment(k_land - low_cycles, u_ptp.time_at(k_land - low_cycles), 0);
        u_ptp.add_segment(k_land, land_zs, 1);
      end else begin
        u_ptp.add_segment(k_land, land_zs, 1);
        u_ptp.step_cycles.push_back(k_land);
      end
    end
    check(late_position(land_ns, base) == landing_pos, $sformatf("%s: landing placed at %0d", name,
                                                               late_position(land_ns, base)));
    note($sformatf("%s: %s in output cycle %0d (input cycle c = %0d) to position %0d, %0d ns before the window of site %0d at %0d, %s",
                   name, late_cause_text(cause), k_land, k_land - TIME_LEAD, landing_pos, distance,
                   site, window_pos, cause == RANDOM_BASE_WRITE ? $sformatf("BASE_NS %0d", base)
                   : $sformatf("time moved by %0d ns", late_ns_between(land_zs, before_zs))));
    for (int q = 0; q < 2; q++)
      case (mode[q])
        1: note($sformatf("%s port %0d: one %0d-byte class 0 frame, head from input cycle c %s %0d",
                          name, q + 1, bytes[q], delta[q] < 0 ? "-" : "+",
                          delta[q] < 0 ? -delta[q] : delta[q]));
        2: note($sformatf("%s port %0d: class %0d kept busy with %0d-byte frames", name, q + 1,
                          busy_class[q], bytes[q]));
        default: note($sformatf("%s port %0d: no preemptable traffic", name, q + 1));
      endcase

    // Take the site's windows after the landing. A window has the full hold lead only where the
    // list asks for hold over HOLD_ADVANCE before it, all after the resynchronization has surely
    // ended.
    lead_from_ns = u_ptp.whole_ns(u_ptp.time_at(k_land + LATE_RESYNC_CYCLES));
    last_close = '0;
    foreach (late_windows[i]) begin
      late_target_t t;
      if (late_windows[i].site != site) continue;
      t.window = i;
      t.open_ns = land_ns - late_position(land_ns, base) + late_windows[i].slot * SLOT_NS;
      t.close_ns = t.open_ns + late_windows[i].slots * SLOT_NS;
      t.distance_ns = longint'(t.open_ns - land_ns);
      t.full = t.open_ns >= lead_from_ns + hold_advance
          && late_lead_listed(late_windows[i].port, late_windows[i].slot * SLOT_NS, hold_advance);
      t.open_cycle = late_cycle_holding(t.open_ns, k_land);
      if (t.close_ns > last_close) last_close = t.close_ns;
      note($sformatf("%s port %0d stream %0d: class %0d window of %0d slots from output cycle %0d, %0d ns after the landing, %0d-byte frame, %s hold lead",
                     name, late_windows[i].port, late_windows[i].stream, late_windows[i].cls,
                     late_windows[i].slots, t.open_cycle, t.distance_ns,
                     late_windows[i].bytes, t.full ? "full" : "short"));
      targets.push_back(t);
    end

    // Arm the cycle processes
    late_targets = targets;
    late_arm_from = k_land - TIME_LEAD - 1;
    late_armed = 1;
    for (int q = 0; q < 2; q++) begin
      late_pushed_at[q] = -1;
      late_push_bytes[q] = bytes[q];
      late_push_cycle[q] = mode[q] == 1 ? k_land - longint'(TIME_LEAD) + delta[q] - 1 : -1;
    end

    // Write BASE_NS with its setup phase in the cycle before the landing
    if (cause == RANDOM_BASE_WRITE) begin
      while (u_ptp.cycle < k_land - 2) @(negedge clk);
      bench_write(A_BASE_NS, 32'(base));
      check(base_write_setup == k_land - 1,
            $sformatf("%s: BASE_NS setup phase in cycle %0d, expected %0d", name, base_write_setup,
                      k_land - 1));
    end

    // Let the windows pass
    k_end = late_cycle_holding(last_close + LATE_SETTLE_NS, k_land);
    while (u_ptp.cycle < k_end) @(negedge clk);
    if (late_armed) begin
      fail($sformatf("%s: o_cur_slot_valid never fell after the %s", name, late_cause_text(cause)));
      late_armed = 0;
    end
    note($sformatf("%s: window frames queued in cycle %0d, preemptable heads in cycles %0d and %0d, resynchronization ended in cycle %0d",
                   name, late_armed_at, late_pushed_at[0], late_pushed_at[1], kept_end_last));
    late_judge(name, targets, pops_before, starts_before, discards_before);
    late_targets.delete();
    late_read_overruns(name);
    late_drain(name, mode, busy_class);
  endtask

  // Express windows of drawn lengths on ports 1 and 2 behind preemptable traffic, each reached
  // by a resynchronization that ends at a drawn distance before it
  task automatic test_late_hold_random();
    bit directed = seed == 1;
    int unsigned hold_advance;
    int unsigned guard;
    int unsigned rounds;

    late_gen = new(seed);
    late_windows.delete();
    late_count_windows = 0;
    late_count_full = 0;
    late_count_full_sent = 0;
    late_count_short = 0;
    late_count_short_sent = 0;
    late_count_in_window = 0;
    late_count_past_close = 0;
    note("late_hold_random: start");

    // Set the registers and port models
    bench_start(120_000);
    configure_ports();
    hold_advance = late_draw("HOLD_ADVANCE", 1280, 1280, 6000, directed);
    if (late_draw("START_GUARD at its least (1 is yes)", 1, 0, 1, directed) == 1) guard = 16;
    else guard = late_draw("START_GUARD", 16, 17, MAX_GUARD_NS, directed);
    note($sformatf("HOLD_ADVANCE %0d ns, START_GUARD %0d ns, ARRIVAL_LATE and FWD_LATENCY 0",
                   hold_advance, guard));
    bench_write(A_HOLD_ADVANCE, hold_advance);
    bench_write(A_START_GUARD, guard);
    bench_write(A_ARRIVAL_LATE, 0);
    bench_write(A_FWD_LATENCY, 0);
    late_guard(1, guard);
    late_guard(2, guard);

    // Build each site from a run on port 1 and one on port 2 up to twice HOLD_ADVANCE later
    for (int unsigned s = 0; s < LATE_SITES; s++) begin
      bit case_site = directed && s == 0;
      int unsigned slot = LATE_SITE_SLOT[s]
          + late_draw($sformatf("site %0d slots past %0d", s, LATE_SITE_SLOT[s]), 0, 0,
                      LATE_SITE_SPREAD, case_site);
      int first = late_windows.size();
      late_add_run(s, 1, slot, case_site, guard);
      slot = late_windows[first].slot
          + late_draw($sformatf("site %0d port 2 slots later", s), 0, 0,
                      (2 * hold_advance + SLOT_NS - 1) / SLOT_NS, 0);
      late_add_run(s, 2, slot, 0, guard);
    end
    commit_full(boundary_after(u_ptp.cycle, 100_000));
    wait_switch();

    // Check the placement and the hold rises
    foreach (late_windows[i]) begin
      late_window_t w = late_windows[i];
      check(model.placed[w.stream] && model.rec_active[w.port][16*w.stream] == w.slot,
            $sformatf("stream %0d placed at slot %0d, expected %0d", w.stream,
                      model.rec_active[w.port][16*w.stream], w.slot));
      if (w.abuts < 0)
        check(late_lead_listed(w.port, w.slot * SLOT_NS, hold_advance)
              && !model.hold_at(w.port, (w.slot * SLOT_NS + CYCLE_NS - hold_advance - 64) % CYCLE_NS),
              $sformatf("port %0d: hold does not rise HOLD_ADVANCE before slot %0d", w.port, w.slot));
    end
    if (failures != 0) return;

    // Run the rounds
    allow_discards = 1;
    late_overruns = '{0, 0};
    late_on = 1;
    rounds = late_draw("rounds", 24, 16, 28, directed);
    for (int unsigned r = 0; r < rounds; r++) late_round(r, directed && r == 0, hold_advance);
    late_on = 0;
    expect_overruns = 0;

    // Report the totals
    note($sformatf("%0d windows: %0d with the full hold lead, %0d of them sent in their window; %0d with a short lead, %0d of them sent in their window",
                   late_count_windows, late_count_full, late_count_full_sent, late_count_short,
                   late_count_short_sent));
    note($sformatf("%0d express frames in their window, %0d past their close, a preemptable fragment at %0d window openings",
                   late_count_in_window, late_count_past_close, fragments_at_open));
    check(late_count_full > 0, "no window had its full hold lead");
    check(late_count_in_window > 0, "no express frame sent in its window");
    check(window_faults == 0,
          $sformatf("%0d express frames outside their own stream's windows", window_faults));
    check(wire_outside == 0, $sformatf("%0d scheduled frames outside their window", wire_outside));
    for (int unsigned p = 1; p <= 2; p++)
      check(late_frames_late(p) == 0,
            $sformatf("port %0d: %0d frames queued after their slot", p, late_frames_late(p)));
    expect_no_overrun("late hold");
  endtask

  task automatic late_hold_random_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "late_hold_random": test_late_hold_random();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
