// Random step pairs around a pending switch

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  localparam longint SP_SETTLE = 200;
  localparam longint SP_ARMED = 528 + 24;
  localparam longint SP_NEAR_NS = 20_000;
  localparam int unsigned SP_FIXED_ROUNDS = 35;
  localparam int unsigned SP_RANDOM_ROUNDS = 200;
  localparam int unsigned SP_GAP_MAX = 30;

  // Landing classes of a step
  localparam int unsigned SP_BEFORE = 0;
  localparam int unsigned SP_WINDOW = 1;
  localparam int unsigned SP_ON_B = 2;
  localparam int unsigned SP_PAST = 3;
  localparam int unsigned SP_PAST_FAR = 4;
  localparam int unsigned SP_BACK_FAR = 5;
  localparam int unsigned SP_BACK = 6;
  localparam int unsigned SP_FORWARD = 7;

  typedef struct {
    int unsigned margin;
    int unsigned commit_kind;
    int unsigned accept;
    int unsigned change_kind;
    int unsigned change_back;
    int unsigned irq_kind;
    int unsigned start_kind;
    int unsigned start;
    int unsigned run;
    int unsigned step_class[2];
    int unsigned step_near[2];
    int unsigned step_offset[2];
    int unsigned gap;
    int unsigned close_decision;
    int unsigned close_boundary;
  } sp_fixed_t;

  typedef struct {
    bit     valid;
    string  reason;
    bit     decided;
    bit     switched;
    longint decide;
    longint switch_at;
  } sp_outcome_t;

  sag_gen_pkg::sag_list_gen sp_gen;
  bit          sp_irq_armed;
  longint      sp_irq_first;
  longint      sp_commit_lead = 3_150;
  int unsigned sp_shift;
  string       sp_failed[$];
  int unsigned sp_left_out;

  always @(posedge clk) if (sp_irq_armed && irq === 1'b1 && sp_irq_first < 0) sp_irq_first = u_ptp.cycle;

  // Take the fixed value on seed 1 and a value from lo to hi on any other
  function automatic int unsigned sp_draw(string what, int unsigned fixed, int unsigned lo,
                                          int unsigned hi);
    int unsigned value = seed == 1 ? fixed : sp_gen.pick(lo, hi);
    $display("[%0d] draw %s %0d", u_ptp.cycle, what, value);
    return value;
  endfunction

  // Time relative to a boundary, as text
  function automatic string sp_text(logic [127:0] abs_ns, logic [127:0] boundary);
    if (abs_ns >= boundary) return $sformatf("B + %s", grouped(longint'(abs_ns - boundary)));
    return $sformatf("B - %s", grouped(longint'(boundary - abs_ns)));
  endfunction

  function automatic logic [127:0] sp_boundary_from(logic [127:0] abs_ns);
    int unsigned pos = position_of(abs_ns);
    return pos == 0 ? abs_ns : abs_ns + 128'(CYCLE_NS - pos);
  endfunction

  // First cycle from lo to hi whose time has reached abs_ns, or hi + 1. The time must run
  // without a step from lo to hi.
  function automatic longint sp_first_at(longint lo, longint hi, logic [127:0] abs_ns);
    longint top = hi + 1;
    while (lo < top) begin
      longint middle = lo + (top - lo) / 2;
      if (ns_at(middle) >= abs_ns) top = middle;
      else lo = middle + 1;
    end
    return lo;
  endfunction

  // Cycles that the free-running time needs from k to reach abs_ns, with some to spare
  function automatic longint sp_cycles_to(longint k, logic [127:0] abs_ns);
    logic [127:0] now_ns = ns_at(k);
    if (abs_ns <= now_ns) return 4;
    return longint'((abs_ns - now_ns) * 1000 / 1870) + 16;
  endfunction

  function automatic bit sp_forward_past(longint k, logic [127:0] boundary);
    return ns_at(k) > ns_at(k - 1) && ns_at(k) > boundary;
  endfunction

  // Apply the switchover rules to the step that reaches the outputs in cycle k
  function automatic void sp_take_step(inout sp_outcome_t o, input longint k,
                                       logic [127:0] decision, logic [127:0] boundary, bit missed);
    logic [127:0] from_ns = ns_at(k - 1);
    logic [127:0] to_ns = ns_at(k);
    longint increment = to_ns >= from_ns ? longint'(to_ns - from_ns) : -longint'(from_ns - to_ns);
    if (increment >= longint'(model.cfg.inc_min) && increment <= longint'(model.cfg.inc_max)) begin
      o.valid = 0;
      o.reason = $sformatf("change of %0d ns in cycle %0d is no step", increment, k);
      return;
    end
    if (o.decided || o.switched) return;
    if (missed && to_ns < boundary - 128'(CYCLE_NS)) begin
      o.valid = 0;
      o.reason = $sformatf("landing in cycle %0d before the missed boundary", k);
      return;
    end
    if (to_ns < from_ns) return;
    if (from_ns >= decision) begin
      o.valid = 0;
      o.reason = $sformatf("step in cycle %0d from inside the window while not decided", k);
      return;
    end

    // Carry, a landing exactly on B, or a landing in the window
    if (to_ns > boundary) begin
      o.decide = k - 2;
      o.switch_at = k - 1;
      o.switched = 1;
    end else if (to_ns == boundary) begin
      o.valid = 0;
      o.reason = $sformatf("landing on B in cycle %0d while not decided", k);
    end else if (to_ns >= decision) begin
      if (ns_at(k + 1) > boundary) begin
        o.decide = k - 1;
        o.switch_at = k;
        o.switched = 1;
      end else begin
        o.decide = k;
        o.decided = 1;
      end
    end
  endfunction

  // Decision and switch of a commit accepted in cycle accept for boundary, from the rules of
  // switchover alone, over the time source as scheduled up to cycle last. Steps holds the
  // step cycles after the acceptance in order. Where missed is set, the decision point of the
  // boundary a hypercycle earlier had passed at the acceptance.
  function automatic sp_outcome_t sp_predict(longint accept, logic [127:0] boundary,
                                             longint margin, bit missed, longint steps[$],
                                             longint last);
    sp_outcome_t o;
    logic [127:0] decision = boundary - 128'(margin);
    o.valid = 1;
    o.reason = "";
    o.decided = 0;
    o.switched = 0;
    o.decide = -1;
    o.switch_at = -1;
    if (ns_at(accept + 1) >= decision) begin
      o.valid = 0;
      o.reason = "time at the decision point after the acceptance";
      return o;
    end
    for (int i = 0; i <= steps.size(); i++) begin
      longint first = i == 0 ? accept + 1 : steps[i-1];
      longint final_cycle = i < steps.size() ? steps[i] - 1 : last;
      bit step_follows = i < steps.size() && final_cycle <= last;
      if (first > last) break;
      if (final_cycle > last) final_cycle = last;
      if (i > 0) sp_take_step(o, first, decision, boundary, missed);
      if (!o.valid || o.switched) break;

      // Find a free crossing of the decision point. A crossing in the last cycle ahead of a
      // carrying step is decided one cycle earlier.
      if (!o.decided && ns_at(first) < decision) begin
        longint k = sp_first_at(first + 1, final_cycle, decision);
        if (k <= final_cycle) begin
          if (k == final_cycle && step_follows && sp_forward_past(k + 1, boundary)) begin
            o.decide = k - 1;
            o.switch_at = k;
            o.switched = 1;
          end else begin
            o.decide = k;
            o.decided = 1;
          end
        end
      end

      // Find the cycle that holds the boundary
      if (o.decided && !o.switched) begin
        longint from = first > o.decide ? first : o.decide;
        longint k = sp_first_at(from + 1, final_cycle, boundary + 1);
        if (k <= final_cycle) begin
          o.switch_at = k - 1;
          o.switched = 1;
        end else if (ns_at(final_cycle + 1) > boundary) begin
          o.switch_at = final_cycle;
          o.switched = 1;
        end
      end
      if (o.switched) break;
    end
    if (o.valid && o.decide >= 0 && o.decide < accept + SP_ARMED) begin
      o.valid = 0;
      o.reason = $sformatf("decision in cycle %0d, within %0d cycles of the acceptance", o.decide,
                           SP_ARMED);
    end
    return o;
  endfunction

  // Step in cycle k so that the time lands at abs_ns. A landing within 20 ns of the running
  // time moves 100 ns ahead of it, because a smaller change is no step.
  function automatic void sp_step(longint k, logic [127:0] landing, logic [127:0] boundary,
                                  string what);
    logic [127:0] running = ns_at(k);
    longint delta = landing >= running ? longint'(landing - running) : -longint'(running - landing);
    if (delta > -20 && delta < 20) begin
      note($sformatf("%s: landing %s too close to the running time, moved to 100 ns past it", what,
                     sp_text(landing, boundary)));
      delta = 100;
    end
    step_at(k, delta);
    note($sformatf("%s: step in cycle %0d from %s to %s", what, k, sp_text(ns_at(k - 1), boundary),
                   sp_text(ns_at(k), boundary)));
  endfunction

  // Landing of a step by its class, from the time that would run in its cycle
  function automatic logic [127:0] sp_landing(int unsigned kind, longint offset,
                                              logic [127:0] boundary, longint margin,
                                              logic [127:0] running);
    case (kind)
      SP_BEFORE: return boundary - 128'(margin) - 128'(offset);
      SP_WINDOW: return boundary - 128'(offset);
      SP_ON_B: return boundary;
      SP_PAST: return boundary + 128'(offset);
      SP_PAST_FAR: return boundary + 128'(CYCLE_NS) + 128'(offset);
      SP_BACK_FAR: return running - 128'(CYCLE_NS) - 128'(offset);
      SP_BACK: return running - 128'(offset);
      default: return running + 128'(offset);
    endcase
  endfunction

  // Draw the class and offset of one step
  function automatic void sp_draw_step(int index, sp_fixed_t fx, longint margin,
                                       output int unsigned kind, output longint offset);
    string name = index == 0 ? "first" : "second";
    int unsigned near;
    kind = sp_draw($sformatf("%s step landing class", name), fx.step_class[index], 0, 7);
    case (kind)
      SP_BEFORE:
        offset = sp_draw($sformatf("%s landing before the decision point", name),
                         fx.step_offset[index], 1,
                         CYCLE_NS - margin - 1 < 2_000_000 ? CYCLE_NS - margin - 1 : 2_000_000);
      SP_WINDOW: begin
        near = sp_draw($sformatf("%s landing near the boundary", name), fx.step_near[index], 0, 3);
        offset = sp_draw($sformatf("%s landing before the boundary", name), fx.step_offset[index],
                         1, near == 0 ? 40 : margin);
      end
      SP_ON_B: offset = 0;
      SP_PAST:
        offset = sp_draw($sformatf("%s landing past the boundary", name), fx.step_offset[index], 1,
                         20_000);
      SP_PAST_FAR, SP_BACK_FAR:
        offset = sp_draw($sformatf("%s landing beyond a hypercycle", name), fx.step_offset[index],
                         1, 2_000_000);
      default:
        offset = sp_draw($sformatf("%s step size", name), fx.step_offset[index], 50, 20_000);
    endcase
  endfunction

  // Schedule one of the two steps. Draws that the rules of switchover leave without a single
  // answer are moved: a commit not yet decided landing exactly on B goes to B + 1 ns, and a
  // commit that missed the boundary a hypercycle earlier, not yet decided, lands no earlier
  // than 1 us past that boundary.
  function automatic void sp_place_step(longint k, int unsigned kind, longint offset,
                                        longint accept, logic [127:0] boundary, longint margin,
                                        bit missed, ref longint steps[$], input string what);
    sp_outcome_t o = sp_predict(accept, boundary, margin, missed, steps, k - 1);
    logic [127:0] landing = sp_landing(kind, offset, boundary, margin, ns_at(k));
    bit open = o.valid && !o.decided && !o.switched;
    if (open && landing == boundary) begin
      note($sformatf("%s: not decided, landing on B moved to B + 1", what));
      landing = boundary + 1;
    end
    if (open && missed && landing < boundary - 128'(CYCLE_NS) + 128'd1_000) begin
      note($sformatf("%s: not decided, landing %s moved to 1 us past the missed boundary", what,
                     sp_text(landing, boundary)));
      landing = boundary - 128'(CYCLE_NS) + 128'd1_000;
    end
    sp_step(k, landing, boundary, what);
    steps.push_back(k);
  endfunction

  // Expected pending and decided bits in cycle k
  function automatic logic [1:0] sp_expected_status(sp_outcome_t o, longint k);
    return {o.decide >= 0 && k >= o.decide && k < o.switch_at, k < o.switch_at};
  endfunction

  // Keep the wanted cycles that are at least four apart, the earlier entries first
  function automatic void sp_plan_reads(longint wanted[$], longint earliest, ref longint chosen[$]);
    foreach (wanted[i]) begin
      bit free = wanted[i] >= earliest;
      foreach (chosen[j])
        if (wanted[i] > chosen[j] - 4 && wanted[i] < chosen[j] + 4) free = 0;
      if (free) chosen.push_back(wanted[i]);
    end
    chosen.sort();
  endfunction

  // Fixed rounds of seed 1
  function automatic sp_fixed_t sp_fixed_round(int unsigned round);
    sp_fixed_t f;
    f.margin = 10_000;
    f.commit_kind = 1;
    f.accept = 3_000_000;
    f.change_kind = 0;
    f.change_back = 0;
    f.irq_kind = 1 + round % 3;
    f.start_kind = 0;
    f.start = 1_000_000;
    f.run = 300;
    f.step_class = '{SP_FORWARD, SP_PAST};
    f.step_near = '{1, 1};
    f.step_offset = '{1_000, 2_000};
    f.gap = 10;
    f.close_decision = 5_000;
    f.close_boundary = 5_000;

    // Forward by 1 us far before the decision point, then g cycles later past B
    if (round <= 20) begin
      f.margin = 4_096 + 800 * (round - 1);
      f.accept = 6_000_000;
      f.start = CYCLE_NS - f.margin - 2_500_000;
      f.gap = round;
      f.step_offset[1] = 200 + 450 * (round - 1);
      return f;
    end
    case (round)
      // Late for the first boundary: into the window, then past B
      21: begin
        f.margin = 6_000;
        f.commit_kind = 0;
        f.accept = 2_500;
        f.run = 400;
        f.step_class = '{SP_WINDOW, SP_PAST};
        f.step_offset = '{3_000, 1_500};
        f.gap = 5;
      end
      // Late, carried past B six cycles after the wrap, then back
      22: begin
        f.margin = 8_000;
        f.commit_kind = 0;
        f.accept = 3_000;
        f.change_kind = 1;
        f.change_back = 1_000;
        f.start_kind = 2;
        f.run = 6;
        f.step_class = '{SP_PAST, SP_BACK};
        f.step_offset = '{4_000, 3_000};
        f.gap = 12;
      end
      // Decided by the running time, then a landing exactly on B
      23: begin
        f.margin = 12_000;
        f.commit_kind = 2;
        f.accept = 1_000_000;
        f.change_kind = 1;
        f.change_back = 2_000_000;
        f.start_kind = 1;
        f.start = 200;
        f.run = 400;
        f.step_class = '{SP_ON_B, SP_BACK};
        f.step_offset = '{0, 500};
        f.gap = 9;
      end
      // Decided, then back by more than a hypercycle
      24: begin
        f.margin = 50_000;
        f.accept = 500_000;
        f.change_kind = 1;
        f.change_back = 3_000_000;
        f.start_kind = 1;
        f.start = 100;
        f.step_class = '{SP_BACK_FAR, SP_FORWARD};
        f.step_offset = '{1_000_000, 5_000};
        f.close_decision = 3_000;
        f.close_boundary = 4_000;
      end
      // Carried by a step of more than a hypercycle
      25: begin
        f.margin = 4_096;
        f.commit_kind = 3;
        f.change_kind = 1;
        f.change_back = 4_000_000;
        f.start = 500_000;
        f.run = 250;
        f.step_class = '{SP_PAST_FAR, SP_BACK};
        f.step_offset = '{1_000_000, 2_000};
        f.gap = 2;
      end
      // Back by more than a hypercycle, then carried from there
      26: begin
        f.margin = 16_000;
        f.accept = 2_000_000;
        f.start = 3_000_000;
        f.run = 350;
        f.step_class = '{SP_BACK_FAR, SP_PAST};
        f.step_offset = '{500_000, 800};
        f.gap = 7;
      end
      // Into the window, then past B in the next cycle
      27: begin
        f.accept = 4_000_000;
        f.start = 100_000;
        f.step_class = '{SP_WINDOW, SP_PAST};
        f.step_offset = '{5_000, 2_000};
        f.gap = 1;
      end
      // Largest margin: into the window, then back
      28: begin
        f.margin = 4_000_000;
        f.commit_kind = 2;
        f.accept = 1_000_000;
        f.start = 1_500_000;
        f.run = 500;
        f.step_class = '{SP_WINDOW, SP_BACK};
        f.step_offset = '{2_000_000, 10_000};
        f.gap = 20;
        f.close_boundary = 6_000;
      end
      // Back by more than a hypercycle, then into the window 12 ns before B
      29: begin
        f.margin = 20_000;
        f.start = 2_000_000;
        f.step_class = '{SP_BACK_FAR, SP_WINDOW};
        f.step_near = '{1, 0};
        f.step_offset = '{1_500_000, 12};
        f.gap = 30;
      end
      // On time, carried three cycles after the wrap of the hypercycle that ends at B
      30: begin
        f.margin = 7_000;
        f.accept = 2_500_000;
        f.start_kind = 2;
        f.start = 800;
        f.run = 3;
        f.step_class = '{SP_PAST, SP_FORWARD};
        f.step_offset = '{600, 3_000};
        f.gap = 15;
      end
      // Late, forward by 1 us, then past B
      31: begin
        f.margin = 4_096;
        f.commit_kind = 0;
        f.accept = 2_000;
        f.step_offset = '{1_000, 3_000};
        f.gap = 4;
      end
      // Back by more than a hypercycle, then carried from there 30 cycles later
      35: begin
        f.margin = 16_000;
        f.accept = 2_000_000;
        f.start = 3_000_000;
        f.run = 350;
        f.step_class = '{SP_BACK_FAR, SP_PAST};
        f.step_offset = '{500_000, 800};
        f.gap = 30;
      end
      // To 9 ns before the decision point, then past B while the time crosses it
      default: begin
        f.margin = 5_000;
        f.accept = 1_000_000;
        f.start = 50_000;
        f.step_class = '{SP_BEFORE, SP_PAST};
        f.step_offset = '{9, 1_000};
        f.gap = round - 27;
      end
    endcase
    return f;
  endfunction

  // Bring the block back to one ordinary switch after a round that failed. The boundary is
  // placed 100 us ahead, the shortest lead that the default margin and the commit allow.
  task automatic sp_recover();
    note("recover: reset and an ordinary switch");
    sp_irq_armed = 0;
    bench_start(100_000);
    sf_load_list(0);
    commit_full(boundary_after(u_ptp.cycle, 80_000));
    wait_switch();
    sp_shift = 0;
  endtask

  // One commit, two steps and the switch
  task automatic sp_round(int unsigned round, sp_fixed_t fx, output bit skipped);
    longint margin;
    int unsigned commit_kind;
    int unsigned ahead;
    bit late_try;
    longint accept_ns;
    longint change_back = 0;
    logic [7:0] irq_enable;
    int unsigned start_kind;
    longint start_ns = 0;
    longint run;
    int unsigned kinds[2];
    longint offsets[2];
    longint gap;
    int unsigned margin_range;
    longint range_high;
    logic [127:0] now_ns;
    logic [127:0] target;
    logic [127:0] first_boundary;
    logic [127:0] change;
    logic [127:0] change_boundary;
    logic [127:0] boundary;
    logic [127:0] decision;
    longint lead_ns;
    longint k_place;
    longint k_call;
    longint k_free;
    longint k_wrap = -1;
    longint k_change = -1;
    longint k_prep;
    longint k_first;
    longint k_second;
    longint k_close;
    longint last;
    longint steps[$];
    longint wanted[$];
    longint chosen[$];
    bit accepted;
    bit late;
    bit irq_expected;
    sp_outcome_t o;
    int unsigned switches_before;
    logic [31:0] switch_count;
    logic [31:0] late_count;
    logic [31:0] value;
    string what = $sformatf("round %0d", round);

    // Draw the commit
    skipped = 0;
    note($sformatf("%s: start", what));
    margin_range = sp_draw("margin range", fx.margin <= 20_000 ? 0 : fx.margin <= 400_000 ? 1 : 2,
                           0, 2);
    case (margin_range)
      0: margin = sp_draw("SWITCH_MARGIN", fx.margin, 4_096, 20_000);
      1: margin = sp_draw("SWITCH_MARGIN", fx.margin, 20_001, 400_000);
      default: margin = sp_draw("SWITCH_MARGIN", fx.margin, 400_001, 4_000_000);
    endcase
    commit_kind = sp_draw("commit kind", fx.commit_kind, 0, 3);
    late_try = commit_kind == 0;
    ahead = late_try ? 1 : commit_kind;
    if (late_try)
      accept_ns = sp_draw("acceptance before the boundary", fx.accept, 1_500,
                          margin - 200 < 10_000 ? margin - 200 : 10_000);
    else
      accept_ns = sp_draw("acceptance position", fx.accept, 20_000, CYCLE_NS - margin - 200_000);
    if (sp_draw("change time between boundaries", fx.change_kind, 0, 1) != 0) begin
      range_high = late_try ? accept_ns - 1
          : ahead == 1 ? CYCLE_NS - accept_ns - 100_000 : CYCLE_NS - 1;
      change_back = sp_draw("change time before its boundary", fx.change_back, 1, range_high);
    end
    irq_enable = 8'(sp_draw("interrupt enable kind", fx.irq_kind, 1, 3) << 2);

    // Load a list that differs from the active one
    sp_shift = sp_shift == 0 ? 200_000 : 0;
    sf_load_list(sp_shift);
    bench_write(A_SWITCH_MARGIN, 32'(margin));

    // Place the time so that the acceptance falls where drawn
    k_place = u_ptp.next_free() + 2;
    now_ns = ns_at(k_place);
    lead_ns = (SP_SETTLE + sp_commit_lead) * 1876 / 1000;
    first_boundary = sp_boundary_from(now_ns + 1);
    forever begin
      target = late_try ? first_boundary - 128'(accept_ns)
          : first_boundary - 128'(CYCLE_NS) + 128'(accept_ns);
      if (target > now_ns + 128'(lead_ns + 20_000)) break;
      first_boundary += 128'(CYCLE_NS);
    end
    sp_step(k_place, target - 128'(lead_ns), first_boundary, $sformatf("%s placement", what));
    while (u_ptp.cycle < k_place + SP_SETTLE) @(negedge clk);

    // Commit with the change time on or before the drawn boundary
    change = first_boundary + 128'((ahead - 1) * CYCLE_NS) - 128'(change_back);
    change_boundary = sp_boundary_from(change);
    k_call = u_ptp.cycle;
    commit(MODE_FULL, 0, change, accepted);
    if (!accepted) return;
    sp_commit_lead = accept_cycle - k_call;
    bench_write(A_IRQ_ENABLE, {24'd0, irq_enable});
    bench_write(A_IRQ_STATUS, 32'h3F);
    sp_irq_first = -1;
    sp_irq_armed = 1;
    sf_mark();

    // Find the boundary. The acceptance must lie clear of 528 cycles before the free-running
    // decision cycle of the first boundary at or after C, because the ports do not pin the
    // acceptance to one cycle.
    decision = change_boundary - 128'(margin);
    k_free = ns_at(accept_cycle) >= decision ? accept_cycle
        : sp_first_at(accept_cycle, accept_cycle + sp_cycles_to(accept_cycle, decision), decision);
    if (k_free >= accept_cycle + SP_ARMED - 48 && k_free < accept_cycle + SP_ARMED) begin
      sp_left_out++;
      skipped = 1;
      note($sformatf("%s: left out, accepted %0d cycles before the decision", what,
                     k_free - accept_cycle));
      sp_recover();
      return;
    end
    late = k_free < accept_cycle + SP_ARMED;
    boundary = late ? change_boundary + 128'(CYCLE_NS) : change_boundary;
    decision = boundary - 128'(margin);
    if (late) k_change = sp_first_at(accept_cycle, accept_cycle + sp_cycles_to(accept_cycle,
                                     change_boundary), change_boundary);
    note($sformatf("%s: C %s, accepted in cycle %0d at %s, boundary %0d.%09d (%s)", what,
                   sp_text(change, boundary), accept_cycle, sp_text(ns_at(accept_cycle), boundary),
                   longint'(boundary / NS_PER_SEC_W), longint'(boundary % NS_PER_SEC_W),
                   late ? "late" : "on time"));
    if (late != late_try) note($sformatf("%s: acceptance not where drawn", what));

    // Draw the start and the two steps
    start_kind = sp_draw("start kind", fx.start_kind, 0, 2);
    if (start_kind == 2 && late && k_change < accept_cycle + SP_ARMED + 64) begin
      note($sformatf("%s: the wrap comes too soon after the acceptance, start before the decision point instead",
                     what));
      start_kind = 0;
    end
    if (start_kind == 2) begin
      if (!late) start_ns = sp_draw("landing before the hypercycle start", fx.start, 500, 1_500);
      run = sp_draw("cycles after the wrap", fx.run, 1, 40);
    end else begin
      if (start_kind == 1) start_ns = sp_draw("landing before the decision point", fx.start, 1, 1_500);
      else start_ns = sp_draw("landing before the decision point", fx.start, 20_000,
                              CYCLE_NS - margin - 2_000);
      run = sp_draw("cycles before the first step", fx.run, 200, 600);
    end
    sp_draw_step(0, fx, margin, kinds[0], offsets[0]);
    gap = sp_draw("gap", fx.gap, 1, SP_GAP_MAX);
    sp_draw_step(1, fx, margin, kinds[1], offsets[1]);

    // Schedule the start
    k_prep = u_ptp.next_free() + 20;
    if (k_prep < accept_cycle + SP_ARMED + 8) k_prep = accept_cycle + SP_ARMED + 8;
    if (late && k_prep < k_change + 60) k_prep = k_change + 60;
    if (start_kind == 2 && late) begin
      k_wrap = k_change;
    end else begin
      target = start_kind == 2 ? boundary - 128'(CYCLE_NS) - 128'(start_ns) : decision - 128'(start_ns);
      sp_step(k_prep, target, boundary, $sformatf("%s start", what));
      steps.push_back(k_prep);
      if (start_kind == 2)
        k_wrap = sp_first_at(k_prep, k_prep + sp_cycles_to(k_prep, boundary - 128'(CYCLE_NS)),
                             boundary - 128'(CYCLE_NS));
    end
    k_first = start_kind == 2 ? k_wrap + run : k_prep + run + 1;
    k_second = k_first + gap;

    // Schedule both steps
    sp_place_step(k_first, kinds[0], offsets[0], accept_cycle, boundary, margin, late, steps,
                  $sformatf("%s first", what));
    sp_place_step(k_second, kinds[1], offsets[1], accept_cycle, boundary, margin, late, steps,
                  $sformatf("%s second", what));

    // Close in on the decision point and the boundary where the steps left the time far off
    o = sp_predict(accept_cycle, boundary, margin, late, steps, k_second + SP_SETTLE - 3);
    k_close = k_second + SP_SETTLE;
    if (o.valid && !o.switched) begin
      if (!o.decided) begin
        if (ns_at(k_close) + 128'(SP_NEAR_NS) < decision) begin
          target = decision - 128'(sp_draw("closing landing before the decision point",
                                            fx.close_decision, 2_000, 8_000));
          sp_step(k_close, target, boundary, $sformatf("%s closing", what));
          steps.push_back(k_close);
        end
        k_close = sp_first_at(k_close, k_close + sp_cycles_to(k_close, decision), decision)
            + SP_SETTLE;
      end
      if (ns_at(k_close) + 128'(SP_NEAR_NS) < boundary) begin
        target = boundary - 128'(sp_draw("closing landing before the boundary",
                                          fx.close_boundary, 2_000, 8_000));
        sp_step(k_close, target, boundary, $sformatf("%s closing", what));
        steps.push_back(k_close);
      end
    end

    // Predict over the whole schedule
    last = steps[$] + sp_cycles_to(steps[$], boundary + 128'd1_000);
    if (last < k_second + SP_SETTLE) last = k_second + SP_SETTLE;
    o = sp_predict(accept_cycle, boundary, margin, late, steps, last);
    if (!o.valid || !o.switched) begin
      fail($sformatf("%s: no prediction, %s", what, o.valid ? "no switch in the schedule" : o.reason));
      return;
    end
    switch_ns = boundary;
    switch_late = late;
    note($sformatf("%s: predicted decision in cycle %0d, switch in cycle %0d (first step %0d, second %0d), %s",
                   what, o.decide, o.switch_at, k_first, k_second, late ? "late" : "on time"));

    // Read STATUS around the decision, the switch and the steps
    wanted = '{o.decide, o.switch_at, o.decide - 4, o.switch_at + 5, k_first - 5, k_second + 3,
               o.decide + 4, o.decide + 12};
    if (late) begin
      wanted.push_back(k_change - 4);
      wanted.push_back(k_change + 4);
    end
    if (o.switch_at - o.decide > 40) wanted.push_back((o.decide + o.switch_at) / 2);
    sp_plan_reads(wanted, u_ptp.cycle + 3, chosen);
    foreach (chosen[i]) begin
      logic [1:0] bits = sp_expected_status(o, chosen[i]);
      status_in_cycle(chosen[i], value);
      check((value & 32'h11F) == {23'd0, bits[1], 6'd1, bits[0], 1'b0},
            $sformatf("%s: STATUS 0x%08h in cycle %0d, expected pending %0d decided %0d", what,
                      value, chosen[i], bits[0], bits[1]));
    end

    // Check the switch, the counts and the interrupt
    while (u_ptp.cycle < o.switch_at + SP_SETTLE || u_ptp.cycle < steps[$] + SP_SETTLE)
      @(negedge clk);
    note($sformatf("%s: block switched %0d times since the commit, last in cycle %0d", what,
                   dut_switches - sf_switches, dut_switch_cycle));
    check(dut_switches == sf_switches + 1 && dut_switch_cycle == o.switch_at,
          $sformatf("%s: block switched %0d times, last in cycle %0d, expected once in cycle %0d",
                    what, dut_switches - sf_switches, dut_switch_cycle, o.switch_at));
    bench_expect(A_SWITCH_COUNT, sf_switch_count + 1, '1, $sformatf("%s: SWITCH_COUNT", what));
    bench_expect(A_LATE_COUNT, sf_late_count + 32'(late), '1, $sformatf("%s: LATE_COUNT", what));
    bench_expect(A_IRQ_STATUS, {28'd0, late, 3'b100}, 32'h3F, $sformatf("%s: IRQ_STATUS", what));
    bench_expect(A_STATUS, 32'h4, 32'h11F, $sformatf("%s: STATUS after the switch", what));
    irq_expected = (irq_enable & {4'd0, late, 3'b100}) != 0;
    if (irq_expected)
      check(sp_irq_first >= o.switch_at && sp_irq_first <= o.switch_at + 2,
            $sformatf("%s: o_irq first high in cycle %0d, expected from cycle %0d", what,
                      sp_irq_first, o.switch_at));
    else
      check(sp_irq_first < 0, $sformatf("%s: o_irq high in cycle %0d with IRQ_ENABLE 0x%02h", what,
                                        sp_irq_first, irq_enable));
    sp_irq_armed = 0;
    bench_write(A_IRQ_ENABLE, 0);
    bench_write(A_IRQ_STATUS, 32'h3F);
  endtask

  // Rounds of a commit and two steps after an ordinary switch, with the switch predicted from
  // the rules of switchover. Draws that the rules give no single answer for are moved or left
  // out: a landing exactly on B or before a missed boundary while not decided (moved by
  // sp_place_step), and an acceptance close to 528 cycles before its decision (round left
  // out). STEP_COUNT is not checked, because a step inside a running resynchronization need not
  // start one of its own. Gaps stop at 30 cycles. From about 35 on, the first
  // resynchronization ends within a few cycles of the second step's kept stretch, or after
  // the second step has reached the input, and the gate monitor then fails a port that
  // resumes in between or a slot that is not valid, which the specification does not settle.
  task automatic test_switch_step_random();
    int unsigned rounds;
    sp_fixed_t fx;
    sp_gen = new(seed);
    sp_left_out = 0;
    sp_failed.delete();
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = seed == 1 ? SP_FIXED_ROUNDS : SP_RANDOM_ROUNDS;
    note($sformatf("switch_step_random: %0d rounds", rounds));
    start_after_switch();
    sp_shift = 0;
    for (int unsigned round = 1; round <= rounds; round++) begin
      int unsigned failures_before = failures;
      bit skipped;
      fx = sp_fixed_round(round);
      sp_round(round, fx, skipped);
      if (skipped) begin
        note($sformatf("round %0d: left out", round));
      end else if (failures != failures_before) begin
        sp_failed.push_back($sformatf("%0d", round));
        note($sformatf("round %0d: FAIL", round));
        sp_recover();
      end else begin
        note($sformatf("round %0d: pass", round));
      end
    end
    note($sformatf("switch_step_random: %0d rounds, %0d failed, %0d left out", rounds,
                   sp_failed.size(), sp_left_out));
    if (sp_failed.size() != 0) begin
      string text = "";
      foreach (sp_failed[i]) text = {text, i == 0 ? "" : " ", sp_failed[i]};
      note($sformatf("failed rounds: %s", text));
    end
  endtask

  task automatic switch_step_random_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "switch_step_random": test_switch_step_random();
      default: found = 0;
    endcase
  endtask

/* verilator lint_on WIDTHEXPAND */
