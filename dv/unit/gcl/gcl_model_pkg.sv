// Gate control list and filter table model

package gcl_model_pkg;

  localparam int NSLOTS = 31_250;
  localparam int SLOT = 256;
  localparam longint HYPER = 64'd8_000_000;
  localparam int EDGE = 64;
  localparam int DEPTH = 256;

  typedef bit slot_map_t[NSLOTS];

  // Pack one list entry by its field positions
  function automatic longint unsigned pack_entry(longint start, bit hold, bit rise,
                                                 longint rise_at, bit [7:0] gate);
    longint unsigned w;
    w = 0;
    w[22:0]  = start[22:0];
    w[24]    = hold;
    w[25]    = rise;
    w[54:32] = rise_at[22:0];
    w[63:56] = gate;
    return w;
  endfunction

  // Compile one port, returns the number of entries
  function automatic int compile_list(const ref slot_map_t occ, input int hold_advance,
                                      input bit [7:0] sched, output longint unsigned list[$]);
    /* verilator no_inline_task */
    int seg_start[$];
    bit seg_occ[$];
    int n;
    int nocc;
    list.delete();
    nocc = 0;
    for (int s = 0; s < NSLOTS; s++) begin
      if (occ[s]) nocc++;
      if (s == 0 || occ[s] != occ[s-1]) begin
        seg_start.push_back(s);
        seg_occ.push_back(occ[s]);
      end
    end
    n = seg_start.size();

    // A port without windows or without a free slot has a single entry
    if (nocc == 0) begin
      list.push_back(pack_entry(0, 0, 0, 0, ~sched));
      return 1;
    end
    if (nocc == NSLOTS) begin
      list.push_back(pack_entry(0, 1, 0, 0, sched));
      return 1;
    end

    for (int i = 0; i < n; i++) begin
      longint s_ns;
      longint e_ns;
      longint x;
      longint y;
      longint r;
      bit hold;
      bit rise;
      longint rise_at;
      s_ns = longint'(seg_start[i]) * SLOT;
      e_ns = (i + 1 < n) ? longint'(seg_start[i+1]) * SLOT : HYPER;
      hold = 0;
      rise = 0;
      rise_at = 0;
      if (seg_occ[i]) begin
        list.push_back(pack_entry(s_ns, 1, 0, 0, sched));
        continue;
      end

      // Gap around this segment, in a frame where the segment keeps its own times
      y = e_ns;
      if (i == n - 1 && !occ[0]) y = HYPER + longint'(seg_start[1]) * SLOT;
      x = s_ns;
      if (i == 0 && !occ[NSLOTS-1]) x = longint'(seg_start[n-1]) * SLOT - HYPER;

      if (y - x <= hold_advance) begin
        hold = 1;
      end else begin
        r = y - hold_advance;
        if (r >= e_ns) begin
          hold = 0;
        end else if (r < s_ns) begin
          hold = 1;
        end else begin
          if (r > e_ns - EDGE) r = e_ns - EDGE;
          if (r < s_ns + EDGE) begin
            hold = 1;
          end else begin
            rise = 1;
            rise_at = r % HYPER;
          end
        end
      end
      list.push_back(pack_entry(s_ns, hold, rise, rise_at, ~sched));
    end
    return n;
  endfunction

  // Filter table entry from the four descriptor words
  function automatic longint unsigned ft_entry(bit [31:0] w0, bit [31:0] w1, bit [31:0] w2,
                                               bit [31:0] w3, bit placed);
    /* verilator no_inline_task */
    longint unsigned e;
    int period;
    int k;
    e = 0;
    if (!(w3[31] && placed)) return 0;
    period = int'(w1[13:0]);
    k = 0;
    while ((500 << k) < period && k < 4) k++;
    e[0]     = 1'b1;
    e[3:1]   = w0[26:24];
    e[11:4]  = w0[23:16];
    e[14:12] = w0[30:28];
    e[25:15] = w1[26:16];
    e[48:26] = w2[22:0];
    e[51:49] = 3'(k);
    return e;
  endfunction

  // Whether the record of the last instance holds the last slot or slot 0 of the hypercycle.
  // The window length follows its definition, ceil((8 * (bytes + 20) + guard) / 256).
  function automatic void end_hits(bit [31:0] w1, int guard, int slot, output bit tail,
                                   output bit head);
    int len;
    len = (8 * (int'(w1[26:16]) + 20) + guard + SLOT - 1) / SLOT;
    tail = slot + len >= NSLOTS;
    head = slot + len > NSLOTS || slot == 0;
  endfunction

  // Instance whose window can reach the end of the hypercycle
  function automatic int last_instance(bit [31:0] w1);
    return 8000 / int'(w1[13:0]) - 1;
  endfunction

endpackage
