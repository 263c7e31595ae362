// Bank switchover at a hypercycle boundary

module sag_switchover
  import sag_pkg::*;
#(
    parameter int unsigned PORTS = 8,
    parameter int unsigned ARM_CYCLES = 526
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pending commit and its latched configuration
    input logic                  i_sw_ready,
    input logic                  i_sw_cancel,
    input ptp_t                  i_change_time,
    input logic [POS_W-1:0]      i_margin,
    input logic [     15:0]      i_early,
    input logic [     15:0]      i_late,
    input logic [PORTS-1:0][7:0] i_sched,
    input logic [     29:0]      i_base_ns,

    // Time from the cycle timer
    input  ptp_t             i_cycle_start,
    input  logic             i_cycle_start_ok,
    input  logic             i_next_track,
    input  logic [POS_W-1:0] i_next_pos,
    input  logic             i_next_bnd,
    input  logic             i_next_exact,
    input  logic             i_resync,
    input  logic             i_lookup,
    input  logic             i_jump_next,
    input  ptp_t             i_probe_time,
    input  logic             i_probe_valid,
    output logic             o_reseek,

    // Port executor control
    output logic             o_fetch_new,
    output logic             o_fetch_stop,
    output logic [POS_W-1:0] o_lead_from,
    output logic             o_next_decided,
    output logic             o_next_swap,
    output logic             o_next_quiet,

    // Status of the current output cycle
    output logic                  o_decided,
    output logic                  o_swap,
    output logic                  o_late,
    output logic                  o_active,
    output logic [     15:0]      o_act_early,
    output logic [     15:0]      o_act_late,
    output logic [PORTS-1:0][7:0] o_act_sched,
    output logic [PORTS-1:0][7:0] o_new_sched
);

  localparam logic [29:0] NS_SEC = 30'd1_000_000_000;
  localparam logic [29:0] CYCLE30 = 30'd8_000_000;
  localparam int unsigned CNT_W = $clog2(ARM_CYCLES + 1);

  // Latch the request
  logic                  pend_r;
  logic                  armed_r;
  logic                  dec_r;
  logic                  late_r;
  logic [CNT_W-1:0]      arm_cnt_r;
  logic [     47:0]      csec_r;
  logic [     29:0]      cns_r;
  logic [POS_W-1:0]      thr_r;
  logic [     15:0]      early_r;
  logic [     15:0]      late_cfg_r;
  logic [PORTS-1:0][7:0] sched_r;

  always_ff @(posedge i_clk) begin
    if (i_sw_ready) begin
      csec_r     <= i_change_time.sec;
      cns_r      <= i_change_time.ns;
      thr_r      <= 23'(CYCLE30) - i_margin;
      early_r    <= i_early;
      late_cfg_r <= i_late;
      sched_r    <= i_sched;
    end
  end

  // Find the start of the hypercycle that ends at the first boundary whose decision point is at
  // or after the acceptance, from the start and position of the output cycle after it
  //
  // Near a wrap the start may lag or lead the position, so take neither there, nor during a
  // resynchronization, where the start can still be the one from before a step.
  localparam logic [29:0] EDGE_NS = 30'd256;

  logic             acc_ok_r;
  logic             acc_past_r;
  logic [POS_W-1:0] acc_pos_r;
  ptp_t             acc_start_r;
  logic [     30:0] acc_sum_r;
  logic [     24:0] acc_low_inc_r;
  logic [     23:0] acc_high_inc_r;
  ptp_t             acc_d_r;
  logic             start_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_ok_r   <= 1'b0;
      acc_past_r <= 1'b0;
    end else if (i_sw_ready) begin
      acc_ok_r <= start_ok && i_next_track && !i_next_bnd && !i_resync;
    end else if (arm_cnt_r == CNT_W'(1)) begin
      acc_ok_r   <= acc_ok_r && (30'(acc_pos_r) >= EDGE_NS) && (30'(acc_pos_r) < CYCLE30 - EDGE_NS);
      acc_past_r <= acc_pos_r >= thr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [30:0] less;
    logic        carry;
    if (i_sw_ready) begin
      acc_start_r <= i_cycle_start;
      acc_pos_r   <= i_next_pos;
    end

    // Add one hypercycle to the start where the acceptance lies at or after its decision point
    if (arm_cnt_r == CNT_W'(1)) begin
      acc_sum_r      <= {1'b0, acc_start_r.ns} + {1'b0, CYCLE30};
      acc_low_inc_r  <= {1'b0, acc_start_r.sec[23:0]} + 25'd1;
      acc_high_inc_r <= acc_start_r.sec[47:24] + 24'd1;
    end
    if (arm_cnt_r == CNT_W'(2)) begin
      less  = acc_sum_r - {1'b0, NS_SEC};
      carry = !less[30];
      if (!acc_past_r) begin
        acc_d_r <= acc_start_r;
      end else begin
        acc_d_r.ns <= carry ? less[29:0] : acc_sum_r[29:0];
        acc_d_r.sec[23:0] <= carry ? acc_low_inc_r[23:0] : acc_start_r.sec[23:0];
        acc_d_r.sec[47:24] <= (carry && acc_low_inc_r[24]) ?
            acc_high_inc_r : acc_start_r.sec[47:24];
      end
    end
  end

  // Find the boundary A = C - m before the change time, m in (0, 8e6], one step per cycle
  logic [29:0] red_r;
  logic [ 2:0] bit_r;
  logic [30:0] nsd_r;
  logic [30:0] nss_r;
  logic [29:0] ans_r;
  logic        aborrow_r;
  logic [23:0] asec_lo_r;
  logic        alo_borrow_r;
  logic [23:0] asec_hi_r;
  logic [29:0] bns_r;
  logic        bcarry_r;
  logic [23:0] bsec_lo_r;
  logic        blo_carry_r;
  logic [23:0] bsec_hi_r;

  always_ff @(posedge i_clk) begin
    logic [30:0] diff;
    logic [29:0] kshift;
    logic [30:0] nss;
    logic [24:0] lo;
    if (i_sw_ready) begin
      diff = {1'b0, i_change_time.ns} - {1'b0, i_base_ns};
      red_r <= diff[30] ? (diff[29:0] + NS_SEC) : diff[29:0];
      bit_r <= 3'd6;
    end else if (arm_cnt_r >= CNT_W'(1) && arm_cnt_r <= CNT_W'(7)) begin
      kshift = CYCLE30 << bit_r;
      diff   = {1'b0, red_r} - {1'b0, kshift};
      if (!diff[30]) begin
        red_r <= diff[29:0];
      end
      bit_r <= bit_r - 3'd1;
    end

    // Subtract m from the change time
    if (arm_cnt_r == CNT_W'(8)) begin
      nsd_r <= {1'b0, cns_r} - {1'b0, (red_r == '0) ? CYCLE30 : red_r};
    end
    if (arm_cnt_r == CNT_W'(9)) begin
      ans_r     <= nsd_r[30] ? (nsd_r[29:0] + NS_SEC) : nsd_r[29:0];
      aborrow_r <= nsd_r[30];
    end
    if (arm_cnt_r == CNT_W'(10)) begin
      lo = {1'b0, csec_r[23:0]} - {24'd0, aborrow_r};
      asec_lo_r    <= lo[23:0];
      alo_borrow_r <= lo[24];
      nss_r        <= {1'b0, ans_r} + {1'b0, CYCLE30};
    end
    if (arm_cnt_r == CNT_W'(11)) begin
      asec_hi_r <= csec_r[47:24] - {23'd0, alo_borrow_r};
      nss = nss_r - {1'b0, NS_SEC};
      bns_r    <= nss[30] ? nss_r[29:0] : nss[29:0];
      bcarry_r <= !nss[30];
    end
    if (arm_cnt_r == CNT_W'(12)) begin
      lo = {1'b0, asec_lo_r} + {24'd0, bcarry_r};
      bsec_lo_r   <= lo[23:0];
      blo_carry_r <= lo[24];
    end
    if (arm_cnt_r == CNT_W'(13)) begin
      bsec_hi_r <= asec_hi_r + {23'd0, blo_carry_r};
    end
  end

  // Compare a sample with a held time in two stages
  //
  // The ns part is strict where the held time must be passed rather than reached. The wrapped
  // input forces the sample after a held time that wrapped below zero.
  typedef struct packed {
    logic hi_after;
    logic hi_same;
    logic lo_after;
    logic lo_same;
    logic ns_reached;
  } time_compare_t;

  function automatic time_compare_t compare_parts(input ptp_t sample, input ptp_t held,
                                                  input logic ns_strict, input logic wrapped);
    time_compare_t parts;
    parts.hi_after   = (sample.sec[47:24] > held.sec[47:24]) || wrapped;
    parts.hi_same    = sample.sec[47:24] == held.sec[47:24];
    parts.lo_after   = sample.sec[23:0] > held.sec[23:0];
    parts.lo_same    = sample.sec[23:0] == held.sec[23:0];
    parts.ns_reached = ns_strict ? (sample.ns > held.ns) : (sample.ns >= held.ns);
    return parts;
  endfunction

  function automatic logic combine_parts(input time_compare_t parts);
    return parts.hi_after
        || (parts.hi_same && (parts.lo_after || (parts.lo_same && parts.ns_reached)));
  endfunction

  // Compare the start of the current hypercycle with D, the start of the hypercycle that ends at
  // the pending boundary, and with B_D. A D before time zero wraps, so it counts as passed. The
  // decision lies far from a boundary, so the start may lag a wrap.
  ptp_t                time_a;
  ptp_t                time_b;
  ptp_t                start_d_r;
  ptp_t                boundary_r;
  logic                d_wrap_r;
  time_compare_t       compare_d_r;
  time_compare_t       compare_bd_r;
  logic                reached_d_r;
  logic                past_bd_r;
  logic          [1:0] compare_ok_r;

  assign time_a = '{sec: {asec_hi_r, asec_lo_r}, ns: ans_r};
  assign time_b = '{sec: {bsec_hi_r, bsec_lo_r}, ns: bns_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_d_r  <= '0;
      compare_bd_r <= '0;
      reached_d_r  <= 1'b0;
      past_bd_r    <= 1'b0;
      compare_ok_r <= '0;
    end else begin
      compare_ok_r <= {compare_ok_r[0] && i_cycle_start_ok, i_cycle_start_ok};
      compare_d_r  <= compare_parts(i_cycle_start, start_d_r, 1'b0, d_wrap_r);
      compare_bd_r <= compare_parts(i_cycle_start, boundary_r, 1'b0, 1'b0);
      reached_d_r  <= combine_parts(compare_d_r);
      past_bd_r    <= combine_parts(compare_bd_r);
    end
  end

  assign start_ok = compare_ok_r[1] && i_cycle_start_ok;

  // Keep the last compare with D made on a steady start, because the boundary swap falls in the
  // cycles after a wrap, while the start is being updated
  logic past_d_r;
  logic land_hold_r;
  logic land;

  // A landing holds past_d_r until the start is next recomputed, because the start from before
  // the step still reads as steady until the snap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_d_r    <= 1'b0;
      land_hold_r <= 1'b0;
    end else begin
      if (land) begin
        past_d_r <= 1'b1;
      end else if (start_ok && !land_hold_r) begin
        past_d_r <= reached_d_r;
      end
      if (land) begin
        land_hold_r <= 1'b1;
      end else if (!i_cycle_start_ok || i_sw_ready) begin
        land_hold_r <= 1'b0;
      end
    end
  end

  // Add one hypercycle to D for B_D, and the decision point to D for E_D = B_D - margin, in two
  // stages
  logic [30:0] boundary_sum_r;
  logic [23:0] boundary_low_r;
  logic [24:0] boundary_low_inc_r;
  logic [23:0] boundary_high_r;
  logic [23:0] boundary_high_inc_r;
  logic [30:0] dpoint_sum_r;
  logic        dpoint_wrap_r;
  ptp_t        dpoint_r;
  logic        dpoint_wrapped_r;

  always_ff @(posedge i_clk) begin
    logic [30:0] boundary_less;
    logic        boundary_carry;
    logic [30:0] dpoint_less;
    logic        dpoint_carry;
    boundary_sum_r      <= {1'b0, start_d_r.ns} + {1'b0, CYCLE30};
    dpoint_sum_r        <= {1'b0, start_d_r.ns} + {8'd0, thr_r};
    dpoint_wrap_r       <= d_wrap_r;
    boundary_low_r      <= start_d_r.sec[23:0];
    boundary_low_inc_r  <= {1'b0, start_d_r.sec[23:0]} + 25'd1;
    boundary_high_r     <= start_d_r.sec[47:24];
    boundary_high_inc_r <= start_d_r.sec[47:24] + 24'd1;
    boundary_less  = boundary_sum_r - {1'b0, NS_SEC};
    boundary_carry = !boundary_less[30];
    boundary_r.ns <= boundary_carry ? boundary_less[29:0] : boundary_sum_r[29:0];
    boundary_r.sec[23:0] <= boundary_carry ? boundary_low_inc_r[23:0] : boundary_low_r;
    boundary_r.sec[47:24] <= (boundary_carry && boundary_low_inc_r[24]) ?
        boundary_high_inc_r : boundary_high_r;
    dpoint_less  = dpoint_sum_r - {1'b0, NS_SEC};
    dpoint_carry = !dpoint_less[30];
    dpoint_r.ns <= dpoint_carry ? dpoint_less[29:0] : dpoint_sum_r[29:0];
    dpoint_r.sec[23:0] <= dpoint_carry ? boundary_low_inc_r[23:0] : boundary_low_r;
    dpoint_r.sec[47:24] <= (dpoint_carry && boundary_low_inc_r[24]) ?
        boundary_high_inc_r : boundary_high_r;
    dpoint_wrapped_r <= dpoint_wrap_r && !dpoint_carry;
  end

  // Compare every valid time sample with D, E_D and B_D
  //
  // The sample compared here holds at the outputs three cycles after due_next_r is set from it.
  time_compare_t       compare_start_r;
  time_compare_t       compare_sample_r;
  time_compare_t       compare_dpoint_r;
  logic                probe_ok_r;
  logic          [1:0] probe_ok_dly_r;
  logic                due_next_r;
  logic                due_r;
  logic                in_margin_next_r;
  logic          [2:0] in_d_r;
  logic          [1:0] before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_ok_r       <= 1'b0;
      probe_ok_dly_r   <= '0;
      due_next_r       <= 1'b0;
      due_r            <= 1'b0;
      in_margin_next_r <= 1'b0;
      in_d_r           <= '0;
      before_r         <= '0;
    end else begin
      probe_ok_r       <= i_probe_valid;
      probe_ok_dly_r   <= {probe_ok_dly_r[0], probe_ok_r};
      due_next_r       <= probe_ok_r && combine_parts(compare_sample_r);
      due_r            <= due_next_r;
      in_margin_next_r <= probe_ok_r && combine_parts(compare_dpoint_r);
      in_d_r           <= {in_d_r[1:0], probe_ok_r && combine_parts(compare_start_r)};
      before_r         <= {before_r[0], probe_ok_r && !combine_parts(compare_dpoint_r)};
    end
  end

  always_ff @(posedge i_clk) begin
    compare_start_r  <= compare_parts(i_probe_time, start_d_r, 1'b0, d_wrap_r);
    compare_sample_r <= compare_parts(i_probe_time, boundary_r, 1'b1, 1'b0);
    compare_dpoint_r <= compare_parts(i_probe_time, dpoint_r, 1'b0, dpoint_wrapped_r);
  end

  // Decide and swap for the next output cycle
  logic                in_window;
  logic                tracked;
  logic                crossing;
  logic                cross_r;
  logic                cross_next_r;
  logic                land_bnd;
  logic                land_any;
  logic                carry_any;
  logic                decide;
  logic                carry;
  logic                dec_any;
  logic                carry_lead;
  logic                open;
  logic                catch_up;
  logic                move_on;
  logic                init_d;
  logic                d_set_r;
  logic                d_late_r;
  time_compare_t       compare_late_r;
  logic          [2:0] d_age_r;
  logic                d_steady;
  logic                bnd_swap;
  logic                swap;
  logic                cancel;

  // Hold D as the commit's own, and move it only forward
  //
  // D is set to A once A is known. While the commit is pending and undecided, D moves on by one
  // hypercycle where the time passes E_D without a decision, and to the current hypercycle start
  // where that start has passed B_D. Every use of D waits five cycles after D changes, because
  // the compares of a pair of samples at cycle X use D from X-5 to X-3, and both must meet the
  // same D.
  assign init_d     = pend_r && (arm_cnt_r == CNT_W'(13));
  assign d_steady   = d_set_r && (d_age_r >= 3'd5);
  assign open       = pend_r && d_steady && !dec_r;
  assign cancel     = i_sw_cancel && pend_r && !dec_r;

  // Decide in the first output cycle whose position lies in the window of B_D, also inside a
  // resynchronization. Where the start has passed B_D, D takes that start.
  assign in_window  = i_next_track && (i_next_pos >= thr_r);
  assign tracked    = open && in_window && !i_next_bnd && start_ok && reached_d_r;
  assign decide     = tracked && !past_bd_r && armed_r && !cancel;

  // A forward step from before E_D that lands past B_D decides in the cycle before the last
  // one ahead of the step, so that the swap can follow in that last cycle. The outputs of the
  // decision cycle take the lead and the cap only where its sample lies at or after D.
  assign carry_any  = open && i_jump_next && before_r[1] && due_next_r;
  assign carry      = carry_any && armed_r && !cancel;
  assign carry_lead = carry && in_d_r[2] && !i_next_bnd;

  // Time samples that cross E_D decide in the output cycle of the sample at E_D, or in the one
  // before it where that one already holds B_D. This takes a step that lands in the window,
  // and a crossing inside a resynchronization, in their exact cycle.
  assign crossing   = open && in_margin_next_r && before_r[1] && !due_next_r;
  assign land_bnd   = cross_r && due_next_r;
  assign land_any   = open && (land_bnd || cross_next_r);
  assign land       = land_any && armed_r && !cancel;
  assign dec_any    = decide || carry || land;

  // Move D on where the time passes E_D before the commit is armed, and catch up with a start
  // past B_D
  assign catch_up   = open && start_ok && past_bd_r && !carry && !land;
  assign move_on    = open && !armed_r && ((tracked && !past_bd_r) || carry_any || land_any);

  // Start D at the later of A and the start found at the acceptance
  time_compare_t compare_acc_r;
  logic          a_wrap;
  logic          acc_after;

  assign a_wrap    = (csec_r[47:24] == '0) && alo_borrow_r;
  assign acc_after = acc_ok_r && combine_parts(compare_acc_r);

  always_ff @(posedge i_clk) begin
    compare_acc_r <= compare_parts(acc_d_r, time_a, 1'b0, a_wrap);
  end

  always_ff @(posedge i_clk) begin
    if (init_d) begin
      start_d_r <= acc_after ? acc_d_r : time_a;
    end else if (catch_up) begin
      start_d_r <= i_cycle_start;
    end else if (move_on) begin
      start_d_r <= boundary_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_set_r        <= 1'b0;
      d_wrap_r       <= 1'b0;
      compare_late_r <= '0;
      d_late_r       <= 1'b0;
      d_age_r        <= '0;
    end else begin
      if (i_sw_ready) begin
        d_set_r <= 1'b0;
      end else if (init_d) begin
        d_set_r <= 1'b1;
      end
      if (init_d) begin
        d_wrap_r <= a_wrap && !acc_after;
      end else if (catch_up || move_on) begin
        d_wrap_r <= 1'b0;
      end

      // Mark the switch late where D lies at or after B, the first boundary at or after C
      compare_late_r <= compare_parts(start_d_r, time_b, 1'b0, 1'b0);
      d_late_r <= !d_wrap_r && combine_parts(compare_late_r);
      if (init_d || catch_up || move_on) begin
        d_age_r <= '0;
      end else if (d_age_r != 3'd7) begin
        d_age_r <= d_age_r + 3'd1;
      end
    end
  end

  // Swap in the output cycle that holds B_D. On exact time this is a boundary cycle, and the
  // executors move to entry 0 of the new lists. Elsewhere due_r finds the cycle from the time
  // samples, the outputs keep their state and the lookup reads the new lists. A swap inside a
  // lookup, or outside any resynchronization, starts a new one.
  //
  // A boundary cycle whose next sample steps back before B_D does not hold B_D, so where a
  // valid sample is compared the boundary swap also waits for due_r.
  assign bnd_swap = i_next_bnd && i_next_exact && !i_lookup && past_d_r
      && (due_r || !probe_ok_dly_r[1]);
  assign swap = dec_r && (bnd_swap || due_r);

  // Arm the request ARM_CYCLES after it, once the change time is reduced and every executor
  // holds the new entries and the lead of its new list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      armed_r      <= 1'b0;
      dec_r        <= 1'b0;
      late_r       <= 1'b0;
      arm_cnt_r    <= '0;
      cross_r      <= 1'b0;
      cross_next_r <= 1'b0;
      o_reseek     <= 1'b0;
    end else begin
      o_reseek <= swap && !bnd_swap && (i_lookup || !i_resync);
      if (i_sw_ready) begin
        pend_r    <= 1'b1;
        arm_cnt_r <= CNT_W'(1);
      end else if (cancel || swap) begin
        pend_r    <= 1'b0;
        armed_r   <= 1'b0;
        arm_cnt_r <= '0;
      end else if (pend_r && !armed_r) begin
        if (arm_cnt_r == CNT_W'(ARM_CYCLES)) begin
          armed_r <= 1'b1;
        end else begin
          arm_cnt_r <= arm_cnt_r + CNT_W'(1);
        end
      end
      if (swap) begin
        dec_r <= 1'b0;
      end else if (dec_any) begin
        dec_r  <= 1'b1;
        late_r <= d_late_r || catch_up;
      end

      // Follow a crossing of E_D to the output cycle of its sample, or to the one before it
      // where the sample after it passes B_D
      cross_r      <= crossing;
      cross_next_r <= cross_r && !due_next_r;
    end
  end

  assign o_new_sched    = sched_r;
  assign o_fetch_new    = pend_r && (arm_cnt_r == CNT_W'(1));
  assign o_fetch_stop   = cancel;
  assign o_lead_from    = thr_r;

  // Apply the lead and the cap only in the hypercycle that ends at B_D, because after a large
  // backward step the current hypercycle ends earlier
  assign o_next_decided = decide || carry_lead || land || (dec_r && !swap && past_d_r);
  assign o_next_swap    = swap;

  // A swap away from the boundary leaves the outputs to the lookup
  assign o_next_quiet = swap && !bnd_swap;

  // Register the output cycle status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_decided   <= 1'b0;
      o_swap      <= 1'b0;
      o_late      <= 1'b0;
      o_active    <= 1'b0;
      o_act_early <= '0;
      o_act_late  <= '0;
      o_act_sched <= '0;
    end else begin
      o_decided <= dec_any || (dec_r && !swap);
      o_swap    <= swap;
      o_late    <= swap && late_r;
      if (swap) begin
        o_active    <= 1'b1;
        o_act_early <= early_r;
        o_act_late  <= late_cfg_r;
        o_act_sched <= sched_r;
      end
    end
  end

`ifndef SYNTHESIS

  // No new request while one is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_ready |-> !pend_r);

  // Swap only when decided
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> dec_r);

  // One swap per decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap |=> !o_swap);

  // On valid time, never swap before the cycle that holds the boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap && probe_ok_dly_r[1] |-> due_r);

  // On valid time, swap only where the sample compare says the cycle holds the boundary, with the
  // sample before it still ahead of that boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap && probe_ok_dly_r[1] && $past(
      probe_ok_dly_r[1]
  ) |-> due_r && !$past(
      due_r
  ));

  // The boundary stays put from the decision to the swap
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_r && $past(
      dec_r, 3
  ) |-> $stable(
      boundary_r
  ));

  // A swap away from the boundary outside a resynchronization, or inside its lookup, restarts it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_next_quiet && (i_lookup || !i_resync) |=> o_reseek);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reseek |-> $past(o_next_quiet));

  // Decision only when armed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_any |-> pend_r && armed_r);
`endif

endmodule
