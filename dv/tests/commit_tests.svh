// Commit path tests

// Test code computes in 32-bit integers and reads registers as whole words.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

class commit_suite extends sw_layer;
  localparam int unsigned CT_FULL_TARGET = 250_000;
  localparam int unsigned CT_INCR_TARGET = 8_000;

  sag_list_gen ct_gen;

  // Configuration of the commit tests: classes 5 to 7 scheduled, short switch margin
  function cfg_t ct_cfg();
    cfg_t c;
    c = sag_list_gen::base_cfg();
    c.switch_margin = 23'd8192;
    return c;
  endfunction

  task ct_begin(input string name);
    note($sformatf("%s: start", name));
    apply_reset();
    sw_start();
    ct_gen = new(seed);
    sw_apply_cfg(ct_cfg());
  endtask

  // The model must see the case the test built
  function void ct_intended(commit_result_t r, bit accept, int unsigned code, int index,
                            string what);
    if (r.accept != accept || r.code != code || (index >= 0 && r.index != index))
      fail($sformatf(
           "%s: model gives accept %0d code %0d index %0d, test built %0d/%0d/%0d",
           what,
           r.accept,
           r.code,
           r.index,
           accept,
           code,
           index
           ));
  endfunction

  task ct_cycles(input string what, input int unsigned target);
    note($sformatf(
         "%s: COMMIT_CYCLES %0d, own count %0d, target %0d",
         what,
         sw_hw_cycles,
         sw_own_cycles,
         target
         ));
    if (sw_hw_cycles > target)
      fail($sformatf("%s took %0d cycles, target %0d", what, sw_hw_cycles, target));
  endtask

  // Entry words of a single stream
  function sag_list ct_single(int unsigned i, int unsigned id, logic [7:0] egress,
                              int unsigned ingress, int unsigned period, int unsigned bytes,
                              int unsigned crit, int unsigned offset, int unsigned slack);
    sag_list l;
    l = new();
    l.set_stream(i, id, egress, ingress, 7, period, bytes, crit, offset, sag_list_gen::bound_for(
                 bytes, period, sw_cfg, slack));
    return l;
  endfunction

  // Port 1 carries k isolated 8 ms windows, 60 us apart
  function void ct_isolated(sag_list l, int unsigned first, int unsigned k);
    for (int n = 0; n < k; n++)
    l.set_stream(first + n, 16'h6000 + n, 8'h02, 0, 7, 8000, 64, 3, 10_000 + n * 60_000,
                 sag_list_gen::bound_for(64, 8000, sw_cfg, 4096));
  endfunction

  // One stream end to end
  task ct_one_stream();
    sag_list l;
    commit_result_t r;
    ct_begin("commit_one_stream");
    l = ct_single(5, 16'h0042, 8'(1 << (3 % PORTS)), 0, 1000, 200, 4, 100_000, 2000);
    sw_load_list(l);
    sw_check_window();
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "one stream");
    sw_compare_shadow();
    sw_wait_switch();
    sw_check_active();
  endtask

  // Ingress port and egress mask bit at PORTS, each rejected while a list is active
  task ct_port_range();
    sag_list base;
    sag_list l;
    int unsigned opens;
    ct_begin("port_range_fault");
    if (PORTS >= PORTS_MAX) begin
      fail($sformatf("F_PORT_RANGE needs fewer than %0d ports", PORTS_MAX));
      return;
    end

    // Accept and switch to one stream each way
    base = new();
    base.set_stream(2, 16'h0051, 8'h02, 0, 7, 1000, 200, 4, 100_000, sag_list_gen::bound_for(
                    200, 1000, sw_cfg, 2000));
    base.set_stream(5, 16'h0052, 8'h01, 1, 6, 500, 128, 2, 50_000, sag_list_gen::bound_for(
                    128, 500, sw_cfg, 2000));
    sw_load_list(base);
    sw_commit_switch(MODE_FULL, 0);
    opens = window_opens;

    // Reject an ingress port at PORTS
    l = base.copy();
    l.words[5][0][26:24] = 3'(PORTS);
    sw_load_list(l);
    ct_reject_next(MODE_FULL, 0, F_PORT_RANGE, 5, $sformatf("ingress port %0d", PORTS));

    // Reject an egress mask bit at PORTS beside a legal one
    l = base.copy();
    l.words[2][0][16+PORTS] = 1'b1;
    sw_load_list(l);
    ct_reject_next(MODE_FULL, 0, F_PORT_RANGE, 2, $sformatf("egress mask bit %0d", PORTS));

    // Let the gate monitor check both ports against the kept lists for over a millisecond
    wait_cycles(600_000);
    note($sformatf("%0d windows opened after the rejections", window_opens - opens));
    if (window_opens - opens < 3) fail("kept lists opened fewer than three windows");

    // Accept a legal list with stream 2 moved
    l = base.copy();
    l.words[2][2][22:0] = 23'd300_000;
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);
    opens = window_opens;
    wait_cycles(600_000);
    if (window_opens == opens) fail("new list opened no windows");
  endtask

  // Change time long past: the switch is late, at the first boundary after acceptance
  task ct_change_past(input logic [47:0] past_sec);
    sag_list l;
    commit_result_t r;
    ct_begin($sformatf("change time at %0d s", past_sec));
    l = ct_single(3, 16'h0043, 8'h04, 1, 2000, 500, 2, 300_000, 4000);
    sw_load_list(l);
    sw_change_now = 0;
    sw_change_sec = past_sec;
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "one stream");
    sw_wait_switch();
    sw_expect(A_LATE_COUNT, '1, 32'd1, "LATE_COUNT");
    sw_expect(A_IRQ_STATUS, 32'h8, 32'h8, "IRQ_STATUS late switch");
  endtask

  // 256 streams and 4,096 instances
  task ct_full_dense();
    sag_list l;
    commit_result_t r;
    ct_begin("commit_full_dense");
    l = ct_gen.dense(sw_cfg);
    sw_load_list(l, 1);
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "dense list");
    if (r.unplaced != '0) fail("dense list left streams unplaced in the model");
    ct_cycles("full commit of 256 streams", CT_FULL_TARGET);
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // One rejected commit, then the active banks and LAST_GEN must be untouched
  task ct_reject(input mode_e mode, input int unsigned index, input logic [15:0] gen,
                 input logic [31:0] crc, input int unsigned code, input int fault_index,
                 input string what);
    commit_result_t r;
    sw_commit(mode, index, gen, crc, r);
    ct_intended(r, 0, code, fault_index, what);
    sw_check_active();
  endtask

  task ct_reject_next(input mode_e mode, input int unsigned index, input int unsigned code,
                      input int fault_index, input string what);
    ct_reject(mode, index, model.last_gen + 16'd1, model.crc32_list(), code, fault_index, what);
  endtask

  // Every validator fault code
  task ct_faults();
    sag_list base;
    sag_list l;
    cfg_t c;
    logic [31:0] words[4];
    int unsigned index;
    ct_begin("commit_faults");
    base  = ct_gen.placeable_list(10, sw_cfg, 96);

    // Stale after reset
    words = '{32'h0, 32'h0, 32'h0, 32'h0};
    for (int w = 0; w < 4; w++) words[w] = base.words[first_valid(base)][w];
    sw_write_entry(first_valid(base), words);
    ct_reject_next(MODE_ADD, first_valid(base), F_STALE, 0, "F_STALE after reset");

    // Accepted base list
    sw_load_list(base);
    sw_commit_switch(MODE_FULL, 0);

    // Incremental state checks
    index = first_valid(base);
    sw_write_entry(
        index,
        '{base.words[index][0], base.words[index][1], base.words[index][2], base.words[index][3]});
    ct_reject_next(MODE_ADD, index, F_ADD_STATE, index, "F_ADD_STATE placed entry");
    ct_reject_next(MODE_REMOVE, index, F_REMOVE_STATE, index, "F_REMOVE_STATE valid entry");
    sw_write_entry(255, '{32'h0, 32'h0, 32'h0, 32'h0});
    ct_reject_next(MODE_ADD, 255, F_MODIFIED, index, "F_MODIFIED two entries");

    // Generation
    ct_reject(MODE_FULL, 0, model.last_gen + 16'd2, model.crc32_list(), F_GEN, 0, "F_GEN");
    ct_reject(MODE_FULL, 0, model.last_gen, model.crc32_list(), F_GEN, 0, "F_GEN repeated");

    // Torn entry
    index = last_valid(base);
    sw_write_desc(index, 1, base.words[index][1]);
    ct_reject_next(MODE_FULL, 0, F_TORN, index, "F_TORN");
    sw_write_desc(index, 3, base.words[index][3]);

    // Configuration
    c = ct_cfg();
    c.hold_advance = 16'd63;
    sw_apply_cfg(c);
    ct_reject_next(MODE_FULL, 0, F_CONFIG, 0, "F_CONFIG hold advance");
    c = ct_cfg();
    c.switch_margin = 23'd4095;
    sw_apply_cfg(c);
    ct_reject_next(MODE_FULL, 0, F_CONFIG, 0, "F_CONFIG margin low");
    c.switch_margin = 23'd4_000_001;
    sw_apply_cfg(c);
    ct_reject_next(MODE_FULL, 0, F_CONFIG, 0, "F_CONFIG margin high");
    c = ct_cfg();
    c.port_cfg[2].express = 8'h60;
    sw_apply_cfg(c);
    ct_reject_next(MODE_FULL, 0, F_CONFIG, 0, "F_CONFIG class not express");
    c.port_enable[2] = 1'b0;
    c.port_cfg[2].sched = 8'h00;
    sw_apply_cfg(ct_cfg());

    // Entry, CRC, load, duplicate, placement and overflow faults on full commits
    sw_load_list(base);
    ct_reject(MODE_FULL, 0, model.last_gen + 16'd1, ~model.crc32_list(), F_CRC, 0, "F_CRC");
    for (int code = F_PORT_RANGE; code <= F_OVERFLOW; code++) begin
      int unsigned entry;
      if (code == F_CRC) continue;
      if (code == F_PORT_RANGE && PORTS == 8) begin
        note("F_PORT_RANGE cannot occur with eight ports, case not run");
        continue;
      end
      l = base.copy();
      c = ct_cfg();
      entry = ct_gen.malformed(code, l, c);
      sw_apply_cfg(c);
      sw_load_list(l);
      ct_reject_next(MODE_FULL, 0, code, (code == F_LOAD || code == F_UNPLACED) ? -1 : int'(entry),
                     $sformatf("fault code %0d", code));
      sw_apply_cfg(ct_cfg());
      sw_load_list(base);
    end

    // Several faults in one commit: order and classes
    l = base.copy();
    index = first_valid(base);
    l.words[index][0][30:28] = 3'd1;
    l.words[last_valid(base)][1][26:16] = 11'd40;
    sw_load_list(l);
    ct_reject(MODE_FULL, 0, model.last_gen + 16'd3, 32'h0, F_GEN, 0, "several faults");

    // Recover with a good list
    sw_load_list(base);
    sw_commit_switch(MODE_FULL, 0);
  endtask

  function int unsigned first_valid(sag_list l);
    for (int i = 0; i < STREAMS; i++) if (l.valid(i)) return i;
    return 0;
  endfunction

  function int unsigned last_valid(sag_list l);
    for (int i = STREAMS - 1; i >= 0; i--) if (l.valid(i)) return i;
    return 0;
  endfunction

  // A multicast stream that fits on port 2 but not on port 3
  task ct_multicast_rollback();
    sag_list l;
    commit_result_t r;
    cfg_t c;
    int unsigned slot;
    ct_begin("commit_multicast_rollback");
    l = new();
    l.set_stream(10, 16'h0A00, 8'h0C, 0, 6, 1000, 64, 3, 50_000, sag_list_gen::bound_for(
                 64, 1000, sw_cfg, 512));
    l.set_stream(20, 16'h0B00, 8'h04, 1, 7, 2000, 300, 2, 700_000, sag_list_gen::bound_for(
                 300, 2000, sw_cfg, 3000));

    // Blocker on port 3 over instance 5 of stream 10
    slot = (50_000 + 5_000_000 + int'(queue_lead(64, sw_cfg)) + 255) / 256;
    l.set_stream(11, 16'h0A01, 8'h08, 0, 7, 8000, 1500, 7, sag_list_gen::offset_at_slot(
                 slot - 10, 1500, sw_cfg), sag_list_gen::bound_for(1500, 8000, sw_cfg, 0));
    sw_load_list(l);
    ct_reject_next(MODE_FULL, 0, F_UNPLACED, 10, "multicast full on port 3");

    // Partial policy: accepted, stream 10 unplaced on both ports
    c = ct_cfg();
    c.partial = 1'b1;
    sw_apply_cfg(c);
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "multicast with partial policy");
    if (!r.unplaced[10]) fail("model placed stream 10");
    begin
      int unsigned used;
      used = 0;
      for (int s = 0; s < SLOTS; s++) used += model.occupied(2, s);
      if (used != model.meta_inst[20] * model.meta_len[20])
        fail($sformatf("model keeps %0d slots on port 2", used));
    end
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // Windows across the hypercycle end
  task ct_wrap_window();
    sag_list l;
    commit_result_t r;
    int unsigned len;
    ct_begin("commit_wrap_window");
    len = window_len(64, sw_cfg.start_guard);
    l   = new();

    // Port 4: first legal start leaves L - 1 slots before the wrap
    l.set_stream(0, 16'h0100, 8'h10, 0, 5, 8000, 64, 5, sag_list_gen::offset_at_slot(
                 SLOTS - (len - 1), 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 2048));

    // Port 5: a blocker ends L - 1 slots before the wrap
    l.set_stream(1, 16'h0101, 8'h20, 0, 7, 8000, 64, 7, sag_list_gen::offset_at_slot(
                 SLOTS - (2 * len - 1), 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    l.set_stream(2, 16'h0102, 8'h20, 0, 5, 8000, 64, 5, sag_list_gen::offset_at_slot(
                 SLOTS - (2 * len - 1), 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 4096
                 ));

    // Port 6: slot 0 taken first, the wrapping stream moves past it
    l.set_stream(3, 16'h0103, 8'h40, 0, 7, 8000, 64, 7, sag_list_gen::offset_at_slot(
                 SLOTS, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    l.set_stream(4, 16'h0104, 8'h40, 0, 5, 8000, 64, 5, sag_list_gen::offset_at_slot(
                 SLOTS - (len - 1), 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 2048));
    sw_load_list(l);
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "wrapping windows");
    if (!(model.occupied(
            4, 0
        ) && model.occupied(
            4, SLOTS - 1
        ) && model.occupied(
            5, 0
        ) && model.occupied(
            6, len
        ) && !model.occupied(
            6, 2 * len
        )))
      fail("model did not build the wrapping windows");
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // Exactly 256 entries accepted, 257 rejected with the old lists kept
  task ct_gcl_limit();
    sag_list l;
    commit_result_t r;
    ct_begin("commit_gcl_limit");
    l = new();
    ct_isolated(l, 0, 127);
    l.set_stream(127, 16'h6100, 8'h02, 0, 7, 8000, 64, 3, sag_list_gen::offset_at_slot(
                 SLOTS, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    sw_load_list(l);
    sw_commit_next(MODE_FULL, 0, r);
    ct_intended(r, 1, 0, -1, "256 entries");
    if (model.shadow_count(1) != 256)
      fail($sformatf("model builds %0d entries on port 1", model.shadow_count(1)));
    sw_compare_shadow();
    sw_wait_switch();

    l = new();
    ct_isolated(l, 0, 128);
    sw_load_list(l);
    ct_reject_next(MODE_FULL, 0, F_OVERFLOW, 1, "257 entries");
    if (model.active_count(1) != 256) fail("model lost the active list");
  endtask

  // Duplicate IDs, stale occupancy, and the duplicate check of an add
  task ct_dup_stale();
    sag_list l;
    logic [31:0] status;
    ct_begin("commit_dup_stale");
    l = new();
    for (int i = 0; i < 16; i++)
      l.set_stream(i, 16'h0700 + i, 8'(1 << (1 + i % 7)), 0, 5 + i % 3, 2000, 100 + 10 * i, i % 8,
                   20_000 + 100_000 * i, sag_list_gen::bound_for(100 + 10 * i, 2000, sw_cfg, 5000));
    l.words[9][0][15:0]  = 16'h0702;
    l.words[6][0][15:0]  = 16'h0704;
    l.words[12][0][15:0] = 16'h0702;
    sw_load_list(l);
    ct_reject_next(MODE_FULL, 0, F_DUP_ID, 9, "duplicate IDs");
    sw_read(A_STATUS, status);
    if (!status[3]) fail("STATUS.stale clear after reset and a rejected commit");

    // Add refused as stale
    l.words[9][0][15:0]  = 16'h0709;
    l.words[6][0][15:0]  = 16'h0706;
    l.words[12][0][15:0] = 16'h070C;
    sw_load_list(l);
    sw_write_entry(20, '{32'h0, 32'h0, 32'h0, 32'h0});
    ct_reject_next(MODE_ADD, 20, F_STALE, 0, "add while stale");

    // Accepted list, then an add whose ID is taken
    sw_commit_switch(MODE_FULL, 0);
    l.set_stream(20, 16'h0703, 8'h02, 0, 7, 4000, 64, 1, 30_000, sag_list_gen::bound_for(
                 64, 4000, sw_cfg, 1000));
    sw_load_list(l);
    ct_reject_next(MODE_ADD, 20, F_DUP_ID, 20, "add with a taken ID");
    l.words[20][0][15:0] = 16'h0714;
    sw_load_list(l);
    sw_commit_switch(MODE_ADD, 20);
  endtask

  // Incremental remove and add on the full dense list
  task ct_incremental();
    sag_list l;
    commit_result_t r;
    logic [63:0] filter_before[STREAMS];
    ct_begin("commit_incremental");
    l = ct_gen.dense(sw_cfg);
    sw_load_list(l, 1);
    sw_commit_switch(MODE_FULL, 0);
    for (int i = 0; i < STREAMS; i++) filter_before[i] = model.ft_active[i];

    // Remove
    l.invalidate(77);
    sw_load_list(l);
    sw_commit_next(MODE_REMOVE, 77, r);
    ct_intended(r, 1, 0, -1, "remove from the full list");
    ct_cycles("incremental remove", CT_INCR_TARGET);
    for (int i = 0; i < STREAMS; i++)
      if (i != 77 && model.shadow_filter(i) != model.ft_active[i])
        fail($sformatf("model changed filter entry %0d on a remove", i));
    sw_compare_shadow();
    sw_wait_switch();

    // Add it back
    l = ct_gen.dense(sw_cfg);
    sw_load_list(l);
    sw_commit_next(MODE_ADD, 77, r);
    ct_intended(r, 1, 0, -1, "add to the full list");
    ct_cycles("incremental add", CT_INCR_TARGET);
    for (int i = 0; i < STREAMS; i++)
      if (model.shadow_filter(i) != filter_before[i])
        fail($sformatf("model filter entry %0d differs after remove and add", i));
    sw_compare_shadow();
    sw_wait_switch();
  endtask

  // An add without room is refused, a looser one then fits
  task ct_add_nofit();
    sag_list l;
    ct_begin("commit_add_nofit");
    l = new();
    l.set_stream(0, 16'h0900, 8'h40, 0, 7, 8000, 1500, 7, sag_list_gen::offset_at_slot(
                 1000, 1500, sw_cfg), sag_list_gen::bound_for(1500, 8000, sw_cfg, 0));
    l.set_stream(1, 16'h0901, 8'h40, 2, 6, 1000, 256, 4, 300_000, sag_list_gen::bound_for(
                 256, 1000, sw_cfg, 2000));
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);

    l.set_stream(2, 16'h0902, 8'h40, 0, 5, 8000, 64, 2, sag_list_gen::offset_at_slot(
                 1010, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 3 * 256));
    sw_load_list(l);
    ct_reject_next(MODE_ADD, 2, F_UNPLACED, 2, "add without room");
    l.set_stream(2, 16'h0902, 8'h40, 0, 5, 8000, 64, 2, sag_list_gen::offset_at_slot(
                 1010, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 60 * 256));
    sw_load_list(l);
    sw_commit_switch(MODE_ADD, 2);
  endtask

  // An add whose compile overflows is rolled back
  task ct_add_overflow();
    sag_list l;
    int unsigned slot;
    ct_begin("commit_add_overflow");
    l = new();
    ct_isolated(l, 0, 127);
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);
    if (model.active_count(1) != 255) fail("model does not build 255 entries");

    l.set_stream(200, 16'h0A55, 8'h02, 0, 7, 8000, 64, 3, sag_list_gen::offset_at_slot(
                 30_100, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    sw_load_list(l);
    ct_reject_next(MODE_ADD, 200, F_OVERFLOW, 1, "add that overflows");

    // Abut window 40, the run count stays
    slot = model.shadow_record(1, 16 * 40) + window_len(64, sw_cfg.start_guard);
    l.set_stream(200, 16'h0A55, 8'h02, 0, 7, 8000, 64, 3, sag_list_gen::offset_at_slot(
                 slot, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    sw_load_list(l);
    sw_commit_switch(MODE_ADD, 200);
    if (model.active_count(1) != 255) fail("model does not keep 255 entries");
  endtask

  // A remove whose compile overflows is rolled back
  task ct_remove_overflow();
    sag_list l;
    sag_list keep;
    int unsigned len;
    int unsigned slot;
    ct_begin("commit_remove_overflow");
    len = window_len(64, sw_cfg.start_guard);
    l   = new();
    ct_isolated(l, 0, 126);
    slot = 31_000;
    for (int k = 0; k < 3; k++)
      l.set_stream(126 + k, 16'h6200 + k, 8'h02, 0, 7, 8000, 64, 3, sag_list_gen::offset_at_slot(
                   slot + k * len, 64, sw_cfg), sag_list_gen::bound_for(64, 8000, sw_cfg, 0));
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);
    if (model.active_count(1) != 255) fail("model does not build 255 entries");
    keep = l.copy();

    // Removing the middle window splits the run
    l.invalidate(127);
    sw_load_list(l);
    ct_reject_next(MODE_REMOVE, 127, F_OVERFLOW, 1, "remove that overflows");

    // Still placed, and its windows still there
    sw_load_list(keep);
    ct_reject_next(MODE_ADD, 127, F_ADD_STATE, 127, "add of the restored stream");
    sw_load_list(l);
    ct_reject_next(MODE_REMOVE, 127, F_OVERFLOW, 1, "remove again");
    sw_load_list(keep);
    sw_commit_switch(MODE_FULL, 0);

    // Removing the last window shortens the run
    l = keep.copy();
    l.invalidate(128);
    sw_load_list(l);
    sw_commit_switch(MODE_REMOVE, 128);
  endtask

  // Module swap: a stream moves from port 2 to port 5, then goes after its entry was zeroed
  task ct_module_swap();
    sag_list l;
    int unsigned index;
    ct_begin("commit_module_swap");
    l = ct_gen.sprayer(24, 6'h3F, sw_cfg);
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);

    index = 3 * 5 + 1;
    l.invalidate(index);
    sw_load_list(l);
    sw_commit_switch(MODE_REMOVE, index);

    l.words[index][0][23:16] = 8'h20;
    l.words[index][3][31] = 1'b1;
    sw_load_list(l);
    sw_commit_switch(MODE_ADD, index);

    l.zero(index);
    sw_load_list(l);
    sw_commit_switch(MODE_REMOVE, index);
  endtask

  // Cancel of a pending switch
  task ct_cancel();
    sag_list l;
    commit_result_t r;
    logic [15:0] gen;
    ct_begin("commit_cancel");
    l = ct_gen.placeable_list(12, sw_cfg, 255);
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);

    // No switch pending
    sw_write_refused(A_COMMIT, {16'd0, 8'd0, 6'd0, MODE_CANCEL}, ERR_CANCEL);

    // A change time far ahead keeps the decision away
    sw_change_now = 0;
    sw_change_sec = 48'd5000;
    l = ct_gen.placeable_list(12, sw_cfg, 255);
    sw_load_list(l);
    sw_commit_next(MODE_FULL, 0, r);
    gen = model.last_gen;
    if (r.accept) begin
      sw_write_refused(A_DESC, 32'h0, ERR_PENDING);
      sw_write_refused(A_COMMIT, {gen + 16'd1, 8'd0, 6'd0, MODE_FULL}, ERR_PENDING);
      sw_cancel();
      sw_expect(A_LAST_GEN, 32'hFFFF, {16'd0, gen}, "LAST_GEN after cancel");
      sw_write_refused(A_COMMIT, {16'd0, 8'd0, 6'd0, MODE_CANCEL}, ERR_CANCEL);
    end else fail("model rejected the list to cancel");

    // Incremental refused as stale, then a full commit
    l.invalidate(first_valid(l));
    sw_load_list(l);
    ct_reject_next(MODE_REMOVE, first_valid(l), F_STALE, 0, "remove after cancel");
    sw_change_now = 1;
    sw_commit_switch(MODE_FULL, 0);
  endtask

  // Sprayer lists with sections switched off and on
  task ct_sprayer();
    sag_list l;
    commit_result_t r;
    int unsigned modules;
    int unsigned per_section;
    int unsigned sections;
    int unsigned off_section;
    int unsigned first_on;
    int unsigned last_on;
    int unsigned entries[$];
    int unsigned left[$];
    ct_begin("commit_sprayer");

    // Draw the boom, the section to switch and the masks. Four modules per section at most
    // keep every section inside the bounds of the sprayer list.
    modules = draw("modules", 24, 6, 24);
    per_section = (modules + 5) / 6;
    sections = (modules + per_section - 1) / per_section;
    off_section = draw("section_off", 2, 0, sections - 1);
    first_on = draw("sections_on_first", 6'h3F, 0, 6'h3F) | (1 << off_section);
    last_on = draw("sections_on_last", 6'h1E, 0, 6'h3F);
    for (int m = off_section * per_section; m < (off_section + 1) * per_section && m < modules; m++)
      for (int k = 0; k < 3; k++) entries.push_back(3 * m + k);

    l = ct_gen.sprayer(modules, 6'(first_on), sw_cfg);
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);

    // Section off, one remove at a time
    left = entries;
    while (left.size() > 0) begin
      int unsigned pick;
      int unsigned index;
      pick  = draw("remove_pick", 0, 0, left.size() - 1);
      index = left[pick];
      left.delete(pick);
      l.invalidate(index);
      sw_load_list(l);
      sw_commit_next(MODE_REMOVE, index, r);
      ct_intended(r, 1, 0, -1, "section off");
      if (left.size() == 0) sw_compare_shadow();
      sw_wait_switch();
    end

    // Section back one add at a time, then a full commit of other sections
    l = ct_gen.sprayer(modules, 6'(first_on), sw_cfg);
    left = entries;
    while (left.size() > 0) begin
      int unsigned pick;
      int unsigned index;
      pick  = draw("add_pick", 0, 0, left.size() - 1);
      index = left[pick];
      left.delete(pick);
      sw_write_entry(index, '{l.words[index][0], l.words[index][1], l.words[index][2],
                              l.words[index][3]});
      sw_commit_next(MODE_ADD, index, r);
      if (left.size() == entries.size() - 1) sw_compare_shadow();
      if (r.accept) sw_wait_switch();
    end
    l = ct_gen.sprayer(modules, 6'(last_on), sw_cfg);
    sw_load_list(l);
    sw_commit_switch(MODE_FULL, 0);
  endtask

  // Random lists on the run's seed
  function int unsigned ct_pick(string what, int unsigned lo, int unsigned hi);
    int unsigned value;
    value = ct_gen.pick(lo, hi);
    note($sformatf("draw %s %0d", what, value));
    return value;
  endfunction

  // Print the valid entries of a list as drawn
  function void ct_print_list(sag_list l);
    for (int i = 0; i < STREAMS; i++)
      if (l.valid(i))
        note($sformatf("draw entry %0d words 0x%08h 0x%08h 0x%08h 0x%08h", i, l.words[i][0],
                       l.words[i][1], l.words[i][2], l.words[i][3]));
  endfunction

  task ct_random();
    sag_list l;
    commit_result_t r;
    cfg_t c;
    ct_begin("commit_random");
    for (int round = 0; round < 4; round++) begin
      c = ct_cfg();
      c.start_guard = 11'(ct_pick("start_guard", 64, 2047));
      c.hold_advance = 16'(ct_pick("hold_advance", 64, 6000));
      c.arrival_late = 16'(ct_pick("arrival_late", 0, 3000));
      c.partial = 1'(ct_pick("partial", 0, 1));
      sw_apply_cfg(c);
      l = ct_gen.random_list(ct_pick("streams", 4, 40), sw_cfg, 255);
      if (ct_pick("malformed", 0, 3) == 0) begin
        int unsigned bad;
        bad = ct_gen.malformed(ct_pick("fault", F_MASK, F_OVERFLOW), l, c);
        note($sformatf("draw malformed entry %0d", bad));
      end
      ct_print_list(l);
      sw_apply_cfg(c);
      sw_load_list(l);
      sw_commit_next(MODE_FULL, 0, r);
      if (!r.accept) continue;
      sw_compare_shadow();
      sw_wait_switch();

      // Remove one placed stream
      for (int i = 0; i < STREAMS; i++)
      if (model.placed[i]) begin
        l.invalidate(i);
        sw_load_list(l);
        sw_commit_next(MODE_REMOVE, i, r);
        if (r.accept) begin
          sw_compare_shadow();
          sw_wait_switch();
        end
        break;
      end
    end
  endtask
endclass

task automatic commit_dispatch(input string name, output bit found);
  commit_suite suite;
  suite = new();
  found = 1;
  case (name)
    "commit_one_stream": suite.ct_one_stream();
    "port_range_fault": suite.ct_port_range();
    "commit_full_dense": suite.ct_full_dense();
    "commit_change_past": suite.ct_change_past(1);
    "commit_change_zero": suite.ct_change_past(0);
    "commit_faults": suite.ct_faults();
    "commit_multicast_rollback": suite.ct_multicast_rollback();
    "commit_wrap_window": suite.ct_wrap_window();
    "commit_gcl_limit": suite.ct_gcl_limit();
    "commit_dup_stale": suite.ct_dup_stale();
    "commit_incremental": suite.ct_incremental();
    "commit_add_nofit": suite.ct_add_nofit();
    "commit_add_overflow": suite.ct_add_overflow();
    "commit_remove_overflow": suite.ct_remove_overflow();
    "commit_module_swap": suite.ct_module_swap();
    "commit_cancel": suite.ct_cancel();
    "commit_sprayer": suite.ct_sprayer();
    "commit_random": suite.ct_random();
    default: found = 0;
  endcase
endtask
