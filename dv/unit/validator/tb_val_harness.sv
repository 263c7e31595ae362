// Validator harness with its own reference checks

`timescale 1ps / 1ps

module tb_val_harness
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned BUDGET = STREAMS + 44;
  localparam int unsigned PERIODS[5] = '{500, 1000, 2000, 4000, 8000};

  // Expected result of one validate pass
  typedef struct {
    int unsigned code;
    int unsigned index;
    logic [31:0] classes;
  } result_t;

  logic                 start;
  mode_e                mode;
  logic   [  IDX_W-1:0] index;
  logic   [       15:0] gen;
  logic   [       15:0] last_gen;
  logic   [       31:0] crc;
  cfg_t                 cfg;
  logic   [STREAMS-1:0] open;
  logic   [STREAMS-1:0] modified;
  logic   [STREAMS-1:0] placed;
  logic                 stale;
  logic                 done;
  logic                 fault;
  fault_e               fault_code;
  logic   [        7:0] fault_index;
  logic   [       31:0] fault_classes;
  logic                 key_start;
  logic                 key_done;
  logic                 desc_en;
  logic   [  IDX_W-1:0] desc_idx;
  desc_t                desc_data;
  logic                 load_en;
  logic   [ ITEM_W-1:0] load_item;

  desc_t                mem           [STREAMS];
  logic   [ ITEM_W-1:0] loads         [      $];
  int                   errors;
  int                   checks;
  int                   max_cycles;
  logic   [       31:0] seen_classes;

  sag_validator #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_mode         (mode),
      .i_index        (index),
      .i_gen          (gen),
      .i_last_gen     (last_gen),
      .i_crc          (crc),
      .i_ccfg         (cfg),
      .i_open         (open),
      .i_modified     (modified),
      .i_placed       (placed),
      .i_stale        (stale),
      .o_done         (done),
      .o_fault        (fault),
      .o_fault_code   (fault_code),
      .o_fault_index  (fault_index),
      .o_fault_classes(fault_classes),
      .i_key_start    (key_start),
      .o_key_done     (key_done),
      .o_desc_en      (desc_en),
      .o_desc_idx     (desc_idx),
      .i_desc_data    (desc_data),
      .o_load_en      (load_en),
      .o_load_item    (load_item)
  );

  initial begin
    start        = 1'b0;
    key_start    = 1'b0;
    mode         = MODE_FULL;
    index        = '0;
    gen          = 16'd1;
    last_gen     = 16'd0;
    crc          = '0;
    open         = '0;
    modified     = '0;
    placed       = '0;
    stale        = 1'b0;
    errors       = 0;
    checks       = 0;
    max_cycles   = 0;
    seen_classes = '0;
    foreach (mem[i]) begin
      mem[i] = '0;
    end
  end

  // Descriptor RAM, garbage when not read
  always @(posedge i_clk) begin
    if (desc_en) begin
      desc_data <= mem[desc_idx];
    end else begin
      desc_data <= {$urandom(), $urandom(), $urandom(), $urandom()};
    end
  end

  // Record every sorter load
  always @(posedge i_clk) begin
    if (load_en) begin
      loads.push_back(load_item);
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR: validator(%0d, %0d): %s", PORTS, STREAMS, what);
  endtask

  // Ethernet CRC-32, byte at a time
  function automatic logic [31:0] crc_bytes(input logic [31:0] c, input logic [7:0] b);
    c = c ^ {24'd0, b};
    for (int k = 0; k < 8; k++) begin
      c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return c;
  endfunction

  function automatic logic [31:0] model_crc();
    logic [ 31:0] c;
    logic [127:0] d;
    c = '1;
    for (int e = 0; e < int'(STREAMS); e++) begin
      d = mem[e];
      for (int b = 0; b < 16; b++) begin
        c = crc_bytes(c, d[8*b+:8]);
      end
    end
    return ~c;
  endfunction

  function automatic bit model_crc_selftest();
    string        s;
    logic  [31:0] c;
    s = "123456789";
    c = '1;
    for (int i = 0; i < s.len(); i++) begin
      c = crc_bytes(c, s[i]);
    end
    return (~c == 32'hCBF4_3926);
  endfunction

  // Stream quantities in plain integers
  function automatic int unsigned slots_of(input int unsigned bytes);
    return (8 * (bytes + 20) + int'(cfg.start_guard) + 255) / 256;
  endfunction

  function automatic int unsigned lag_of(input int unsigned bytes);
    return int'(cfg.arrival_late) + 8 * (bytes + 8) + int'(cfg.fwd_latency);
  endfunction

  function automatic int unsigned code_of(input int unsigned period_us);
    for (int k = 0; k < 5; k++) begin
      if (period_us == PERIODS[k]) begin
        return k;
      end
    end
    return 4;
  endfunction

  function automatic bit period_legal(input int unsigned period_us);
    foreach (PERIODS[k]) begin
      if (period_us == PERIODS[k]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Entry faults of one valid entry as a bitmap of codes
  function automatic logic [31:0] entry_faults(input desc_t d);
    logic [31:0] f;
    int unsigned ing;
    int unsigned eg;
    int unsigned per;
    f   = '0;
    ing = d.ingress;
    eg  = d.egress;
    per = d.period_us * 1000;
    if (ing >= PORTS || (eg >> PORTS) != 0) f[8] = 1;
    if (eg == 0 || eg[ing]) f[9] = 1;
    if (!cfg.port_enable[ing] || (eg & ~int'(cfg.port_enable)) != 0) f[10] = 1;
    if (d.bytes < 64 || d.bytes > 1522) f[12] = 1;
    if (!period_legal(d.period_us)) f[13] = 1;
    if (!(f[8] || f[12] || f[13])) begin
      for (int p = 0; p < int'(PORTS); p++) begin
        if (eg[p] && !cfg.port_cfg[p].sched[d.cls]) f[11] = 1;
      end
      if (d.offset_ns >= per) f[14] = 1;
      if (d.bound_ns < lag_of(d.bytes) + 256 * slots_of(d.bytes)) f[15] = 1;
      if (d.bound_ns > per) f[16] = 1;
    end
    return f;
  endfunction

  function automatic bit config_bad();
    if (cfg.hold_advance < 64) return 1;
    if (cfg.start_guard < 16) return 1;
    if (cfg.switch_margin < 4096 || cfg.switch_margin > 4_000_000) return 1;
    for (int p = 0; p < int'(PORTS); p++) begin
      if (cfg.port_enable[p] && (cfg.port_cfg[p].sched & ~cfg.port_cfg[p].express) != 0) return 1;
    end
    return 0;
  endfunction

  // Whole validate pass in order of the fault table
  function automatic result_t model_validate();
    result_t            r;
    bit                 incr;
    logic        [31:0] f;
    int unsigned        load       [PORTS];
    bit                 found;
    int                 first_torn;
    int                 first_mod;
    int                 ent_code;
    int                 ent_index;
    int                 load_port;
    bit                 crc_bad;
    bit                 dup;

    r.code    = 0;
    r.index   = 0;
    r.classes = '0;
    incr = (mode == MODE_ADD) || (mode == MODE_REMOVE);

    // Commit-level faults
    first_torn = -1;
    first_mod  = -1;
    for (int i = STREAMS - 1; i >= 0; i--) begin
      if (open[i]) first_torn = i;
      if (incr && (modified[i] != (i == int'(index)))) first_mod = i;
    end
    if (gen != 16'(last_gen + 1)) r.classes[1] = 1;
    if (first_torn >= 0) r.classes[2] = 1;
    if (config_bad()) r.classes[3] = 1;
    if (incr && stale) r.classes[4] = 1;
    if (first_mod >= 0) r.classes[5] = 1;
    if (mode == MODE_ADD && (!mem[index].valid || placed[index])) r.classes[6] = 1;
    if (mode == MODE_REMOVE && (mem[index].valid || !placed[index])) r.classes[7] = 1;

    // Entry faults and loads
    ent_code  = 0;
    ent_index = 0;
    foreach (load[p]) load[p] = 0;
    for (int i = 0; i < int'(STREAMS); i++) begin
      if (!mem[i].valid) continue;
      f = entry_faults(mem[i]);
      r.classes |= f;
      if (f != 0 && ent_code == 0) begin
        for (int k = 16; k >= 8; k--) begin
          if (f[k]) ent_code = k;
        end
        ent_index = i;
      end
      if (!(f[8] || f[12] || f[13])) begin
        for (int p = 0; p < int'(PORTS); p++) begin
          if (mem[i].egress[p]) begin
            load[p] += (8_000_000 / (mem[i].period_us * 1000)) * slots_of(mem[i].bytes);
          end
        end
      end
    end
    crc_bad = (model_crc() != crc);
    if (crc_bad) r.classes[17] = 1;
    load_port = -1;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (load[p] > cfg.load_ceiling[p]) load_port = p;
    end
    if (load_port >= 0) r.classes[18] = 1;

    // Added ID against every other valid entry, only on a clean pass
    dup = 0;
    if (mode == MODE_ADD && r.classes == 0) begin
      for (int i = 0; i < int'(STREAMS); i++) begin
        if (i != int'(index) && mem[i].valid && mem[i].id == mem[index].id) dup = 1;
      end
      if (dup) r.classes[19] = 1;
    end

    found = 0;
    for (int k = 1; k <= 7 && !found; k++) begin
      if (r.classes[k]) begin
        r.code  = k;
        r.index = (k == 2) ? first_torn : (k == 5) ? first_mod : (k >= 6) ? int'(index) : 0;
        found   = 1;
      end
    end
    if (!found && ent_code != 0) begin
      r.code  = ent_code;
      r.index = ent_index;
      found   = 1;
    end
    if (!found && crc_bad) begin
      r.code = 17;
      found  = 1;
    end
    if (!found && load_port >= 0) begin
      r.code  = 18;
      r.index = load_port;
      found   = 1;
    end
    if (!found && dup) begin
      r.code  = 19;
      r.index = index;
    end
    return r;
  endfunction

  // Items of the ID pass and the key pass
  function automatic void model_id_items(output logic [ITEM_W-1:0] q[$]);
    q = {};
    for (int i = 0; i < int'(STREAMS); i++) begin
      if (mem[i].valid) q.push_back({40'd0, mem[i].id, 8'(i)});
    end
  endfunction

  function automatic void model_key_items(output logic [ITEM_W-1:0] q[$]);
    int unsigned slack;
    q = {};
    for (int i = 0; i < int'(STREAMS); i++) begin
      if (!mem[i].valid) continue;
      slack = mem[i].bound_ns - lag_of(mem[i].bytes) - 256 * slots_of(mem[i].bytes);
      q.push_back(
          {14'd0, 3'(7 - mem[i].crit), 3'(code_of(mem[i].period_us)), 20'(slack), mem[i].id, 8'(i)
          });
    end
  endfunction

  // Run one validate pass and compare with the model
  task automatic validate(input string name, output result_t got);
    result_t              exp;
    logic    [ITEM_W-1:0] exp_loads[$];
    int                   cycles;

    exp   = model_validate();
    loads = {};
    @(posedge i_clk);
    start <= 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
    cycles = 1;
    while (!done) begin
      @(posedge i_clk);
      cycles++;
      if (cycles > 4 * BUDGET) begin
        fail($sformatf("%s: no done", name));
        return;
      end
    end
    if (cycles > max_cycles) max_cycles = cycles;
    if (cycles > BUDGET) begin
      fail($sformatf("%s: %0d cycles, budget %0d", name, cycles, BUDGET));
    end
    checks++;
    got.code    = fault_code;
    got.index   = fault_index;
    got.classes = fault_classes;
    seen_classes |= fault_classes;
    if (fault_code != exp.code || fault_index != exp.index || fault_classes != exp.classes
        || fault != (exp.code != 0)) begin
      fail($sformatf(
           "%s: got code %0d index %0d classes %h, expected %0d %0d %h",
           name,
           fault_code,
           fault_index,
           fault_classes,
           exp.code,
           exp.index,
           exp.classes
           ));
    end

    // ID items in a full pass, none in an incremental one
    @(posedge i_clk);
    if (mode == MODE_FULL) begin
      model_id_items(exp_loads);
    end else begin
      exp_loads = {};
    end
    compare_loads(exp_loads, {name, " ID items"});
    $display("validator(%0d, %0d): %s, mode %0d, code %0d index %0d classes %h, %0d cycles", PORTS,
             STREAMS, name, mode, fault_code, fault_index, fault_classes, cycles);
  endtask

  task automatic compare_loads(input logic [ITEM_W-1:0] exp_loads[$], input string name);
    if (loads.size() != exp_loads.size()) begin
      fail($sformatf("%s: %0d loads, expected %0d", name, loads.size(), exp_loads.size()));
      return;
    end
    foreach (exp_loads[i]) begin
      if (loads[i] !== exp_loads[i]) begin
        fail($sformatf("%s: load %0d is %h, expected %h", name, i, loads[i], exp_loads[i]));
        return;
      end
    end
  endtask

  // Run the key pass on a clean list and check that the results held
  task automatic key_pass(input string name);
    logic   [ITEM_W-1:0] exp_loads      [$];
    fault_e              code_before;
    logic   [      31:0] classes_before;
    int                  cycles;

    code_before    = fault_code;
    classes_before = fault_classes;
    model_key_items(exp_loads);
    loads = {};
    @(posedge i_clk);
    key_start <= 1'b1;
    @(posedge i_clk);
    key_start <= 1'b0;
    cycles = 1;
    while (!key_done) begin
      @(posedge i_clk);
      cycles++;
      if (done) fail($sformatf("%s: validate done in the key pass", name));
      if (cycles > 4 * BUDGET) begin
        fail($sformatf("%s: no key done", name));
        return;
      end
    end
    if (cycles > BUDGET) fail($sformatf("%s: key pass took %0d cycles", name, cycles));
    @(posedge i_clk);
    compare_loads(exp_loads, {name, " key items"});
    if (fault_code != code_before || fault_classes != classes_before) begin
      fail($sformatf("%s: results changed by the key pass", name));
    end
    $display("validator(%0d, %0d): %s, key pass of %0d items, %0d cycles", PORTS, STREAMS, name,
             loads.size(), cycles);
  endtask

  // Configuration with scheduled classes express on every port
  task automatic clean_config();
    cfg = '0;
    cfg.port_enable = '1;
    cfg.arrival_early = 16'd500;
    cfg.arrival_late = 16'd500;
    cfg.fwd_latency = 16'd1000;
    cfg.start_guard = 11'd64;
    cfg.hold_advance = 16'd1024;
    cfg.switch_margin = POS_W'(65_536);
    for (int p = 0; p < int'(PORTS_MAX); p++) begin
      cfg.port_cfg[p].dflt    = 8'hFF;
      cfg.port_cfg[p].sched   = 8'h80 | 8'($urandom_range(255));
      cfg.port_cfg[p].express = cfg.port_cfg[p].sched | 8'($urandom_range(255));
      cfg.load_ceiling[p]     = SLOT_W'(31_250);
    end
    // Random timing terms, still inside their register fields
    if ($urandom_range(2) == 0) begin
      cfg.arrival_late = 16'($urandom_range(65535));
      cfg.fwd_latency  = 16'($urandom_range(65535));
      cfg.start_guard  = 11'($urandom_range(2047, 16));
    end
  endtask

  // One valid entry that passes every check
  function automatic desc_t clean_entry(input int unsigned id, input bit light);
    desc_t             d;
    int unsigned       per;
    int unsigned       need;
    int unsigned       hi;
    logic        [7:0] common;
    d         = {$urandom(), $urandom(), $urandom(), $urandom()};
    d.valid   = 1'b1;
    d.id      = 16'(id);
    d.ingress = 3'($urandom_range(PORTS - 1));
    d.egress  = '0;
    while (d.egress == 0) begin
      for (int p = 0; p < int'(PORTS); p++) begin
        if (p != int'(d.ingress) && $urandom_range(2) == 0) d.egress[p] = 1'b1;
      end
    end
    common = 8'hFF;
    for (int p = 0; p < int'(PORTS); p++) begin
      if (d.egress[p]) common &= cfg.port_cfg[p].sched;
    end
    do begin
      d.cls = 3'($urandom_range(7));
    end while (!common[d.cls]);
    d.period_us = 14'(PERIODS[light?$urandom_range(4, 3) : $urandom_range(4)]);
    per = d.period_us * 1000;
    if (light) begin
      d.bytes = 11'($urandom_range(64, 300));
    end else begin
      d.bytes = 11'($urandom_range(1) ? $urandom_range(64, 200) : $urandom_range(64, 1522));
    end
    d.offset_ns = 23'($urandom_range(per - 1));
    need = lag_of(d.bytes) + 256 * slots_of(d.bytes);
    hi = (per < 1_048_575) ? per : 1_048_575;
    unique case ($urandom_range(
        3
    ))
      0: d.bound_ns = 20'(need);
      1: d.bound_ns = 20'(hi);
      default: d.bound_ns = 20'($urandom_range(hi, need));
    endcase
    return d;
  endfunction

  // Loads that each valid entry adds to its egress ports
  function automatic int unsigned port_load(input int unsigned p);
    int unsigned s;
    s = 0;
    for (int i = 0; i < int'(STREAMS); i++) begin
      if (mem[i].valid && mem[i].egress[p]) begin
        s += (8_000_000 / (mem[i].period_us * 1000)) * slots_of(mem[i].bytes);
      end
    end
    return s;
  endfunction

  // Random clean list of about n valid entries, with written and unwritten invalid ones
  task automatic clean_list(input int n, input bit light);
    int unsigned ids  [$];
    int unsigned slots[$];
    bit          over;
    for (int i = 0; i < int'(STREAMS); i++) begin
      slots.push_back(i);
      ids.push_back(i * 37 + 11);
    end
    slots.shuffle();
    ids.shuffle();
    foreach (mem[i]) begin
      if ($urandom_range(1)) begin
        mem[i] = '0;
      end else begin
        mem[i] = {$urandom(), $urandom(), $urandom(), $urandom()};
        mem[i].valid = 1'b0;
      end
    end
    for (int k = 0; k < n && k < int'(STREAMS); k++) begin
      mem[slots[k]] = clean_entry(ids[k], light);
      over = 0;
      for (int p = 0; p < int'(PORTS); p++) begin
        if (port_load(p) > cfg.load_ceiling[p]) over = 1;
      end
      if (over) mem[slots[k]].valid = 1'b0;
    end
    open     = '0;
    modified = '0;
    placed   = '0;
    stale    = 1'b0;
    mode     = MODE_FULL;
    index    = '0;
    last_gen = 16'($urandom());
    gen      = last_gen + 16'd1;
    crc      = model_crc();
  endtask

  function automatic int pick_valid();
    int q[$];
    foreach (mem[i]) begin
      if (mem[i].valid) q.push_back(i);
    end
    if (q.size() == 0) return -1;
    return q[$urandom_range(q.size()-1)];
  endfunction

  // Break one entry with the named entry fault
  task automatic inject_entry(input int i, input int unsigned code);
    int unsigned per;
    int unsigned need;
    mem[i].valid = 1'b1;
    unique case (code)
      8: begin
        if ($urandom_range(1)) mem[i].ingress = 3'($urandom_range(7, PORTS));
        else mem[i].egress[$urandom_range(7, PORTS)] = 1'b1;
      end
      9: begin
        if ($urandom_range(1)) mem[i].egress = '0;
        else mem[i].egress[mem[i].ingress] = 1'b1;
      end
      10: begin
        cfg.port_enable[mem[i].ingress] = 1'b0;
      end
      11: begin
        for (int p = 0; p < int'(PORTS); p++) begin
          if (mem[i].egress[p]) cfg.port_cfg[p].sched[mem[i].cls] = 1'b0;
        end
      end
      12:
      mem[i].bytes = $urandom_range(1) ? 11'($urandom_range(63)) : 11'($urandom_range(2047, 1523));
      13: begin
        do begin mem[i].period_us =
            14'($urandom_range(1) ? $urandom_range(16383) : 500 * $urandom_range(16));
            end while (period_legal(mem[i].period_us));
      end
      14: begin
        per = mem[i].period_us * 1000;
        mem[i].offset_ns = 23'($urandom_range(1) ? per : $urandom_range(8_388_607, per));
      end
      15: begin
        need = lag_of(mem[i].bytes) + 256 * slots_of(mem[i].bytes);
        mem[i].bound_ns = 20'($urandom_range(1) ? need - 1 : $urandom_range(need - 1));
      end
      16: begin
        mem[i].period_us = 14'($urandom_range(1) ? 500 : 1000);
        per = mem[i].period_us * 1000;
        mem[i].offset_ns = 23'($urandom_range(per - 1));
        mem[i].bound_ns = 20'($urandom_range(1) ? per + 1 : $urandom_range(1_048_575, per + 1));
      end
      default: ;
    endcase
  endtask

  // Commit-level fault of the named code
  int config_pick = -1;

  task automatic inject_commit(input int unsigned code);
    int i;
    unique case (code)
      1: gen = last_gen + 16'($urandom_range(1) ? 0 : $urandom_range(65535, 2));
      2: begin
        for (int k = 0; k <= int'($urandom_range(2)); k++) begin
          open[$urandom_range(STREAMS-1)] = 1'b1;
        end
      end
      3: begin
        unique case (config_pick >= 0 ? config_pick : $urandom_range(
            4
        ))
          0: cfg.hold_advance = 16'($urandom_range(63));
          3: cfg.start_guard = 11'($urandom_range(15));
          1: cfg.switch_margin = POS_W'($urandom_range(4095));
          2: cfg.switch_margin = POS_W'($urandom_range(8_388_607, 4_000_001));
          default: begin
            i = $urandom_range(PORTS - 1);
            cfg.port_enable[i] = 1'b1;
            cfg.port_cfg[i].express[$urandom_range(7)] = 1'b0;
            cfg.port_cfg[i].sched = 8'hFF;
          end
        endcase
      end
      17: crc = crc ^ (32'd1 << $urandom_range(31));
      18: begin
        i = $urandom_range(PORTS - 1);
        if (port_load(i) > 0) cfg.load_ceiling[i] = SLOT_W'(port_load(i) - 1);
      end
      default: ;
    endcase
  endtask

  // Incremental commit around one named entry, clean unless broken below
  task automatic incremental_setup(input bit add);
    int k;
    k = $urandom_range(STREAMS - 1);
    index = IDX_W'(k);
    mode = add ? MODE_ADD : MODE_REMOVE;
    for (int i = 0; i < int'(STREAMS); i++) begin
      placed[i] = mem[i].valid && ($urandom_range(3) != 0);
    end
    if (add) begin
      mem[k] = clean_entry(16'hF000 + 16'(k), 1'b1);
      placed[k] = 1'b0;
    end else begin
      mem[k].valid = 1'b0;
      placed[k] = 1'b1;
    end
    modified = '0;
    modified[k] = 1'b1;
    crc = model_crc();
  endtask

  // Give the named entry the ID of another valid entry
  task automatic copy_id();
    int j;
    j = pick_valid();
    if (j >= 0 && j != int'(index)) begin
      mem[index].id = mem[j].id;
    end
    crc = model_crc();
  endtask

  // Check that the pass reported the code that was injected
  task automatic expect_code(input result_t got, input int unsigned code, input string name);
    if (got.code != code) begin
      fail($sformatf("%s: injected code %0d, reported %0d", name, code, got.code));
    end
  endtask

  // Clean full commit of about n entries, then the key pass
  task automatic scen_clean(input int n, input bit light);
    result_t got;
    clean_config();
    clean_list(n, light);
    validate($sformatf("clean list of %0d", n), got);
    if (got.code == 0) begin
      key_pass($sformatf("clean list of %0d", n));
    end else begin
      fail("clean list rejected");
    end
  endtask

  // One fault of the named code on a clean list
  task automatic scen_code(input int unsigned code);
    result_t got;
    int      i;
    string   name;
    // Every port number is in range at eight ports
    if (code == 8 && PORTS >= 8) begin
      code = 9;
    end
    name = $sformatf("code %0d", code);
    clean_config();
    clean_list(STREAMS / 2, code != 18);
    if (code >= 8 && code <= 16) begin
      i = pick_valid();
      if (i < 0) begin
        mem[0] = clean_entry(16'h7777, 1'b1);
        i = 0;
      end
      inject_entry(i, code);
      crc = model_crc();
    end else if (code >= 4 && code <= 7) begin
      incremental_setup(code != 7 && (code == 6 || $urandom_range(1)));
      unique case (code)
        4: stale = 1'b1;
        5: begin
          if ($urandom_range(1)) modified[$urandom_range(STREAMS-1)] = 1'b1;
          else modified[index] = 1'b0;
        end
        6: begin
          if ($urandom_range(1)) mem[index].valid = 1'b0;
          else placed[index] = 1'b1;
          crc = model_crc();
        end
        default: begin
          if ($urandom_range(1)) mem[index].valid = 1'b1;
          else placed[index] = 1'b0;
          crc = model_crc();
        end
      endcase
    end else if (code == 19) begin
      incremental_setup(1'b1);
      copy_id();
    end else begin
      inject_commit(code);
    end
    validate(name, got);
    expect_code(got, code, name);
  endtask

  // Several faults at once, entry and commit level
  task automatic scen_multi(input int round);
    result_t     got;
    int unsigned codes[$];
    int          n;
    clean_config();
    clean_list($urandom_range(STREAMS), $urandom_range(1));
    if ($urandom_range(2) == 0) begin
      incremental_setup($urandom_range(1));
    end
    n = $urandom_range(1, 6);
    for (int k = 0; k < n; k++) begin
      int code;
      code = $urandom_range(8, 16);
      if (code == 8 && PORTS == 8) code = 9;
      if (pick_valid() >= 0) begin
        inject_entry($urandom_range(1) ? pick_valid() : $urandom_range(STREAMS - 1), code);
      end
    end
    crc = model_crc();
    if ($urandom_range(1)) inject_commit($urandom_range(1) ? 17 : 18);
    if ($urandom_range(2) == 0) inject_commit($urandom_range(1, 3));
    if (mode != MODE_FULL && $urandom_range(2) == 0) stale = 1'b1;
    if (mode != MODE_FULL && $urandom_range(2) == 0) modified[$urandom_range(STREAMS-1)] = 1'b1;
    validate($sformatf("several faults %0d", round), got);
  endtask

  // Incremental commits, clean or with a duplicate ID
  task automatic scen_incremental(input int round);
    result_t got;
    bit      add;
    add = (round % 3) != 2;
    clean_config();
    clean_list($urandom_range(STREAMS - 1), 1'b1);
    incremental_setup(add);
    if (add && (round % 3) == 1) copy_id();
    validate($sformatf("%s %0d", add ? "add" : "remove", round), got);
  endtask

  // Port loads exactly at and one above the ceiling
  task automatic scen_load(input int round);
    result_t     got;
    int unsigned load;
    clean_config();
    clean_list(STREAMS, 1'b0);
    for (int p = 0; p < int'(PORTS); p++) begin
      load = port_load(p);
      if (load > 0) begin
        cfg.load_ceiling[p] = SLOT_W'(load);
        if ($urandom_range(3) == 0) cfg.load_ceiling[p] = SLOT_W'(load - 1);
      end
    end
    validate($sformatf("load edge %0d", round), got);
  endtask

endmodule
