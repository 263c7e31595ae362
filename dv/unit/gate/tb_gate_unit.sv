// Gate executor unit testbench
`timescale 1ps / 1ps

module tb_gate_unit;
  import sag_pkg::*;

  localparam int PORTS = 8;
  localparam int LEAD = 8;
  localparam int RECOVER = 64;
  localparam int MAXC = 240_000;
  localparam int NL = 5;
  localparam longint CYC = 64'sd8_000_000;
  localparam longint NSEC = 64'sd1_000_000_000;
  localparam longint SLOT = 64'sd256;
  localparam int HOLDOVER = 2000;
  localparam logic [31:0] NOMINAL = 32'h01E0_418A;

  // The unit treats a commit as ready for decisions of output cycles from this many cycles
  // after the i_sw_ready pulse, while it reduces the change time and fetches the new lists.
  localparam int READY_LAT = 528;
  // Decision delay after a rise into the window, and the cycles after the time passed the
  // boundary without a switch in which a step carries no commit
  localparam int RISE_DECIDE = 10;
  localparam int NO_CARRY_PASS = 17;

  // List kinds
  localparam int K_PLAIN = 0;
  localparam int K_WRAP = 1;
  localparam int K_SLOT0 = 2;
  localparam int K_DENSE = 3;
  localparam int K_SINGLE = 4;
  localparam int K_LEAD = 5;
  localparam int K_TAIL = 6;

  // Hold advance of the list being built, and the start slot of the wrapping run of K_LEAD
  longint hold_adv = 64'sd1216;
  longint lead_slot = 64'sd31_249;

  // Runs that end a K_TAIL list, as start and end slots, after a gap of 40 slots
  longint tail_rs[$];
  longint tail_re[$];

  // Expected lead instant per port, and the hold edge found before the switch
  longint lead_rise               [PORTS];
  longint lead_edge               [PORTS];
  bit     lead_done               [PORTS];
  logic   lead_prev               [PORTS];

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  always #938 clk = ~clk;

  // DUT ports
  cfg_t                         cfg;
  cfg_t                         ccfg;
  logic                         base_setup;
  logic                         base_written;
  logic       [     47:0]       ptp_sec;
  logic       [     31:0]       ptp_ns;
  logic                         ptp_valid;
  logic                         sw_ready;
  logic                         sw_cancel;
  ptp_t                         change_time;
  logic                         decided;
  logic                         swap;
  logic                         late;
  logic                         active;
  logic       [     15:0]       act_early;
  logic       [     15:0]       act_late;
  logic       [PORTS-1:0][ 7:0] act_sched;
  logic       [PORTS-1:0]       ex_act_en;
  logic       [PORTS-1:0][ 7:0] ex_act_addr;
  gcl_entry_t [PORTS-1:0]       ex_act_data;
  logic       [PORTS-1:0]       ex_new_en;
  logic       [PORTS-1:0][ 7:0] ex_new_addr;
  gcl_entry_t [PORTS-1:0]       ex_new_data;
  logic       [PORTS-1:0][ 8:0] shadow_count;
  logic       [PORTS-1:0][ 8:0] active_count;
  owner_t     [PORTS-1:0]       act_tail;
  owner_t     [PORTS-1:0]       new_head;
  logic       [PORTS-1:0][ 7:0] gate_state;
  logic       [PORTS-1:0]       hold;
  logic       [PORTS-1:0][15:0] close_sched;
  logic       [PORTS-1:0][15:0] close_other;
  logic       [     14:0]       cur_slot;
  logic                         cur_slot_valid;
  logic                         safe;
  logic                         synced;
  logic                         holdover;
  logic                         step;
  logic                         safe_enter;

  sag_gate_unit #(
      .PORTS(PORTS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_ccfg          (ccfg),
      .i_base_setup    (base_setup),
      .i_base_written  (base_written),
      .i_ptp_sec       (ptp_sec),
      .i_ptp_ns        (ptp_ns),
      .i_ptp_valid     (ptp_valid),
      .i_sw_ready      (sw_ready),
      .i_sw_cancel     (sw_cancel),
      .i_change_time   (change_time),
      .o_decided       (decided),
      .o_swap          (swap),
      .o_late          (late),
      .o_active        (active),
      .o_act_early     (act_early),
      .o_act_late      (act_late),
      .o_act_sched     (act_sched),
      .o_ex_act_en     (ex_act_en),
      .o_ex_act_addr   (ex_act_addr),
      .i_ex_act_data   (ex_act_data),
      .o_ex_new_en     (ex_new_en),
      .o_ex_new_addr   (ex_new_addr),
      .i_ex_new_data   (ex_new_data),
      .i_shadow_count  (shadow_count),
      .i_active_count  (active_count),
      .i_act_tail      (act_tail),
      .i_new_head      (new_head),
      .o_gate_state    (gate_state),
      .o_hold          (hold),
      .o_close_sched   (close_sched),
      .o_close_other   (close_other),
      .o_cur_slot      (cur_slot),
      .o_cur_slot_valid(cur_slot_valid),
      .o_safe          (safe),
      .o_synced        (synced),
      .o_holdover      (holdover),
      .o_step          (step),
      .o_safe_enter    (safe_enter)
  );

  // Lists known to the testbench
  gcl_entry_t       lists  [NL][PORTS] [256];
  int               lcnt   [NL][PORTS];
  logic       [7:0] lsched [NL][PORTS];
  logic      [11:0] ltail  [NL][PORTS];
  logic      [11:0] lhead  [NL][PORTS];

  // Bank model, list RAMs answer one cycle after a read
  gcl_entry_t       mem    [ 2][PORTS] [256];
  int               mcnt   [ 2][PORTS];
  logic      [11:0] mtail  [ 2][PORTS];
  logic      [11:0] mhead  [ 2][PORTS];
  logic             bank_r;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (ex_act_en[p]) ex_act_data[p] <= mem[bank_r][p][ex_act_addr[p]];
      if (ex_new_en[p]) ex_new_data[p] <= mem[!bank_r][p][ex_new_addr[p]];
    end
    if (!rst_n) begin
      bank_r <= 1'b0;
    end else if (swap) begin
      bank_r <= !bank_r;
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      active_count[p] = 9'(mcnt[bank_r][p]);
      shadow_count[p] = 9'(mcnt[!bank_r][p]);
      act_tail[p]     = mtail[bank_r][p];
      new_head[p]     = mhead[!bank_r][p];
    end
  end

  // Input time per input cycle, model time per output cycle
  longint tq             [MAXC];
  bit     vq             [MAXC];
  longint mt             [MAXC];
  longint mf             [MAXC];
  longint basek          [MAXC];
  bit     skip           [MAXC];
  bit     skip_stat      [MAXC];
  bit     safe_exp       [MAXC];
  bit     ho_exp         [MAXC];
  bit     sync_exp       [MAXC];
  int     ncyc;

  // Events by input cycle
  int     ev_ready       [int];
  longint ev_ctime       [int];
  bit     ev_abs         [int];
  bit     ev_cancel      [int];
  longint ev_base        [int];
  int     win_at         [   $];
  int     win_kind       [   $];
  bit     step_after     [int];
  int     steps_expected;
  int     safe_expected;

  // Holdover limit of the test, and garbage on the time input while it is not valid
  int     holdover_cycles = HOLDOVER;
  bit     garbage_time;

  // Generator state
  longint t0;
  longint rel_fs;
  longint rate_fs;
  int     gc;
  bit     gvalid;
  longint base0;
  longint base_now;
  int     seed;
  string  test;

  function automatic longint posof(input longint t, input longint b);
    longint d;
    d = (t - b) % CYC;
    if (d < 0) d += CYC;
    return d;
  endfunction

  function automatic longint now_pos();
    return posof(t0 + rel_fs / 1_000_000, base_now);
  endfunction

  // Advance the time source by n cycles
  task automatic adv(input int n);
    for (int i = 0; i < n; i++) begin
      tq[gc] = t0 + rel_fs / 1_000_000;
      vq[gc] = gvalid;
      rel_fs += rate_fs;
      gc++;
    end
  endtask

  // Advance until the position reaches target
  task automatic adv_to(input longint target);
    longint d;
    d = target - now_pos();
    if (d <= 0) d += CYC;
    adv(int'(d * 1_000_000 / rate_fs));
  endtask

  // Step the time by delta ns before the next sample
  task automatic step_by(input longint delta, input bit counted);
    rel_fs += delta * 1_000_000;
    win_at.push_back(gc);
    win_kind.push_back(1);
    if (counted) steps_expected++;
  endtask

  // Drop valid for n samples
  task automatic drop(input int n);
    gvalid = 1'b0;
    adv(n);
    gvalid = 1'b1;
    win_at.push_back(gc);
    win_kind.push_back(2);
    if (n > holdover_cycles) safe_expected++;
  endtask

  // Build one list from occupied runs in slots
  task automatic build_list(input int li, input int p, input int kind, input logic [7:0] sched);
    longint rs     [$];
    longint re     [$];
    longint s;
    longint len;
    longint gap;
    longint seg_s  [$];
    longint seg_e  [$];
    bit     seg_occ[$];
    longint cur;
    int     n;
    int     gaps   [6] = '{1, 4, 5, 6, 10, 24};
    longint tail0;
    longint tail1;

    // Head runs
    s = 4;
    if (kind == K_WRAP || kind == K_LEAD) begin
      rs.push_back(0);
      re.push_back(3);
    end
    if (kind == K_SLOT0) begin
      rs.push_back(0);
      re.push_back(2);
    end
    if (kind != K_SINGLE) begin
      while (s < 150) begin
        len = (kind == K_DENSE) ? 1 : 1 + $urandom_range(0, 3);
        gap = (kind == K_DENSE) ? 1 : gaps[$urandom_range(0, 5)];
        rs.push_back(s);
        re.push_back(s + len);
        s += len + gap;
      end

      // Tail runs
      tail0 = 31250 - 150;
      tail1 = (kind == K_SLOT0) ? 31250 - 10 : (kind == K_WRAP) ? 31250 - 4 : 31250 - 3;
      if (kind == K_LEAD) tail1 = lead_slot - 8;
      if (kind == K_TAIL) tail1 = tail_rs[0] - 40;
      s = tail0;
      while (s < tail1 && rs.size() < 120) begin
        len = (kind == K_DENSE) ? 1 : 1 + $urandom_range(0, 3);
        gap = (kind == K_DENSE) ? 1 : gaps[$urandom_range(0, 5)];
        if (s + len > tail1) len = tail1 - s;
        rs.push_back(s);
        re.push_back(s + len);
        s += len + gap;
      end
      if (kind == K_WRAP) begin
        rs.push_back(31250 - 2);
        re.push_back(31250);
      end
      if (kind == K_LEAD) begin
        rs.push_back(lead_slot);
        re.push_back(31250);
      end
      if (kind == K_TAIL) begin
        foreach (tail_rs[i]) begin
          rs.push_back(tail_rs[i]);
          re.push_back(tail_re[i]);
        end
      end
    end

    // Segments in ns
    cur = 0;
    foreach (rs[i]) begin
      if (rs[i] * SLOT > cur) begin
        seg_s.push_back(cur);
        seg_e.push_back(rs[i] * SLOT);
        seg_occ.push_back(1'b0);
      end
      if (seg_occ.size() > 0 && seg_occ[$] && seg_e[$] == rs[i] * SLOT) begin
        seg_e[$] = re[i] * SLOT;
      end else begin
        seg_s.push_back(rs[i] * SLOT);
        seg_e.push_back(re[i] * SLOT);
        seg_occ.push_back(1'b1);
      end
      cur = re[i] * SLOT;
    end
    if (cur < CYC) begin
      seg_s.push_back(cur);
      seg_e.push_back(CYC);
      seg_occ.push_back(1'b0);
    end
    n = seg_s.size();
    if (n > 256) $fatal(1, "list too long");

    // Entries with hold and rise
    for (int i = 0; i < n; i++) begin
      gcl_entry_t e;
      e = '0;
      e.start_ns = POS_W'(seg_s[i]);
      e.gate = seg_occ[i] ? sched : ~sched;
      e.hold = seg_occ[i];
      lists[li][p][i] = e;
    end
    lcnt[li][p]   = n;
    lsched[li][p] = sched;
    if (n > 1) begin
      for (int i = 0; i < n; i++) begin
        // Each free entry finds the next run start, cyclically
        if (!seg_occ[i]) begin
          longint gs;
          longint ge;
          longint es;
          longint ee;
          longint r;
          gs = seg_s[i];
          if (i == 0 && !seg_occ[n-1]) continue;
          es = seg_s[i];
          ge = seg_e[i];
          if (i == n - 1 && !seg_occ[0]) ge = CYC + seg_e[0];
          r = ge - hold_adv;
          if (ge - gs <= hold_adv) begin
            lists[li][p][i].hold = 1'b1;
            if (i == n - 1 && !seg_occ[0]) lists[li][p][0].hold = 1'b1;
          end else if (i == n - 1 && !seg_occ[0] && r >= CYC) begin
            // Rise in entry 0
            r -= CYC;
            if (r > seg_e[0] - 64) r = seg_e[0] - 64;
            if (r < 64) lists[li][p][0].hold = 1'b1;
            else begin
              lists[li][p][0].rise = 1'b1;
              lists[li][p][0].rise_ns = POS_W'(r);
            end
          end else begin
            ee = seg_e[i];
            if (r > ee - 64) r = ee - 64;
            if (r < es + 64) lists[li][p][i].hold = 1'b1;
            else begin
              lists[li][p][i].rise = 1'b1;
              lists[li][p][i].rise_ns = POS_W'(r);
            end
            if (i == n - 1 && !seg_occ[0]) lists[li][p][0].hold = 1'b1;
          end
        end
      end
    end
  endtask

  // Force a rise exactly 64 ns after an entry start in a list
  task automatic force_rise64(input int li, input int p);
    for (int i = 1; i < lcnt[li][p] - 1; i++) begin
      if (lists[li][p][i].rise && lists[li][p][i+1].start_ns - lists[li][p][i].start_ns >= 256) begin
        lists[li][p][i].rise_ns = lists[li][p][i].start_ns + 23'd64;
        return;
      end
    end
  endtask

  // Build a set of lists for every port
  task automatic build_set(input int li, input int main_kind, input bit swap_special);
    for (int p = 0; p < PORTS; p++) begin
      logic [7:0] sched;
      int kind;
      sched = 8'($urandom_range(1, 254));
      kind  = main_kind;
      if (p == 6) kind = swap_special ? K_SINGLE : K_DENSE;
      if (p == 7) kind = swap_special ? K_DENSE : K_SINGLE;
      build_list(li, p, kind, sched);
      force_rise64(li, p);
    end
  endtask

  // Give the list ends owners, so that a switch meets the same stream on some ports, and
  // another class, another stream or no stream on the others
  function automatic void set_owners(input int li, input int p);
    ltail[li][p] = {1'b1, 3'(p), 8'(10 + p)};
    lhead[li][p] = ltail[li][p];
    if ((p + li) % 3 == 0) lhead[li][p] = {1'b1, 3'(p + 1), 8'(10 + p)};
    else if ((p + li) % 3 == 1 && p % 2 == 0) lhead[li][p] = {1'b1, 3'(p), 8'(60 + li)};
    if (p == 5 && li % 2 == 1) ltail[li][p] = '0;
  endfunction

  // The scheduled group stays open past the boundary only for the same stream
  function automatic bit same_owner(input int p);
    return m_act && ltail[m_cur][p][11] && ltail[m_cur][p] == lhead[m_new][p];
  endfunction

  // The other group stays open past the boundary only where the new list schedules none of its
  // classes, and never at the first switch
  function automatic bit other_extends(input int p, input logic [7:0] smask);
    return m_act && ((lsched[m_new][p] & ~smask) == '0);
  endfunction

  // Load the shadow bank
  task automatic load_shadow(input int li);
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < lcnt[li][p]; i++) mem[!bank_r][p][i] = lists[li][p][i];
      mcnt[!bank_r][p] = lcnt[li][p];
      mtail[!bank_r][p] = ltail[li][p];
      mhead[!bank_r][p] = lhead[li][p];
    end
  endtask

  // Freeze windows by output cycle, first and last
  int frz_k0[$];
  int frz_k1[$];

  // Model time for output cycles
  //
  // In holdover the time of a cycle has a fraction. The edge time mt is the first whole ns
  // at or after it, so an edge at T lands in cycle k when mt[k] <= T < mt[k+1]. Position
  // compares (decision window, slot) use the whole ns at or below it (mf).
  task automatic finish_gen();
    int lastv;
    int nbad;
    ncyc  = gc;
    lastv = -1;
    nbad  = 0;
    for (int k = 0; k < ncyc + LEAD; k++) begin
      int c;
      c = k - LEAD;
      basek[k] = base0;
      foreach (ev_base[w]) if (c >= w) basek[k] = ev_base[w];
      if (c < 0 || c >= ncyc) begin
        mt[k] = (c < 0) ? tq[0] : tq[ncyc-1];
        mf[k] = mt[k];
        safe_exp[k] = 1'b0;
        ho_exp[k] = 1'b0;
        sync_exp[k] = 1'b0;
        continue;
      end
      if (vq[c]) begin
        lastv = c;
        mt[k] = tq[c];
        mf[k] = tq[c];
        nbad = 0;
        safe_exp[k] = 1'b0;
        ho_exp[k] = 1'b0;
        sync_exp[k] = 1'b1;
      end else if (lastv < 0) begin
        // No valid time since reset, so neither holdover nor safe state
        mt[k] = tq[0];
        mf[k] = tq[0];
        safe_exp[k] = 1'b0;
        ho_exp[k] = 1'b0;
        sync_exp[k] = 1'b0;
      end else begin
        longint ext;
        nbad++;
        ext = longint'(c - lastv) * longint'(NOMINAL);
        mt[k] = tq[lastv] + ((ext + 64'sd16_777_215) >>> 24);
        mf[k] = tq[lastv] + (ext >>> 24);
        safe_exp[k] = nbad > holdover_cycles;
        ho_exp[k] = nbad <= holdover_cycles;
        sync_exp[k] = nbad <= holdover_cycles;
      end
    end

    // Checks skip the resynchronizations and the time before the first one
    for (int k = 0; k < ncyc + LEAD; k++) begin
      skip[k] = (k < 80);
      skip_stat[k] = (k < 80);
    end
    foreach (win_at[i]) begin
      // Gate outputs look one cycle ahead of their time, status flags react at detection
      for (int k = win_at[i] + LEAD - 1; k < win_at[i] + RECOVER && k < ncyc + LEAD; k++) begin
        skip[k] = 1'b1;
      end
      for (int k = win_at[i] + 5; k < win_at[i] + RECOVER && k < ncyc + LEAD; k++) begin
        skip_stat[k] = 1'b1;
      end
    end
    // First output cycle after each time step
    foreach (win_at[i]) if (win_kind[i] == 1) step_after[win_at[i]+LEAD] = 1'b1;

    // Freeze windows, from the last output cycle ahead of a step or valid rise, or the cycle
    // after the setup phase of a BASE_NS write
    foreach (win_at[i]) begin
      int k0;
      k0 = (win_kind[i] == 3) ? win_at[i] : win_at[i] + LEAD - 1;
      if (k0 >= 80 && win_at[i] + RECOVER < ncyc) begin
        frz_k0.push_back(k0);
        frz_k1.push_back(win_at[i] + RECOVER - 1);
      end
    end
    foreach (ev_base[w]) begin
      for (int k = w; k < w + RECOVER && k < ncyc + LEAD; k++) begin
        skip[k] = 1'b1;
        skip_stat[k] = 1'b1;
      end
    end
  endtask

  // First output cycle from k0 whose position crosses into the decision window
  function automatic int first_window(input int k0, input longint margin);
    longint thr;
    thr = CYC - margin;
    for (int k = k0; k < ncyc; k++) begin
      longint pk;
      longint pp;
      pk = posof(mf[k], basek[k]);
      pp = posof(mf[k-1], basek[k]);
      if (pk >= thr && !(pp >= thr && pp <= pk)) return k;
    end
    return -1;
  endfunction

  // Time scenario of each test
  longint margin;

  longint sec_fixed = -64'sd1;
  int     lead_invalid = 4;

  task automatic start_time(input longint ppm);
    longint s;
    longint p0;
    s = 64'sd4_900_000_000 + longint'($urandom_range(0, 100_000));
    if (sec_fixed >= 0) s = sec_fixed;
    t0 = s * NSEC + NSEC - 64'sd20_000 - longint'($urandom_range(0, 5000));
    p0 = CYC - 64'sd40_000 - longint'($urandom_range(0, 2000));
    base0 = posof(t0, p0);
    base0 += CYC * longint'($urandom_range(0, 100));
    base_now = base0;
    rate_fs = 64'sd1_876_000 + (64'sd1_876_000 * ppm) / 64'sd1_000_000;
    rel_fs = 0;
    gc = 0;
    gvalid = 1'b0;
    adv(lead_invalid);
    gvalid = 1'b1;
    win_at.push_back(gc);
    win_kind.push_back(2);
  endtask

  task automatic commit_at(input int c, input int li, input longint ctime);
    ev_ready[c] = li;
    ev_ctime[c] = ctime;
  endtask

  // Commit at an absolute change time
  task automatic commit_abs(input int c, input int li, input longint ctime);
    ev_ready[c] = li;
    ev_ctime[c] = ctime;
    ev_abs[c]   = 1'b1;
  endtask

  // Next boundary after the current sample
  function automatic longint next_boundary();
    return t0 + rel_fs / 1_000_000 + (CYC - now_pos());
  endfunction

  // Commit one change time and run through a number of boundaries
  task automatic range_phase(input int li, input longint ctime, input int crossings,
                             input bit do_cancel);
    $display("phase: list %0d, change time %0d s %0d ns, %0d boundaries", li, ctime / NSEC,
             ctime % NSEC, crossings);
    commit_abs(gc, li, ctime);
    adv(100);
    for (int i = 0; i < crossings; i++) begin
      step_by((CYC - 64'sd15_000) - now_pos(), 1'b1);
      adv_to(5_000);
    end
    if (do_cancel) begin
      ev_cancel[gc] = 1'b1;
      adv(100);
    end
    adv(300);
  endtask

  // Change times at zero, near the first boundary after zero, far in the past, far in the
  // future, and at or next to the coming boundary
  task automatic scenario_range();
    longint first_bnd;
    first_bnd = base0 % CYC;
    adv(300);
    range_phase(1, 0, 1, 1'b0);
    range_phase(2, first_bnd, 1, 1'b0);
    range_phase(1, first_bnd + 1, 1, 1'b0);
    range_phase(2, 64'sd12_345 * NSEC + 64'sd678, 1, 1'b0);
    range_phase(1, next_boundary() + 64'sd1_000_000 * NSEC, 2, 1'b1);
    range_phase(1, next_boundary(), 1, 1'b0);
    range_phase(2, next_boundary() + 1, 2, 1'b0);
    range_phase(1, next_boundary() - 1, 1, 1'b0);
  endtask

  bit do_base;

  // Check the decision, the switch and the late flag in every output cycle, also inside a
  // resynchronization
  bit strict_switch;
  longint first_ctime = -64'sd5;

  // Common first switch, head of the first list, jump to its tail and the second switch
  task automatic scenario_main(input int li_a, input int li_b, input bit do_steps,
                               input bit do_drop, input bit do_cancel, input bit do_cross);

    if (do_cancel) begin
      commit_at(100, 3, 0);
      ev_cancel[3000] = 1'b1;
      commit_at(3500, li_a, -64'sd3_000_000);
    end else begin
      commit_at(100, li_a, first_ctime);
    end
    adv_to(1000);
    if (do_steps) begin
      // Forward across a gate edge, backward, and the largest steps
      adv_to(5 * 256 + 100);
      step_by(5000, 1'b1);
      adv(3000);
      step_by(-7000, 1'b1);
      adv(3000);
      step_by(10_000, 1'b1);
      adv(3000);
      step_by(-10_000, 1'b1);
      adv(3000);
      step_by(NSEC, 1'b1);
      adv(3000);
    end
    if (do_base) begin
      // Move the base, which restarts the hypercycle 12,345 ns later
      adv(2000);
      base_now = base0 + 64'sd12_345;
      ev_base[gc] = base_now;
      win_at.push_back(gc);
      win_kind.push_back(3);
      adv(3000);
    end
    if (do_drop) begin
      adv(2000);
      drop(HOLDOVER / 2);
      adv(2000);
      drop(HOLDOVER + 1000);
      adv(3000);
    end
    adv_to(30_000);

    // Jump to the tail of the first list
    step_by((CYC - 64'sd42_000) - now_pos(), 1'b1);

    adv(300);
    commit_at(gc, li_b, 0);
    if (do_cross) begin
      // Decided switch: back before the window, then across the boundary, then back again
      adv_to(CYC - 64'sd2_500);
      step_by(-6000, 1'b1);
      adv_to(CYC - 64'sd1_500);
      step_by(5000, 1'b1);
      adv(3000);
      step_by(-8000, 1'b1);
    end
    if (do_steps) begin
      // Backward step while the switch is pending and not decided
      adv(2000);
      step_by(-3000, 1'b1);
    end
    adv_to(20_000);
    if (do_steps) begin
      // Forward step across the boundary with the new list active
      step_by((CYC - 64'sd20_000) - now_pos(), 1'b1);
      adv(2000);
      adv_to(CYC - 64'sd3_000);
      step_by(7000, 1'b1);
      adv(4000);
    end

    // Run through the cycle end with the second list active
    step_by((CYC - 64'sd15_000) - now_pos(), 1'b1);
    adv_to(10_000);
    adv(200);
  endtask

  // Switch ready just at or just after the decision cycle
  task automatic scenario_ready_edge(input bit after);
    int kd;
    int r;
    adv_to(20_000);
    step_by((CYC - 64'sd50_000) - now_pos(), 1'b1);
    adv_to(20_000);
    finish_gen();
    kd = first_window(200, margin);
    r  = kd - READY_LAT + (after ? 1 : 0);
    $display("[%0t] decision window at output cycle %0d, ready pulse at %0d", $time, kd, r);
    commit_at(r, 1, 64'sd1000);
  endtask

  // Decision and boundary in holdover: valid time drops before the decision point and comes
  // back after the boundary, with garbage on the time input meanwhile
  task automatic scenario_holdover_switch();
    commit_at(100, 1, first_ctime);
    adv_to(30_000);
    step_by((CYC - 64'sd42_000) - now_pos(), 1'b1);
    adv(300);
    commit_at(gc, 2, 0);
    adv_to(CYC - 64'sd9_000);
    drop(holdover_cycles - 1500);
    adv_to(20_000);
    adv(200);
  endtask

  // Step across the boundary of a decided switch, forward from before it or backward from
  // just after it, where the step reaches the input before the boundary reaches the outputs
  int bnd_step_at;

  task automatic scenario_step_boundary(input bit forward);
    commit_at(100, 1, first_ctime);
    adv_to(30_000);
    step_by((CYC - 64'sd42_000) - now_pos(), 1'b1);
    adv(300);
    commit_at(gc, 2, 0);
    if (forward) begin
      adv_to(CYC - 64'sd2_000);
      bnd_step_at = gc;
      step_by(10_000, 1'b1);
    end else begin
      adv_to(CYC - 64'sd1);
      adv(3);
      bnd_step_at = gc;
      step_by(-10_000, 1'b1);
    end
    adv_to(20_000);
    adv(200);
  endtask

  // Steps and BASE_NS writes just before the hold rises and gate edges of port 0, so that the
  // old timeline has an event in the last output cycle ahead of the step or shortly after
  task automatic scenario_step_edges();
    longint rise_at[$];
    longint open_at[$];
    longint reach;
    int     n;
    commit_at(100, 1, first_ctime);
    adv_to(2000);
    for (int i = 1; i < lcnt[1][0] - 1; i++) begin
      if (lists[1][0][i].rise && lists[1][0][i].rise_ns >= 3000 && lists[1][0][i].rise_ns < 36_000)
      begin
        rise_at.push_back(longint'(lists[1][0][i].rise_ns));
        open_at.push_back(longint'(lists[1][0][i+1].start_ns));
      end
    end
    $display("port 0: %0d hold rises between 3,000 and 36,000 ns", rise_at.size());
    n = 0;
    for (int pass = 0; pass < 3; pass++) begin
      reach = 0;
      if (pass > 0) begin
        // Go back to the start of the rises for another pass
        adv(200);
        step_by(64'sd1500 - now_pos(), 1'b1);
        adv(400);
      end
      foreach (rise_at[i]) begin
        if (rise_at[i] < reach) continue;
        case (n % 6)
          0: begin
            // Back by 6 us from 1 to 11 ns before the rise
            adv_to(rise_at[i] - longint'($urandom_range(0, 8)));
            step_by(-6000, 1'b1);
            reach = rise_at[i];
          end
          1: begin
            // Forward by 6 us from just before the rise
            adv_to(rise_at[i] - longint'($urandom_range(0, 8)));
            step_by(6000, 1'b1);
            reach = rise_at[i] + 6500;
          end
          2: begin
            // Back by 6 us from just before the window opens
            adv_to(open_at[i] - longint'($urandom_range(0, 8)));
            step_by(-6000, 1'b1);
            reach = open_at[i];
          end
          3: begin
            // Back by 500 ns from just before the rise
            adv_to(rise_at[i] - longint'($urandom_range(0, 8)));
            step_by(-500, 1'b1);
            reach = rise_at[i] + 100;
          end
          4: begin
            // Valid time drops and comes back just before the rise
            adv_to(rise_at[i] - 60);
            drop(30);
            reach = rise_at[i] + 100;
          end
          default: begin
            // Write BASE_NS with the rise due 1 to 11 output cycles after the setup phase
            int due;
            due = $urandom_range(0, 10);
            adv_to(rise_at[i]);
            adv(LEAD - due);
            base_now = base_now + 64'sd2_345;
            ev_base[gc] = base_now;
            win_at.push_back(gc);
            win_kind.push_back(3);
            reach = rise_at[i] + 64'sd2_500;
          end
        endcase
        adv(400);
        n++;
      end
    end
    $display("step_edges: %0d steps, drops and writes before hold rises and window starts", n);
    if (n < 12) $fatal(1, "step_edges found %0d places", n);
    adv(400);
  endtask

  // Forward steps of 5,000 ns that land in the margin window, with the commit ready from 521 to
  // 531 cycles ahead of the first output cycle after the step. A commit ready fewer than
  // READY_LAT cycles ahead of that cycle has missed its decision point, so a second pass
  // through the window takes it on to the next boundary.
  task automatic scenario_decide_step_lead();
    longint thr;
    int     li;
    thr = CYC - margin;
    li  = 1;
    for (int lead = 521; lead <= 531; lead++) begin
      // Approach the window
      while (now_pos() < thr - 3000) adv(1);
      $display("decide_step_lead: lead %0d, list %0d, step at input %0d from position %0d",
               lead, li, gc, now_pos());
      commit_at(gc + LEAD - lead, li, first_ctime);
      step_by(5000, 1'b1);
      adv_to(2000);

      // Pass the window again for a commit that missed
      step_by((thr - 1000) - now_pos(), 1'b1);
      adv_to(2000);

      // Return to 6,000 ns before the window
      step_by((thr - 6000) - now_pos(), 1'b1);
      adv(400);
      li = 3 - li;
    end
    adv(200);
  endtask

  // A small step 2 to 3 ms into the hypercycle that ends at the boundary of a pending commit,
  // then g input cycles later a step to 0.2 to 9 us past that boundary, for g from 1 to 26.
  // Each commit is cancelled at the end, which a switched commit ignores.
  int carries_expected;

  task automatic scenario_carry_after_step();
    int     li;
    longint first;
    li = 1;
    adv(300);
    for (int g = 1; g <= 26; g++) begin
      step_by(64'sd2_000_000 + longint'($urandom_range(0, 1_000_000)) - now_pos(), 1'b1);
      adv(100);
      commit_at(gc, li, 0);
      adv(600);
      first = (g % 3 == 2) ? -64'sd1000 : 64'sd1000;
      $display("carry_after_step: gap %0d, first step %0d ns at input %0d", g, first, gc);
      step_by(first, 1'b1);
      adv(g);
      step_by(CYC - now_pos() + 64'sd200 + longint'($urandom_range(0, 8800)), 1'b1);
      carries_expected++;
      adv(400);
      ev_cancel[gc] = 1'b1;
      adv(100);
      li = 3 - li;
    end
  endtask

  // A commit accepted too late for the decision point of the boundary ahead, so that its
  // boundary moves at the wrap, then g input cycles after the first sample past that boundary
  // a step to 0.2 to 9 us past the next one, for g from 1 to 16
  task automatic scenario_carry_after_wrap();
    int     li;
    longint thr;
    li  = 1;
    thr = CYC - margin;
    adv(300);
    for (int g = 1; g <= 16; g++) begin
      step_by((thr - 64'sd1500) - now_pos(), 1'b1);
      adv_to(thr - 64'sd560);
      commit_at(gc, li, 0);
      while (now_pos() < thr) adv(1);
      while (now_pos() >= thr) adv(1);
      $display("carry_after_wrap: gap %0d, first sample past the boundary at input %0d", g, gc);
      adv(g);
      step_by(CYC - now_pos() + 64'sd200 + longint'($urandom_range(0, 8800)), 1'b1);
      carries_expected++;
      adv(400);
      ev_cancel[gc] = 1'b1;
      adv(100);
      li = 3 - li;
    end
  endtask

  // BASE_NS written and every default gate changed while time has never been valid
  int dflt_flip_at = -1;

  task automatic scenario_base_write_no_time();
    commit_at(100, 1, first_ctime);
    base_now = base0 + 64'sd2_345;
    ev_base[1000] = base_now;
    dflt_flip_at = 1500;
    adv(4000);
  endtask

  // Review scenarios: expected boundary and late flag of each switch, from the specification
  longint later_exp_b[$];
  bit     later_exp_late[$];
  string  later_tag[$];
  longint later_seen_lo[$];
  longint later_seen_hi[$];
  bit     later_seen_late[$];
  int     later_seen_cyc[$];
  bit     decided_seen;

  function automatic longint now_t();
    return t0 + rel_fs / 1_000_000;
  endfunction

  // Valid time drops for 20 samples, during which the time moves to target, then rises
  task automatic later_rise_to(input longint target);
    gvalid = 1'b0;
    adv(20);
    rel_fs += (target - now_t()) * 1_000_000;
    adv(20);
    gvalid = 1'b1;
    win_at.push_back(gc);
    win_kind.push_back(2);
  endtask

  // A rise of valid time into the window of the pending boundary plus n hypercycles
  task automatic scenario_rise_into_later_window();
    int li;
    longint bc;
    li = 1;
    adv(300);
    for (int n = 0; n <= 2; n++) begin
      for (int v = 0; v < 2; v++) begin
        step_by(64'sd2_000_000 - now_pos(), 1'b1);
        adv(100);
        commit_at(gc, li, 0);
        bc = next_boundary();
        adv(700);
        later_rise_to(bc + n * CYC - margin + 64'sd300 + v * 64'sd1500);
        $display("rise_into_later_window: n %0d, rise at input %0d to position %0d", n, gc, now_pos());
        later_exp_b.push_back(bc + n * CYC);
        later_exp_late.push_back(n > 0);
        later_tag.push_back($sformatf("rise into window n=%0d v=%0d", n, v));
        adv_to(5_000);
        adv(300);
        ev_cancel[gc] = 1'b1;
        adv(100);
        li = 3 - li;
      end
    end
  endtask

  // A rise of valid time past the pending boundary into the middle of the next hypercycle, then
  // g input cycles later a step past the end of that hypercycle
  task automatic scenario_step_after_rise();
    int li;
    longint bc;
    li = 1;
    adv(300);
    for (int g = 1; g <= 24; g++) begin
      step_by(64'sd2_000_000 - now_pos(), 1'b1);
      adv(100);
      commit_at(gc, li, 0);
      bc = next_boundary();
      adv(700);
      later_rise_to(bc + 64'sd3_000_000);
      adv(g);
      $display("step_after_rise: gap %0d, step at input %0d", g, gc);
      step_by(bc + CYC - now_t() + 64'sd200 + longint'($urandom_range(0, 8800)), 1'b1);
      // A step soon after the time passed the boundary carries nothing, and the cancel below
      // comes before the next window
      if (g > NO_CARRY_PASS) begin
        later_exp_b.push_back(bc + CYC);
        later_exp_late.push_back(1'b1);
        later_tag.push_back($sformatf("step %0d after rise", g));
      end
      adv(400);
      ev_cancel[gc] = 1'b1;
      adv(100);
      li = 3 - li;
    end
  endtask

  // A commit accepted in the window of the boundary at its change time, so that its boundary is
  // the next one, and a backward step to 3 us before the window j input cycles after it
  task automatic scenario_back_after_accept();
    int li;
    longint bc;
    longint thr;
    li = 1;
    thr = CYC - margin;
    adv(300);
    for (int j = -6; j <= 24; j += 2) begin
      step_by((thr + 64'sd1500) - now_pos(), 1'b1);
      adv(100);
      commit_at(gc, li, 0);
      bc = next_boundary();
      adv(j + 6);
      $display("back_after_accept: j %0d, acceptance at %0d, step at input %0d", j, gc - j - 6,
               gc);
      step_by((thr - 64'sd3000) - now_pos(), 1'b1);
      later_exp_b.push_back(bc + CYC);
      later_exp_late.push_back(1'b1);
      later_tag.push_back($sformatf("back step %0d after acceptance", j));
      adv_to(5000);
      step_by((thr - 64'sd2000) - now_pos(), 1'b1);
      adv_to(5000);
      adv(300);
      ev_cancel[gc] = 1'b1;
      adv(100);
      li = 3 - li;
    end
  endtask

  // A change time three hypercycles in the past, and a backward step of two hypercycles j
  // input cycles after the acceptance
  task automatic scenario_back_past_change();
    int li;
    longint bc;
    li = 1;
    adv(300);
    for (int j = -6; j <= 24; j += 3) begin
      step_by(64'sd2_000_000 - now_pos(), 1'b1);
      adv(100);
      commit_at(gc, li, -3 * CYC);
      bc = next_boundary();
      adv(j + 6);
      step_by(-2 * CYC, 1'b1);
      adv(50);
      later_exp_b.push_back(bc);
      later_exp_late.push_back(1'b1);
      later_tag.push_back($sformatf("back 2 hypercycles %0d after acceptance", j));
      for (int i = 0; i < 3; i++) begin
        step_by((CYC - margin - 64'sd2000) - now_pos(), 1'b1);
        adv_to(5000);
      end
      adv(300);
      ev_cancel[gc] = 1'b1;
      adv(100);
      li = 3 - li;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "edges";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    steps_expected = 0;
    safe_expected = 0;
    margin = 64'sd4096 + longint'($urandom_range(0, 2000));

    // Lists: 1 wraps the boundary, 2 has a run at slot 0, 3 is cancelled
    build_set(1, K_WRAP, 1'b0);
    build_set(2, K_SLOT0, 1'b1);
    build_set(3, K_PLAIN, 1'b0);

    // List 4 ends in a run that wraps the boundary, with its hold lead in the entry before
    if (test == "wrap_lead") begin
      for (int p = 0; p < PORTS; p++) begin
        hold_adv = (p < 4) ? 64'sd1280 : 64'sd64;
        lead_slot = (p % 2 == 0) ? 64'sd31_249 : 64'sd31_245;
        lead_rise[p] = lead_slot * SLOT - ((hold_adv < 64) ? 64'sd64 : hold_adv);
        build_list(4, p, K_LEAD, 8'($urandom_range(1, 254)));
        $display("port %0d: run from slot %0d, hold advance %0d, lead at %0d, %0d entries", p,
                 lead_slot, hold_adv, lead_rise[p], lcnt[4][p]);
        if (lead_rise[p] > CYC - hold_adv) $fatal(1, "lead after the boundary minus the advance");
        lead_edge[p] = lead_from(4, p);
        if (lead_edge[p] < 0 || lead_edge[p] > lead_rise[p]) $fatal(1, "lead not covered");
      end
      hold_adv = 64'sd1216;
    end

    // List 4 ends in runs close together, so the hold lead of the last run spans several
    // entries: runs at slots 31,247 and 31,249 with a hold advance of 1,280 ns, switched to
    // from the default state, or runs on every other slot from 31,200 with a hold advance
    // longer than the switch margin, switched to from list 1
    if (test == "tail_hold" || test == "tail_hold_long") begin
      if (test == "tail_hold") begin
        hold_adv = 64'sd1280;
        tail_rs = '{64'sd31_247, 64'sd31_249};
        tail_re = '{64'sd31_248, 64'sd31_250};
      end else begin
        hold_adv = 64'sd20_000;
        for (longint s = 31_200; s < 31_250; s += 2) begin
          tail_rs.push_back(s);
          tail_re.push_back(s + 1);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        build_list(4, p, K_TAIL, 8'($urandom_range(1, 254)));
        lead_edge[p] = lead_from(4, p);
        lead_rise[p] = lead_edge[p];
        $display("port %0d: %0d entries, new list hold from %0d, threshold %0d", p, lcnt[4][p],
                 lead_edge[p], CYC - margin);
        if (test == "tail_hold" && lead_edge[p] != 64'sd31_247 * SLOT - 64'sd1280) begin
          $fatal(1, "tail_hold list asks for hold elsewhere");
        end
      end
      hold_adv = 64'sd1216;
    end

    // List 4 ends in a run up to the hypercycle end and releases hold at offset 0, so its hold
    // before the boundary belongs to a hypercycle it does not run and no lead is driven
    if (test == "tail_open_head") begin
      hold_adv = 64'sd512;
      tail_rs  = '{64'sd31_230};
      tail_re  = '{64'sd31_250};
      for (int p = 0; p < PORTS; p++) begin
        build_list(4, p, K_TAIL, 8'($urandom_range(1, 254)));
        $display("port %0d: %0d entries, entry 0 hold %0b rise %0b, threshold %0d", p,
                 lcnt[4][p], lists[4][p][0].hold, lists[4][p][0].rise, CYC - margin);
        if (lead_from(4, p) != -64'sd1) $fatal(1, "tail_open_head list has a lead");
      end
      hold_adv = 64'sd1216;
    end
    for (int p = 0; p < PORTS; p++) begin
      $display("port %0d: list sizes %0d %0d %0d", p, lcnt[1][p], lcnt[2][p], lcnt[3][p]);
    end

    // Scenario
    case (test)
      "edges": begin
        start_time(longint'($urandom_range(0, 400)) - 200);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b0);
      end
      "fast": begin
        start_time(64'sd400_000);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b0);
      end
      "steps": begin
        start_time(64'sd150);
        scenario_main(1, 2, 1'b1, 1'b0, 1'b0, 1'b0);
      end
      "holdover": begin
        start_time(64'sd2500);
        scenario_main(1, 2, 1'b0, 1'b1, 1'b0, 1'b0);
      end
      "cancel": begin
        start_time(-64'sd120);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b1, 1'b0);
      end
      "step_switch": begin
        start_time(64'sd60);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b1);
      end
      "base_write": begin
        do_base = 1'b1;
        start_time(64'sd30);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b0);
      end
      "sec_borrow": begin
        // Put the first change time a few microseconds into a second whose low 24 bits are
        // zero, so the start of its cycle lies in the previous second and borrows from bit 24.
        longint ct;
        sec_fixed   = 64'sd4_915_724_287;
        first_ctime = 64'sd28_000;
        start_time(64'sd40);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b0);
        ct = tq[99] + first_ctime;
        $display("change time %0d s %0d ns, cycle position %0d ns", ct / NSEC, ct % NSEC, posof(
                 ct, base0));
        if ((ct / NSEC) % 64'sd16_777_216 != 0 || ct % NSEC >= posof(ct, base0)) begin
          $display("RESULT FAIL sec_borrow setup misses the borrow");
          $finish;
        end
      end
      "no_time": begin
        // Keep time invalid from before reset to well past the holdover limit, so the unit
        // must show neither holdover nor the safe state until time first becomes valid.
        lead_invalid = HOLDOVER + 3000;
        start_time(64'sd80);
        scenario_main(1, 2, 1'b0, 1'b0, 1'b0, 1'b0);
      end
      "change_range": begin
        start_time(64'sd70);
        scenario_range();
      end
      "ready_ontime": begin
        start_time(64'sd80);
        scenario_ready_edge(1'b0);
      end
      "ready_late": begin
        start_time(64'sd80);
        scenario_ready_edge(1'b1);
      end
      "tail_hold": begin
        start_time(64'sd90);
        commit_at(100, 4, first_ctime);
        adv_to(20_000);
        adv(200);
      end
      "tail_open_head": begin
        start_time(64'sd70);
        commit_at(100, 4, first_ctime);
        adv_to(20_000);
        adv(200);
      end
      "tail_hold_long": begin
        start_time(-64'sd90);
        scenario_main(1, 4, 1'b0, 1'b0, 1'b0, 1'b0);
      end
      "holdover_switch": begin
        holdover_cycles = 8000;
        garbage_time = 1'b1;
        start_time(64'sd300);
        scenario_holdover_switch();
      end
      "step_over_boundary": begin
        start_time(64'sd40);
        scenario_step_boundary(1'b1);
      end
      "step_back_boundary": begin
        start_time(-64'sd40);
        scenario_step_boundary(1'b0);
      end
      "step_edges": begin
        start_time(64'sd110);
        scenario_step_edges();
      end
      "wrap_lead": begin
        start_time(64'sd50);
        commit_at(100, 4, first_ctime);
        adv_to(20_000);
        adv(200);
      end
      "decide_step_lead": begin
        start_time(64'sd80);
        scenario_decide_step_lead();
      end
      "carry_after_step": begin
        strict_switch = 1'b1;
        start_time(64'sd60);
        scenario_carry_after_step();
      end
      "carry_after_wrap": begin
        strict_switch = 1'b1;
        start_time(-64'sd60);
        scenario_carry_after_wrap();
      end
      "base_write_no_time": begin
        lead_invalid = 3000;
        start_time(64'sd80);
        scenario_base_write_no_time();
      end
      "rise_into_later_window": begin
        start_time(64'sd60);
        scenario_rise_into_later_window();
      end
      "step_after_rise": begin
        start_time(64'sd60);
        scenario_step_after_rise();
      end
      "back_after_accept": begin
        start_time(-64'sd60);
        scenario_back_after_accept();
      end
      "back_past_change": begin
        start_time(64'sd40);
        scenario_back_past_change();
      end
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    finish_gen();
    $display("test %s seed %0d: %0d cycles, base %0d, margin %0d", test, seed, ncyc, base0, margin);
  end

  // Model switch state
  bit           m_pend;
  bit           m_dec;
  bit           m_act;
  bit           m_late;
  int           m_ready_from;
  int           m_kd;
  int           m_new;
  int           m_cur;
  longint       m_ctime;
  longint       m_bc;
  longint       m_bd;
  longint       m_floor;
  bit           m_rise_dec;
  int           m_pass_k;
  logic   [7:0] m_sched      [PORTS];
  int           m_swaps;
  int           m_lates;
  int           m_carries;

  // Counters
  int           errors;
  int           checked;
  int           step_seen;
  int           safe_seen;
  int           swap_seen;
  int           late_seen;
  int           last_bad     [int];
  int           edge_at      [    8];
  int           new_hold_checked;
  int           new_hold_skipped;
  int           model_swap_cycle;
  int           dut_swap_cycle = -1;
  bit           holdover_switch_seen;
  logic   [7:0] gate_prev    [PORTS];
  logic         hold_prev    [PORTS];

  function automatic longint sat16(input longint v);
    return (v >= 64'shFFFF) ? 64'shFFFF : ((v < 0) ? 0 : v);
  endfunction

  // Entry holding position x, by binary search
  function automatic int find_entry(input int li, input int p, input longint x);
    int lo;
    int hi;
    lo = 0;
    hi = lcnt[li][p] - 1;
    while (lo < hi) begin
      int mid;
      mid = (lo + hi + 1) / 2;
      if (longint'(lists[li][p][mid].start_ns) <= x) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  // Time from tref until the group closes, following the list from entry j
  function automatic longint close_of(input int li, input int p, input int j, input longint xabs,
                                      input longint b, input longint tref, input logic [7:0] mask);
    longint x;
    longint h;
    int     i;
    x = posof(xabs, b);
    h = xabs - x;
    i = j;
    if ((lists[li][p][j].gate & mask) == 0) return 0;
    for (int n = 0; n < lcnt[li][p]; n++) begin
      i++;
      if (i == lcnt[li][p]) begin
        i = 0;
        h += CYC;
      end
      if ((lists[li][p][i].gate & mask) == 0) return h + longint'(lists[li][p][i].start_ns) - tref;
    end
    return 64'shFFFF_FFFF;
  endfunction

  function automatic longint open_time0(input int li, input int p, input logic [7:0] mask);
    if ((lists[li][p][0].gate & mask) == 0) return 0;
    return (lcnt[li][p] == 1) ? CYC : longint'(lists[li][p][1].start_ns);
  endfunction

  // Start of the new list's lead before the switch, or -1 for none. The lead is the hold run
  // that reaches the end of the list and goes on at offset 0, cut at the decision threshold.
  function automatic longint lead_from(input int li, input int p);
    longint thr;
    longint from;
    int     n;
    thr  = CYC - margin;
    n    = lcnt[li][p];
    from = CYC;
    if (!(lists[li][p][0].hold || (lists[li][p][0].rise && lists[li][p][0].rise_ns == '0))) begin
      return -64'sd1;
    end
    for (int i = n - 1; i >= 0; i--) begin
      gcl_entry_t e;
      longint     s;
      longint     f;
      e = lists[li][p][i];
      s = longint'(e.start_ns);
      if (!(e.hold || e.rise)) break;
      f = (e.hold || longint'(e.rise_ns) <= s) ? s : longint'(e.rise_ns);
      if (f >= from) break;
      from = f;
      if (f > s || s <= thr) break;
    end
    if (from == CYC) return -64'sd1;
    return (from < thr) ? thr : from;
  endfunction

  // Hold of the new list before the switch
  function automatic bit new_hold(input int li, input int p, input longint x);
    longint h;
    h = lead_from(li, p);
    return h >= 0 && x >= h;
  endfunction

  task automatic mismatch(input int k, input string what, input longint got, input longint exp);
    errors++;
    if (errors <= 25) begin
      $display("[%0t] cycle %0d: %s got %0d expected %0d (pos %0d)", $time, k, what, got, exp,
               posof(mt[k], basek[k]));
    end
  endtask

  // Tell whether the safe state held in an output cycle or in the RECOVER cycles before it,
  // because the executor leaves the safe state through its default gates, which never close
  function automatic bit near_safe(input int k);
    for (int j = (k > RECOVER ? k - RECOVER : 0); j <= k; j++) if (safe_exp[j]) return 1'b1;
    return 1'b0;
  endfunction

  // Tell whether an output cycle lies inside the resynchronization window of a time step
  function automatic bit in_step_window(input int k);
    foreach (win_at[i]) begin
      if (k >= win_at[i] + LEAD - 1 && k < win_at[i] + RECOVER) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check whether output cycle k lies in the resynchronization after a rise of valid time
  function automatic bit rise_window(input int k);
    foreach (win_at[i]) begin
      if (win_kind[i] == 2 && k >= win_at[i] + LEAD - 1 && k < win_at[i] + RECOVER) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check whether the time passed the pending boundary without a switch at most NO_CARRY_PASS
  // output cycles before cycle k
  function automatic bit passed_before(input int k);
    if (k > m_pass_k && k <= m_pass_k + NO_CARRY_PASS) return 1'b1;
    for (int j = k - 1; j >= k - NO_CARRY_PASS && j > 0; j--) begin
      if (mf[j] >= m_floor && mf[j-1] < m_floor) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Record a mismatch inside a resynchronization window for the recovery measurement
  task automatic note_recovery(input int k);
    foreach (win_at[i]) begin
      if (k >= win_at[i] + LEAD - 1 && k < win_at[i] + RECOVER) begin
        last_bad[win_at[i]] = k;
      end
    end
  endtask

  // Freeze state of the window being checked
  int           frz_cur = -1;
  bit           frz_void;
  bit           frz_dec;
  int           frz_slot_rise;
  bit           frz_held           [PORTS];
  logic   [7:0] frz_gate           [PORTS];
  logic         frz_hold           [PORTS];
  int           frz_resume         [PORTS];
  logic         slot_valid_prev;
  int           frz_checked;
  int           frz_voided;
  int           frz_resume_lead    [3];

  // Check that each port keeps its gates and hold with both times until close at zero from the
  // first cycle of a freeze window, and resumes its exact outputs once, from the cycle its
  // lookup ends, at most two cycles before cur_slot_valid rises. A window that meets another
  // one, a decision, a swap or the safe state is left out.
  task automatic freeze_check(input int k, input logic [7:0] g_exp[PORTS], input bit h_exp[PORTS],
                              input longint cs_exp[PORTS], input longint co_exp[PORTS],
                              input bit win);
    foreach (frz_k0[i]) begin
      if (k == frz_k0[i]) begin
        if (frz_cur >= 0) begin
          frz_void = 1'b1;
          frz_voided++;
        end else begin
          frz_void = 1'b0;
        end
        frz_cur = i;
        frz_dec = win;
        frz_slot_rise = -1;
        for (int p = 0; p < PORTS; p++) begin
          frz_held[p]   = 1'b1;
          frz_gate[p]   = gate_prev[p];
          frz_hold[p]   = hold_prev[p];
          frz_resume[p] = -1;
        end
      end
    end
    if (frz_cur < 0) return;
    if (!frz_void && (near_safe(k) || swap === 1'b1 || win != frz_dec || decided !== win)) begin
      frz_void = 1'b1;
      frz_voided++;
    end
    if (cur_slot_valid === 1'b1 && slot_valid_prev !== 1'b1 && frz_slot_rise < 0) begin
      frz_slot_rise = k;
    end
    if (!frz_void) begin
      for (int p = 0; p < PORTS; p++) begin
        if (frz_held[p]) begin
          if (gate_state[p] === frz_gate[p] && hold[p] === frz_hold[p] && close_sched[p] === '0
              && close_other[p] === '0) begin
            continue;
          end
          if (k == frz_k0[frz_cur]) begin
            mismatch(k, $sformatf(
                     "port %0d not frozen in the first cycle, gate %0h hold %0b close %0d %0d, held gate",
                     p, gate_state[p], hold[p], close_sched[p], close_other[p]), frz_gate[p],
                     frz_hold[p]);
          end
          frz_held[p]   = 1'b0;
          frz_resume[p] = k;
        end
        if (gate_state[p] !== g_exp[p] || hold[p] !== h_exp[p]
            || close_sched[p] !== 16'(cs_exp[p]) || close_other[p] !== 16'(co_exp[p])) begin
          mismatch(k, $sformatf(
                   "port %0d after resuming, gate %0h hold %0b close %0d %0d, expected %0h %0b %0d %0d, resumed at",
                   p, gate_state[p], hold[p], close_sched[p], close_other[p], g_exp[p], h_exp[p],
                   cs_exp[p], co_exp[p]), frz_resume[p], k);
        end
      end
    end
    if (k == frz_k1[frz_cur]) begin
      if (!frz_void) begin
        frz_checked++;
        for (int p = 0; p < PORTS; p++) begin
          if (frz_resume[p] < 0) begin
            mismatch(k, $sformatf("port %0d never resumed after the freeze from", p),
                     frz_k0[frz_cur], 0);
          end else if (frz_slot_rise < 0 || frz_resume[p] > frz_slot_rise
                       || frz_resume[p] < frz_slot_rise - 2) begin
            mismatch(k, $sformatf("port %0d resumed at cycle %0d, cur_slot_valid rose at", p,
                                  frz_resume[p]), frz_slot_rise, frz_resume[p]);
          end else begin
            frz_resume_lead[frz_slot_rise-frz_resume[p]]++;
          end
        end
      end
      frz_cur = -1;
    end
  endtask

  // Check one output cycle against the model
  task automatic check_cycle(input int k);
    longint       tk;
    longint       tk1;
    longint       xabs;
    longint       b;
    longint       pk;
    longint       px;
    bit           bnd;
    bit           swap_k;
    bit           win;
    bit           in_d;
    logic   [7:0] g_exp    [PORTS];
    bit           h_exp    [PORTS];
    longint       cs_exp   [PORTS];
    longint       co_exp   [PORTS];
    bit           bad_gate;

    tk = mt[k];
    tk1 = mt[k+1];
    xabs = tk1 - 1;
    b = basek[k];
    pk = posof(tk, b);
    px = posof(xabs, b);
    bnd = (pk == 0) || (pk + (tk1 - tk) > CYC);

    // Carry over a forward step: where cycle k + 1 is the last one ahead of a step from before
    // the decision point of its boundary, or from the first cycle of the window, to past that
    // boundary, decide in cycle k. The boundary is the first one after t(k + 1), or the first
    // one at or after the change time if that is later.
    if (m_pend && !m_dec && k >= m_ready_from && step_after.exists(k + 2)) begin
      longint tl;
      longint bb;
      tl = mf[k+1];
      bb = tl + (CYC - posof(tl, b));
      if (bb < m_floor) bb = m_floor;
      if (mf[k+2] > bb && (tl < bb - margin || mf[k] < bb - margin) && !passed_before(k + 2)) begin
        m_dec  = 1'b1;
        m_kd   = k;
        m_bd   = bb;
        m_late = bb > m_bc;
        m_carries++;
        $display("[%0t] model: carry decided at cycle %0d for the boundary %0d s %0d ns, late %0d",
                 $time, k, bb / NSEC, bb % NSEC, m_late);
      end
    end

    // Decision in the first cycle of the window
    if (m_pend && !m_dec && k >= m_ready_from) begin
      longint thr;
      longint pf;
      longint pp;
      thr = CYC - margin;
      pf  = posof(mf[k], b);
      pp  = posof(mf[k-1], b);
      if (pf >= thr && !(pp >= thr && pp <= pf) && !bnd) begin
        if (mf[k] + (CYC - pf) >= m_floor) begin
          m_dec  = 1'b1;
          m_kd   = k;
          m_rise_dec = rise_window(k);
          m_bd   = mf[k] + (CYC - pf);
          m_late = (mf[k] + (CYC - pf)) > m_bc;
          $display("[%0t] model: decided at cycle %0d, late %0d", $time, k, m_late);
        end
      end
    end

    // Move the boundary on where the time passes its decision point without a decision
    if (m_pend && !m_dec && mf[k] >= m_floor - margin) begin
      longint pf;
      pf = posof(mf[k], b);
      if (mf[k] >= m_floor) m_pass_k = k;
      m_floor = mf[k] + (CYC - pf) + ((pf >= CYC - margin) ? CYC : 0);
      $display("[%0t] model: boundary moves to %0d s %0d ns at cycle %0d", $time,
               m_floor / NSEC, m_floor % NSEC, k);
    end
    swap_k = m_dec && k > m_kd && bnd;
    win = m_dec && !swap_k;

    // The lead and the cap apply only in the hypercycle that ends at the decided boundary
    in_d = win && mf[k] - posof(mf[k], b) + CYC == m_bd;

    // Gate outputs per port
    for (int p = 0; p < PORTS; p++) begin
      logic [7:0] smask;
      longint     other_ext;
      smask = m_act ? m_sched[p] : 8'h00;
      other_ext = other_extends(p, smask) ? open_time0(m_new, p, ~smask) : 0;
      if (safe_exp[k]) begin
        g_exp[p]  = cfg.port_cfg[p].safe;
        h_exp[p]  = 1'b0;
        cs_exp[p] = 64'shFFFF;
        co_exp[p] = 64'shFFFF;
      end else if (swap_k) begin
        int j;
        logic [7:0] nmask;
        nmask = lsched[m_new][p];
        j = find_entry(m_new, p, px);
        g_exp[p] = lists[m_new][p][j].gate;
        h_exp[p] = lists[m_new][p][j].hold
            || (lists[m_new][p][j].rise && longint'(lists[m_new][p][j].rise_ns) <= px);
        cs_exp[p] = sat16(close_of(m_new, p, j, xabs, b, tk, nmask));
        co_exp[p] = sat16(close_of(m_new, p, j, xabs, b, tk, ~nmask));
      end else if (!m_act) begin
        g_exp[p]  = cfg.port_cfg[p].dflt;
        h_exp[p]  = in_d && new_hold(m_new, p, px);
        cs_exp[p] = in_d ? sat16((CYC - pk) + (same_owner(p) ? open_time0(m_new, p, smask) : 0))
                        : 64'shFFFF;
        co_exp[p] = in_d ? sat16((CYC - pk) + other_ext) : 64'shFFFF;
      end else begin
        int j;
        longint cs;
        longint co;
        j = find_entry(m_cur, p, px);
        g_exp[p] = lists[m_cur][p][j].gate;
        h_exp[p] = lists[m_cur][p][j].hold
            || (lists[m_cur][p][j].rise && longint'(lists[m_cur][p][j].rise_ns) <= px)
            || (in_d && new_hold(m_new, p, px));
        if (longint'(lists[m_cur][p][j].start_ns) >= pk && px >= pk && !skip[k]) begin
          edge_at[int'(longint'(lists[m_cur][p][j].start_ns)-pk)%8]++;
        end
        if (lists[m_cur][p][j].rise && longint'(lists[m_cur][p][j].rise_ns) >= pk && px >= pk
            && longint'(lists[m_cur][p][j].rise_ns) <= px && !skip[k]) begin
          edge_at[int'(longint'(lists[m_cur][p][j].rise_ns)-pk)%8]++;
        end
        cs = close_of(m_cur, p, j, xabs, b, tk, smask);
        co = close_of(m_cur, p, j, xabs, b, tk, ~smask);
        if (in_d && cs > 0 && cs > (CYC - pk) + (same_owner(p) ? open_time0(m_new, p, smask) : 0))
        begin
          cs = (CYC - pk) + (same_owner(p) ? open_time0(m_new, p, smask) : 0);
        end
        if (in_d && co > 0 && co > (CYC - pk) + other_ext) begin
          co = (CYC - pk) + other_ext;
        end
        cs_exp[p] = sat16(cs);
        co_exp[p] = sat16(co);
      end
    end

    // Compare
    bad_gate = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (gate_state[p] !== g_exp[p] || hold[p] !== h_exp[p]) bad_gate = 1'b1;
      if (close_sched[p] !== 16'(cs_exp[p]) || close_other[p] !== 16'(co_exp[p])) bad_gate = 1'b1;
    end
    // Hold never below the new list's own hold in its lead before the switch
    if (in_d && !safe_exp[k] && !skip[k] && px >= CYC - margin) begin
      for (int p = 0; p < PORTS; p++) begin
        int j;
        bit asks;
        bit need;
        j = find_entry(m_new, p, px);
        asks = lists[m_new][p][j].hold
            || (lists[m_new][p][j].rise && longint'(lists[m_new][p][j].rise_ns) <= px);
        need = asks && lead_from(m_new, p) >= 0 && px >= lead_from(m_new, p);
        if (asks && !need) new_hold_skipped++;
        if (need) new_hold_checked++;
        if (need && hold[p] !== 1'b1) mismatch(k, $sformatf("hold[%0d] below the new list", p),
                                               hold[p], 1);
      end
    end

    // From the swap on a gate or hold changes only to the new list's value, also while
    // resynchronizing
    if ((swap === 1'b1 || dut_swap_cycle >= 0 && k > dut_swap_cycle
        && k <= dut_swap_cycle + RECOVER) && skip[k] && !safe_exp[k]) begin
      for (int p = 0; p < PORTS; p++) begin
        if (gate_state[p] !== gate_prev[p] && gate_state[p] !== g_exp[p]) begin
          mismatch(k, $sformatf("gate[%0d] change after the swap", p), gate_state[p], g_exp[p]);
        end
        if (hold[p] !== hold_prev[p] && hold[p] !== h_exp[p]) begin
          mismatch(k, $sformatf("hold[%0d] change after the swap", p), hold[p], h_exp[p]);
        end
      end
    end
    freeze_check(k, g_exp, h_exp, cs_exp, co_exp, win);
    slot_valid_prev = cur_slot_valid;
    for (int p = 0; p < PORTS; p++) begin
      gate_prev[p] = gate_state[p];
      hold_prev[p] = hold[p];
    end

    // Check that no time until close reads unbounded inside a resynchronization, where both
    // read zero once the step is seen and the countdown from before the step shows until then
    if (skip[k] && !near_safe(k) && in_step_window(k)
        && !(m_rise_dec && k >= m_kd && k <= m_kd + RISE_DECIDE)) begin
      for (int p = 0; p < PORTS; p++) begin
        if (close_sched[p] === 16'hFFFF && cs_exp[p] != 16'hFFFF)
          mismatch(k, $sformatf("close_sched[%0d] in a resync", p), close_sched[p], 0);
        if (close_other[p] === 16'hFFFF && co_exp[p] != 16'hFFFF)
          mismatch(k, $sformatf("close_other[%0d] in a resync", p), close_other[p], 0);
      end
    end

    if (skip[k]) begin
      if (bad_gate) note_recovery(k);
    end else begin
      checked++;
      for (int p = 0; p < PORTS; p++) begin
        if (gate_state[p] !== g_exp[p])
          mismatch(k, $sformatf("gate[%0d]", p), gate_state[p], g_exp[p]);
        if (hold[p] !== h_exp[p]) mismatch(k, $sformatf("hold[%0d]", p), hold[p], h_exp[p]);
        if (close_sched[p] !== 16'(cs_exp[p]))
          mismatch(k, $sformatf("close_sched[%0d]", p), close_sched[p], cs_exp[p]);
        if (close_other[p] !== 16'(co_exp[p]))
          mismatch(k, $sformatf("close_other[%0d]", p), close_other[p], co_exp[p]);
      end
    end
    if (strict_switch && skip_stat[k] && k >= 80) begin
      if (decided !== win) mismatch(k, "decided in a resync", decided, win);
      if (swap !== swap_k) mismatch(k, "swap in a resync", swap, swap_k);
      if (late !== (swap_k && m_late)) mismatch(k, "late in a resync", late, swap_k && m_late);
    end
    if (!skip_stat[k]) begin
      if (decided !== win) mismatch(k, "decided", decided, win);
      if (swap !== swap_k) mismatch(k, "swap", swap, swap_k);
      if (late !== (swap_k && m_late)) mismatch(k, "late", late, swap_k && m_late);
      if (active !== (m_act || swap_k)) mismatch(k, "active", active, m_act || swap_k);
      if (safe !== safe_exp[k]) mismatch(k, "safe", safe, safe_exp[k]);
      if (holdover !== ho_exp[k]) mismatch(k, "holdover", holdover, ho_exp[k]);
      if (synced !== sync_exp[k]) mismatch(k, "synced", synced, sync_exp[k]);
      if (cur_slot_valid !== sync_exp[k])
        mismatch(k, "cur_slot_valid", cur_slot_valid, sync_exp[k]);
      if (sync_exp[k] && cur_slot !== 15'(posof(mf[k], b) / SLOT))
        mismatch(k, "cur_slot", cur_slot, posof(mf[k], b) / SLOT);
      if (swap_k) begin
        for (int p = 0; p < PORTS; p++) begin
          if (act_sched[p] !== 8'(lsched[m_new][p]))
            mismatch(k, "act_sched", act_sched[p], lsched[m_new][p]);
        end
      end
    end

    // Find each port's hold edge of the wrapping run's lead before the first switch
    if ((test == "wrap_lead" || test == "tail_hold") && win && !m_act) begin
      for (int p = 0; p < PORTS; p++) begin
        if (hold[p] === 1'b1 && lead_prev[p] === 1'b0 && !lead_done[p]) begin
          lead_done[p] = 1'b1;
          // A lead from before the decision rises in the decision cycle
          if ((lead_edge[p] < pk && k != m_kd) || lead_edge[p] > px) begin
            mismatch(k, $sformatf("lead edge[%0d] at pos", p), pk, lead_edge[p]);
          end else begin
            $display("[%0t] port %0d: hold rises at %0d for the lead at %0d in cycle %0d (%0d to %0d)",
                     $time, p, lead_edge[p], lead_rise[p], k, pk, px);
          end
        end
      end
    end
    for (int p = 0; p < PORTS; p++) lead_prev[p] = hold[p];

    // Apply the swap to the model
    if (swap_k) begin
      m_act = 1'b1;
      m_cur = m_new;
      for (int p = 0; p < PORTS; p++) m_sched[p] = lsched[m_new][p];
      m_dec  = 1'b0;
      m_pend = 1'b0;
      m_swaps++;
      model_swap_cycle = k;
      if (swap !== 1'b1) $display("[%0t] cycle %0d: no switch in the cycle that holds the boundary",
                                  $time, k);
      if (ho_exp[k] && ho_exp[m_kd]) holdover_switch_seen = 1'b1;
      if (m_late) m_lates++;
      $display("[%0t] model: swap at cycle %0d", $time, k);
    end
  endtask

  // Drive the inputs and check the outputs of each cycle
  int cyc;
  initial begin
    int n;
    errors = 0;
    checked = 0;
    step_seen = 0;
    safe_seen = 0;
    swap_seen = 0;
    late_seen = 0;
    m_pend = 0;
    m_dec = 0;
    m_act = 0;
    m_swaps = 0;
    m_lates = 0;
    m_carries = 0;
    m_new = 1;
    m_cur = 0;
    for (int p = 0; p < PORTS; p++) m_sched[p] = '0;
    for (int li = 0; li < NL; li++) for (int p = 0; p < PORTS; p++) set_owners(li, p);
    cfg = '0;
    ccfg = '0;
    base_setup = 1'b0;
    base_written = 1'b0;
    ptp_valid = 1'b0;
    ptp_sec = '0;
    ptp_ns = '0;
    sw_ready = 1'b0;
    sw_cancel = 1'b0;
    change_time = '0;
    for (int p = 0; p < PORTS; p++) begin
      mcnt[0][p]   = 1;
      mcnt[1][p]   = 1;
      mem[0][p][0] = '0;
      mem[1][p][0] = '0;
      mtail[0][p]  = '0;
      mtail[1][p]  = '0;
      mhead[0][p]  = '0;
      mhead[1][p]  = '0;
    end
    #1;
    cfg.base_ns = 30'(base0);
    cfg.nominal_inc = NOMINAL;
    cfg.inc_min = 8'd1;
    cfg.inc_max = (test == "fast") ? 8'd4 : 8'd3;
    cfg.holdover = 32'(holdover_cycles);
    for (int p = 0; p < PORTS; p++) begin
      cfg.port_cfg[p].dflt = 8'($urandom());
      cfg.port_cfg[p].safe = 8'($urandom());
    end
    ccfg = cfg;
    ccfg.switch_margin = POS_W'(margin);
    ccfg.arrival_early = 16'd500;
    ccfg.arrival_late = 16'd700;

    cyc = 0;
    n = 0;
    forever begin
      @(negedge clk);
      if (cyc == 3) rst_n = 1'b1;

      // Inputs of this cycle
      ptp_valid = vq[cyc];
      ptp_sec = 48'(tq[cyc] / NSEC);
      ptp_ns = 32'(tq[cyc] % NSEC);
      if (garbage_time && !vq[cyc]) begin
        ptp_sec = {16'($urandom()), 32'($urandom())};
        ptp_ns  = 32'($urandom_range(0, 999_999_999));
      end
      sw_ready = 1'b0;
      sw_cancel = 1'b0;
      if (ev_ready.exists(cyc)) begin
        int li;
        longint cp;
        li = ev_ready[cyc];
        load_shadow(li);
        for (int p = 0; p < PORTS; p++) ccfg.port_cfg[p].sched = lsched[li][p];
        m_ctime = ev_abs.exists(cyc) ? ev_ctime[cyc] : tq[cyc-1] + ev_ctime[cyc];
        change_time.sec = 48'(m_ctime / NSEC);
        change_time.ns = 30'(m_ctime % NSEC);
        sw_ready = 1'b1;
        m_pend = 1'b1;
        m_dec = 1'b0;
        m_new = li;
        m_ready_from = cyc + READY_LAT;
        cp = posof(m_ctime, basek[cyc]);
        m_bc = m_ctime + ((cp == 0) ? 0 : CYC - cp);

        // Fix the boundary at the acceptance from the time of the next output cycle
        m_floor = m_bc;
        m_pass_k = -1000;
        if (cyc + 1 - LEAD >= 0 && vq[cyc+1-LEAD] && !in_step_window(cyc + 1)) begin
          longint ta;
          longint pa;
          longint fb;
          ta = mf[cyc+1];
          pa = posof(ta, basek[cyc+1]);
          fb = ta + CYC - pa;
          if (pa >= CYC - margin) fb += CYC;
          if (fb > m_floor) m_floor = fb;
        end
        $display("[%0t] model: boundary at the acceptance %0d s %0d ns", $time, m_floor / NSEC,
                 m_floor % NSEC);
        $display("[%0t] commit of list %0d ready at cycle %0d", $time, li, cyc);
      end
      if (ev_cancel.exists(cyc)) begin
        sw_cancel = 1'b1;
      end
      // The setup phase of a write comes a cycle ahead of its flag
      base_setup = ev_base.exists(cyc + 1);
      base_written = 1'b0;
      if (ev_base.exists(cyc)) begin
        cfg.base_ns  = 30'(ev_base[cyc]);
        ccfg.base_ns = 30'(ev_base[cyc]);
        base_written = 1'b1;
      end

      // Outputs of this cycle
      if (cyc >= 4 && cyc < ncyc - 2) check_cycle(cyc);

      // Change every default gate for the outputs of the next cycle
      if (cyc == dflt_flip_at) begin
        for (int p = 0; p < PORTS; p++) cfg.port_cfg[p].dflt = ~cfg.port_cfg[p].dflt;
        $display("[%0t] default gates changed at cycle %0d", $time, cyc);
      end
      if (sw_cancel && m_pend && !m_dec) begin
        m_pend = 1'b0;
        $display("[%0t] commit cancelled at cycle %0d", $time, cyc);
      end
      if (step === 1'b1) step_seen++;
      if (safe_enter === 1'b1) safe_seen++;
      if (swap === 1'b1) begin
        swap_seen++;
        dut_swap_cycle = cyc;
        later_seen_lo.push_back(mt[cyc]);
        later_seen_hi.push_back(mt[cyc+1]);
        later_seen_late.push_back(late === 1'b1);
        later_seen_cyc.push_back(cyc);
        $display("[%0t] swap seen at cycle %0d", $time, cyc);
      end
      if (late === 1'b1) late_seen++;
      if (decided === 1'b1 && !decided_seen) begin
        $display("[%0t] decided seen at cycle %0d", $time, cyc);
      end
      decided_seen = (decided === 1'b1);
      if (cyc % 20000 == 0)
        $display("[%0t] cycle %0d, %0d checked, %0d errors", $time, cyc, checked, errors);

      cyc++;
      if (cyc >= ncyc - 1) break;
    end

    // Recovery after each resynchronization
    foreach (win_at[i]) begin
      int rec;
      rec = last_bad.exists(win_at[i]) ? last_bad[win_at[i]] + 1 - win_at[i] : LEAD;
      $display(
          "resync at input cycle %0d (%s): outputs exact %0d cycles after the input, %0.2f slots",
          win_at[i], win_kind[i] == 1 ? "step" : win_kind[i] == 2 ? "valid" : "base", rec,
          rec * 1.876 / 256.0);
      if (rec > RECOVER) begin
        errors++;
        $display("recovery beyond %0d cycles", RECOVER);
      end
    end

    // Totals
    $display("edges checked by offset from the cycle start: 0 ns %0d, 1 ns %0d, 2 ns %0d, 3 ns %0d",
             edge_at[0], edge_at[1], edge_at[2], edge_at[3]);
    $display(
        "checked %0d cycles, steps %0d of %0d, safe entries %0d of %0d, swaps %0d of %0d, late %0d of %0d",
        checked, step_seen, steps_expected, safe_seen, safe_expected, swap_seen, m_swaps,
        late_seen, m_lates);
    $display(
        "freeze windows: %0d checked, %0d left out, ports resumed 0, 1 and 2 cycles before cur_slot_valid: %0d %0d %0d",
        frz_checked, frz_voided, frz_resume_lead[0], frz_resume_lead[1], frz_resume_lead[2]);
    if (test == "step_edges" && frz_checked < 12) begin
      $display("step_edges checked too few freeze windows");
      errors++;
    end
    if (step_seen != steps_expected) errors++;
    if (safe_seen != safe_expected) errors++;
    if (swap_seen != m_swaps) errors++;
    if (late_seen != m_lates) errors++;
    if (checked < 1000) errors++;
    if (test == "wrap_lead" || test == "tail_hold") begin
      for (int p = 0; p < PORTS; p++) begin
        if (!lead_done[p]) begin
          $display("port %0d: no hold lead seen before the switch", p);
          errors++;
        end
      end
    end
    $display("cycles with hold asked by the new list before the switch: %0d", new_hold_checked);
    if ((test == "tail_hold" || test == "tail_hold_long") && new_hold_checked < 1000) begin
      $display("the new list's tail hold was not exercised");
      errors++;
    end
    $display("cycles with hold asked by the new list outside its lead: %0d", new_hold_skipped);
    if (test == "tail_open_head" && new_hold_skipped < 1000) begin
      $display("the new list's hold outside its lead was not exercised");
      errors++;
    end
    if (test == "step_back_boundary" || test == "step_over_boundary") begin
      $display("step at input cycle %0d, boundary in the model at cycle %0d, swap at cycle %0d",
               bnd_step_at, model_swap_cycle, dut_swap_cycle);
    end

    // A boundary that the outputs reach before the step swaps in its own cycle
    if (test == "step_back_boundary" && (dut_swap_cycle != model_swap_cycle
        || model_swap_cycle < bnd_step_at + 4 || model_swap_cycle >= bnd_step_at + LEAD)) begin
      $display("step_back_boundary expects the swap at the boundary after the step is seen");
      errors++;
    end

    // A boundary that the step carries the time past swaps in the cycle that holds it
    if (test == "step_over_boundary" && (dut_swap_cycle != model_swap_cycle
        || model_swap_cycle != bnd_step_at + LEAD - 1)) begin
      $display("step_over_boundary expects the swap in the last cycle before the step");
      errors++;
    end
    if (test == "holdover_switch" && (m_swaps != 2 || !holdover_switch_seen)) begin
      $display("holdover_switch expects the second switch in holdover");
      errors++;
    end
    if (test == "carry_after_step" || test == "carry_after_wrap") begin
      $display("carries in the model: %0d of %0d steps past a boundary", m_carries,
               carries_expected);
      if (m_carries != carries_expected || m_swaps != carries_expected) begin
        $display("%s expects a carry and a switch for every step past the boundary", test);
        errors++;
      end
    end
    if (test == "change_range" && (m_swaps != 7 || m_lates != 4)) begin
      $display("change_range expects 7 switches of which 4 late in the model");
      errors++;
    end
    // Review check: every switch in the cycle that holds the boundary the specification gives
    if (later_exp_b.size() > 0) begin
      int bad;
      bad = 0;
      for (int i = 0; i < later_exp_b.size(); i++) begin
        int found;
        found = -1;
        foreach (later_seen_lo[s]) begin
          if (later_seen_lo[s] <= later_exp_b[i] && later_exp_b[i] < later_seen_hi[s]) found = s;
        end
        if (found < 0) begin
          bad++;
          $display("REVIEW MISS %s: expected switch at %0d s %0d ns late %0d, none in that cycle",
                   later_tag[i], later_exp_b[i] / NSEC, later_exp_b[i] % NSEC, later_exp_late[i]);
        end else if (later_seen_late[found] != later_exp_late[i]) begin
          bad++;
          $display("REVIEW LATE %s: switch at cycle %0d, late %0d, expected %0d", later_tag[i],
                   later_seen_cyc[found], later_seen_late[found], later_exp_late[i]);
        end else begin
          $display("REVIEW OK %s: switch at cycle %0d late %0d", later_tag[i], later_seen_cyc[found],
                   later_seen_late[found]);
        end
      end
      foreach (later_seen_lo[s]) begin
        bit hit;
        hit = 0;
        foreach (later_exp_b[i]) if (later_seen_lo[s] <= later_exp_b[i] && later_exp_b[i] < later_seen_hi[s]) hit = 1;
        if (!hit) begin
          bad++;
          $display("REVIEW EXTRA switch at cycle %0d, time %0d s %0d ns to %0d ns, position %0d, late %0d",
                   later_seen_cyc[s], later_seen_lo[s] / NSEC, later_seen_lo[s] % NSEC,
                   later_seen_hi[s] % NSEC, posof(later_seen_lo[s], base0), later_seen_late[s]);
        end
      end
      $display("REVIEW %0d expected switches, %0d seen, %0d wrong", later_exp_b.size(),
               later_seen_lo.size(), bad);
      errors += bad;
    end
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'sd1876 * (MAXC + 1000));
    $display("RESULT FAIL watchdog");
    $finish;
  end

endmodule
