// Hypercycle timer

module sag_cycle_timer
  import sag_pkg::*;
#(
    parameter int unsigned PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic [29:0] i_base_ns,
    input logic        i_base_setup,
    input logic        i_base_written,
    input logic [31:0] i_nominal_inc,
    input logic [ 7:0] i_inc_min,
    input logic [ 7:0] i_inc_max,
    input logic [31:0] i_holdover,

    // PTP time, TIME_LEAD cycles ahead of the outputs
    input logic [47:0] i_ptp_sec,
    // Nanoseconds stay below 10^9, so bits 31:30 are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] i_ptp_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        i_ptp_valid,

    // Values for the next output cycle
    output logic             o_next_track,
    output logic [      7:0] o_next_inc,
    output logic [POS_W-1:0] o_next_pos,
    output logic [  POS_W:0] o_next_pos_end,
    output logic [POS_W-1:0] o_next_pos1,
    output logic             o_next_bnd,
    output logic             o_next_exact,
    output logic [     16:0] o_next_dist_bnd,
    output logic             o_next_safe,

    // Resynchronization of the port executors
    output logic             o_seek,
    output logic [POS_W-1:0] o_seek_pos,
    output logic [     15:0] o_trav,
    input  logic [PORTS-1:0] i_port_ready,
    output logic             o_resync,
    output logic             o_lookup,
    input  logic             i_reseek,
    output logic             o_freeze,

    // Time samples on their way to the outputs
    output ptp_t o_probe_time,
    output logic o_probe_valid,
    output logic o_jump_next,

    // Start of the current hypercycle as a full time
    output ptp_t o_cycle_start,
    output logic o_cycle_start_ok,

    // Status of the current output cycle
    output logic [SLOT_W-1:0] o_cur_slot,
    output logic              o_cur_slot_valid,
    output logic              o_safe,
    output logic              o_synced,
    output logic              o_holdover,
    output logic              o_step,
    output logic              o_safe_enter
);

  localparam logic [29:0] NS_SEC = 30'd1_000_000_000;
  localparam logic [POS_W:0] CYCLE = 24'd8_000_000;
  // Wait after a trigger until the chain holds a sample taken with the new time and base
  localparam int unsigned SNAP_WAIT = 7;

  // Reduction constants, 8,000,000 times 32, 8, 2 and 1
  localparam logic [29:0] K5 = 30'd256_000_000;
  localparam logic [29:0] K3 = 30'd64_000_000;
  localparam logic [29:0] K1 = 30'd16_000_000;
  localparam logic [29:0] K0 = 30'd8_000_000;

  typedef enum logic [1:0] {
    RS_IDLE,
    RS_WAIT,
    RS_SEEK
  } resync_e;

  // Register the input and keep the previous sample
  logic [47:0] sec1_r;
  logic [29:0] ns1_r;
  logic        valid1_r;
  logic [47:0] sec0_r;
  logic [29:0] ns0_r;
  logic        valid0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid0_r <= 1'b0;
    end else begin
      valid1_r <= i_ptp_valid;
      valid0_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sec1_r <= i_ptp_sec;
    ns1_r  <= i_ptp_ns[29:0];
    sec0_r <= sec1_r;
    ns0_r  <= ns1_r;
  end

  // Take the differences to the previous sample
  logic signed [30:0] ns_diff2_r;
  logic        [24:0] sec_low_diff2_r;
  logic        [23:0] sec_high_diff2_r;
  logic               valid2_r;
  logic               rise2_r;

  always_ff @(posedge i_clk) begin
    ns_diff2_r <= $signed({1'b0, ns1_r}) - $signed({1'b0, ns0_r});
    sec_low_diff2_r <= {1'b0, sec1_r[23:0]} - {1'b0, sec0_r[23:0]};
    sec_high_diff2_r <= sec1_r[47:24] - sec0_r[47:24];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
      rise2_r  <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
      rise2_r  <= valid1_r && !valid0_r;
    end
  end

  // Classify the seconds change and form the rollover increment
  logic               same3_r;
  logic               next3_r;
  logic signed [30:0] ns_diff3_r;
  logic signed [30:0] ns_diff_wrap3_r;
  logic               valid3_r;
  logic               rise3_r;

  always_ff @(posedge i_clk) begin
    same3_r <= (sec_low_diff2_r == '0) && (sec_high_diff2_r == '0);
    next3_r <= (sec_low_diff2_r[23:0] == 24'd1)
        && ((!sec_low_diff2_r[24] && sec_high_diff2_r == 24'd0)
        || (sec_low_diff2_r[24] && sec_high_diff2_r == 24'd1));
    ns_diff3_r <= ns_diff2_r;
    ns_diff_wrap3_r <= ns_diff2_r + $signed({1'b0, NS_SEC});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
      rise3_r  <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
      rise3_r  <= rise2_r;
    end
  end

  // Check the increment range and use the nominal increment in holdover
  //
  // The extrapolated position is the first whole ns at or after the fractional time, so an
  // edge lands in the cycle that holds it and the time until close never exceeds the exact
  // one. The fraction restarts at all ones on valid time, which turns the truncating sum
  // into a ceiling, and fraction4 marks a cycle whose time has a fraction.
  logic signed [30:0] inc_full;
  logic               in_range;
  logic        [24:0] frac_sum;
  logic        [ 7:0] inc4_nxt;
  logic        [ 7:0] inc4_r;
  logic        [23:0] frac_r;
  logic               step4_r;
  logic               rise4_r;
  logic               valid4_r;
  logic               fraction4;

  assign fraction4 = (frac_r != '1);

  always_comb begin
    inc_full = same3_r ? ns_diff3_r : ns_diff_wrap3_r;
    in_range = (same3_r || next3_r) && !inc_full[30] && (inc_full[29:8] == '0)
        && (inc_full[7:0] >= i_inc_min) && (inc_full[7:0] <= i_inc_max);
    frac_sum = {1'b0, frac_r} + {1'b0, i_nominal_inc[23:0]};
    if (valid3_r && in_range) begin
      inc4_nxt = inc_full[7:0];
    end else if (!valid3_r) begin
      inc4_nxt = i_nominal_inc[31:24] + {7'd0, frac_sum[24]};
    end else begin
      inc4_nxt = i_nominal_inc[31:24];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc4_r   <= '0;
      frac_r   <= '1;
      step4_r  <= 1'b0;
      rise4_r  <= 1'b0;
      valid4_r <= 1'b0;
    end else begin
      inc4_r   <= inc4_nxt;
      frac_r   <= valid3_r ? '1 : frac_sum[23:0];
      step4_r  <= valid3_r && !rise3_r && !in_range;
      rise4_r  <= rise3_r;
      valid4_r <= valid3_r;
    end
  end

  // Count invalid samples for holdover
  logic [31:0] holdover_count_r;
  logic        holdover_past_r;
  logic        holdover_in_r;
  logic        valid5_r;
  logic        valid6_r;
  logic        seen_r;

  // Enter holdover only after valid time since reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (valid4_r) begin
      seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holdover_count_r <= '0;
      holdover_past_r <= 1'b0;
      holdover_in_r <= 1'b0;
      valid5_r <= 1'b0;
      valid6_r <= 1'b0;
    end else begin
      if (valid3_r) begin
        holdover_count_r <= '0;
      end else if (holdover_count_r != '1) begin
        holdover_count_r <= holdover_count_r + 32'd1;
      end
      holdover_past_r <= seen_r && !valid4_r && (holdover_count_r > i_holdover);
      holdover_in_r <= seen_r && !valid4_r && (holdover_count_r <= i_holdover);
      valid5_r <= valid4_r;
      valid6_r <= valid5_r;
    end
  end

  // Reduce ns minus base to the hypercycle position, two quotient bits per stage
  logic [29:0] base_r;
  logic [29:0] base_c_r;
  logic [29:0] position2_r;
  logic [29:0] position3_r;
  logic [29:0] position4_r;
  logic [29:0] position5_r;
  logic [29:0] position6_r;

  function automatic logic [29:0] reduce4(input logic [29:0] x, input logic [29:0] k);
    logic [30:0] d1;
    logic [30:0] d2;
    logic [30:0] d3;
    d1 = {1'b0, x} - {1'b0, k};
    d2 = {1'b0, x} - {k, 1'b0};
    d3 = {1'b0, x} - ({k, 1'b0} + {1'b0, k});
    if (!d3[30]) return d3[29:0];
    if (!d2[30]) return d2[29:0];
    if (!d1[30]) return d1[29:0];
    return x;
  endfunction

  // Register the base with its complement, because a difference that wraps takes the
  // complement and both must come from the same BASE_NS write
  always_ff @(posedge i_clk) begin
    logic [30:0] diff;
    base_r   <= i_base_ns;
    base_c_r <= NS_SEC - i_base_ns;
    diff = {1'b0, ns1_r} - {1'b0, base_r};
    position2_r <= diff[30] ? (ns1_r + base_c_r) : diff[29:0];
    position3_r <= reduce4(position2_r, K5);
    position4_r <= reduce4(position3_r, K3);
    position5_r <= reduce4(position4_r, K1);
    position6_r <= (position5_r >= K0) ? (position5_r - K0) : position5_r;
  end

  // Delay the sample alongside the reduction
  logic [4:0][47:0] sec_dl_r;
  logic [4:0][29:0] ns_dl_r;

  always_ff @(posedge i_clk) begin
    sec_dl_r <= {sec_dl_r[3:0], sec1_r};
    ns_dl_r  <= {ns_dl_r[3:0], ns1_r};
  end

  // Sequence the resynchronization
  resync_e       rs_r;
  logic    [2:0] rs_cnt_r;
  logic          trigger;
  logic          snap;
  logic          all_ready;
  logic          base_pend_r;

  assign all_ready = &i_port_ready;
  assign trigger   = step4_r || rise4_r || base_pend_r || i_reseek;
  assign snap      = (rs_r == RS_WAIT) && (rs_cnt_r == '0) && valid6_r && !trigger;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_pend_r <= 1'b0;
    end else begin
      base_pend_r <= i_base_written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_r     <= RS_IDLE;
      rs_cnt_r <= '0;
    end else begin
      if (trigger) begin
        rs_r     <= RS_WAIT;
        rs_cnt_r <= 3'(SNAP_WAIT - 1);
      end else begin
        unique case (rs_r)
          RS_IDLE: ;
          RS_WAIT: begin
            if (rs_cnt_r != '0) begin
              rs_cnt_r <= rs_cnt_r - 3'd1;
            end else if (valid6_r) begin
              rs_r <= RS_SEEK;
            end
          end
          RS_SEEK: begin
            if (!o_seek && all_ready) begin
              rs_r <= RS_IDLE;
            end
          end
          default: rs_r <= RS_IDLE;
        endcase
      end
    end
  end

  // Mark the step sample one stage before its position leaves the reduction
  logic step5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step5_r <= 1'b0;
    end else begin
      step5_r <= step4_r;
    end
  end

  assign o_jump_next   = step5_r;
  assign o_probe_time  = '{sec: sec_dl_r[1], ns: ns_dl_r[1]};
  assign o_probe_valid = valid3_r;

  // Track the position two output cycles ahead
  logic [POS_W-1:0] pt_r;
  logic             track_r;
  logic [      7:0] inc5_r;
  logic             fraction5_r;
  logic             fraction6_r;
  logic [  POS_W:0] ninc5_r;
  logic             bad5_r;
  logic             exact_r;
  logic [POS_W-1:0] pt_base;
  logic [  POS_W:0] pt_sum;
  logic [POS_W+1:0] pt_wrap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc5_r <= '0;
      fraction5_r <= 1'b0;
      fraction6_r <= 1'b0;
      ninc5_r <= CYCLE;
      bad5_r <= 1'b0;
    end else begin
      inc5_r <= inc4_r;
      bad5_r <= step4_r || rise4_r;
      fraction5_r <= fraction4;
      fraction6_r <= fraction5_r;
      ninc5_r <= CYCLE - {16'd0, inc4_r};
    end
  end

  always_comb begin
    pt_base = snap ? position6_r[POS_W-1:0] : pt_r;
    pt_sum  = {1'b0, pt_base} + {16'd0, inc5_r};
    pt_wrap = {2'b00, pt_base} - {1'b0, ninc5_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pt_r    <= '0;
      track_r <= 1'b0;
      exact_r <= 1'b0;
    end else begin
      pt_r <= pt_wrap[POS_W+1] ? pt_sum[POS_W-1:0] : pt_wrap[POS_W-1:0];
      if (trigger) begin
        track_r <= 1'b0;
      end else if (snap) begin
        track_r <= 1'b1;
      end

      // The position stays exact after a trigger until the step itself reaches it
      if (snap) begin
        exact_r <= 1'b1;
      end else if (bad5_r || base_pend_r) begin
        exact_r <= 1'b0;
      end
    end
  end

  // Freeze the executors for the next output cycle
  //
  // A step or valid rise reaches the outputs two cycles after bad5_r, so freeze_r covers the
  // last output cycle ahead of it. A BASE_NS write freezes from its setup phase to its trigger,
  // because a seek of an earlier resynchronization can still come before the trigger. A write
  // before the first valid time does not freeze, because no seek follows it until time is
  // valid and the outputs keep the default gates meanwhile.
  logic freeze_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r <= 1'b0;
    end else begin
      freeze_r <= bad5_r;
    end
  end

  assign o_freeze = freeze_r || (seen_r && (i_base_setup || i_base_written || base_pend_r));

  // Follow the start of the current hypercycle
  //
  // A snap sets it to the sample time minus its position, and each wrap of the position adds
  // one hypercycle. Either takes three cycles, and a wrap that comes meanwhile waits.
  typedef enum logic [1:0] {
    CS_IDLE,
    CS_NS,
    CS_LO,
    CS_HI
  } start_state_e;

  start_state_e        start_state_r;
  logic signed  [31:0] start_ns_sum_r;
  logic         [29:0] start_ns_next_r;
  logic                start_carry_r;
  logic                start_borrow_r;
  logic         [24:0] start_sec_low_r;
  logic         [47:0] start_sec_base_r;
  logic                start_pending_r;
  logic                start_snapped_r;
  logic         [29:0] start_ns_r;
  logic         [47:0] start_sec_r;
  logic                start_ok_r;
  logic                wrap_now;

  assign wrap_now = !pt_wrap[POS_W+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_state_r   <= CS_IDLE;
      start_pending_r <= 1'b0;
      start_snapped_r <= 1'b0;
      start_ok_r      <= 1'b0;
    end else if (snap) begin
      start_state_r    <= CS_NS;
      start_ns_sum_r   <= $signed({2'b00, ns_dl_r[4]}) - $signed({9'd0, position6_r[POS_W-1:0]});
      start_sec_base_r <= sec_dl_r[4];
      start_pending_r  <= wrap_now;
      start_snapped_r  <= 1'b1;
      start_ok_r       <= 1'b0;
    end else begin
      if (wrap_now && start_state_r != CS_IDLE) begin
        start_pending_r <= 1'b1;
      end
      unique case (start_state_r)
        CS_IDLE: begin
          if (wrap_now || start_pending_r) begin
            start_state_r    <= CS_NS;
            start_ns_sum_r   <= $signed({2'b00, start_ns_r}) + $signed({2'b00, K0});
            start_sec_base_r <= start_sec_r;
            start_pending_r  <= 1'b0;
            start_snapped_r  <= 1'b0;
          end
        end
        CS_NS: begin
          logic ge_sec;
          ge_sec = start_ns_sum_r >= $signed({2'b00, NS_SEC});
          start_carry_r  <= ge_sec;
          start_borrow_r <= start_ns_sum_r[31];
          if (start_ns_sum_r[31]) begin
            start_ns_next_r <= start_ns_sum_r[29:0] + NS_SEC;
          end else if (ge_sec) begin
            start_ns_next_r <= start_ns_sum_r[29:0] - NS_SEC;
          end else begin
            start_ns_next_r <= start_ns_sum_r[29:0];
          end
          start_state_r <= CS_LO;
        end
        CS_LO: begin
          start_sec_low_r <= {1'b0, start_sec_base_r[23:0]} + {24'd0, start_carry_r}
              - {24'd0, start_borrow_r};
          start_state_r <= CS_HI;
        end
        default: begin
          start_ns_r <= start_ns_next_r;
          start_sec_r <= {
            start_sec_base_r[47:24] + {23'd0, start_carry_r && start_sec_low_r[24]}
                - {23'd0, start_borrow_r && start_sec_low_r[24]},
            start_sec_low_r[23:0]
          };
          start_state_r <= CS_IDLE;

          // A wrap before the first snap leaves the start unknown
          if (start_snapped_r) begin
            start_ok_r <= 1'b1;
          end
        end
      endcase
    end
  end

  assign o_cycle_start    = '{sec: start_sec_r, ns: start_ns_r};
  assign o_cycle_start_ok = start_ok_r && start_state_r == CS_IDLE;

  // Register the values of the next output cycle
  //
  // Decisions and the slot number compare the time itself, so they take the whole ns at or
  // below it (floor1_r) rather than the edge position.
  logic [POS_W-1:0] floor1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_next_track    <= 1'b0;
      o_next_inc      <= '0;
      o_next_pos_end  <= '0;
      o_next_bnd      <= 1'b0;
      o_next_exact    <= 1'b0;
      o_next_dist_bnd <= '0;
      floor1_r        <= '0;
    end else begin
      logic [POS_W:0] to_bnd;
      if (!fraction6_r) begin
        floor1_r <= pt_base;
      end else if (pt_base == '0) begin
        floor1_r <= POS_W'(CYCLE - 1'b1);
      end else begin
        floor1_r <= pt_base - 1'b1;
      end
      o_next_track   <= track_r && !trigger && !snap;
      o_next_inc     <= inc5_r;
      o_next_pos_end <= pt_sum;
      o_next_bnd     <= (pt_base == '0) || (!pt_wrap[POS_W+1] && pt_wrap[POS_W:0] != '0);
      o_next_exact   <= snap || exact_r;
      to_bnd = CYCLE - {1'b0, pt_base};
      if (pt_base == '0) begin
        o_next_dist_bnd <= '0;
      end else if (to_bnd[POS_W:17] != '0) begin
        o_next_dist_bnd <= '1;
      end else begin
        o_next_dist_bnd <= to_bnd[16:0];
      end
    end
  end

  assign o_next_pos  = floor1_r;
  assign o_next_pos1 = pt_r;

  // Request the seek and count the travel since its position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seek     <= 1'b0;
      o_seek_pos <= '0;
      o_trav     <= '0;
    end else begin
      o_seek <= snap;
      if (snap) begin
        o_seek_pos <= position6_r[POS_W-1:0];
        o_trav     <= {8'd0, inc5_r};
      end else if (o_trav < 16'hFF00) begin
        o_trav <= o_trav + {8'd0, inc5_r};
      end
    end
  end

  // Align safe, holdover and sync status to the output cycle
  logic [1:0] safe_dly_r;
  logic [1:0] holdover_dly_r;
  logic [1:0] live_dly_r;
  logic       safe_r;
  logic       resync_busy;

  assign resync_busy = (rs_r != RS_IDLE) || trigger;
  assign o_resync    = resync_busy;
  assign o_lookup    = (rs_r == RS_SEEK) && !o_seek;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      safe_r         <= 1'b0;
      safe_dly_r     <= '0;
      holdover_dly_r <= '0;
      live_dly_r     <= '0;
    end else begin
      if (holdover_past_r) begin
        safe_r <= 1'b1;
      end else if (valid5_r && !resync_busy) begin
        safe_r <= 1'b0;
      end
      safe_dly_r <= {safe_dly_r[0], safe_r || holdover_past_r};
      holdover_dly_r <= {holdover_dly_r[0], holdover_in_r};
      live_dly_r <= {live_dly_r[0], valid5_r || holdover_in_r};
    end
  end

  assign o_next_safe = safe_dly_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_safe           <= 1'b0;
      o_holdover       <= 1'b0;
      o_synced         <= 1'b0;
      o_cur_slot       <= '0;
      o_cur_slot_valid <= 1'b0;
      o_step           <= 1'b0;
      o_safe_enter     <= 1'b0;
    end else begin
      o_safe           <= safe_dly_r[1];
      o_safe_enter     <= safe_dly_r[1] && !o_safe;
      o_holdover       <= holdover_dly_r[1];
      o_synced         <= !resync_busy && live_dly_r[1];
      o_cur_slot       <= o_next_pos[POS_W-1:8];
      o_cur_slot_valid <= !resync_busy && live_dly_r[1] && !safe_dly_r[1] && o_next_track;
      o_step           <= step4_r;
    end
  end

`ifndef SYNTHESIS
  // Position stays inside the hypercycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pt_r < CYCLE[POS_W-1:0]);

  // Reduction chain ends below one hypercycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid6_r |-> position6_r < 30'(CYCLE));

  // Seek request only while synchronizing
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seek |-> rs_r == RS_SEEK);

  // Holdover and safe state only follow valid time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (holdover_in_r || holdover_past_r) |-> seen_r);

  // Valid time carries no fraction
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid4_r |-> !fraction4);

  // Hypercycle start stays on a boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cycle_start_ok |-> o_cycle_start.ns < NS_SEC);

  // Resynchronization ends within its bound
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not ((rs_r == RS_SEEK) [* 60]));

`endif

endmodule
