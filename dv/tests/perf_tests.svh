// Worst-case commit time tests

// Test code computes in 32-bit integers and reads registers as whole words.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

class perf_suite extends sw_layer;
  localparam int unsigned PF_FULL_TARGET = 250_000;
  localparam int unsigned PF_INCR_TARGET = 8_000;
  localparam int unsigned PF_FIRST_BLOCKED = 148;
  localparam int unsigned PF_LAST_STEP = WORST_BACKGROUND + WORST_STAIRS - 1;

  function cfg_t pf_cfg();
    cfg_t c;
    c = sag_list_gen::worst_cfg(sag_list_gen::base_cfg());
    c.switch_margin = 23'd8192;
    return c;
  endfunction

  task pf_begin(input string name);
    note($sformatf("%s: start", name));
    apply_reset();
    sw_start();
    sw_apply_cfg(pf_cfg());
  endtask

  // The model must accept the list and place what the test built
  task pf_expect(input commit_result_t r, input logic [255:0] unplaced, input string what);
    if (!r.accept)
      fail($sformatf("%s: model rejects with code %0d index %0d", what, r.code, r.index));
    if (r.unplaced != unplaced)
      fail($sformatf("%s: model leaves %0d streams unplaced, test built %0d", what, $countones(
                     r.unplaced), $countones(unplaced)));
  endtask

  // Exactly 256 entries on every egress port
  task pf_full_lists(input string what);
    for (int p = 1; p < PORTS; p++)
      if (model.shadow_count(p) != GCL_DEPTH)
        fail($sformatf("%s: model builds %0d entries on port %0d", what, model.shadow_count(p), p));
  endtask

  // Word index along the unrolled hypercycle, so that word 488 counts once per turn
  function longint pf_word(longint slot);
    return (slot / SLOTS) * OCC_WORDS + (slot % SLOTS) / 64;
  endfunction

  // Cycles of a read-modify-write over v words
  function int unsigned pf_rmw(int unsigned v);
    return (v == 3) ? 6 : v + 2;
  endfunction

  // Placement cycles of stream i by the formulas of the specification, taken from the model's
  // records. An unplaced stream is taken to read every range in full and to fail in its last
  // instance with all earlier windows on its undo log.
  function longint pf_stream_cycles(int unsigned i);
    longint total;
    int unsigned len;
    len   = model.len_of(i);
    total = 14;
    for (int n = 0; n < model.instances(i); n++) begin
      longint first;
      longint last;
      longint words;
      int unsigned place;
      model.start_range(i, n, first, last);
      words = 0;
      place = 0;
      for (int p = 0; p < PORTS; p++) begin
        longint start;
        longint w;
        if (!model.st[i].egress[p]) continue;
        if (model.placed[i]) begin
          start = first + (longint'(model.shadow_record(p, 16 * i + n)) - first % SLOTS + SLOTS)
              % SLOTS;
          w = pf_word(start + len - 1) - pf_word(first) + 1;
          if (pf_rmw(pf_word(start + len - 1) - pf_word(start) + 1) > place)
            place = pf_rmw(pf_word(start + len - 1) - pf_word(start) + 1);
        end else begin
          w = pf_word(last + len - 1) - pf_word(first) + 1;
          place = (n + 1 == model.instances(i)) ? 1 + n * 7 : 6;
        end
        if (w > words) words = w;
      end
      total += words + 6 + place;
    end
    return total;
  endfunction

  // Commit cycles of the last full commit by the formulas, phase by phase
  function longint pf_full_cycles(input bit show);
    longint validate;
    longint sort;
    longint place;
    longint compile;
    int unsigned n;
    int unsigned passes;
    n = 0;
    for (int i = 0; i < STREAMS; i++) n += model.st[i].valid;
    passes = $clog2(n);
    validate = STREAMS + 9;
    sort = passes * (n + 10) + 2;
    place = 2;
    for (int i = 0; i < STREAMS; i++) if (model.st[i].valid) place += pf_stream_cycles(i);
    compile = pf_compile_cycles();
    if (show)
      note($sformatf(
           {"formula: validate %0d, ID sort %0d, key pass %0d, ",
            "priority sort %0d, place %0d, compile %0d"},
           validate,
           sort,
           validate + 1,
           (sort > 493) ? sort : 493,
           place,
           compile
           ));
    return validate + sort + validate + 1 + ((sort > 493) ? sort : 493) + place + compile + 1;
  endfunction

  // Commit cycles of the last incremental commit of stream i by the formulas, with the records
  // of the given number of streams copied by the align step
  function longint pf_incr_cycles(input mode_e mode, input int unsigned i,
                                  input int unsigned copied);
    longint validate;
    longint align;
    longint place;
    longint compile;
    validate = STREAMS + 10;
    align = STREAMS + 15 * copied + 4;
    if (mode == MODE_ADD) begin
      place = pf_stream_cycles(i);
    end else begin
      place = 4;
      for (int n = 0; n < model.meta_inst[i]; n++) begin
        int unsigned worst;
        worst = 0;
        for (int p = 0; p < PORTS; p++) begin
          longint start;
          int unsigned v;
          if (!model.meta_egress[i][p]) continue;
          start = model.rec_active[p][16*i+n];
          v = pf_word(start + model.meta_len[i] - 1) - pf_word(start) + 1;
          if (pf_rmw(v) > worst) worst = pf_rmw(v);
        end
        place += 4 + worst;
      end
    end
    compile = pf_compile_cycles();
    note($sformatf(
         "formula: validate %0d, align %0d, %s %0d, compile %0d",
         validate,
         align,
         (mode == MODE_ADD) ? "add" : "remove",
         place,
         compile
         ));
    return validate + align + place + compile + 1;
  endfunction

  // Compile cycles: one cycle per word and one more per extra segment start in a word
  function longint pf_compile_cycles();
    longint worst;
    worst = 0;
    for (int p = 0; p < PORTS; p++) begin
      int unsigned starts[OCC_WORDS];
      longint cycles;
      for (int w = 0; w < OCC_WORDS; w++) starts[w] = 0;
      for (int j = 0; j < model.shadow_count(p); j++) begin
        logic [63:0] entry;
        entry = model.shadow_gcl(p, j);
        starts[entry[22:0]/(64*256)]++;
      end
      cycles = 507;
      for (int w = 0; w < OCC_WORDS; w++) if (starts[w] > 1) cycles += starts[w] - 1;
      if (cycles > worst) worst = cycles;
    end
    return worst;
  endfunction

  // The formulas must bound the measured figure
  task pf_bound(input string what, input longint bound);
    note($sformatf("%s: formula bound %0d cycles", what, bound));
    if (sw_hw_cycles > bound)
      fail($sformatf("%s took %0d cycles, above the formula's %0d", what, sw_hw_cycles, bound));
  endtask

  task pf_cycles(input string what, input int unsigned target);
    note($sformatf("%s: COMMIT_CYCLES %0d, target %0d", what, sw_hw_cycles, target));
    if (sw_hw_cycles > target)
      fail($sformatf("%s took %0d cycles, target %0d", what, sw_hw_cycles, target));
  endtask

  // Staircase behind a full background: every step reads the background of all 16 periods
  task pf_full_scan();
    sag_list l;
    commit_result_t r;
    pf_begin("perf_full_worst_scan");
    l = sag_list_gen::worst_scan(sw_cfg);
    sw_load_list(l, 1);
    sw_commit_next(MODE_FULL, 0, r);
    pf_expect(r, '0, "scan list");
    pf_full_lists("scan list");
    pf_cycles("full commit of the scan list", PF_FULL_TARGET);
    pf_bound("full commit of the scan list", pf_full_cycles(1));
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // Blockers on port 7 make the last steps fail in instance 15 and roll back 105 windows each
  task pf_full_rollback();
    sag_list l;
    commit_result_t r;
    cfg_t c;
    logic [255:0] unplaced;
    pf_begin("perf_full_worst_rollback");
    c = pf_cfg();
    c.partial = 1'b1;
    sw_apply_cfg(c);
    l = sag_list_gen::worst_rollback(sw_cfg, PF_FIRST_BLOCKED);
    sw_load_list(l, 1);
    sw_commit_next(MODE_FULL, 0, r);
    if (!r.accept) fail($sformatf("rollback list: model rejects with code %0d", r.code));

    // Only blocked steps may fail, and at least 16 of them
    unplaced = '0;
    for (int k = PF_FIRST_BLOCKED; k < WORST_STAIRS - WORST_BLOCKERS; k++)
      unplaced[WORST_BACKGROUND+k] = r.unplaced[WORST_BACKGROUND+k];
    note($sformatf("rollback list: %0d steps roll back", $countones(unplaced)));
    if ($countones(unplaced) < 16) fail("fewer than 16 steps roll back");
    if (r.unplaced != unplaced) fail("rollback list: the model leaves other streams unplaced");
    pf_cycles("full commit of the rollback list", PF_FULL_TARGET);
    pf_bound("full commit of the rollback list", pf_full_cycles(1));
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // 255 streams placed and 256 entries on every egress port
  task pf_incr_base(output sag_list l);
    commit_result_t r;
    l = sag_list_gen::worst_scan(sw_cfg);
    l.zero(PF_LAST_STEP);
    sw_load_list(l, 1);
    sw_commit_next(MODE_FULL, 0, r);
    pf_expect(r, '0, "base list");
    pf_full_lists("base list");
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // Add the last step, whose 16 instances read the whole background on seven ports
  task pf_incr_add();
    sag_list l;
    commit_result_t r;
    pf_begin("perf_incr_worst_add");
    pf_incr_base(l);
    sag_list_gen::worst_stair(l, WORST_STAIRS - 1, sw_cfg);
    sw_load_list(l);
    sw_commit_next(MODE_ADD, PF_LAST_STEP, r);
    pf_expect(r, '0, "add of the last step");
    pf_full_lists("add of the last step");
    pf_cycles("incremental add", PF_INCR_TARGET);
    pf_bound("incremental add", pf_incr_cycles(MODE_ADD, PF_LAST_STEP, STREAMS - 1));
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // Remove the last placed step, 16 windows on seven ports
  task pf_incr_remove();
    sag_list l;
    commit_result_t r;
    pf_begin("perf_incr_worst_remove");
    pf_incr_base(l);
    l.invalidate(PF_LAST_STEP - 1);
    sw_load_list(l);
    sw_commit_next(MODE_REMOVE, PF_LAST_STEP - 1, r);
    pf_expect(r, '0, "remove of a step");
    pf_cycles("incremental remove", PF_INCR_TARGET);
    pf_bound("incremental remove", pf_incr_cycles(MODE_REMOVE, PF_LAST_STEP - 1, STREAMS - 1));
    sw_compare_shadow();
    sw_wait_switch();
  endtask
endclass

task automatic perf_dispatch(input string name, output bit found);
  perf_suite suite;
  suite = new();
  found = 1;
  case (name)
    "perf_full_worst_scan": suite.pf_full_scan();
    "perf_full_worst_rollback": suite.pf_full_rollback();
    "perf_incr_worst_add": suite.pf_incr_add();
    "perf_incr_worst_remove": suite.pf_incr_remove();
    default: found = 0;
  endcase
endtask
