// Commit reference model

`timescale 1ps / 1ps

// The model computes in 32- and 64-bit integers and takes descriptor words apart.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

package sag_ref_pkg;
  import sag_pkg::*;

  localparam int unsigned STREAMS_MAX = 256;
  localparam int unsigned RECORDS = STREAMS_MAX * MAX_INST;
  localparam longint CYCLE = 64'd8_000_000;

  typedef struct packed {
    logic         accept;
    logic [7:0]   code;
    logic [7:0]   index;
    logic [31:0]  classes;
    logic [255:0] unplaced;
  } commit_result_t;

  // Decoded descriptor fields
  typedef struct {
    bit          valid;
    int unsigned id;
    int unsigned egress;
    int unsigned ingress;
    int unsigned cls;
    int unsigned period_us;
    int unsigned bytes;
    int unsigned crit;
    longint      offset;
    longint      bound;
  } stream_t;

  // Window arithmetic on latched registers
  function automatic int unsigned window_len(int unsigned bytes, int unsigned guard);
    return (8 * (bytes + 20) + guard + 255) / 256;
  endfunction

  function automatic longint queue_lead(int unsigned bytes, cfg_t cfg);
    return longint'(cfg.arrival_late) + longint'(cfg.fwd_latency) + 8 * longint'(bytes + 8);
  endfunction

  function automatic bit period_legal(int unsigned period_us);
    return period_us == 500 || period_us == 1000 || period_us == 2000 || period_us == 4000
        || period_us == 8000;
  endfunction

  function automatic int unsigned period_log(int unsigned period_us);
    case (period_us)
      500: return 0;
      1000: return 1;
      2000: return 2;
      4000: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic stream_t decode(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2,
                                     logic [31:0] w3);
    stream_t s;
    s.valid = w3[31];
    s.id = w0[15:0];
    s.egress = w0[23:16];
    s.ingress = w0[26:24];
    s.cls = w0[30:28];
    s.period_us = w1[13:0];
    s.bytes = w1[26:16];
    s.crit = w1[30:28];
    s.offset = longint'(w2[22:0]);
    s.bound = longint'(w3[19:0]);
    return s;
  endfunction

  // CRC-32, reflected 0xEDB88320, one byte
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    logic [31:0] c;
    c = crc ^ {24'd0, data};
    for (int b = 0; b < 8; b++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
    return c;
  endfunction

  class sag_ref_model;
    int unsigned ports;
    int unsigned streams;

    // Registers as written and as latched by the last commit
    cfg_t cfg;
    cfg_t lcfg;
    cfg_t active_cfg;
    cfg_t pending_cfg;

    // Descriptor window and entry vectors
    logic [31:0] desc[STREAMS_MAX][4];
    bit written[STREAMS_MAX];
    bit open_entry[STREAMS_MAX];
    bit modified[STREAMS_MAX];

    // Commit state kept between commits
    logic [15:0] last_gen;
    bit stale;
    bit pending;
    bit active_valid;
    bit placed[STREAMS_MAX];
    logic [255:0] unplaced_vec;
    logic [7:0] meta_egress[STREAMS_MAX];
    int unsigned meta_inst[STREAMS_MAX];
    int unsigned meta_len[STREAMS_MAX];
    bit occ[PORTS_MAX][SLOTS];
    bit occ_saved[PORTS_MAX][SLOTS];

    // Banks
    logic [63:0] gcl_shadow[PORTS_MAX][GCL_DEPTH];
    logic [63:0] gcl_active[PORTS_MAX][GCL_DEPTH];
    int unsigned count_shadow[PORTS_MAX];
    int unsigned count_active[PORTS_MAX];
    logic [63:0] ft_shadow[STREAMS_MAX];
    logic [63:0] ft_active[STREAMS_MAX];
    int unsigned rec_shadow[PORTS_MAX][RECORDS];
    int unsigned rec_active[PORTS_MAX][RECORDS];

    // Scratch for the last commit
    stream_t st[STREAMS_MAX];
    int unsigned order[$];

    // Last commit, for functional coverage
    int unsigned commits;
    mode_e last_mode;
    int unsigned last_index;
    commit_result_t last_result;

    function new(int unsigned port_count = 8, int unsigned stream_count = 256);
      ports   = port_count;
      streams = stream_count;
      reset();
    endfunction

    // Reset state
    function void reset();
      cfg = default_cfg();
      lcfg = cfg;
      active_cfg = cfg;
      pending_cfg = cfg;
      last_gen = 0;
      stale = 1;
      pending = 0;
      active_valid = 0;
      unplaced_vec = '0;
      for (int i = 0; i < STREAMS_MAX; i++) begin
        for (int w = 0; w < 4; w++) desc[i][w] = '0;
        written[i] = 0;
        open_entry[i] = 0;
        modified[i] = 0;
        placed[i] = 0;
        meta_egress[i] = 0;
        meta_inst[i] = 0;
        meta_len[i] = 0;
        ft_shadow[i] = '0;
        ft_active[i] = '0;
      end
      for (int p = 0; p < PORTS_MAX; p++) begin
        count_shadow[p] = 0;
        count_active[p] = 0;
        for (int s = 0; s < SLOTS; s++) occ[p][s] = 0;
      end
    endfunction

    static function cfg_t default_cfg();
      cfg_t c;
      c = '0;
      c.port_enable = 8'hFF;
      c.arrival_early = 16'd500;
      c.arrival_late = 16'd500;
      c.fwd_latency = 16'd1000;
      c.start_guard = 11'd64;
      c.hold_advance = 16'd1024;
      c.switch_margin = 23'd65536;
      c.nominal_inc = RST_NOMINAL_INC;
      c.inc_min = 8'd1;
      c.inc_max = 8'd3;
      c.holdover = 32'd533_000;
      c.block_threshold = 8'd16;
      for (int p = 0; p < PORTS_MAX; p++) begin
        c.port_cfg[p] = RST_PORT_CFG;
        c.load_ceiling[p] = SLOTS[SLOT_W-1:0];
      end
      return c;
    endfunction

    function void set_cfg(cfg_t c);
      cfg = c;
    endfunction

    // Descriptor writes
    function void write_desc_word(int unsigned i, int unsigned w, logic [31:0] data);
      desc[i][w] = data;
      written[i] = 1;
      modified[i] = 1;
      open_entry[i] = (w != 3);
    endfunction

    function logic [31:0] crc32_list();
      logic [31:0] crc;
      crc = 32'hFFFF_FFFF;
      for (int i = 0; i < streams; i++)
      for (int w = 0; w < 4; w++)
      for (int b = 0; b < 4; b++) crc = crc32_byte(crc, desc[i][w][8*b+:8]);
      return ~crc;
    endfunction

    // Derived stream quantities
    function int unsigned instances(int unsigned i);
      return 8000 / st[i].period_us;
    endfunction

    function int unsigned len_of(int unsigned i);
      return window_len(st[i].bytes, lcfg.start_guard);
    endfunction

    function longint slack_of(int unsigned i);
      return st[i].bound - queue_lead(st[i].bytes, lcfg) - 256 * longint'(len_of(i));
    endfunction

    // Legal start range of instance n, before reduction
    function void start_range(int unsigned i, int unsigned n, output longint first,
                              output longint last);
      longint release_ns;
      longint earliest;
      longint deadline;
      release_ns = st[i].offset + longint'(n) * 1000 * longint'(st[i].period_us);
      earliest = release_ns + queue_lead(st[i].bytes, lcfg);
      deadline = release_ns + st[i].bound;
      first = (earliest + 255) / 256;
      last = deadline / 256 - longint'(len_of(i));
    endfunction

    // Validate pass, duplicate check included
    function void validate(mode_e mode, int unsigned index, logic [15:0] gen, logic [31:0] crc,
                           ref logic [31:0] classes, ref int code, ref int unsigned fault_index);
      longint load[PORTS_MAX];
      int unsigned port_mask;

      port_mask = (1 << ports) - 1;
      for (int p = 0; p < PORTS_MAX; p++) load[p] = 0;
      for (int i = 0; i < streams; i++)
      st[i] = decode(desc[i][0], desc[i][1], desc[i][2], desc[i][3]);

      // Commit-level checks
      if (gen != last_gen + 16'd1) note(F_GEN, 0, classes, code, fault_index);
      for (int i = 0; i < streams; i++)
      if (open_entry[i]) begin
        note(F_TORN, i, classes, code, fault_index);
        break;
      end
      if (config_bad()) note(F_CONFIG, 0, classes, code, fault_index);
      if (mode != MODE_FULL) begin
        if (stale) note(F_STALE, 0, classes, code, fault_index);
        for (int i = 0; i < streams; i++)
        if (modified[i] != (i == index)) begin
          note(F_MODIFIED, i, classes, code, fault_index);
          break;
        end
      end
      if (mode == MODE_ADD && (!st[index].valid || placed[index]))
        note(F_ADD_STATE, index, classes, code, fault_index);
      if (mode == MODE_REMOVE && (st[index].valid || !placed[index]))
        note(F_REMOVE_STATE, index, classes, code, fault_index);

      // Entry checks
      for (int i = 0; i < streams; i++) begin
        bit range_bad;
        bit bytes_bad;
        bit period_bad;
        longint period_ns;
        if (!st[i].valid) continue;
        range_bad  = st[i].ingress >= ports || (st[i].egress & ~port_mask) != 0;
        bytes_bad  = st[i].bytes < MIN_BYTES || st[i].bytes > MAX_BYTES;
        period_bad = !period_legal(st[i].period_us);
        period_ns  = 1000 * longint'(st[i].period_us);
        if (range_bad) note(F_PORT_RANGE, i, classes, code, fault_index);
        if (st[i].egress == 0 || st[i].egress[st[i].ingress])
          note(F_MASK, i, classes, code, fault_index);
        if (!lcfg.port_enable[st[i].ingress] || (st[i].egress & ~lcfg.port_enable) != 0)
          note(F_PORT_DISABLED, i, classes, code, fault_index);
        if (!range_bad && !bytes_bad && !period_bad) begin
          for (int p = 0; p < ports; p++)
          if (st[i].egress[p] && !lcfg.port_cfg[p].sched[st[i].cls]) begin
            note(F_CLASS, i, classes, code, fault_index);
            break;
          end
        end
        if (bytes_bad) note(F_BYTES, i, classes, code, fault_index);
        if (period_bad) note(F_PERIOD, i, classes, code, fault_index);
        if (range_bad || bytes_bad || period_bad) continue;
        if (st[i].offset >= period_ns) note(F_OFFSET, i, classes, code, fault_index);
        if (st[i].bound < queue_lead(st[i].bytes, lcfg) + 256 * longint'(len_of(i)))
          note(F_BOUND_LOW, i, classes, code, fault_index);
        if (st[i].bound > period_ns) note(F_BOUND_HIGH, i, classes, code, fault_index);
        for (int p = 0; p < ports; p++)
        if (st[i].egress[p]) load[p] += longint'(instances(i)) * longint'(len_of(i));
      end

      // CRC and loads
      if (crc != crc32_list()) note(F_CRC, 0, classes, code, fault_index);
      for (int p = 0; p < ports; p++)
      if (load[p] > longint'(lcfg.load_ceiling[p])) note(F_LOAD, p, classes, code, fault_index);

      // Duplicate IDs
      if (mode == MODE_ADD) begin
        for (int i = 0; i < streams; i++)
        if (i != index && st[i].valid && st[index].valid && st[i].id == st[index].id) begin
          note(F_DUP_ID, index, classes, code, fault_index);
          break;
        end
      end else if (mode == MODE_FULL && code == 0) begin
        int dup;
        dup = duplicate_index();
        if (dup >= 0) note(F_DUP_ID, dup, classes, code, fault_index);
      end
    endfunction

    function bit config_bad();
      if (lcfg.hold_advance < MIN_HOLD_ADVANCE) return 1;
      if (lcfg.start_guard < MIN_START_GUARD) return 1;
      if (lcfg.switch_margin < MIN_SWITCH_MARGIN || lcfg.switch_margin > MAX_SWITCH_MARGIN)
        return 1;
      // The new list's lead is searched from the decision, so it must fit inside the margin
      if (longint'(lcfg.hold_advance) >= longint'(lcfg.switch_margin)) return 1;
      for (int p = 0; p < ports; p++)
      if (lcfg.port_enable[p] && (lcfg.port_cfg[p].sched & ~lcfg.port_cfg[p].express) != 0)
        return 1;
      return 0;
    endfunction

    // Record a fault, the first one in check order wins
    function void note(fault_e f, int unsigned idx, ref logic [31:0] classes, ref int code,
                       ref int unsigned fault_index);
      classes[5'(f)] = 1'b1;
      if (code == 0) begin
        code = int'(f);
        fault_index = idx;
      end
    endfunction

    // Sort valid entries by ID and compare neighbours
    function int duplicate_index();
      int unsigned by_id[$];
      int best_id;
      int best_idx;
      for (int i = 0; i < streams; i++)
      if (st[i].valid) begin
        int pos;
        pos = by_id.size();
        while (pos > 0 && key_id(by_id[pos-1]) > key_id(i)) pos--;
        by_id.insert(pos, i);
      end
      best_id  = -1;
      best_idx = -1;
      for (int k = 1; k < by_id.size(); k++)
      if (st[by_id[k]].id == st[by_id[k-1]].id && best_id < 0) begin
        best_id  = st[by_id[k]].id;
        best_idx = by_id[k];
      end
      return best_idx;
    endfunction

    // ID first, entry index second
    function longint key_id(int unsigned i);
      return (longint'(st[i].id) << 16) | longint'(i);
    endfunction

    // Priority order: criticality, period, slack, ID
    function bit ranks_before(int unsigned a, int unsigned b);
      if (st[a].crit != st[b].crit) return st[a].crit > st[b].crit;
      if (st[a].period_us != st[b].period_us) return st[a].period_us < st[b].period_us;
      if (slack_of(a) != slack_of(b)) return slack_of(a) < slack_of(b);
      if (st[a].id != st[b].id) return st[a].id < st[b].id;
      return a < b;
    endfunction

    function void priority_sort();
      order.delete();
      for (int i = 0; i < streams; i++)
      if (st[i].valid) begin
        int pos;
        pos = order.size();
        while (pos > 0 && ranks_before(i, order[pos-1])) pos--;
        order.insert(pos, i);
      end
    endfunction

    // First fit of one stream on every egress port
    function bit place_stream(int unsigned i);
      int unsigned len;
      int unsigned count;
      int unsigned starts[PORTS_MAX][MAX_INST];
      bit done[PORTS_MAX][MAX_INST];

      len   = len_of(i);
      count = instances(i);
      for (int p = 0; p < PORTS_MAX; p++) for (int n = 0; n < MAX_INST; n++) done[p][n] = 0;

      for (int n = 0; n < count; n++) begin
        longint first;
        longint last;
        start_range(i, n, first, last);
        for (int p = 0; p < ports; p++) begin
          bit found;
          if (!st[i].egress[p]) continue;
          found = 0;
          for (longint s = first; s <= last && !found; s++)
          if (run_free(p, s, len)) begin
            found = 1;
            starts[p][n] = int'(s % SLOTS);
          end
          if (!found) begin
            for (int q = 0; q < PORTS_MAX; q++)
            for (int m = 0; m < MAX_INST; m++) if (done[q][m]) mark(q, starts[q][m], len, 0);
            return 0;
          end
          mark(p, starts[p][n], len, 1);
          done[p][n] = 1;
        end
      end

      for (int p = 0; p < ports; p++)
      for (int n = 0; n < count; n++) if (done[p][n]) rec_shadow[p][16*i+n] = starts[p][n];
      placed[i] = 1;
      meta_egress[i] = st[i].egress[7:0];
      meta_inst[i] = count;
      meta_len[i] = len;
      return 1;
    endfunction

    function bit run_free(int unsigned p, longint s, int unsigned len);
      for (int k = 0; k < len; k++) if (occ[p][int'((s+k)%SLOTS)]) return 0;
      return 1;
    endfunction

    function void mark(int unsigned p, int unsigned s, int unsigned len, bit value);
      for (int k = 0; k < len; k++) occ[p][(s+k)%SLOTS] = value;
    endfunction

    // Free the windows of a placed stream from its records and metadata
    function void free_stream(int unsigned i);
      for (int p = 0; p < ports; p++)
      if (meta_egress[i][p])
        for (int n = 0; n < meta_inst[i]; n++) mark(p, rec_active[p][16*i+n], meta_len[i], 0);
      placed[i] = 0;
    endfunction

    // GCL compiler for one port, returns the entry count
    function int unsigned compile_port(int unsigned p, ref logic [63:0] list[$]);
      int unsigned seg_start[$];
      int unsigned seg_end[$];
      bit seg_occ[$];
      int unsigned nseg;
      logic [7:0] sched;
      int unsigned s;

      list.delete();
      sched = lcfg.port_cfg[p].sched;

      // Split at every occupancy change
      s = 0;
      while (s < SLOTS) begin
        int unsigned e;
        e = s + 1;
        while (e < SLOTS && occ[p][e] == occ[p][s]) e++;
        seg_start.push_back(s);
        seg_end.push_back(e);
        seg_occ.push_back(occ[p][s]);
        s = e;
      end
      nseg = seg_start.size();

      for (int k = 0; k < nseg; k++) begin
        gcl_entry_t g;
        g = '0;
        g.start_ns = POS_W'(seg_start[k] * 256);
        g.gate = seg_occ[k] ? sched : ~sched;
        g.hold = seg_occ[k];
        list.push_back(g);
      end
      if (nseg == 1) return nseg;

      // Hold for every free gap, taken cyclically
      for (int k = 0; k < nseg; k++) begin
        int idx[$];
        longint gap_start;
        longint gap_end;
        longint gap;
        longint rise;
        int at;
        if (seg_occ[k]) continue;
        if (k == 0 && !seg_occ[nseg-1]) continue;
        if (k == nseg - 1 && !seg_occ[0]) begin
          idx.push_back(k);
          idx.push_back(0);
          gap_end = longint'(seg_end[0]) * 256;
        end else begin
          idx.push_back(k);
          gap_end = longint'(seg_end[k]) * 256;
        end
        gap_start = longint'(seg_start[k]) * 256;
        gap = (gap_end - gap_start + CYCLE) % CYCLE;
        if (gap == 0) gap = CYCLE;
        if (gap <= longint'(lcfg.hold_advance)) begin
          foreach (idx[m]) list[idx[m]][24] = 1'b1;
          continue;
        end
        rise = (gap_end - longint'(lcfg.hold_advance) + CYCLE) % CYCLE;
        at   = -1;
        foreach (idx[m]) begin
          longint a;
          longint b;
          a = longint'(seg_start[idx[m]]) * 256;
          b = longint'(seg_end[idx[m]]) * 256;
          if (at >= 0) list[idx[m]][24] = 1'b1;
          else if (rise >= a && rise < b) begin
            at = m;
            if (rise > b - HOLD_EDGE_NS) rise = b - HOLD_EDGE_NS;
            if (rise < a + HOLD_EDGE_NS) list[idx[m]][24] = 1'b1;
            else begin
              list[idx[m]][25] = 1'b1;
              list[idx[m]][54:32] = POS_W'(rise);
            end
          end
        end
      end
      return nseg;
    endfunction

    // Compile every port and the filter table into the shadow bank
    function int compile_all();
      int bad;
      bad = -1;
      for (int p = 0; p < ports; p++) begin
        logic [63:0] list[$];
        int unsigned n;
        n = compile_port(p, list);
        if (n > GCL_DEPTH) begin
          if (bad < 0) bad = p;
          continue;
        end
        count_shadow[p] = n;
        for (int j = 0; j < n; j++) gcl_shadow[p][j] = list[j];
      end
      for (int i = 0; i < streams; i++) ft_shadow[i] = filter_word(i);
      return bad;
    endfunction

    function logic [63:0] filter_word(int unsigned i);
      ft_entry_t f;
      f = '0;
      if (!(st[i].valid && placed[i])) return f;
      f.active = 1'b1;
      f.ingress = PORT_W'(st[i].ingress);
      f.egress = st[i].egress[7:0];
      f.cls = CLASS_W'(st[i].cls);
      f.bytes = BYTES_W'(st[i].bytes);
      f.offset_ns = POS_W'(st[i].offset);
      f.pcode = PCODE_W'(period_log(st[i].period_us));
      return f;
    endfunction

    // Commit, modes 0 to 2
    function commit_result_t commit(mode_e mode, int unsigned index, logic [15:0] gen,
                                    logic [31:0] crc);
      commit_result_t r;
      logic [31:0] classes;
      int code;
      int unsigned fault_index;
      int bad;

      lcfg = cfg;
      classes = '0;
      code = 0;
      fault_index = 0;
      r = '0;
      commits++;
      last_mode = mode;
      last_index = index;
      validate(mode, index, gen, crc, classes, code, fault_index);
      if (code != 0) return reject(classes, code, fault_index);

      if (mode == MODE_FULL) begin
        logic [255:0] missing;
        int first_missing;

        // Clear, sort and place every valid stream
        stale = 1;
        for (int p = 0; p < PORTS_MAX; p++) for (int s = 0; s < SLOTS; s++) occ[p][s] = 0;
        for (int i = 0; i < STREAMS_MAX; i++) placed[i] = 0;
        priority_sort();
        missing = '0;
        first_missing = -1;
        foreach (order[k]) if (!place_stream(order[k])) missing[order[k]] = 1'b1;
        for (int i = streams - 1; i >= 0; i--) if (missing[i]) first_missing = i;
        if (first_missing >= 0 && !lcfg.partial) begin
          note(F_UNPLACED, first_missing, classes, code, fault_index);
          return reject(classes, code, fault_index);
        end
        bad = compile_all();
        if (bad >= 0) begin
          note(F_OVERFLOW, bad, classes, code, fault_index);
          return reject(classes, code, fault_index);
        end
        unplaced_vec = missing;
      end else begin
        // Align records, then place or free the named stream
        for (int p = 0; p < PORTS_MAX; p++) begin
          for (int k = 0; k < RECORDS; k++) rec_shadow[p][k] = rec_active[p][k];
          for (int s = 0; s < SLOTS; s++) occ_saved[p][s] = occ[p][s];
        end
        if (mode == MODE_ADD) begin
          if (!place_stream(index)) begin
            note(F_UNPLACED, index, classes, code, fault_index);
            return reject(classes, code, fault_index);
          end
        end else begin
          free_stream(index);
        end
        bad = compile_all();
        if (bad >= 0) begin
          for (int p = 0; p < PORTS_MAX; p++)
          for (int s = 0; s < SLOTS; s++) occ[p][s] = occ_saved[p][s];
          placed[index] = (mode == MODE_REMOVE);
          note(F_OVERFLOW, bad, classes, code, fault_index);
          return reject(classes, code, fault_index);
        end
      end

      // Accept
      last_gen = gen;
      stale = 0;
      pending = 1;
      pending_cfg = lcfg;
      for (int i = 0; i < STREAMS_MAX; i++) modified[i] = 0;
      r.accept = 1;
      r.code = 0;
      r.index = 0;
      r.classes = classes;
      r.unplaced = unplaced_vec;
      last_result = r;
      return r;
    endfunction

    function commit_result_t reject(logic [31:0] classes, int code, int unsigned fault_index);
      commit_result_t r;
      r = '0;
      r.accept = 0;
      r.code = 8'(code);
      r.index = 8'(fault_index);
      r.classes = classes;
      r.unplaced = unplaced_vec;
      last_result = r;
      return r;
    endfunction

    // Switch and cancel
    function void swap();
      for (int p = 0; p < PORTS_MAX; p++) begin
        int unsigned count;
        for (int j = 0; j < GCL_DEPTH; j++) begin
          logic [63:0] word;
          word = gcl_active[p][j];
          gcl_active[p][j] = gcl_shadow[p][j];
          gcl_shadow[p][j] = word;
        end
        count = count_active[p];
        count_active[p] = count_shadow[p];
        count_shadow[p] = count;
      end
      for (int i = 0; i < STREAMS_MAX; i++) begin
        logic [63:0] word;
        word = ft_active[i];
        ft_active[i] = ft_shadow[i];
        ft_shadow[i] = word;
      end
      for (int p = 0; p < PORTS_MAX; p++)
      for (int k = 0; k < RECORDS; k++) begin
        int unsigned t;
        t = rec_active[p][k];
        rec_active[p][k] = rec_shadow[p][k];
        rec_shadow[p][k] = t;
      end
      active_cfg = pending_cfg;
      pending = 0;
      active_valid = 1;
    endfunction

    function void cancel();
      pending = 0;
      stale   = 1;
    endfunction

    // Accessors for read-back and monitors
    function logic [63:0] shadow_gcl(int unsigned p, int unsigned j);
      return gcl_shadow[p][j];
    endfunction

    function int unsigned shadow_count(int unsigned p);
      return count_shadow[p];
    endfunction

    function int unsigned active_count(int unsigned p);
      return count_active[p];
    endfunction

    function logic [63:0] shadow_filter(int unsigned i);
      return ft_shadow[i];
    endfunction

    function int unsigned shadow_record(int unsigned p, int unsigned k);
      return rec_shadow[p][k];
    endfunction

    function bit record_defined(int unsigned p, int unsigned i, int unsigned n);
      return placed[i] && meta_egress[i][p] && n < meta_inst[i];
    endfunction

    function bit occupied(int unsigned p, int unsigned s);
      return occ[p][s];
    endfunction

    // Hold level of a shadow entry at a position inside it
    function bit shadow_asks(int unsigned p, int unsigned j, longint pos);
      logic [63:0] g;
      g = gcl_shadow[p][j];
      return g[24] || (g[25] && pos >= longint'(g[54:32]));
    endfunction

    // Start of the hold lead before a switch to the shadow list, or -1 for none. The lead is
    // the run of positions up to the hypercycle end at which the list asks for hold without a
    // break, taken only when it also asks for hold at offset 0, and begins no earlier than the
    // decision threshold.
    function longint shadow_lead(int unsigned p, longint margin);
      longint threshold;
      longint from;
      int j;
      threshold = CYCLE - margin;
      if (count_shadow[p] == 0 || !shadow_asks(p, 0, 0)) return -1;
      from = CYCLE;
      j = int'(count_shadow[p]) - 1;
      while (j >= 0 && from > threshold) begin
        longint first;
        longint last;
        first = longint'(gcl_shadow[p][j][22:0]);
        last = from - 1;
        if (!shadow_asks(p, j, last)) break;

        // Move back while the entry still asks, by halving the step
        for (longint step = 64'd1 << 23; step > 0; step = step / 2)
          if (from - step >= first && shadow_asks(p, j, from - step)) from -= step;
        if (from > first) break;
        j--;
      end
      if (from == CYCLE) return -1;
      return (from < threshold) ? threshold : from;
    endfunction

    // Active entry holding a position
    function int unsigned active_entry(int unsigned p, int unsigned pos);
      int unsigned j;
      j = 0;
      while (j + 1 < count_active[p] && gcl_active[p][j+1][22:0] <= pos) j++;
      return j;
    endfunction

    function logic [7:0] gate_at(int unsigned p, int unsigned pos);
      if (!active_valid) return cfg.port_cfg[p].dflt;
      return gcl_active[p][active_entry(p, pos)][63:56];
    endfunction

    function logic hold_at(int unsigned p, int unsigned pos);
      logic [63:0] g;
      if (!active_valid) return 1'b0;
      g = gcl_active[p][active_entry(p, pos)];
      return g[24] || (g[25] && pos >= g[54:32]);
    endfunction
  endclass

endpackage
