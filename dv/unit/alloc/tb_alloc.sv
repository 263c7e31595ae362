// Allocator unit testbench

`timescale 1ps / 1ps

module tb_alloc;
  import sag_pkg::*;
  import alloc_model_pkg::*;

  localparam int unsigned CLK_PS = 1876;
  localparam int unsigned WATCHDOG = 12_000_000;
  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned REC_W = IDX_W + INST_W;
  localparam int unsigned FULL_BUDGET = 190_000;
  localparam int unsigned INCR_BUDGET = 6_000;

  logic                                     clk;
  logic                                     rst_n;
  string                                    test;
  int                                       seed;
  int                                       cycle;
  int                                       errors;

  // Reference model
  alloc_model                               m;

  // Allocator ports
  cfg_t                                     ccfg;
  logic                                     clear_start;
  logic                                     clear_done;
  logic                                     place_start;
  mode_e                                    place_mode;
  logic       [  IDX_W-1:0]                 place_index;
  logic                                     place_done;
  logic                                     place_fail;
  logic       [  IDX_W-1:0]                 place_fail_index;
  logic                                     accept;
  logic                                     revert;
  logic                                     revert_done;
  logic                                     cancel;
  logic                                     swapped;
  logic                                     sort_rd_en;
  logic       [  IDX_W-1:0]                 sort_rd_pos;
  logic       [ ITEM_W-1:0]                 sort_rd_item;
  logic       [    IDX_W:0]                 sort_count;
  logic                                     desc_en;
  logic       [  IDX_W-1:0]                 desc_idx;
  desc_t                                    desc_data;
  logic       [  PORTS-1:0]                 cmp_en;
  logic       [  PORTS-1:0][OCC_ADDR_W-1:0] cmp_addr;
  logic       [  PORTS-1:0][          63:0] cmp_data;
  logic       [  PORTS-1:0]                 rec_en;
  logic       [  PORTS-1:0]                 rec_we;
  logic       [  PORTS-1:0][     REC_W-1:0] rec_addr;
  logic       [  PORTS-1:0][    SLOT_W-1:0] rec_wdata;
  logic       [  PORTS-1:0][    SLOT_W-1:0] rec_rdata;
  logic       [  PORTS-1:0]                 act_en;
  logic       [  PORTS-1:0][     REC_W-1:0] act_addr;
  logic       [  PORTS-1:0]                 act_gnt;
  logic       [  PORTS-1:0][    SLOT_W-1:0] act_rdata;
  logic       [STREAMS-1:0]                 placed;
  logic       [STREAMS-1:0]                 unplaced;
  logic                                     stale;

  // Behavioural memories around the allocator
  desc_t                                    desc_mem         [STREAMS];
  desc_t                                    model_desc       [STREAMS];
  int                                       sort_list        [      $];
  logic       [ SLOT_W-1:0]                 shadow_rec       [  PORTS] [RECS];
  logic       [ SLOT_W-1:0]                 active_rec       [  PORTS] [RECS];
  int                                       grant_pct;
  logic                                     remove_running;

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = !clk;
  end

  sag_alloc #(
    .PORTS  (PORTS),
    .STREAMS(STREAMS)
  ) u_dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_ccfg            (ccfg),
    .i_clear_start     (clear_start),
    .o_clear_done      (clear_done),
    .i_place_start     (place_start),
    .i_place_mode      (place_mode),
    .i_place_index     (place_index),
    .o_place_done      (place_done),
    .o_place_fail      (place_fail),
    .o_place_fail_index(place_fail_index),
    .i_accept          (accept),
    .i_revert          (revert),
    .o_revert_done     (revert_done),
    .i_cancel          (cancel),
    .i_swapped         (swapped),
    .o_sort_rd_en      (sort_rd_en),
    .o_sort_rd_pos     (sort_rd_pos),
    .i_sort_rd_item    (sort_rd_item),
    .i_sort_count      (sort_count),
    .o_desc_en         (desc_en),
    .o_desc_idx        (desc_idx),
    .i_desc_data       (desc_data),
    .i_cmp_occ_en      (cmp_en),
    .i_cmp_occ_addr    (cmp_addr),
    .o_cmp_occ_data    (cmp_data),
    .o_rec_en          (rec_en),
    .o_rec_we          (rec_we),
    .o_rec_addr        (rec_addr),
    .o_rec_wdata       (rec_wdata),
    .i_rec_rdata       (rec_rdata),
    .o_rec_act_en      (act_en),
    .o_rec_act_addr    (act_addr),
    .i_rec_act_gnt     (act_gnt),
    .i_rec_act_rdata   (act_rdata),
    .o_placed          (placed),
    .o_unplaced        (unplaced),
    .o_stale           (stale)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Descriptor RAM, one cycle latency
  always @(posedge clk) begin
    if (desc_en) desc_data <= desc_mem[desc_idx];
    if (desc_en && remove_running) begin
      $error("descriptor read during a remove");
      errors++;
    end
  end

  // Sorted list, junk above the stream index
  always @(posedge clk) begin
    if (sort_rd_en) begin
      if (int'(sort_rd_pos) >= sort_list.size()) begin
        $error("sorted read past the count at %0d", sort_rd_pos);
        errors++;
      end else begin
        sort_rd_item <= {$urandom(), 24'($urandom()), 8'(sort_list[sort_rd_pos])};
      end
    end
  end

  // Shadow and active records, the active bank grants part of the time
  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rec_en[p] && rec_we[p]) shadow_rec[p][rec_addr[p]] <= rec_wdata[p];
      if (rec_en[p] && !rec_we[p]) rec_rdata[p] <= shadow_rec[p][rec_addr[p]];
      if (act_en[p] && act_gnt[p]) act_rdata[p] <= active_rec[p][act_addr[p]];
      if (!act_en[p] || !act_gnt[p]) act_rdata[p] <= SLOT_W'($urandom());
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < PORTS; p++) act_gnt[p] <= ($urandom_range(99) < grant_pct);
  end

  // Search words and instances of lane 0, for the cycle report
  int stat_words;
  int stat_searches;
  int stat_places;

  always @(posedge clk) begin
    if (u_dut.g_lane[0].u_lane.issue) stat_words++;
    if (u_dut.g_lane[0].u_lane.i_search) stat_searches++;
    if (u_dut.g_lane[0].u_lane.i_place) stat_places++;
  end

  // Records that lane 0 copies in an align, against the streams written since the last one
  int stat_copies;
  bit rec_changed[STREAMS];
  bit align_due;

  always @(posedge clk) begin
    if (act_en[0] && act_gnt[0]) stat_copies++;
  end

  function automatic int expected_copies();
    int n;
    n = 0;
    if (!align_due) return 0;
    for (int i = 0; i < STREAMS; i++) n += (m.placed[i] && rec_changed[i]) ? MAX_INST : 0;
    return n;
  endfunction

  task automatic check_copies(string what, int expected);
    $display("  %s: align copied %0d records on lane 0, expected %0d", what, stat_copies, expected);
    if (stat_copies != expected) begin
      $error("%s: align copied %0d records, expected %0d", what, stat_copies, expected);
      errors++;
    end
    if (align_due) begin
      foreach (rec_changed[i]) rec_changed[i] = 1'b0;
      align_due = 1'b0;
    end
  endtask

  task automatic report_stats(string what, int cycles);
    $display("  %s: lane 0 read %0d words for %0d searches and %0d windows", what, stat_words,
             stat_searches, stat_places);
    if (stat_searches > 0) begin
      $display("  %s: %0d cycles beyond the words per search", what,
               (cycles - stat_words) / stat_searches);
    end
  endtask

  // Cycle counter of one operation, waiting for clear, place or revert done
  typedef enum int {
    W_CLEAR,
    W_PLACE,
    W_REVERT
  } wait_e;

  function automatic logic done_of(wait_e which);
    case (which)
      W_CLEAR: return clear_done;
      W_PLACE: return place_done;
      default: return revert_done;
    endcase
  endfunction

  task automatic wait_for(wait_e which, output int cycles);
    cycles = 0;
    while (!done_of(
        which
    )) begin
      @(posedge clk);
      #1;
      cycles++;
    end
  endtask

  task automatic pulse(ref logic sig);
    sig = 1'b1;
    @(posedge clk);
    #1;
    sig = 1'b0;
  endtask

  // Descriptor that passes the validator with the given slack in ns
  function automatic desc_t make_desc(int bytes, int period_us, int offset, int slack,
                                      bit [7:0] egress);
    desc_t d;
    int    lead;
    int    len;
    d           = '0;
    d.valid     = 1'b1;
    d.id        = 16'($urandom());
    d.egress    = egress;
    d.period_us = 14'(period_us);
    d.bytes     = 11'(bytes);
    d.offset_ns = 23'(offset);
    d.crit      = 3'($urandom());
    lead        = m.late + 8 * (bytes + 8) + m.fwd;
    len         = m.window_len(d);
    d.bound_ns  = 20'(lead + len * 256 + slack);
    if (int'(d.bound_ns) > period_us * 1000) d.bound_ns = 20'(period_us * 1000);
    return d;
  endfunction

  // Offset whose earliest queue time is exactly on the given slot
  function automatic int aligned_offset(int bytes, int slot);
    return slot * 256 - (m.late + 8 * (bytes + 8) + m.fwd);
  endfunction

  function automatic bit [7:0] random_mask(int max_ports);
    bit [7:0] m;
    m = '0;
    while (m == '0) begin
      for (int p = 0; p < max_ports; p++) m[p] = ($urandom_range(99) < 30);
    end
    return m;
  endfunction

  function automatic desc_t random_desc(int dense);
    int periods[5] = '{500, 1000, 2000, 4000, 8000};
    int per;
    int slack;
    int bytes;
    per = (dense != 0) ? 500 : periods[$urandom_range(4)];
    bytes = $urandom_range(99) < 20 ? (($urandom_range(1) == 1) ? 64 : 1522) :
        $urandom_range(64, 1522);
    slack = ($urandom_range(99) < 50) ? $urandom_range(0, 20_000) : per * 1000;
    return make_desc(
        bytes,
        per,
        $urandom_range(
            per * 1000 - 1
        ),
        slack,
        (dense != 0) ? random_mask(
            2
        ) : random_mask(
            PORTS)
    );
  endfunction

  // Compare occupancy, records and flags with the model
  logic [63:0] occ_seen[PORTS][OCC_WORDS];

  function automatic int compare_state(string what);
    logic [63:0] expect_word;
    int          bad_words;
    int          bad_recs;
    int          bad_flags;
    bad_words = 0;
    bad_recs  = 0;
    bad_flags = 0;
    for (int w = 0; w < OCC_WORDS; w++) begin
      for (int p = 0; p < PORTS; p++) begin
        expect_word = '0;
        for (int j = 0; j < 64; j++) begin
          if (w * 64 + j < NSLOTS) expect_word[j] = m.occ[p][w*64+j];
        end
        if (occ_seen[p][w] !== expect_word) begin
          if (bad_words < 5) begin
            $display("  %s: port %0d word %0d is %h, model %h", what, p, w, occ_seen[p][w],
                     expect_word);
          end
          bad_words++;
        end
      end
    end
    for (int i = 0; i < STREAMS; i++) begin
      if (placed[i] !== m.placed[i] || unplaced[i] !== m.unplaced[i]) begin
        if (bad_flags < 5) begin
          $display("  %s: stream %0d placed %b unplaced %b, model %b %b", what, i, placed[i],
                   unplaced[i], m.placed[i], m.unplaced[i]);
        end
        bad_flags++;
      end
      if (!m.placed[i]) continue;
      for (int n = 0; n < m.count_of[i]; n++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (!m.mask_of[i][p]) continue;
          if (int'(shadow_rec[p][i*MAX_INST+n]) !== m.rec[p][i*MAX_INST+n]) begin
            if (bad_recs < 5) begin
              $display("  %s: record port %0d stream %0d instance %0d is %0d, model %0d", what, p,
                       i, n, shadow_rec[p][i*MAX_INST+n], m.rec[p][i*MAX_INST+n]);
            end
            bad_recs++;
          end
        end
      end
    end
    if (bad_words + bad_recs + bad_flags != 0) begin
      $error("%s: %0d occupancy words, %0d records and %0d flags differ", what, bad_words,
             bad_recs, bad_flags);
      return 1;
    end
    $display("  %s: occupancy, records and flags match the model", what);
    return 0;
  endfunction

  // One checker process reads every occupancy word through the compiler port
  string check_what;
  event  check_go;
  event  check_end;

  initial begin
    cmp_en   = '0;
    cmp_addr = '0;
    forever begin
      @(check_go);
      for (int w = 0; w < OCC_WORDS; w++) begin
        cmp_en = '1;
        for (int p = 0; p < PORTS; p++) cmp_addr[p] = OCC_ADDR_W'(w);
        @(posedge clk);
        #1;
        cmp_en = '0;
        for (int p = 0; p < PORTS; p++) occ_seen[p][w] = cmp_data[p];
      end
      errors += compare_state(check_what);
      ->check_end;
    end
  end

  task automatic check_state(string what);
    check_what = what;
    ->check_go;
    @(check_end);
  endtask

  // Clear, as the commit does it
  task automatic do_clear();
    int cycles;
    clear_start = 1'b1;
    @(posedge clk);
    #1;
    clear_start = 1'b0;
    if (!stale) begin
      $error("stale not set at the start of the clear");
      errors++;
    end
    wait_for(W_CLEAR, cycles);
    m.clear_occ();
    $display("  clear took %0d cycles", cycles + 1);
    @(posedge clk);
    #1;
  endtask

  // Full placement of the sorted list
  task automatic do_full(string what, output int cycles);
    int first_fail;
    sort_count = (IDX_W + 1)'(sort_list.size());
    place_mode = MODE_FULL;
    stat_words = 0;
    stat_searches = 0;
    stat_places = 0;
    pulse(place_start);
    wait_for(W_PLACE, cycles);
    cycles++;
    foreach (rec_changed[i]) rec_changed[i] = 1'b1;
    align_due  = 1'b1;
    model_desc = desc_mem;
    first_fail = m.full(sort_list, model_desc);
    if (place_fail !== (first_fail >= 0) || (first_fail >= 0 && int'(place_fail_index) != first_fail)) begin
      $error("%s: fail %b index %0d, model %0d", what, place_fail, place_fail_index, first_fail);
      errors++;
    end
    $display("  %s: %0d streams placed in %0d cycles, first unplaced %0d", what, sort_list.size(),
             cycles, first_fail);
    @(posedge clk);
    #1;
  endtask

  // Clear, place and accept, the switch comes later
  task automatic do_commit(string what, output int cycles);
    do_clear();
    do_full(what, cycles);
    pulse(accept);
    if (stale) begin
      $error("stale still set after an accepted m.full commit");
      errors++;
    end
  endtask

  // Swap the record banks
  task automatic do_swap();
    logic [SLOT_W-1:0] keep;
    for (int p = 0; p < PORTS; p++) begin
      for (int r = 0; r < RECS; r++) begin
        keep = active_rec[p][r];
        active_rec[p][r] = shadow_rec[p][r];
        shadow_rec[p][r] = keep;
      end
    end
    pulse(swapped);
    align_due = 1'b1;
  endtask

  task automatic do_add(int idx, output bit ok, output int cycles);
    int copies;
    copies      = expected_copies();
    stat_copies = 0;
    place_mode  = MODE_ADD;
    place_index = IDX_W'(idx);
    pulse(place_start);
    wait_for(W_PLACE, cycles);
    cycles++;
    check_copies($sformatf("add %0d", idx), copies);
    rec_changed[idx] = 1'b1;
    ok = m.place(idx, desc_mem[idx]);
    m.placed[idx] = ok;
    if (place_fail !== !ok || (!ok && int'(place_fail_index) != idx)) begin
      $error("add %0d: fail %b index %0d, model ok %b", idx, place_fail, place_fail_index, ok);
      errors++;
    end
    $display("  add %0d: placed %b in %0d cycles", idx, ok, cycles);
    @(posedge clk);
    #1;
  endtask

  task automatic do_remove(int idx, output int cycles);
    int copies;
    copies = expected_copies();
    stat_copies = 0;
    desc_mem[idx] = '0;
    remove_running = 1'b1;
    place_mode = MODE_REMOVE;
    place_index = IDX_W'(idx);
    pulse(place_start);
    wait_for(W_PLACE, cycles);
    cycles++;
    remove_running = 1'b0;
    check_copies($sformatf("remove %0d", idx), copies);
    if (m.walk(idx, 1'b0) != 0) begin
      $error("model remove of %0d cleared a free slot", idx);
      errors++;
    end
    if (place_fail) begin
      $error("remove %0d reported a failure", idx);
      errors++;
    end
    $display("  remove %0d in %0d cycles", idx, cycles);
    @(posedge clk);
    #1;
  endtask

  task automatic do_revert(int idx, bit was_add);
    int cycles;
    pulse(revert);
    wait_for(W_REVERT, cycles);
    void'(m.walk(idx, !was_add));
    $display("  revert of %s %0d in %0d cycles", was_add ? "add" : "remove", idx, cycles + 1);
    @(posedge clk);
    #1;
  endtask

  // Set the latched timing registers in the design and the model
  task automatic set_timing(int arrival_late, int fwd_latency, int start_guard);
    m.late = arrival_late;
    m.fwd = fwd_latency;
    m.guard = start_guard;
    ccfg = '0;
    ccfg.arrival_late = 16'(arrival_late);
    ccfg.fwd_latency = 16'(fwd_latency);
    ccfg.start_guard = 11'(start_guard);
  endtask

  task automatic wipe_descs();
    foreach (desc_mem[i]) desc_mem[i] = '0;
    sort_list.delete();
  endtask

  function automatic int random_slot_of(int p, int idx);
    return m.rec[p][idx*MAX_INST];
  endfunction

  // Tests

  task automatic t_clear();
    int cycles;
    if (!stale) begin
      $error("stale not set after reset");
      errors++;
    end
    wipe_descs();
    for (int i = 0; i < 40; i++) begin
      desc_mem[i] = random_desc(0);
      sort_list.push_back(i);
    end
    do_commit("fill", cycles);
    check_state("after fill");
    do_clear();
    check_state("after clear");
    pulse(cancel);
    if (!stale) begin
      $error("stale not set by a cancel");
      errors++;
    end
  endtask

  // A window across the hypercycle end
  task automatic t_wrap();
    int cycles;
    int len;
    int slot;
    wipe_descs();
    desc_mem[0] = make_desc(1522, 8000, 7_999_500, 100_000, 8'b0000_0001);
    len = m.window_len(desc_mem[0]);
    slot = NSLOTS - 10 - len;
    desc_mem[1] = make_desc(1522, 8000, aligned_offset(1522, slot), 0, 8'b0000_0010);
    desc_mem[2] = make_desc(1100, 8000, aligned_offset(1100, slot - 5), 0, 8'b0000_0010);
    desc_mem[3] = make_desc(1522, 8000, aligned_offset(1522, slot + 2), 200_000, 8'b0000_0010);
    sort_list = '{0, 1, 2, 3};
    do_commit("wrap", cycles);
    check_state("wrap");
    $display("  wrap: stream 0 starts at %0d, stream 3 at %0d", m.rec[0][0], m.rec[1][3*MAX_INST]);
    if (!m.placed[0] || !m.placed[3] || m.rec[1][3*MAX_INST] != NSLOTS - 10) begin
      $error("wrap: stream 3 should start at %0d and wrap", NSLOTS - 10);
      errors++;
    end
  endtask

  // Exactly L - 1 free slots before the end, then the run carries into word 0
  task automatic t_wrap_edge();
    int cycles;
    int len;
    wipe_descs();
    len = m.window_len(make_desc(1000, 8000, 0, 0, 8'h1));
    desc_mem[0] = make_desc(1000, 8000, aligned_offset(1000, NSLOTS - (len - 1) - len), 0, 8'h1);
    desc_mem[1] =
        make_desc(1000, 8000, aligned_offset(1000, NSLOTS - (len - 1) - len), 300_000, 8'h1);
    desc_mem[2] = make_desc(1000, 8000, 7_000_000, 900_000, 8'h1);
    sort_list = '{0, 2, 1};
    do_commit("wrap edge", cycles);
    check_state("wrap edge");
    if (!m.placed[1] || m.rec[0][MAX_INST] != NSLOTS - (len - 1)) begin
      $error("wrap edge: stream 1 should start at %0d", NSLOTS - (len - 1));
      errors++;
    end
  endtask

  // A multicast stream that fits on one port only leaves no trace
  task automatic t_multicast();
    int cycles;
    int slot;
    wipe_descs();
    desc_mem[0] = make_desc(500, 500, 120_000, 255, 8'b0000_0110);
    slot = int'(m.instance_of(desc_mem[0], 5).first);
    desc_mem[1] = make_desc(200, 8000, aligned_offset(200, slot + 1), 0, 8'b0000_0100);
    desc_mem[2] = make_desc(64, 1000, 3_000, 5_000, 8'b1000_0000);
    sort_list = '{1, 0, 2};
    do_commit("multicast", cycles);
    check_state("multicast");
    if (m.placed[0] || !unplaced[0] || place_fail_index != 0) begin
      $error("multicast: stream 0 should be unplaced");
      errors++;
    end
  endtask

  // Smallest, largest and zero-slack frames
  task automatic t_sizes();
    int cycles;
    int sizes  [5] = '{64, 1522, 76, 108, 1516};
    wipe_descs();
    for (int i = 0; i < 5; i++) begin
      desc_mem[2*i] =
          make_desc(sizes[i], 4000, aligned_offset(sizes[i], 100 + 300 * i), 0, 8'(1 << i));
      desc_mem[2*i+1] = make_desc(sizes[i], 1000, 10_000 * i + 17, 255, 8'(1 << (7 - i)));
      sort_list.push_back(2 * i);
      sort_list.push_back(2 * i + 1);
    end
    do_commit("sizes", cycles);
    check_state("sizes");
    for (int i = 0; i < 5; i++) begin
      if (!m.placed[2*i] || m.rec[i][2*i*MAX_INST] != 100 + 300 * i) begin
        $error("sizes: %0d bytes not at its only legal slot", sizes[i]);
        errors++;
      end
    end
  endtask

  // Random lists of growing size
  task automatic t_random();
    int cycles;
    int sizes  [4] = '{17, 96, 200, 256};
    foreach (sizes[k]) begin
      set_timing($urandom_range(3000), $urandom_range(3000), $urandom_range(2047));
      wipe_descs();
      for (int i = 0; i < STREAMS; i++) begin
        if ($urandom_range(99) < 80) desc_mem[i] = random_desc(0);
      end
      for (int i = 0; i < STREAMS; i++) begin
        if (desc_mem[i].valid && sort_list.size() < sizes[k]) sort_list.push_back(i);
      end
      sort_list.shuffle();
      do_commit($sformatf("random %0d", sizes[k]), cycles);
      check_state($sformatf("random %0d", sizes[k]));
      if (cycles > FULL_BUDGET) begin
        $error("random %0d: %0d cycles above %0d", sizes[k], cycles, FULL_BUDGET);
        errors++;
      end
    end
  endtask

  // 256 streams of 16 instances each on two ports, far beyond capacity
  task automatic t_dense();
    int cycles;
    set_timing(2000, 1000, 2047);
    wipe_descs();
    for (int i = 0; i < STREAMS; i++) begin
      desc_mem[i] = random_desc(1);
      desc_mem[i].bound_ns = 20'(500_000);
      sort_list.push_back(i);
    end
    sort_list.shuffle();
    do_commit("dense", cycles);
    check_state("dense");
    $display("  dense: CYCLES %0d for 256 streams and 4096 instances", cycles);
    report_stats("dense", cycles);
    if (cycles > FULL_BUDGET) begin
      $error("dense: %0d cycles above %0d", cycles, FULL_BUDGET);
      errors++;
    end
  endtask

  // Long scans: every instance searches past the windows of all earlier streams
  task automatic t_heavy();
    int cycles;
    set_timing(0, 0, 2047);
    wipe_descs();
    for (int i = 0; i < STREAMS; i++) begin
      desc_mem[i] = make_desc(64, 500, (i * 1_953) % 500_000, 500_000,
                              (i % 2 == 0) ? 8'b0000_0011 : 8'b0000_0001);
      sort_list.push_back(i);
    end
    do_commit("heavy", cycles);
    check_state("heavy");
    $display("  heavy: CYCLES %0d for 256 streams and 4096 instances", cycles);
    report_stats("heavy", cycles);
    if (cycles > FULL_BUDGET) begin
      $error("heavy: %0d cycles above %0d", cycles, FULL_BUDGET);
      errors++;
    end
  endtask

  // Every stream released together, so each instance scans past all earlier windows
  task automatic t_crowd();
    int cycles;
    set_timing(0, 0, 1100);
    wipe_descs();
    for (int i = 0; i < STREAMS; i++) begin
      desc_mem[i] = make_desc(64, 500, 1000, 500_000, (i % 2 == 0) ? 8'b0000_0011 : 8'b0000_0001);
      sort_list.push_back(i);
    end
    do_commit("crowd", cycles);
    check_state("crowd");
    $display("  crowd: CYCLES %0d for 256 streams and 4096 instances", cycles);
    report_stats("crowd", cycles);
    if (cycles > FULL_BUDGET) begin
      $error("crowd: %0d cycles above %0d", cycles, FULL_BUDGET);
      errors++;
    end
  endtask

  // Adds, removes and reverts against a placed schedule
  task automatic t_incremental();
    int cycles;
    int worst;
    int idx;
    int spare  [$];
    bit ok;
    wipe_descs();
    for (int i = 0; i < STREAMS; i++) begin
      desc_mem[i] = random_desc(0);
      if (i % 4 != 0) sort_list.push_back(i);
      else spare.push_back(i);
    end
    sort_list.shuffle();
    do_commit("base", cycles);
    check_state("base");
    do_swap();
    worst = 0;
    for (int round = 0; round < 12; round++) begin
      if (round % 3 == 0) begin
        idx = spare.pop_front();
        do_add(idx, ok, cycles);
        check_state($sformatf("add %0d", idx));
        if (ok && round % 2 == 0) begin
          do_revert(idx, 1'b1);
          check_state($sformatf("revert add %0d", idx));
        end else if (ok) begin
          pulse(accept);
          do_swap();
        end
      end else begin
        do begin
          idx = $urandom_range(STREAMS - 1);
        end while (!m.placed[idx]);
        do_remove(idx, cycles);
        check_state($sformatf("remove %0d", idx));
        if (round % 2 == 1) begin
          do_revert(idx, 1'b0);
          desc_mem[idx] = model_desc[idx];
          check_state($sformatf("revert remove %0d", idx));
        end else begin
          pulse(accept);
          do_swap();
        end
      end
      if (cycles > worst) worst = cycles;
    end
    // An add with no legal start is refused
    idx = spare.pop_front();
    desc_mem[idx] = make_desc(1522, 500, 1000, 0, 8'b0000_0011);
    do_add(idx, ok, cycles);
    check_state("add after removes");
    if (cycles > worst) worst = cycles;
    $display("  incremental: CYCLES %0d worst placement of an add or remove", worst);
    if (worst > INCR_BUDGET) begin
      $error("incremental: %0d cycles above %0d", worst, INCR_BUDGET);
      errors++;
    end
  endtask

  // An add that fails on its last instance
  task automatic t_add_fail();
    int cycles;
    int slot;
    bit ok;
    wipe_descs();
    desc_mem[0] = make_desc(700, 500, 40_000, 255, 8'b0001_0001);
    slot = int'(m.instance_of(desc_mem[0], 15).first);
    desc_mem[1] = make_desc(200, 8000, aligned_offset(200, slot), 0, 8'b0001_0000);
    desc_mem[2] = make_desc(100, 2000, 5_000, 50_000, 8'b0011_0000);
    sort_list = '{1, 2};
    do_commit("add fail base", cycles);
    check_state("add fail base");
    do_swap();
    do_add(0, ok, cycles);
    check_state("add fail");
    if (ok || !place_fail || place_fail_index != 0) begin
      $error("add fail: the add should have failed");
      errors++;
    end
    do_revert(0, 1'b1);
    check_state("revert after a failed add");
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    test   = "dense";
    seed   = 1;
    void'($value$plusargs("TEST=%s", test));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    $display("tb_alloc: test %s seed %0d", test, seed);
    rst_n = 1'b0;
    clear_start = 1'b0;
    place_start = 1'b0;
    place_mode = MODE_FULL;
    place_index = '0;
    accept = 1'b0;
    revert = 1'b0;
    cancel = 1'b0;
    swapped = 1'b0;
    sort_count = '0;
    grant_pct = 70;
    remove_running = 1'b0;
    m = new();
    align_due = 1'b1;
    foreach (rec_changed[i]) rec_changed[i] = 1'b1;
    set_timing(1500, 800, 300);
    m.reset_all();
    wipe_descs();
    foreach (shadow_rec[p, r]) begin
      shadow_rec[p][r] = SLOT_W'($urandom());
      active_rec[p][r] = SLOT_W'($urandom());
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    case (test)
      "clear":       t_clear();
      "wrap":        t_wrap();
      "wrap_edge":   t_wrap_edge();
      "multicast":   t_multicast();
      "sizes":       t_sizes();
      "random":      t_random();
      "dense":       t_dense();
      "heavy":       t_heavy();
      "crowd":       t_crowd();
      "incremental": t_incremental();
      "add_fail":    t_add_fail();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    repeat (5) @(posedge clk);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors", errors);
    $finish;
  end

endmodule
