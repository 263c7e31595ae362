// Stream list generator

`timescale 1ps / 1ps

// The generator computes in 32-bit integers and packs fields into descriptor words.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

package sag_gen_pkg;
  import sag_pkg::*;
  import sag_ref_pkg::*;

  localparam logic [7:0] SCHED_CLASSES = 8'hE0;

  // Shape of the worst-case lists
  localparam int unsigned WORST_BACKGROUND = 84;
  localparam int unsigned WORST_STAIRS = 172;
  localparam int unsigned WORST_GROUPS = 8;
  localparam int unsigned WORST_BG_BYTES = 484;
  localparam int unsigned WORST_BLOCKERS = 3;

  // One descriptor list, as the four words of every entry
  class sag_list;
    logic [31:0] words[STREAMS_MAX][4];
    int unsigned torn[$];

    function new();
      clear();
    endfunction

    function void clear();
      for (int i = 0; i < STREAMS_MAX; i++) for (int w = 0; w < 4; w++) words[i][w] = '0;
      torn.delete();
    endfunction

    function void set_stream(int unsigned i, int unsigned id, logic [7:0] egress,
                             int unsigned ingress, int unsigned cls, int unsigned period_us,
                             int unsigned bytes, int unsigned crit, int unsigned offset,
                             int unsigned bound);
      words[i][0] = {1'b0, cls[2:0], 1'b0, ingress[2:0], egress, id[15:0]};
      words[i][1] = {1'b0, crit[2:0], 1'b0, bytes[10:0], 2'b00, period_us[13:0]};
      words[i][2] = {9'd0, offset[22:0]};
      words[i][3] = {1'b1, 11'd0, bound[19:0]};
    endfunction

    function void invalidate(int unsigned i);
      words[i][3][31] = 1'b0;
    endfunction

    function void zero(int unsigned i);
      for (int w = 0; w < 4; w++) words[i][w] = '0;
    endfunction

    function bit valid(int unsigned i);
      return words[i][3][31];
    endfunction

    function int unsigned count_valid();
      int unsigned n;
      n = 0;
      for (int i = 0; i < STREAMS_MAX; i++) n += valid(i);
      return n;
    endfunction

    function sag_list copy();
      sag_list c;
      c = new();
      for (int i = 0; i < STREAMS_MAX; i++) for (int w = 0; w < 4; w++) c.words[i][w] = words[i][w];
      c.torn = torn;
      return c;
    endfunction
  endclass

  class sag_list_gen;
    int unsigned state;

    function new(int unsigned seed = 1);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    // Xorshift, independent of the simulator's generator
    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned pick(int unsigned lo, int unsigned hi);
      return lo + next() % (hi - lo + 1);
    endfunction

    // Classes 5 to 7 scheduled and express on every port
    static function cfg_t base_cfg();
      cfg_t c;
      c = sag_ref_model::default_cfg();
      for (int p = 0; p < PORTS_MAX; p++) begin
        c.port_cfg[p].dflt = 8'hFF;
        c.port_cfg[p].safe = 8'h1F;
        c.port_cfg[p].sched = SCHED_CLASSES;
        c.port_cfg[p].express = SCHED_CLASSES;
      end
      return c;
    endfunction

    // Smallest legal bound plus slack, capped at the period
    static function int unsigned bound_for(int unsigned bytes, int unsigned period_us, cfg_t c,
                                           int unsigned slack);
      longint b;
      b = queue_lead(bytes, c) + 256 * longint'(window_len(bytes, c.start_guard)) + slack;
      if (b > 1000 * longint'(period_us)) b = 1000 * longint'(period_us);
      if (b > 20'hFFFFF) b = 20'hFFFFF;
      return int'(b);
    endfunction

    // Offset whose instance 0 window starts exactly at a slot
    static function int unsigned offset_at_slot(int unsigned slot, int unsigned bytes, cfg_t c);
      return int'(256 * longint'(slot) - queue_lead(bytes, c));
    endfunction

    // Sprayer boom: 24 modules in six sections of four, one section per port 1 to 6.
    // Port 0 is the sprayer controller and port 7 the cab display.
    function sag_list sprayer(int unsigned modules, logic [5:0] sections_on, cfg_t c);
      sag_list l;
      int unsigned per_section;
      l = new();
      per_section = (modules + 5) / 6;
      for (int m = 0; m < modules; m++) begin
        int unsigned section;
        int unsigned port;
        int unsigned bytes;
        int unsigned period;
        int unsigned offset;
        section = m / per_section;
        port = 1 + section;

        // Camera detections, captured together per section
        bytes = 256 + 64 * (m % 4);
        offset = 20_000 + section * 90_000;
        l.set_stream(3 * m, 16'h1000 + m, 8'h81, port, 6, 1000, bytes, 5, offset, bound_for(
                     bytes, 1000, c, 4 * 256 * window_len(bytes, c.start_guard) + 2000));

        // Nozzle commands from the controller
        bytes  = 64 + 16 * (m % 4);
        offset = 400_000 + section * 10_000;
        l.set_stream(3 * m + 1, 16'h2000 + m, 8'(1 << port), 0, 7, 1000, bytes, 7, offset,
                     bound_for(bytes, 1000, c, 4 * 256 * window_len(bytes, c.start_guard) + 2000));

        // Module status
        period = (m % 2 == 0) ? 8000 : 4000;
        offset = 700_000 + m * 1000;
        l.set_stream(3 * m + 2, 16'h3000 + m, 8'h81, port, 5, period, 128, 2, offset, bound_for(
                     128, period, c, 40_000));
        if (!sections_on[section]) begin
          l.invalidate(3 * m);
          l.invalidate(3 * m + 1);
          l.invalidate(3 * m + 2);
        end
      end

      // Boom-wide broadcast to seven ports and section heartbeats
      l.set_stream(3 * modules, 16'h4000, 8'hFE, 0, 7, 500, 96, 6, 150_000, bound_for(
                   96, 500, c, 6000));
      for (int s = 0; s < 6; s++)
      l.set_stream(3 * modules + 1 + s, 16'h5000 + s, 8'h81, 1 + s, 5, 8000, 64, 1,
                   3_000_000 + s * 5000, bound_for(64, 8000, c, 100_000));
      return l;
    endfunction

    // 256 streams of 500 us, 16 instances each, packed into abutting windows
    function sag_list dense(cfg_t c);
      sag_list l;
      int unsigned len;
      l   = new();
      len = window_len(64, c.start_guard);
      for (int i = 0; i < STREAMS_MAX; i++) begin
        int unsigned port;
        int unsigned rank;
        port = i % 8;
        rank = i / 8;
        l.set_stream(i, 16'h0100 + i, 8'(1 << port), (port + 1) % 8, 5 + (i % 3), 500, 64, i % 4,
                     1000 + port * 256 + rank * len * 256, bound_for(64, 500, c, 64 * 256));
      end
      return l;
    endfunction

    // Worst-case lists. Background streams of 484 bytes fill each 500 us period in eight runs,
    // and a staircase of 64-byte streams follows them, one step of three slots per stream,
    // so that every step reads the whole background before its own window. The large arrival
    // and forwarding times leave room for the staircase between the periods.
    static function cfg_t worst_cfg(cfg_t c);
      c.arrival_late = 16'hFFFF;
      c.fwd_latency  = 16'hFFFF;
      c.start_guard  = 11'd64;
      return c;
    endfunction

    // Background slots of one period, the one-slot gaps between its runs included
    static function int unsigned worst_block(cfg_t c);
      return WORST_BACKGROUND * window_len(WORST_BG_BYTES, c.start_guard) + WORST_GROUPS - 1;
    endfunction

    // Background stream k, in runs of 11 and 10 streams. Instance 15 starts at slot 0.
    static function void worst_background(sag_list l, int unsigned k, cfg_t c);
      int unsigned len;
      int unsigned offset;
      int unsigned earlier;
      len    = window_len(WORST_BG_BYTES, c.start_guard);
      offset = 500_000 - int'(queue_lead(WORST_BG_BYTES, c));

      // Move the first stream of each later run one slot past the run before it, taken
      // modulo the period
      earlier = 0;
      for (int g = 0; g < WORST_GROUPS; g++) begin
        if (g > 0 && k == earlier) offset += 256 * (earlier * len + g);
        earlier += (g < WORST_GROUPS / 2) ? 11 : 10;
      end
      offset = offset % 500_000;
      l.set_stream(k, 16'h0100 + k, 8'hFE, 0, 7, 500, WORST_BG_BYTES, 5, offset, 500_000);
    endfunction

    // Staircase step k, three slots after step k - 1
    static function void worst_stair(sag_list l, int unsigned k, cfg_t c);
      int unsigned offset;
      offset = 500_000 - int'(queue_lead(64, c)) + 256 * window_len(64, c.start_guard) * k;
      l.set_stream(WORST_BACKGROUND + k, 16'h0200 + k, 8'hFE, 0, 7, 500, 64, 3, offset, 500_000);
    endfunction

    // Background and the given number of staircase steps
    static function sag_list worst_scan(cfg_t c, int unsigned stairs = WORST_STAIRS);
      sag_list l;
      l = new();
      for (int k = 0; k < WORST_BACKGROUND; k++) worst_background(l, k, c);
      for (int k = 0; k < stairs; k++) worst_stair(l, k, c);
      return l;
    endfunction

    // Three 8 ms blockers on port 7 over the staircase of the last period, placed first.
    // The steps from the first blocked one on fail on port 7 in their instance 15 and
    // roll back on all seven ports.
    static function sag_list worst_rollback(cfg_t c, int unsigned first_blocked);
      sag_list l;
      int unsigned slot;
      int unsigned len;
      l    = worst_scan(c, WORST_STAIRS - WORST_BLOCKERS);
      len  = window_len(1522, c.start_guard);
      slot = worst_block(c) + window_len(64, c.start_guard) * first_blocked;
      for (int j = 0; j < WORST_BLOCKERS; j++)
      l.set_stream(STREAMS_MAX - WORST_BLOCKERS + j, 16'h0300 + j, 8'h80, 0, 7, 8000, 1522, 7,
                   offset_at_slot(slot + j * len, 1522, c), bound_for(1522, 8000, c, 0));
      return l;
    endfunction

    // Random list on the generator's seed
    function sag_list random_list(int unsigned count, cfg_t c, int unsigned last_index = 255);
      sag_list l;
      int unsigned used[int unsigned];
      l = new();
      for (int k = 0; k < count; k++) begin
        int unsigned i;
        int unsigned ingress;
        logic [7:0] egress;
        int unsigned fanout;
        int unsigned period;
        int unsigned bytes;
        do i = pick(0, last_index); while (used.exists(i));
        used[i] = 1;
        ingress = pick(0, 7);
        fanout  = (pick(0, 9) == 0) ? pick(2, 7) : pick(1, 2);
        egress  = '0;
        while ($countones(
            egress
        ) < fanout) begin
          int unsigned p;
          p = pick(0, 7);
          if (p != ingress) egress[p] = 1'b1;
        end
        period = 500 << pick(0, 4);
        if (period == 500 && pick(0, 1) == 1) period = 4000;
        bytes = (pick(0, 3) == 0) ? pick(64, 1522) : pick(64, 300);
        l.set_stream(i, 16'h8000 + k * 7 + pick(0, 6), egress, ingress, pick(5, 7), period, bytes,
                     pick(0, 7), pick(0, 1000 * period - 1), bound_for(
                     bytes, period, c, pick(0, 200) * 256 + pick(0, 255)));
      end
      return l;
    endfunction

    // Random list that a full commit accepts on its own
    function sag_list placeable_list(int unsigned count, cfg_t c, int unsigned last_index = 255);
      sag_list l;
      for (int tries = 0; tries < 100; tries++) begin
        sag_ref_model   scratch;
        commit_result_t r;
        l = random_list(count, c, last_index);
        scratch = new();
        scratch.set_cfg(c);
        for (int i = 0; i < STREAMS_MAX; i++)
        for (int w = 0; w < 4; w++) scratch.write_desc_word(i, w, l.words[i][w]);
        r = scratch.commit(MODE_FULL, 0, 16'd1, scratch.crc32_list());
        if (r.accept) break;
      end
      return l;
    endfunction

    // Entry faults and list faults on a valid list, for codes 8 to 21 except 17
    function int unsigned malformed(int unsigned code, sag_list l, ref cfg_t c);
      int unsigned i;
      i = 0;
      for (int k = 0; k < STREAMS_MAX; k++)
      if (l.valid(k)) begin
        i = k;
        break;
      end
      case (code)
        F_PORT_RANGE: l.words[i][0][23:16] = 8'h80;
        F_MASK: l.words[i][0][23:16] = 8'(1 << l.words[i][0][26:24]);
        F_PORT_DISABLED: c.port_enable = c.port_enable & ~l.words[i][0][23:16];
        F_CLASS: l.words[i][0][30:28] = 3'd2;
        F_BYTES: l.words[i][1][26:16] = (next() % 2 == 0) ? 11'd63 : 11'd1523;
        F_PERIOD: l.words[i][1][13:0] = 14'd3000;
        F_OFFSET: l.words[i][2][22:0] = 23'(1000 * l.words[i][1][13:0]);
        F_BOUND_LOW:
        l.words[i][3][19:0] = 20'(bound_for(l.words[i][1][26:16], l.words[i][1][13:0], c, 0) - 1);
        F_BOUND_HIGH: begin
          l.words[i][1][13:0] = 14'd500;
          l.words[i][2][22:0] = 23'd1000;
          l.words[i][3][19:0] = 20'd500_001;
        end
        F_LOAD: c.load_ceiling[first_egress(l.words[i][0][23:16])] = 15'd1;
        F_DUP_ID: begin
          int unsigned j;
          j = i + 1;
          while (j < STREAMS_MAX && !l.valid(j)) j++;
          if (j < STREAMS_MAX) l.words[j][0][15:0] = l.words[i][0][15:0];
          i = j;
        end
        F_UNPLACED: begin
          int unsigned j;
          j = i + 1;
          while (j < STREAMS_MAX && l.valid(j)) j++;
          for (int w = 0; w < 4; w++) l.words[j][w] = l.words[i][w];
          l.words[j][0][15:0] = l.words[i][0][15:0] ^ 16'h4000;
          l.words[i][3][19:0] = 20'(bound_for(l.words[i][1][26:16], l.words[i][1][13:0], c, 0));
          l.words[j][3][19:0] = l.words[i][3][19:0];
          i = j;
        end
        F_OVERFLOW: begin
          for (int k = 0; k < 128; k++)
          l.set_stream(128 + k, 16'h6000 + k, 8'h02, 0, 7, 8000, 64, 3, 10_000 + k * 60_000,
                       bound_for(64, 8000, c, 4096));
          i = 1;
        end
        default: ;
      endcase
      return i;
    endfunction

    // Whether a full commit of the list alone is accepted
    static function bit full_accepts(sag_list l, cfg_t c);
      sag_ref_model   scratch;
      commit_result_t r;
      scratch = new();
      scratch.set_cfg(c);
      for (int i = 0; i < STREAMS_MAX; i++)
      for (int w = 0; w < 4; w++) scratch.write_desc_word(i, w, l.words[i][w]);
      r = scratch.commit(MODE_FULL, 0, 16'd1, scratch.crc32_list());
      return r.accept;
    endfunction

    // Move every valid entry onto the enabled ports. Each port maps to an enabled one, the
    // ingress port leaves the egress mask, and an empty mask takes the next enabled port.
    static function void fold_ports(sag_list l, logic [7:0] enabled);
      int unsigned ports_on[$];
      for (int p = 0; p < 8; p++) if (enabled[p]) ports_on.push_back(p);
      if (ports_on.size() < 2) return;
      for (int i = 0; i < STREAMS_MAX; i++) begin
        int unsigned ingress;
        int unsigned rank;
        logic [7:0] egress;
        if (!l.valid(i)) continue;
        ingress = ports_on[l.words[i][0][26:24] % ports_on.size()];
        egress  = '0;
        for (int p = 0; p < 8; p++)
        if (l.words[i][0][16+p]) egress[ports_on[p%ports_on.size()]] = 1'b1;
        egress[ingress] = 1'b0;
        if (egress == 0) begin
          rank = 0;
          while (ports_on[rank] != ingress) rank++;
          egress[ports_on[(rank+1)%ports_on.size()]] = 1'b1;
        end
        l.words[i][0][26:24] = 3'(ingress);
        l.words[i][0][23:16] = egress;
      end
    endfunction

    // Random list on the enabled ports of the configuration that a full commit accepts
    function sag_list placeable_list_on(int unsigned count, cfg_t c, int unsigned last_index = 255);
      sag_list l;
      for (int tries = 0; tries < 100; tries++) begin
        l = random_list(count, c, last_index);
        fold_ports(l, c.port_enable);
        if (full_accepts(l, c)) break;
      end
      return l;
    endfunction

    // Changed copy of a list that a full commit accepts: some entries dropped, some offsets
    // moved and new streams with fresh IDs in free entries. The copy is the list itself when
    // no change is accepted.
    function sag_list changed_list(sag_list l, cfg_t c, int unsigned last_index = 255);
      for (int tries = 0; tries < 50; tries++) begin
        sag_list changed;
        sag_list extra;
        int unsigned fresh;
        changed = l.copy();
        for (int i = 0; i <= last_index; i++) begin
          if (!changed.valid(i)) continue;
          case (pick(0, 7))
            0: changed.zero(i);
            1: changed.words[i][2][22:0] = 23'(pick(0, 1000 * changed.words[i][1][13:0] - 1));
            default: ;
          endcase
        end
        extra = random_list(pick(1, 4), c, last_index);
        fold_ports(extra, c.port_enable);
        for (int i = 0; i <= last_index; i++) begin
          bit used;
          if (!extra.valid(i) || changed.valid(i)) continue;
          for (int w = 0; w < 4; w++) changed.words[i][w] = extra.words[i][w];

          // Take an ID that no valid entry carries
          do begin
            fresh = 16'hA000 + pick(0, 16'h0FFF);
            used  = 0;
            for (int k = 0; k < STREAMS_MAX; k++)
            if (k != i && changed.valid(k) && changed.words[k][0][15:0] == 16'(fresh)) used = 1;
          end while (used);
          changed.words[i][0][15:0] = 16'(fresh);
        end
        if (full_accepts(changed, c)) return changed;
      end
      return l.copy();
    endfunction

    static function int unsigned first_egress(logic [7:0] egress);
      for (int p = 0; p < 8; p++) if (egress[p]) return p;
      return 0;
    endfunction
  endclass

endpackage
