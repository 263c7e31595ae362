// First-fit reference model of the allocator

package alloc_model_pkg;
  import sag_pkg::*;

  localparam int PORTS = 8;
  localparam int STREAMS = 256;
  localparam int RECS = STREAMS * MAX_INST;
  localparam int NSLOTS = SLOTS;

  class alloc_model;

    // Latched timing registers
    int late;
    int fwd;
    int guard;

    // Occupancy, records and per-stream state
    bit occ[PORTS][NSLOTS];
    int rec[PORTS][RECS];
    bit placed[STREAMS];
    bit unplaced[STREAMS];
    int len_of[STREAMS];
    int count_of[STREAMS];
    bit [7:0] mask_of[STREAMS];

    // Quantities of one instance, straight from the window arithmetic
    typedef struct {
      longint rel;
      longint queue;
      longint deadline;
      longint first;
      longint last;
    } inst_t;

    function int period_ns(desc_t d);
      return int'(d.period_us) * 1000;
    endfunction

    function int instances(desc_t d);
      return 8_000_000 / period_ns(d);
    endfunction

    function int window_len(desc_t d);
      int ns;
      ns = 8 * (int'(d.bytes) + 20) + guard;
      return (ns + 255) / 256;
    endfunction

    function longint queue_time(desc_t d, longint rel);
      return rel + late + 8 * (longint'(d.bytes) + 8) + fwd;
    endfunction

    function inst_t instance_of(desc_t d, int n);
      inst_t t;
      t.rel      = longint'(d.offset_ns) + longint'(n) * period_ns(d);
      t.queue    = queue_time(d, t.rel);
      t.deadline = t.rel + longint'(d.bound_ns);
      t.first    = (t.queue + 255) / 256;
      t.last     = t.deadline / 256 - window_len(d);
      return t;
    endfunction

    function void reset_all();
      foreach (occ[p, s]) occ[p][s] = 1'b0;
      foreach (rec[p, r]) rec[p][r] = -1;
      foreach (placed[i]) begin
        placed[i]   = 1'b0;
        unplaced[i] = 1'b0;
        len_of[i]   = 0;
        count_of[i] = 0;
        mask_of[i]  = '0;
      end
    endfunction

    function void clear_occ();
      foreach (occ[p, s]) occ[p][s] = 1'b0;
    endfunction

    // Set or clear a window, checking that every slot changes
    function int mark(int p, int start, int len, bit value);
      int bad;
      bad = 0;
      for (int k = 0; k < len; k++) begin
        if (occ[p][(start+k)%NSLOTS] == value) bad++;
        occ[p][(start+k)%NSLOTS] = value;
      end
      return bad;
    endfunction

    // Smallest legal start whose slots are all free, or -1
    function longint first_fit(int p, longint first, longint last, int len);
      int run;
      run = 0;
      for (longint t = first; t <= last + len - 1; t++) begin
        if (occ[p][int'(t%NSLOTS)]) run = 0;
        else run++;
        if (run >= len) return t - len + 1;
      end
      return -1;
    endfunction

    // Place every instance of a stream on every egress port, or none
    function bit place(int idx, desc_t d);
      int     len;
      int     count;
      int     starts[PORTS][MAX_INST];
      longint s;
      inst_t  t;
      len   = window_len(d);
      count = instances(d);
      for (int n = 0; n < count; n++) begin
        t = instance_of(d, n);
        for (int p = 0; p < PORTS; p++) begin
          if (!d.egress[p]) continue;
          s = (t.last < t.first) ? -1 : first_fit(p, t.first, t.last, len);
          if (s < 0) begin
            for (int m = 0; m < n; m++) begin
              for (int q = 0; q < PORTS; q++) begin
                if (d.egress[q]) void'(mark(q, starts[q][m], len, 1'b0));
              end
            end
            for (int q = 0; q < p; q++) begin
              if (d.egress[q]) void'(mark(q, starts[q][n], len, 1'b0));
            end
            return 1'b0;
          end
          starts[p][n] = int'(s % NSLOTS);
          void'(mark(p, starts[p][n], len, 1'b1));
        end
      end
      for (int n = 0; n < count; n++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (d.egress[p]) rec[p][idx*MAX_INST+n] = starts[p][n];
        end
      end
      len_of[idx]   = len;
      count_of[idx] = count;
      mask_of[idx]  = d.egress;
      return 1'b1;
    endfunction

    // Full placement in the given order, returns the smallest unplaced index or -1
    function int full(int order[$], desc_t descs[STREAMS]);
      int first_fail;
      first_fail = -1;
      foreach (placed[i]) begin
        placed[i]   = 1'b0;
        unplaced[i] = 1'b0;
      end
      foreach (order[k]) begin
        placed[order[k]] = place(order[k], descs[order[k]]);
        if (!placed[order[k]]) begin
          unplaced[order[k]] = 1'b1;
          if (first_fail < 0 || order[k] < first_fail) first_fail = order[k];
        end
      end
      return first_fail;
    endfunction

    // Set or clear every window of a stream from its records
    function int walk(int idx, bit value);
      int bad;
      bad = 0;
      for (int n = 0; n < count_of[idx]; n++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (mask_of[idx][p]) bad += mark(p, rec[p][idx*MAX_INST+n], len_of[idx], value);
        end
      end
      placed[idx] = value;
      return bad;
    endfunction

  endclass

endpackage
