// gPTP time of day

module sag_ptp_clock
  import sag_ptp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Registers
    input logic                             i_clock_cmd_valid,
    input ptp_clock_cmd_t                   i_clock_cmd,
    input logic                             i_nominal_valid,
    input logic           [  NOMINAL_W-1:0] i_nominal,
    input logic                             i_adjust_valid,
    input logic signed    [      ADJ_W-1:0] i_adjust,
    input logic           [PPS_WIDTH_W-1:0] i_pps_width,

    // Servo
    input logic                    i_step_valid,
    input ptp_step_t               i_step,
    input logic                    i_servo_adjust_valid,
    input logic signed [ADJ_W-1:0] i_servo_adjust,
    input logic                    i_invalidate,

    // Time and state
    output ptp_time_t                      o_time,
    output logic                           o_time_valid,
    output logic        [STEP_COUNT_W-1:0] o_step_count,
    output logic signed [       ADJ_W-1:0] o_adjust_in_force,
    output logic        [            31:0] o_clamp,
    output logic                           o_cmd_busy,
    output logic                           o_nominal_busy,
    output logic                           o_pps
);

  // Running arithmetic is 32-bit signed, so ns - 2 * 10^9 still fits
  localparam int unsigned SUM_W = 32;
  localparam int unsigned HALF_W = SEC_W / 2;
  localparam int unsigned PART_W = SEC_W / 3;
  localparam int unsigned TIMER_W = 6;
  localparam int unsigned FACTOR_W = CLAMP_W;
  localparam int unsigned ACC_W = $bits(CLAMP_FACTOR) + 1;
  localparam logic signed [SUM_W-1:0] BILLION = 32'sd1_000_000_000;
  localparam logic signed [SUM_W-1:0] TWO_BILLION = 32'sd2_000_000_000;
  localparam logic [NOMINAL_W-1:0] NOMINAL_RESET = {NOMINAL_NS_RESET, NOMINAL_FRAC_RESET};

  // Nominal timer marks, in cycles after the write reaches the clock
  localparam logic [TIMER_W-1:0] T_FRAC_LAST = TIMER_W'(FRAC_W);
  localparam logic [TIMER_W-1:0] T_NS_LAST = TIMER_W'(FRAC_W + NOMINAL_NS_W);
  localparam logic [TIMER_W-1:0] T_NEGATE = T_NS_LAST + TIMER_W'(1);
  localparam logic [TIMER_W-1:0] T_LOAD_AHEAD = TIMER_W'(NOMINAL_LAG - 9);
  localparam logic [TIMER_W-1:0] T_LOAD_NOW = TIMER_W'(NOMINAL_LAG - 2);
  localparam logic [TIMER_W-1:0] T_LAST = TIMER_W'(NOMINAL_LAG);
  localparam logic [3:0] CMD_LAST = 4'(CLOCK_LAG);

  // Whole ns after j cycles of the reset increment, to fill the lookahead
  function automatic logic [63:0] reset_ns(int unsigned j);
    return (64'(j) * 64'(NOMINAL_RESET)) >> FRAC_W;
  endfunction

  function automatic logic [INC_NS_W-1:0] reset_step(int unsigned j);
    return INC_NS_W'(reset_ns(j + 1) - reset_ns(j));
  endfunction

  localparam logic [FRAC_W-1:0] FRAC_AT_5 = FRAC_W'(64'd5 * 64'(NOMINAL_RESET));
  localparam logic CARRY_AT_4 = reset_step(4) != INC_NS_W'(NOMINAL_NS_RESET);

  // Add seconds in three 16-bit parts, each carry choosing the next part's sum
  function automatic logic [SEC_W-1:0] add_seconds(logic [SEC_W-1:0] a, logic [SEC_W-1:0] b,
                                                   logic carry_in);
    logic [PART_W:0] low;
    logic [PART_W:0] middle[2];
    logic [PART_W:0] high[2];
    logic [PART_W:0] middle_pick;
    low = {1'b0, a[PART_W-1:0]} + {1'b0, b[PART_W-1:0]} + (PART_W + 1)'(carry_in);
    for (int c = 0; c < 2; c++) begin
      middle[c] = {1'b0, a[2*PART_W-1:PART_W]} + {1'b0, b[2*PART_W-1:PART_W]} + (PART_W + 1)'(c);
      high[c]   = {1'b0, a[SEC_W-1:2*PART_W]} + {1'b0, b[SEC_W-1:2*PART_W]} + (PART_W + 1)'(c);
    end
    middle_pick = low[PART_W] ? middle[1] : middle[0];
    return {
      middle_pick[PART_W] ? high[1][PART_W-1:0] : high[0][PART_W-1:0],
      middle_pick[PART_W-1:0],
      low[PART_W-1:0]
    };
  endfunction

  // Event prepared for a load
  typedef struct packed {
    logic                    valid;
    logic                    set;
    logic                    forward;
    logic signed [SUM_W-1:0] value;
    logic [SEC_W-1:0]        sec;
  } event_t;

  // Seconds addends of a load, three apart by one
  typedef struct packed {
    logic [SEC_W-1:0] plus0;
    logic [SEC_W-1:0] plus1;
    logic [SEC_W-1:0] plus2;
  } sec_addend_t;

  // Adjustment and limits
  logic signed [ADJ_W-1:0] adjust_r;
  logic signed [ADJ_W-1:0] adjust_now;
  logic [CLAMP_W-1:0] limit_ahead_r;
  logic signed [ADJ_W-1:0] limit_ahead_neg_r;
  logic [NOMINAL_W-1:0] nominal_ahead_r;
  logic [CLAMP_W-1:0] limit_now_r;
  logic signed [ADJ_W-1:0] limit_now_neg_r;
  logic signed [ADJ_W-1:0] in_force_r;

  // Nominal write and its limit
  logic [NOMINAL_W-1:0] nominal_new_r;
  logic [FRAC_W-1:0] frac_bits_r;
  logic [NOMINAL_NS_W-1:0] ns_bits_r;
  logic [FACTOR_W-1:0] factor_r;
  logic [FACTOR_W-1:0] limit_acc_r;
  logic signed [ADJ_W-1:0] limit_neg_r;
  logic [ACC_W-1:0] frac_sum;
  logic [TIMER_W-1:0] nominal_timer_r;
  logic nominal_busy_r;

  // Increment lookahead
  logic signed [ADJ_W-1:0] clamp_r;
  logic [NOMINAL_W-1:0] clamp_nominal_r;
  logic [FRAC_W-1:0] inc_frac_r;
  logic inc_carry_r;
  logic inc_negative_r;
  logic [NOMINAL_NS_W-1:0] inc_nominal_ns_r;
  logic [INC_NS_W-1:0] inc_ns_r;
  logic [FRAC_W-1:0] frac_r;
  logic frac_carry_r;
  logic [INC_NS_W-1:0] step3_r;
  logic [INC_NS_W-1:0] step2_r;
  logic [INC_NS_W-1:0] step1_r;
  logic [INC_NS_W:0] pair_r;

  // Operands of the ns stage, sets a and b
  logic signed [SUM_W-1:0] op_ns_r;
  logic signed [SUM_W-1:0] op_m_r;
  logic signed [SUM_W-1:0] op_w_r;
  logic signed [SUM_W-1:0] op_b_ns_r;
  logic signed [SUM_W-1:0] op_b_m_r;
  logic signed [SUM_W-1:0] op_b_w_r;
  logic load_r;
  logic load_set_r;
  logic load_step_r;
  logic set_wrap_r;
  logic load_forward_r;
  sec_addend_t load_sec_r;

  // Time registers
  logic signed [SUM_W-1:0] ns_r;
  logic signed [SUM_W-1:0] m_r;
  logic wrap_r;
  logic [SEC_W-1:0] sec_r;
  logic [SEC_W-1:0] sec_plus_r;
  logic valid_r;
  logic [STEP_COUNT_W-1:0] step_count_r;

  // Event pipeline
  logic held_valid_r;
  ptp_step_t held_r;
  event_t entry;
  event_t stage1_r;
  event_t stage2_r;
  logic signed [SUM_W-1:0] value_low;
  logic signed [SUM_W-1:0] value_b;
  logic signed [SUM_W-1:0] value_bm;
  logic signed [SUM_W-1:0] set_wrap_sum;
  logic [HALF_W-1:0] sec_low_r[3];
  logic [1:0] sec_low_carry_r;
  logic [HALF_W-1:0] sec_high_r;
  event_t stage_r[3:CLOCK_LAG-2];
  logic signed [SUM_W-1:0] stage_low_r[3:CLOCK_LAG-2];
  logic signed [SUM_W-1:0] stage_b_r[3:CLOCK_LAG-2];
  logic signed [SUM_W-1:0] stage_bm_r[3:CLOCK_LAG-2];
  sec_addend_t stage_sec_r[3:CLOCK_LAG-2];
  logic [3:0] cmd_timer_r;
  logic cmd_busy_r;

  // ns stage
  logic signed [SUM_W-1:0] base_ns;
  logic signed [SUM_W-1:0] sum_a;
  logic signed [SUM_W-1:0] sum_am;
  logic signed [SUM_W-1:0] sum_aw;
  logic signed [SUM_W-1:0] sum_b;
  logic signed [SUM_W-1:0] sum_bm;
  logic signed [SUM_W-1:0] sum_bw;
  logic use_b;
  logic [SEC_W-1:0] base_sec;
  logic [SEC_W-1:0] sec_sum[3];
  logic sec_pick;

  // Pulse per second
  logic valid_nxt;
  logic pps_r;
  logic pps_first_r;
  logic [PPS_WIDTH_W-1:0] pps_count_r;
  logic [PPS_WIDTH_W-1:0] pps_width_r;
  logic [PPS_WIDTH_W-1:0] pps_width_now;
  logic pps_free;
  logic pps_rise;

  // Take the adjustment of this cycle
  assign adjust_now = i_adjust_valid ? i_adjust : i_servo_adjust_valid ? i_servo_adjust : adjust_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adjust_r <= '0;
    end else begin
      adjust_r <= adjust_now;
    end
  end

  // Clamp it to the limit in force, for the registers and the servo
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_force_r <= '0;
    end else if (adjust_now > $signed({6'd0, limit_now_r})) begin
      in_force_r <= $signed({6'd0, limit_now_r});
    end else if (adjust_now < limit_now_neg_r) begin
      in_force_r <= limit_now_neg_r;
    end else begin
      in_force_r <= adjust_now;
    end
  end

  // Start the nominal limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nominal_timer_r <= '0;
      nominal_busy_r  <= 1'b0;
    end else if (i_nominal_valid) begin
      nominal_timer_r <= TIMER_W'(1);
      nominal_busy_r  <= 1'b1;
    end else if (nominal_timer_r == T_LAST) begin
      nominal_timer_r <= '0;
      nominal_busy_r  <= 1'b0;
    end else if (nominal_busy_r) begin
      nominal_timer_r <= nominal_timer_r + TIMER_W'(1);
    end
  end

  // Add the factor once per fraction bit, halving each time
  assign frac_sum = ACC_W'(limit_acc_r) + (frac_bits_r[0] ? ACC_W'(CLAMP_FACTOR) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nominal_new_r <= NOMINAL_RESET;
      frac_bits_r   <= '0;
      ns_bits_r     <= '0;
      factor_r      <= '0;
      limit_acc_r   <= '0;
    end else if (i_nominal_valid) begin
      nominal_new_r <= i_nominal;
      frac_bits_r   <= i_nominal[FRAC_W-1:0];
      ns_bits_r     <= i_nominal[NOMINAL_W-1:FRAC_W];
      factor_r      <= FACTOR_W'(CLAMP_FACTOR);
      limit_acc_r   <= '0;
    end else if (nominal_busy_r && nominal_timer_r <= T_FRAC_LAST) begin
      frac_bits_r <= frac_bits_r >> 1;
      limit_acc_r <= FACTOR_W'(frac_sum >> 1);
    end else if (nominal_busy_r && nominal_timer_r <= T_NS_LAST) begin
      ns_bits_r   <= ns_bits_r >> 1;
      factor_r    <= factor_r << 1;
      limit_acc_r <= limit_acc_r + (ns_bits_r[0] ? factor_r : '0);
    end
  end

  // Negate the limit once it is formed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_neg_r <= -$signed(ADJ_W'(CLAMP_RESET));
    end else if (nominal_busy_r && nominal_timer_r == T_NEGATE) begin
      limit_neg_r <= -$signed(ADJ_W'(limit_acc_r));
    end
  end

  // Load the new nominal and limit ahead, then the limit in force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nominal_ahead_r   <= NOMINAL_RESET;
      limit_ahead_r     <= CLAMP_RESET;
      limit_ahead_neg_r <= -$signed(ADJ_W'(CLAMP_RESET));
      limit_now_r       <= CLAMP_RESET;
      limit_now_neg_r   <= -$signed(ADJ_W'(CLAMP_RESET));
    end else if (nominal_busy_r && nominal_timer_r == T_LOAD_AHEAD) begin
      nominal_ahead_r   <= nominal_new_r;
      limit_ahead_r     <= limit_acc_r;
      limit_ahead_neg_r <= limit_neg_r;
    end else if (nominal_busy_r && nominal_timer_r == T_LOAD_NOW) begin
      limit_now_r     <= limit_ahead_r;
      limit_now_neg_r <= limit_ahead_neg_r;
    end
  end

  // Clamp the adjustment for the increment seven cycles on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clamp_r         <= '0;
      clamp_nominal_r <= NOMINAL_RESET;
    end else begin
      clamp_nominal_r <= nominal_ahead_r;
      if (adjust_now > $signed({6'd0, limit_ahead_r})) begin
        clamp_r <= $signed({6'd0, limit_ahead_r});
      end else if (adjust_now < limit_ahead_neg_r) begin
        clamp_r <= limit_ahead_neg_r;
      end else begin
        clamp_r <= adjust_now;
      end
    end
  end

  // Form the increment, fraction first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_frac_r       <= NOMINAL_FRAC_RESET;
      inc_carry_r      <= 1'b0;
      inc_negative_r   <= 1'b0;
      inc_nominal_ns_r <= NOMINAL_NS_RESET;
      inc_ns_r         <= INC_NS_W'(NOMINAL_NS_RESET);
    end else begin
      {inc_carry_r, inc_frac_r} <= {1'b0, clamp_nominal_r[FRAC_W-1:0]} +
          {1'b0, clamp_r[FRAC_W-1:0]};
      inc_negative_r <= clamp_r[ADJ_W-1];
      inc_nominal_ns_r <= clamp_nominal_r[NOMINAL_W-1:FRAC_W];
      inc_ns_r <= INC_NS_W'(inc_nominal_ns_r) + {INC_NS_W{inc_negative_r}} + INC_NS_W'(inc_carry_r);
    end
  end

  // Run the fraction five cycles ahead of the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frac_r       <= FRAC_AT_5;
      frac_carry_r <= CARRY_AT_4;
    end else begin
      {frac_carry_r, frac_r} <= {1'b0, frac_r} + {1'b0, inc_frac_r};
    end
  end

  // Whole ns per cycle, three ahead, and the sum of two neighbours
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step3_r <= reset_step(3);
      step2_r <= reset_step(2);
      step1_r <= reset_step(1);
      pair_r  <= (INC_NS_W + 1)'(reset_step(1)) + (INC_NS_W + 1)'(reset_step(2));
    end else begin
      step3_r <= inc_ns_r + INC_NS_W'(frac_carry_r);
      step2_r <= step3_r;
      step1_r <= step2_r;
      pair_r  <= (INC_NS_W + 1)'(step2_r) + (INC_NS_W + 1)'(step3_r);
    end
  end

  // Pick the event that enters, a servo step yields one cycle to software
  always_comb begin
    entry = '0;
    if (i_clock_cmd_valid) begin
      entry.valid   = 1'b1;
      entry.set     = (i_clock_cmd.op == CLK_SET);
      entry.forward = !i_clock_cmd.negative;
      entry.value   = SUM_W'(i_clock_cmd.ns);
      entry.sec     = i_clock_cmd.sec;
    end else if (held_valid_r || i_step_valid) begin
      entry.valid   = 1'b1;
      entry.set     = 1'b0;
      entry.forward = held_valid_r ? !held_r.negative : !i_step.negative;
      entry.value   = SUM_W'(held_valid_r ? held_r.ns : i_step.ns);
      entry.sec     = held_valid_r ? held_r.sec : i_step.sec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_r       <= '0;
    end else begin
      held_valid_r <= i_clock_cmd_valid && i_step_valid;
      if (i_clock_cmd_valid && i_step_valid) begin
        held_r <= i_step;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= '0;
    end else begin
      stage1_r <= entry;
    end
  end

  // Sign the step and start the seconds addends on the low half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_r        <= '0;
      sec_low_r       <= '{default: '0};
      sec_low_carry_r <= '0;
      sec_high_r      <= '0;
    end else begin
      stage2_r <= stage1_r;
      if (!stage1_r.set && !stage1_r.forward) begin
        stage2_r.value <= -stage1_r.value;
        stage2_r.sec   <= ~stage1_r.sec;
      end
      sec_low_r[0] <= stage1_r.set || stage1_r.forward ? stage1_r.sec[HALF_W-1:0] :
          ~stage1_r.sec[HALF_W-1:0];
      sec_high_r <= stage1_r.set || stage1_r.forward ? stage1_r.sec[SEC_W-1:HALF_W] :
          ~stage1_r.sec[SEC_W-1:HALF_W];
      {sec_low_carry_r[0], sec_low_r[1]} <= (stage1_r.set || stage1_r.forward ?
          {1'b0, stage1_r.sec[HALF_W-1:0]} : {1'b0, ~stage1_r.sec[HALF_W-1:0]}) + 25'd1;
      {sec_low_carry_r[1], sec_low_r[2]} <= (stage1_r.set || stage1_r.forward ?
          {1'b0, stage1_r.sec[HALF_W-1:0]} : {1'b0, ~stage1_r.sec[HALF_W-1:0]}) + 25'd2;
    end
  end

  // Finish the seconds addends and offset the ns by one or two seconds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r[3]     <= '0;
      stage_low_r[3] <= '0;
      stage_b_r[3]   <= '0;
      stage_bm_r[3]  <= '0;
      stage_sec_r[3] <= '0;
    end else begin
      stage_r[3] <= stage2_r;
      stage_low_r[3] <= stage2_r.value - BILLION;
      stage_b_r[3] <= stage2_r.value + BILLION;
      stage_bm_r[3] <= stage2_r.value - TWO_BILLION;
      stage_sec_r[3].plus0 <= {sec_high_r, sec_low_r[0]};
      stage_sec_r[3].plus1 <= {sec_high_r + HALF_W'(sec_low_carry_r[0]), sec_low_r[1]};
      stage_sec_r[3].plus2 <= {sec_high_r + HALF_W'(sec_low_carry_r[1]), sec_low_r[2]};
    end
  end

  // Keep the ns offsets that the direction of a step needs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r[4]     <= '0;
      stage_low_r[4] <= '0;
      stage_b_r[4]   <= '0;
      stage_bm_r[4]  <= '0;
      stage_sec_r[4] <= '0;
    end else begin
      stage_r[4]     <= stage_r[3];
      stage_low_r[4] <= stage_low_r[3];
      stage_b_r[4]   <= stage_r[3].forward ? stage_low_r[3] : stage_b_r[3];
      stage_bm_r[4]  <= stage_r[3].forward ? stage_bm_r[3] : stage_r[3].value;
      stage_sec_r[4] <= stage_sec_r[3];
    end
  end

  // Hold the event until its operands are formed
  for (genvar s = 5; s <= CLOCK_LAG - 2; s++) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r[s]     <= '0;
        stage_low_r[s] <= '0;
        stage_b_r[s]   <= '0;
        stage_bm_r[s]  <= '0;
        stage_sec_r[s] <= '0;
      end else begin
        stage_r[s]     <= stage_r[s-1];
        stage_low_r[s] <= stage_low_r[s-1];
        stage_b_r[s]   <= stage_b_r[s-1];
        stage_bm_r[s]  <= stage_bm_r[s-1];
        stage_sec_r[s] <= stage_sec_r[s-1];
      end
    end
  end

  assign value_low = stage_low_r[CLOCK_LAG-2];
  assign value_b = stage_b_r[CLOCK_LAG-2];
  assign value_bm = stage_bm_r[CLOCK_LAG-2];

  // Find the wrap of the cycle after a set, because a set skips the ns stage
  assign set_wrap_sum = value_low + SUM_W'(step2_r);

  // Form the operands of the next cycle, the running ones or a load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_ns_r        <= SUM_W'(reset_step(0));
      op_m_r         <= SUM_W'(reset_step(0)) - BILLION;
      op_w_r         <= SUM_W'(reset_step(0)) + SUM_W'(reset_step(1)) - BILLION;
      op_b_ns_r      <= '0;
      op_b_m_r       <= '0;
      op_b_w_r       <= '0;
      load_r         <= 1'b0;
      load_set_r     <= 1'b0;
      load_step_r    <= 1'b0;
      set_wrap_r     <= 1'b0;
      load_forward_r <= 1'b0;
      load_sec_r     <= '0;
    end else begin
      load_r         <= stage_r[CLOCK_LAG-2].valid;
      load_set_r     <= stage_r[CLOCK_LAG-2].valid && stage_r[CLOCK_LAG-2].set;
      load_step_r    <= stage_r[CLOCK_LAG-2].valid && !stage_r[CLOCK_LAG-2].set;
      set_wrap_r     <= !set_wrap_sum[SUM_W-1];
      load_forward_r <= stage_r[CLOCK_LAG-2].forward;
      load_sec_r     <= stage_sec_r[CLOCK_LAG-2];
      if (stage_r[CLOCK_LAG-2].valid && stage_r[CLOCK_LAG-2].set) begin
        op_ns_r <= stage_r[CLOCK_LAG-2].value;
        op_m_r  <= value_low;
        op_w_r  <= set_wrap_sum;
      end else if (stage_r[CLOCK_LAG-2].valid) begin
        op_ns_r   <= stage_r[CLOCK_LAG-2].value + SUM_W'(step1_r);
        op_m_r    <= value_low + SUM_W'(step1_r);
        op_w_r    <= value_low + SUM_W'(pair_r);
        op_b_ns_r <= value_b + SUM_W'(step1_r);
        op_b_m_r  <= value_bm + SUM_W'(step1_r);
        op_b_w_r  <= value_bm + SUM_W'(pair_r);
      end else begin
        op_ns_r <= SUM_W'(step1_r);
        op_m_r  <= SUM_W'(step1_r) - BILLION;
        op_w_r  <= SUM_W'(pair_r) - BILLION;
      end
    end
  end

  // Add the whole ns, with every wrap chosen by a registered sign
  assign base_ns = wrap_r ? m_r : ns_r;
  assign sum_a = base_ns + op_ns_r;
  assign sum_am = base_ns + op_m_r;
  assign sum_aw = base_ns + op_w_r;
  assign sum_b = base_ns + op_b_ns_r;
  assign sum_bm = base_ns + op_b_m_r;
  assign sum_bw = base_ns + op_b_w_r;
  assign use_b = load_step_r && (load_forward_r ? !sum_b[SUM_W-1] : sum_a[SUM_W-1]);

  // Add the seconds of a step
  assign base_sec = wrap_r ? sec_plus_r : sec_r;

  assign sec_sum[0] = add_seconds(base_sec, load_sec_r.plus0, 1'b0);
  assign sec_sum[1] = add_seconds(base_sec, load_sec_r.plus1, 1'b0);
  assign sec_sum[2] = add_seconds(base_sec, load_sec_r.plus2, 1'b0);

  // Forward steps use addends 0 and 1, backward steps 1 and 0
  assign sec_pick = load_forward_r ? use_b : !use_b;

  assign valid_nxt = load_r || (!i_invalidate && valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ns_r         <= '0;
      m_r          <= -BILLION;
      wrap_r       <= 1'b0;
      sec_r        <= '0;
      sec_plus_r   <= SEC_W'(1);
      valid_r      <= 1'b0;
      step_count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      if (load_set_r) begin
        ns_r   <= op_ns_r;
        m_r    <= op_m_r;
        wrap_r <= set_wrap_r;
      end else begin
        ns_r   <= use_b ? sum_b : sum_a;
        m_r    <= use_b ? sum_bm : sum_am;
        wrap_r <= use_b ? !sum_bw[SUM_W-1] : !sum_aw[SUM_W-1];
      end
      if (load_set_r) begin
        sec_r        <= load_sec_r.plus0;
        sec_plus_r   <= load_sec_r.plus1;
        step_count_r <= step_count_r + STEP_COUNT_W'(1);
      end else if (load_r) begin
        sec_r        <= sec_pick ? sec_sum[1] : sec_sum[0];
        sec_plus_r   <= sec_pick ? sec_sum[2] : sec_sum[1];
        step_count_r <= step_count_r + STEP_COUNT_W'(1);
      end else begin
        sec_r      <= base_sec;
        sec_plus_r <= add_seconds(sec_r, '0, 1'b1);
      end
    end
  end

  // Mark software commands until they show
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_timer_r <= '0;
      cmd_busy_r  <= 1'b0;
    end else if (i_clock_cmd_valid) begin
      cmd_timer_r <= 4'd1;
      cmd_busy_r  <= 1'b1;
    end else if (cmd_timer_r == CMD_LAST) begin
      cmd_timer_r <= '0;
      cmd_busy_r  <= 1'b0;
    end else if (cmd_busy_r) begin
      cmd_timer_r <= cmd_timer_r + 4'd1;
    end
  end

  // Start a pulse when the running increment crosses a second
  assign pps_width_now = pps_first_r ? i_pps_width : pps_width_r;
  assign pps_free      = !pps_r || pps_count_r >= pps_width_now;
  assign pps_rise      = wrap_r && !load_r && valid_nxt && pps_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pps_r       <= 1'b0;
      pps_first_r <= 1'b0;
      pps_count_r <= '0;
      pps_width_r <= PPS_WIDTH_RESET;
    end else begin
      pps_r       <= pps_rise || !pps_free;
      pps_first_r <= pps_rise;
      pps_count_r <= pps_rise ? PPS_WIDTH_W'(1) : pps_count_r + PPS_WIDTH_W'(pps_r);
      if (pps_first_r) begin
        pps_width_r <= i_pps_width;
      end
    end
  end

  assign o_time.sec        = sec_r;
  assign o_time.ns         = ns_r[NS_W-1:0];
  assign o_time_valid      = valid_r;
  assign o_step_count      = step_count_r;
  assign o_adjust_in_force = in_force_r;
  assign o_clamp           = 32'(limit_now_r);
  assign o_cmd_busy        = cmd_busy_r;
  assign o_nominal_busy    = nominal_busy_r;
  assign o_pps             = pps_r;

`ifndef SYNTHESIS
  // Inputs that never meet
  a_adjust_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_adjust_valid && i_servo_adjust_valid));
  a_nominal_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_nominal_valid |-> !nominal_busy_r);
  a_command_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clock_cmd_valid |-> !cmd_busy_r);
  a_held_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_valid_r |-> !i_step_valid && !i_clock_cmd_valid);

  // Running time in range
  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ns_r >= 0 && ns_r < BILLION);
  a_m_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_r == ns_r - BILLION);
  a_sec_plus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wrap_r |-> sec_plus_r == sec_r + SEC_W'(1));
  a_limit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_now_neg_r == -$signed(
      ADJ_W'(limit_now_r)
  ));
  a_step_small :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step3_r <= INC_NS_W'(17));

  // Pulse length
  a_pps_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pps_r |-> pps_count_r <= pps_width_now);
`endif

endmodule
