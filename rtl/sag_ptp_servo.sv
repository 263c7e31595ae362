// gPTP servo

module sag_ptp_servo
  import sag_ptp_pkg::*;
#(
    parameter int unsigned SYNC_SLOTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic           i_enable,
    input ptp_servo_cfg_t i_cfg,
    input logic           i_slave_write,
    input logic           i_sample_valid,
    input ptp_sample_t    i_sample,

    // Records taken by the record store
    input logic        i_grant_valid,
    input ptp_record_t i_grant,

    // Clock state
    input logic        [STEP_COUNT_W-1:0] i_step_count,
    input logic        [            31:0] i_clamp,
    input logic signed [       ADJ_W-1:0] i_adjust_in_force,
    input logic                           i_time_valid,

    // Clock control
    output logic                    o_step_valid,
    output ptp_step_t               o_step,
    output logic                    o_adjust_valid,
    output logic signed [ADJ_W-1:0] o_adjust,
    output logic                    o_invalidate,

    // Status and counters
    output logic                                 o_busy,
    output logic                                 o_locked,
    output logic                                 o_holdover,
    output logic             [ DROP_COUNT_W-1:0] o_miss_count,
    output logic             [ DROP_COUNT_W-1:0] o_stale_count,
    output logic signed      [LAST_OFFSET_W-1:0] o_last_offset,
    output ptp_servo_event_t                     o_event
);

  // Phases of a sample, counted from its start cycle
  localparam int unsigned PHASE_W = 6;
  localparam logic [PHASE_W-1:0] PH_DIFF = 6'd1;
  localparam logic [PHASE_W-1:0] PH_DECIDE = 6'd13;
  localparam logic [PHASE_W-1:0] PH_TERMS_HELD = 6'd26;
  localparam logic [PHASE_W-1:0] PH_RESULT = PHASE_W'(SERVO_LAG - 1);
  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(SERVO_LAG);

  localparam int unsigned TERM_W = 31;
  localparam int unsigned HALF_SEC_W = SEC_W / 2;
  localparam logic signed [31:0] BILLION = 32'sd1_000_000_000;
  localparam logic [31:0] TWO_BILLION = 32'd2_000_000_000;
  localparam logic [31:0] THREE_BILLION = 32'd3_000_000_000;
  localparam logic [NS_W-1:0] P2_SAT_FROM = 30'd147_483_648;
  localparam logic [NS_W-1:0] M3_EXACT_FROM = 30'd852_516_352;
  localparam logic signed [LAST_OFFSET_W-1:0] OFFSET_MAX = 32'sh7fff_ffff;
  localparam logic signed [LAST_OFFSET_W-1:0] OFFSET_MIN = -32'sh8000_0000;
  localparam logic [DROP_COUNT_W-1:0] DROP_MAX = '1;
  localparam logic [LOCK_COUNT_W-1:0] RUN_MAX = '1;

  // Sum brought back into one second, with its carry into the seconds
  localparam int unsigned CARRY_W = 4;
  typedef struct packed {
    logic signed [31:0] value;
    logic signed [1:0]  carry;
  } normal_t;

  function automatic normal_t normalize(logic signed [31:0] sum);
    logic signed [31:0] plus;
    logic signed [31:0] minus;
    plus  = sum + BILLION;
    minus = sum - BILLION;
    if (sum < 0) begin
      return '{value: plus, carry: -2'sd1};
    end else if (minus >= 0) begin
      return '{value: minus, carry: 2'sd1};
    end
    return '{value: sum, carry: 2'sd0};
  endfunction

  // Sync table lookup
  logic                                    table_hit;
  ptp_time_t                               table_time;
  logic             [    STEP_COUNT_W-1:0] table_step_count;

  // Control
  logic                                    start;
  logic                                    enable_rise;
  logic                                    result;
  logic                                    timer_restart;
  logic                                    holdover_enter;
  logic                                    limit_reached;

  logic                                    busy_r;
  logic             [         PHASE_W-1:0] phase_r;
  logic                                    enable_d_r;
  logic                                    fresh_r;
  logic                                    locked_r;
  logic             [    LOCK_COUNT_W-1:0] run_r;
  logic                                    holdover_r;
  logic                                    stopped_r;
  logic             [ HOLDOVER_UNIT_W-1:0] prescale_r;
  logic             [      HOLDOVER_W-1:0] ticks_r;
  logic signed      [           ADJ_W-1:0] integral_r;

  // Sample snapshot
  logic             [           SEC_W-1:0] origin_sec_r;
  logic             [            NS_W-1:0] origin_ns_r;
  logic signed      [       CORR_NS_W-1:0] corr_ns_r;
  logic             [           Q16_W-1:0] corr_frac_r;
  logic             [            NS_W-1:0] delay_ns_r;
  logic             [           Q16_W-1:0] delay_frac_r;
  logic                                    hit_r;
  ptp_time_t                               sync_time_r;
  logic             [    STEP_COUNT_W-1:0] sync_step_count_r;
  logic             [    STEP_COUNT_W-1:0] step_count_r;
  logic                                    time_valid_r;
  logic signed      [           ADJ_W-1:0] clamp_r;
  logic             [     GAIN_MANT_W-1:0] kp_mant_r;
  logic             [    GAIN_SHIFT_W-1:0] kp_shift_r;
  logic             [     GAIN_MANT_W-1:0] ki_mant_r;
  logic             [    GAIN_SHIFT_W-1:0] ki_shift_r;
  logic             [STEP_THRESHOLD_W-1:0] step_threshold_r;
  logic             [LOCK_THRESHOLD_W-1:0] lock_threshold_r;
  logic             [    LOCK_COUNT_W-1:0] lock_count_r;

  // Offset arithmetic
  logic                                    miss_r;
  logic                                    stale_r;
  logic signed      [                31:0] diff_ns_r;
  logic signed      [                31:0] norm_a_r;
  logic signed      [                31:0] corr_sum_r;
  logic signed      [                31:0] norm_b_r;
  logic signed      [                31:0] delay_sum_r;
  logic signed      [                31:0] norm_c_r;
  logic signed      [                31:0] frac_ns_sum_r;
  logic signed      [         CARRY_W-1:0] carry_a_r;
  logic signed      [         CARRY_W-1:0] carry_b_r;
  logic signed      [         CARRY_W-1:0] carry_c_r;
  logic signed      [         CARRY_W-1:0] carry_d_r;

  logic             [             Q16_W:0] frac_sum_r;
  logic             [           Q16_W-1:0] frac_r;
  logic signed      [                 1:0] frac_carry_r;
  logic             [        HALF_SEC_W:0] sec_low_r;
  logic             [           SEC_W-1:0] sec_diff_r;
  logic             [        HALF_SEC_W:0] total_low_r;
  logic             [           SEC_W-1:0] total_sec_r;
  logic             [            NS_W-1:0] offset_ns_r;

  // Forms of the offset
  logic                                    sec_zero_r;
  logic                                    sec_minus_one_r;
  logic                                    sec_plus_one_r;
  logic                                    sec_plus_two_r;
  logic                                    sec_minus_two_r;
  logic                                    sec_minus_three_r;
  logic                                    ns_zero_r;
  logic signed      [                31:0] ns_below_r;
  logic             [            NS_W-1:0] ns_up_r;
  logic             [                31:0] plus_one_r;
  logic             [                31:0] plus_two_r;
  logic             [                31:0] minus_two_r;
  logic             [                31:0] minus_three_r;
  logic                                    plus_two_saturates_r;
  logic                                    minus_three_exact_r;
  logic             [        HALF_SEC_W:0] negated_low_r;

  // Comparisons
  logic                                    pos_below_step_r;
  logic                                    up_below_step_r;
  logic                                    up_above_step_r;
  logic                                    pos_below_lock_r;
  logic                                    up_below_lock_r;
  logic                                    up_above_lock_r;
  logic signed      [   LAST_OFFSET_W-1:0] last_offset_r;
  logic signed      [    OFFSET_Q16_W-1:0] offset_q16_r;
  logic             [           SEC_W-1:0] negated_sec_r;

  // Decision and loop
  logic                                    do_step_r;
  logic                                    lock_ok_r;
  ptp_step_t                               step_r;
  logic                                    mult_valid_r;
  logic signed      [          TERM_W-1:0] p_term;
  logic signed      [          TERM_W-1:0] i_term;
  logic signed      [           ADJ_W-1:0] integral_sum_r;
  logic signed      [           ADJ_W-1:0] adjust_sum_r;
  logic signed      [           ADJ_W-1:0] integral_over;
  logic signed      [           ADJ_W-1:0] integral_under;
  logic signed      [           ADJ_W-1:0] adjust_over;
  logic signed      [           ADJ_W-1:0] adjust_under;
  logic signed      [           ADJ_W-1:0] integral_new_r;
  logic signed      [           ADJ_W-1:0] adjust_new_r;



  // Outputs
  logic                                    step_valid_r;
  ptp_step_t                               step_out_r;
  logic                                    adjust_valid_r;
  logic signed      [           ADJ_W-1:0] adjust_out_r;
  logic                                    invalidate_r;
  logic                                    result_cycle_r;
  logic                                    locked_out_r;
  logic                                    holdover_out_r;
  logic             [    DROP_COUNT_W-1:0] miss_count_r;
  logic             [    DROP_COUNT_W-1:0] stale_count_r;
  logic signed      [   LAST_OFFSET_W-1:0] last_offset_out_r;
  ptp_servo_event_t                        event_r;

  sag_ptp_sync_table #(
      .SYNC_SLOTS(SYNC_SLOTS)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slave_port  (i_cfg.slave_port),
      .i_slave_domain(i_cfg.slave_domain),
      .i_clear       (i_slave_write),
      .i_grant_valid (i_grant_valid),
      .i_grant       (i_grant),
      .i_lookup_seq  (i_sample.seq_id),
      .o_hit         (table_hit),
      .o_time        (table_time),
      .o_step_count  (table_step_count)
  );

  // Sequence the sample
  assign start       = i_sample_valid && i_enable && !busy_r;
  assign enable_rise = i_enable && !enable_d_r;
  assign result      = busy_r && i_enable && (phase_r == PH_RESULT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      phase_r    <= '0;
      enable_d_r <= 1'b0;
    end else begin
      enable_d_r <= i_enable;
      if (!i_enable || (busy_r && phase_r == PH_LAST)) begin
        busy_r  <= 1'b0;
        phase_r <= '0;
      end else if (start) begin
        busy_r  <= 1'b1;
        phase_r <= PH_DIFF;
      end else if (busy_r) begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  // Take the sample, the Sync time and the clock state
  always_ff @(posedge i_clk) begin
    if (start) begin
      origin_sec_r      <= i_sample.origin_sec;
      origin_ns_r       <= i_sample.origin_ns;
      corr_ns_r         <= i_sample.corr[CORR_W-1:Q16_W];
      corr_frac_r       <= i_sample.corr[Q16_W-1:0];
      delay_ns_r        <= i_sample.delay[DELAY_W-1:Q16_W];
      delay_frac_r      <= i_sample.delay[Q16_W-1:0];
      hit_r             <= table_hit;
      sync_time_r       <= table_time;
      sync_step_count_r <= table_step_count;
      step_count_r      <= i_step_count;
      time_valid_r      <= i_time_valid;
      clamp_r           <= i_clamp;
      kp_mant_r         <= i_cfg.kp_mant;
      kp_shift_r        <= i_cfg.kp_shift;
      ki_mant_r         <= i_cfg.ki_mant;
      ki_shift_r        <= i_cfg.ki_shift;
      step_threshold_r  <= i_cfg.step_threshold;
      lock_threshold_r  <= i_cfg.lock_threshold;
      lock_count_r      <= i_cfg.lock_count;
    end
  end

  // The offset stages below run in every cycle. The sample's operands hold
  // from its start until its result, so each stage settles in turn and only
  // the result cycle samples them, which keeps the phase decode off the adders.

  // Subtract the origin and sum the fractions
  always_ff @(posedge i_clk) begin
    miss_r     <= !hit_r;
    stale_r    <= hit_r && (sync_step_count_r != step_count_r);
    diff_ns_r  <= 32'({1'b0, sync_time_r.ns}) - 32'({1'b0, origin_ns_r});
    frac_sum_r <= {1'b0, corr_frac_r} + {1'b0, delay_frac_r};
    sec_low_r  <= {1'b0, sync_time_r.sec[HALF_SEC_W-1:0]} - {1'b0, origin_sec_r[HALF_SEC_W-1:0]};
  end

  // Negate the fractions and finish the seconds
  logic [Q16_W+1:0] frac_negated;
  assign frac_negated = '0 - {1'b0, frac_sum_r};

  always_ff @(posedge i_clk) begin
    frac_r <= frac_negated[Q16_W-1:0];
    frac_carry_r <= $signed(frac_negated[Q16_W+1:Q16_W]);
    sec_diff_r <= {
      sync_time_r.sec[SEC_W-1:HALF_SEC_W] - origin_sec_r[SEC_W-1:HALF_SEC_W]
          - HALF_SEC_W'(sec_low_r[HALF_SEC_W]),
      sec_low_r[HALF_SEC_W-1:0]
    };
  end

  // Add each ns term, then bring the sum back into one second
  normal_t norm_a;
  normal_t norm_b;
  normal_t norm_c;
  normal_t norm_d;
  assign norm_a = normalize(diff_ns_r);
  assign norm_b = normalize(corr_sum_r);
  assign norm_c = normalize(delay_sum_r);
  assign norm_d = normalize(frac_ns_sum_r);

  always_ff @(posedge i_clk) begin
    norm_a_r      <= norm_a.value;
    carry_a_r     <= CARRY_W'(norm_a.carry);
    corr_sum_r    <= norm_a_r - corr_ns_r;
    norm_b_r      <= norm_b.value;
    carry_b_r     <= carry_a_r + CARRY_W'(norm_b.carry);
    delay_sum_r   <= norm_b_r - 32'({1'b0, delay_ns_r});
    norm_c_r      <= norm_c.value;
    carry_c_r     <= carry_b_r + CARRY_W'(norm_c.carry);
    frac_ns_sum_r <= norm_c_r + 32'(frac_carry_r);
    offset_ns_r   <= norm_d.value[NS_W-1:0];
    carry_d_r     <= carry_c_r + CARRY_W'(norm_d.carry);
  end

  // Add the carries to the seconds, low half then high half
  always_ff @(posedge i_clk) begin
    total_low_r <= {1'b0, sec_diff_r[HALF_SEC_W-1:0]} + {1'b0, HALF_SEC_W'(carry_d_r)};
    total_sec_r <= {
      sec_diff_r[SEC_W-1:HALF_SEC_W] + {HALF_SEC_W{carry_d_r[CARRY_W-1]}}
          + HALF_SEC_W'(total_low_r[HALF_SEC_W]),
      total_low_r[HALF_SEC_W-1:0]
    };
  end

  // Form the offset below zero, its magnitude and the saturated whole ns
  always_ff @(posedge i_clk) begin
    sec_zero_r           <= total_sec_r == '0;
    sec_minus_one_r      <= total_sec_r == '1;
    sec_plus_one_r       <= total_sec_r == SEC_W'(1);
    sec_plus_two_r       <= total_sec_r == SEC_W'(2);
    sec_minus_two_r      <= total_sec_r == SEC_W'(-2);
    sec_minus_three_r    <= total_sec_r == SEC_W'(-3);
    ns_zero_r            <= offset_ns_r == '0;
    ns_below_r           <= 32'({2'b00, offset_ns_r}) - BILLION;
    ns_up_r              <= NS_PER_SEC - offset_ns_r;
    plus_one_r           <= 32'(offset_ns_r) + 32'(BILLION);
    plus_two_r           <= 32'(offset_ns_r) + TWO_BILLION;
    minus_two_r          <= 32'(offset_ns_r) - TWO_BILLION;
    minus_three_r        <= 32'(offset_ns_r) - THREE_BILLION;
    plus_two_saturates_r <= offset_ns_r >= P2_SAT_FROM;
    minus_three_exact_r  <= offset_ns_r >= M3_EXACT_FROM;
    negated_low_r        <= {1'b0, ~total_sec_r[HALF_SEC_W-1:0]} + 1'b1;
  end

  // Compare with the thresholds
  logic [NS_W:0] pos_step_diff;
  logic [NS_W:0] up_step_diff;
  logic [NS_W:0] step_up_diff;
  logic [NS_W:0] pos_lock_diff;
  logic [NS_W:0] up_lock_diff;
  logic [NS_W:0] lock_up_diff;
  assign pos_step_diff = {1'b0, offset_ns_r} - (NS_W + 1)'(step_threshold_r);
  assign up_step_diff  = {1'b0, ns_up_r} - (NS_W + 1)'(step_threshold_r);
  assign step_up_diff  = (NS_W + 1)'(step_threshold_r) - {1'b0, ns_up_r};
  assign pos_lock_diff = {1'b0, offset_ns_r} - (NS_W + 1)'(lock_threshold_r);
  assign up_lock_diff  = {1'b0, ns_up_r} - (NS_W + 1)'(lock_threshold_r);
  assign lock_up_diff  = (NS_W + 1)'(lock_threshold_r) - {1'b0, ns_up_r};

  always_ff @(posedge i_clk) begin
    pos_below_step_r <= pos_step_diff[NS_W];
    up_below_step_r  <= up_step_diff[NS_W];
    up_above_step_r  <= step_up_diff[NS_W];
    pos_below_lock_r <= pos_lock_diff[NS_W];
    up_below_lock_r  <= up_lock_diff[NS_W];
    up_above_lock_r  <= lock_up_diff[NS_W];
    if (sec_zero_r) begin
      last_offset_r <= 32'(offset_ns_r);
    end else if (sec_minus_one_r) begin
      last_offset_r <= ns_below_r;
    end else if (sec_plus_one_r) begin
      last_offset_r <= plus_one_r;
    end else if (sec_plus_two_r) begin
      last_offset_r <= plus_two_saturates_r ? OFFSET_MAX : plus_two_r;
    end else if (sec_minus_two_r) begin
      last_offset_r <= minus_two_r;
    end else if (sec_minus_three_r) begin
      last_offset_r <= minus_three_exact_r ? minus_three_r : OFFSET_MIN;
    end else begin
      last_offset_r <= total_sec_r[SEC_W-1] ? OFFSET_MIN : OFFSET_MAX;
    end
    if (sec_zero_r) begin
      offset_q16_r <= {1'b0, offset_ns_r[STEP_THRESHOLD_W-1:0], frac_r};
    end else begin
      offset_q16_r <= {ns_below_r[STEP_THRESHOLD_W:0], frac_r};
    end
    negated_sec_r <= {
      ~total_sec_r[SEC_W-1:HALF_SEC_W] + HALF_SEC_W'(negated_low_r[HALF_SEC_W]),
      negated_low_r[HALF_SEC_W-1:0]
    };
  end

  // Decide between a step and the loop
  logic small_pos;
  logic small_neg;
  logic lock_pos;
  logic lock_neg;
  assign small_pos = sec_zero_r && pos_below_step_r;
  assign small_neg = sec_minus_one_r && ((frac_r == '0) ? up_below_step_r : !up_above_step_r);
  assign lock_pos  = pos_below_lock_r;
  assign lock_neg  = (frac_r == '0) ? up_below_lock_r : !up_above_lock_r;

  always_ff @(posedge i_clk) begin
    do_step_r <= fresh_r || !time_valid_r || !(small_pos || small_neg);
    lock_ok_r <= sec_zero_r ? lock_pos : lock_neg;
    if (!total_sec_r[SEC_W-1]) begin
      step_r <= '{negative: 1'b1, sec: total_sec_r, ns: offset_ns_r};
    end else if (!ns_zero_r) begin
      step_r <= '{negative: 1'b0, sec: ~total_sec_r, ns: ns_up_r};
    end else begin
      step_r <= '{negative: 1'b0, sec: negated_sec_r, ns: '0};
    end
  end

  // Multiply by the gains while the offset holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mult_valid_r <= 1'b0;
    end else begin
      mult_valid_r <= busy_r && (phase_r >= PH_DECIDE) && (phase_r < PH_TERMS_HELD);
    end
  end

  sag_ptp_gain_mult #(
      .SAT_W(TERM_W)
  ) u_p_mult (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mult_valid_r),
      .i_offset(offset_q16_r),
      .i_mant  (kp_mant_r),
      .i_shift (kp_shift_r),
      .o_term  (p_term)
  );

  sag_ptp_gain_mult #(
      .SAT_W(TERM_W)
  ) u_i_mult (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (mult_valid_r),
      .i_offset(offset_q16_r),
      .i_mant  (ki_mant_r),
      .i_shift (ki_shift_r),
      .o_term  (i_term)
  );

  // Update the integral, then the adjustment, each clamped to the limit. These
  // stages run in every cycle and settle while the terms hold, which keeps the
  // phase decode off their adders.
  always_ff @(posedge i_clk) begin
    integral_sum_r <= integral_r - ADJ_W'(i_term);
    adjust_sum_r   <= integral_new_r - ADJ_W'(p_term);
  end

  assign integral_over  = clamp_r - integral_sum_r;
  assign integral_under = integral_sum_r + clamp_r;
  assign adjust_over    = clamp_r - adjust_sum_r;
  assign adjust_under   = adjust_sum_r + clamp_r;

  always_ff @(posedge i_clk) begin
    integral_new_r <= (integral_over < 0) ? clamp_r :
        ((integral_under < 0) ? -clamp_r : integral_sum_r);
    adjust_new_r <= (adjust_over < 0) ? clamp_r : ((adjust_under < 0) ? -clamp_r : adjust_sum_r);
  end

  // Run the holdover timer while the servo is on
  assign timer_restart  = result && !miss_r && !stale_r;
  assign holdover_enter = !holdover_r && (ticks_r >= i_cfg.holdover_timeout);
  assign limit_reached  = holdover_r && !stopped_r && (ticks_r >= i_cfg.holdover_limit);

  always_ff @(posedge i_clk) begin
    // Show a result leaving holdover one cycle late
    holdover_out_r <= holdover_r;
    if (!i_rst_n || !i_enable) begin
      prescale_r     <= '0;
      ticks_r        <= '0;
      holdover_r     <= 1'b0;
      holdover_out_r <= 1'b0;
      stopped_r      <= 1'b0;
    end else if (timer_restart) begin
      prescale_r <= '0;
      ticks_r    <= '0;
      holdover_r <= 1'b0;
      stopped_r  <= 1'b0;
    end else if (holdover_enter) begin
      prescale_r     <= '0;
      ticks_r        <= '0;
      holdover_r     <= 1'b1;
      holdover_out_r <= 1'b1;
    end else if (limit_reached) begin
      stopped_r <= 1'b1;
    end else if (!stopped_r) begin
      prescale_r <= prescale_r + 1'b1;
      if (prescale_r == '1) begin
        ticks_r <= ticks_r + 1'b1;
      end
    end
  end

  // Apply the result, lock and the loop state
  logic                    run_next_ok;
  logic [LOCK_COUNT_W-1:0] run_next;
  assign run_next    = (run_r == RUN_MAX) ? RUN_MAX : run_r + 1'b1;
  assign run_next_ok = run_next >= lock_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r        <= 1'b1;
      locked_r       <= 1'b0;
      locked_out_r   <= 1'b0;
      run_r          <= '0;
      integral_r     <= '0;
      step_valid_r   <= 1'b0;
      adjust_valid_r <= 1'b0;
      invalidate_r   <= 1'b0;
      event_r        <= '0;
    end else begin
      // Show a result's lock one cycle late, but servo off and holdover at once
      locked_out_r   <= locked_r;
      step_valid_r   <= 1'b0;
      adjust_valid_r <= 1'b0;
      invalidate_r   <= 1'b0;
      event_r        <= '0;
      if (!i_enable) begin
        fresh_r           <= 1'b1;
        locked_r          <= 1'b0;
        locked_out_r      <= 1'b0;
        run_r             <= '0;
        event_r.lock_lost <= locked_r;
      end else if (result) begin
        if (miss_r || stale_r) begin
          event_r.drop <= 1'b1;
        end else if (do_step_r) begin
          fresh_r           <= 1'b0;
          step_valid_r      <= 1'b1;
          locked_r          <= 1'b0;
          run_r             <= '0;
          event_r.step      <= 1'b1;
          event_r.lock_lost <= locked_r;
        end else begin
          fresh_r        <= 1'b0;
          adjust_valid_r <= 1'b1;
          integral_r     <= integral_new_r;
          if (lock_ok_r) begin
            run_r <= run_next;
            if (!locked_r && run_next_ok) begin
              locked_r            <= 1'b1;
              event_r.lock_gained <= 1'b1;
            end
          end else begin
            run_r             <= '0;
            locked_r          <= 1'b0;
            event_r.lock_lost <= locked_r;
          end
        end
      end
      if (i_enable && !timer_restart && holdover_enter) begin
        locked_r          <= 1'b0;
        locked_out_r      <= 1'b0;
        run_r             <= '0;
        event_r.holdover  <= 1'b1;
        event_r.lock_lost <= locked_r;
      end
      if (i_enable && !timer_restart && limit_reached) begin
        invalidate_r    <= 1'b1;
        event_r.invalid <= 1'b1;
      end
      if (enable_rise) begin
        integral_r <= i_adjust_in_force;
      end
    end
  end

  // Hold the values of the last result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_out_r   <= '0;
      adjust_out_r <= '0;
    end else if (result && !miss_r && !stale_r) begin
      if (do_step_r) begin
        step_out_r <= step_r;
      end else begin
        adjust_out_r <= adjust_new_r;
      end
    end
  end

  // Count the drops and take the offset at the end of the result cycle. A
  // register read set up in the result cycle must still see the old values.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_cycle_r    <= 1'b0;
      miss_count_r      <= '0;
      stale_count_r     <= '0;
      last_offset_out_r <= '0;
    end else begin
      result_cycle_r <= result;
      if (result_cycle_r) begin
        if (miss_r) begin
          miss_count_r <= (miss_count_r == DROP_MAX) ? DROP_MAX : miss_count_r + 1'b1;
        end else if (stale_r) begin
          stale_count_r <= (stale_count_r == DROP_MAX) ? DROP_MAX : stale_count_r + 1'b1;
        end else begin
          last_offset_out_r <= last_offset_r;
        end
      end
    end
  end

  assign o_step_valid   = step_valid_r;
  assign o_step         = step_out_r;
  assign o_adjust_valid = adjust_valid_r;
  assign o_adjust       = adjust_out_r;
  assign o_invalidate   = invalidate_r;
  assign o_busy         = busy_r;
  assign o_locked       = locked_out_r;
  assign o_holdover     = holdover_out_r;
  assign o_miss_count   = miss_count_r;
  assign o_stale_count  = stale_count_r;
  assign o_last_offset  = last_offset_out_r;
  assign o_event        = event_r;

  // Samples come only while the servo is idle
  a_sample_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample_valid |-> !busy_r);
  a_sample_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample_valid |-> i_enable);

  // One result per sample, SERVO_LAG cycles after its start
  a_phase_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> busy_r && phase_r == PH_DIFF);
  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && i_enable && phase_r != PH_LAST |=> busy_r && phase_r == $past(
      phase_r
  ) + 1'b1);
  a_result_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_step_valid || o_adjust_valid) |-> $past(
      result
  ));
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_step_valid && o_adjust_valid));

  // The adjustment stays within the limit
  a_adjust_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adjust_valid |-> (o_adjust <= clamp_r) && (o_adjust >= -clamp_r));
  a_integral_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adjust_valid |-> (integral_r <= clamp_r) && (integral_r >= -clamp_r));

  // A step leaves less than one ns of offset
  a_step_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_valid |-> o_step.ns < NS_PER_SEC);

  // Busy lasts at most SERVO_LAG cycles
  a_busy_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> phase_r <= PH_LAST);

  // Holdover and lock exclude each other
  a_lock_not_holdover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(locked_r && holdover_r));
  a_shown_lock_not_holdover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_locked && o_holdover));

  // The sample's outcome still holds in the result cycle
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_cycle_r |-> $stable(
      {miss_r, stale_r, last_offset_r}
  ));

endmodule
