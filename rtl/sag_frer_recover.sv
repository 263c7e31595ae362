// FRER recovery datapath

module sag_frer_recover
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Operation and RAM words, cycle 1
    input logic           i_valid,
    input frer_op_t       i_op,
    input frer_cfg_t      i_cmd_cfg,
    input frer_cfg_t      i_cfg,
    input frer_state_t    i_state,
    input frer_counters_t i_counters,

    // Write-back words and answer, cycle 7
    output logic           o_valid,
    output frer_op_t       o_op,
    output frer_cfg_t      o_cfg,
    output frer_state_t    o_state,
    output frer_counters_t o_counters,
    output frer_answer_t   o_answer
);

  localparam int unsigned LOST_W = $clog2(HISTORY_MAX + 1);
  localparam int unsigned SHIFT_W = $clog2(HISTORY_MAX);
  localparam int unsigned FACTOR_W = 3;
  localparam logic [7:0] PORT_MASK = 8'((16'd1 << PORTS) - 16'd1);

  // Operation classes
  typedef struct packed {
    logic frame;
    logic visit;
    logic write_cfg;
    logic reset_gen;
    logic reset_rcvy;
    logic clear;
  } op_class_t;

  // Per-counter increments, at most one history of lost numbers
  typedef logic [COUNTERS-1:0][LOST_W-1:0] counter_step_t;

  // Positions below a count, saturating at the history size
  function automatic logic [HISTORY_MAX-1:0] positions_below(input logic [HIST_LEN_W-1:0] count);
    logic [HISTORY_MAX-1:0] mask;
    for (int i = 0; i < int'(HISTORY_MAX); i++) begin
      mask[i] = HIST_LEN_W'(i) < count;
    end
    return mask;
  endfunction

  // Count set bits as a balanced adder tree
  function automatic logic [LOST_W-1:0] count_ones(input logic [HISTORY_MAX-1:0] bits);
    logic [HISTORY_MAX-1:0][LOST_W-1:0] sum;
    for (int i = 0; i < int'(HISTORY_MAX); i++) begin
      sum[i] = LOST_W'(bits[i]);
    end
    for (int width = int'(HISTORY_MAX) / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  // Clear reserved fields and absent ports of a new configuration
  function automatic frer_cfg_t clean_cfg(input frer_cfg_t cfg);
    frer_cfg_t clean;
    clean             = cfg;
    clean.split_mask  = cfg.split_mask & PORT_MASK;
    clean.tag_mask    = cfg.tag_mask & PORT_MASK;
    clean.reserved_0b = '0;
    clean.reserved_0a = '0;
    clean.reserved_09 = '0;
    clean.reserved_05 = '0;
    return clean;
  endfunction

  // Carried through every stage
  logic                             s1_valid_r;
  logic                             s2_valid_r;
  logic                             s3_valid_r;
  logic                             s4_valid_r;
  logic                             s5_valid_r;
  frer_op_t                         s1_op_r;
  frer_op_t                         s2_op_r;
  frer_op_t                         s3_op_r;
  frer_op_t                         s4_op_r;
  frer_op_t                         s5_op_r;
  op_class_t                        s1_class_r;
  op_class_t                        s2_class_r;
  op_class_t                        s3_class_r;
  frer_cfg_t                        s1_cfg_r;
  frer_cfg_t                        s2_cfg_r;
  frer_cfg_t                        s3_cfg_r;
  frer_cfg_t                        s4_cfg_r;
  frer_cfg_t                        s5_cfg_r;
  frer_cfg_t                        s1_read_cfg_r;
  frer_state_t                      s1_read_state_r;
  frer_state_t                      s2_read_state_r;
  frer_state_t                      s3_read_state_r;
  logic           [      CNT_W-1:0] s4_base_diff_r;
  frer_counters_t                   s1_read_counters_r;
  frer_counters_t                   s2_read_counters_r;
  frer_counters_t                   s3_read_counters_r;
  frer_counters_t                   s4_read_counters_r;

  logic                             unused_read_cfg;

  // Stage 1 decode
  op_class_t                        in_class;

  // Stage 2, differences and countdowns
  logic                             new_recover;
  logic                             old_recover;
  logic           [      SEQ_W-1:0] fwd_diff;
  logic           [      SEQ_W-1:0] back_diff;
  logic           [   FACTOR_W-1:0] factor;
  logic           [      CNT_W-1:0] passed;
  logic           [      CNT_W-1:0] latent_value;
  logic           [      SEQ_W-1:0] s2_fwd_diff_r;
  logic           [      SEQ_W-1:0] s2_back_diff_r;
  logic           [HISTORY_MAX-1:0] s2_history_mask_r;
  logic           [HISTORY_MAX-1:0] s2_fill_mask_r;
  logic           [      CNT_W-1:0] s2_latent_value_r;
  logic                             s2_recover_r;
  logic                             s2_generate_r;
  logic                             s2_remaining_zero_r;
  logic                             s2_test_due_r;
  logic                             s2_reset_due_r;
  logic           [    TICKS_W-1:0] s2_remaining_next_r;
  logic           [    TICKS_W-1:0] s2_test_next_r;
  logic           [    TICKS_W-1:0] s2_reset_next_r;
  logic           [      SEQ_W-1:0] s2_gen_next_r;
  logic                             s2_cfg_rcvy_reset_r;
  logic                             s2_cfg_latent_reset_r;
  logic                             s2_cfg_gen_reset_r;

  // Stage 3, window, history shift and V
  logic           [HISTORY_MAX-1:0] history_in;
  logic           [    SHIFT_W-1:0] fwd_shift;
  logic           [    SHIFT_W-1:0] back_index;
  logic           [HISTORY_MAX-1:0] s3_history_shift_r;
  logic           [HISTORY_MAX-1:0] s3_history_set_r;
  logic           [HISTORY_MAX-1:0] s3_lost_bits_r;
  logic           [   HIST_LEN_W:0] s3_fill_sum_r;
  logic                             s3_past_r;
  logic                             s3_future_r;
  logic                             s3_duplicate_r;
  logic                             s3_delta_zero_r;
  logic                             s3_delta_one_r;
  logic           [      CNT_W-1:0] s3_latent_value_r;
  logic                             s3_recover_r;
  logic                             s3_generate_r;
  logic                             s3_remaining_zero_r;
  logic                             s3_test_due_r;
  logic                             s3_reset_due_r;
  logic           [    TICKS_W-1:0] s3_remaining_next_r;
  logic           [    TICKS_W-1:0] s3_test_next_r;
  logic           [    TICKS_W-1:0] s3_reset_next_r;
  logic           [      SEQ_W-1:0] s3_gen_next_r;
  logic                             s3_cfg_rcvy_reset_r;
  logic                             s3_cfg_latent_reset_r;
  logic                             s3_cfg_gen_reset_r;

  // Stage 4, decision
  logic                             frame_off;
  logic                             frame_generate;
  logic                             tagless;
  logic                             take_any_pass;
  logic                             vector;
  logic                             match;
  logic                             vector_rogue;
  logic                             vector_duplicate;
  logic                             vector_back_pass;
  logic                             vector_fwd_pass;
  logic                             match_duplicate;
  logic                             match_pass;
  logic                             recovered;
  logic                             out_of_order;
  logic                             visit_recover;
  logic                             timeout;
  logic                             count_down;
  logic                             test_run;
  logic                             latent_reset;
  logic                             latent_step;
  logic                             rcvy_reset;
  logic                             latent_reload;
  logic                             gen_reset;
  logic           [     LOST_W-1:0] lost_count;
  logic           [ HIST_LEN_W-1:0] fill_fwd;
  frer_state_t                      state_next;
  counter_step_t                    step;
  frer_answer_t                     answer;
  frer_state_t                      s4_state_r;
  counter_step_t                    s4_step_r;
  logic                             s4_clear_r;
  logic                             s4_test_run_r;
  logic           [      CNT_W-1:0] s4_latent_value_r;
  frer_answer_t                     s4_answer_r;

  // Stage 5, counters and latent difference
  frer_counters_t                   counter_sum;
  frer_state_t                      s5_state_r;
  frer_counters_t                   s5_counters_r;
  logic                             s5_test_run_r;
  logic           [      CNT_W-1:0] s5_latent_diff_r;
  logic           [      CNT_W-1:0] s5_latent_neg_r;
  frer_answer_t                     s5_answer_r;

  // Stage 6, latent test
  logic           [      CNT_W-1:0] latent_magnitude;
  logic                             latent_fail;

  // Decode the operation
  always_comb begin
    in_class            = '0;
    in_class.frame      = i_op.kind == OPK_FRAME;
    in_class.visit      = i_op.kind == OPK_VISIT;
    in_class.write_cfg  = i_op.kind == OPK_CMD && i_op.cmd == CMD_WRITE_CFG;
    in_class.reset_gen  = i_op.kind == OPK_CMD && i_op.cmd == CMD_RESET_GEN;
    in_class.reset_rcvy = i_op.kind == OPK_CMD && i_op.cmd == CMD_RESET_RCVY;
    in_class.clear      = i_op.kind == OPK_CMD && i_op.cmd == CMD_CLEAR_CNT;
  end

  // Stage 1, register the RAM words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r            <= i_op;
    s1_class_r         <= in_class;
    s1_cfg_r           <= in_class.write_cfg ? clean_cfg(i_cmd_cfg) : i_cfg;
    s1_read_cfg_r      <= i_cfg;
    s1_read_state_r    <= i_state;
    s1_read_counters_r <= i_counters;
  end

  // Take both sequence differences at once
  assign fwd_diff = s1_op_r.seq - s1_read_state_r.rec_seq;
  assign back_diff = s1_read_state_r.rec_seq - s1_op_r.seq;

  // Take V in one sum, so that the next stage only carries it. PATHS is 2 to 8 wherever V is
  // used, so three bits of PATHS - 1 are enough.
  assign factor = FACTOR_W'(s1_cfg_r.paths - PATHS_W'(1));
  assign passed = s1_read_counters_r[CNT_PASSED];
  assign latent_value = (factor[0] ? passed : '0) + (factor[1] ? passed << 1 : '0)
      + (factor[2] ? passed << 2 : '0) - s1_read_counters_r[CNT_DISCARDED];

  // Leave out the fields of the old configuration that no reset rule compares
  assign unused_read_cfg = ^{
    s1_read_cfg_r.latent_diff,
    s1_read_cfg_r.reset_ticks,
    s1_read_cfg_r.tag_mask,
    s1_read_cfg_r.split_mask,
    s1_read_cfg_r.reserved_0b,
    s1_read_cfg_r.reserved_0a,
    s1_read_cfg_r.reserved_09,
    s1_read_cfg_r.reserved_05,
    s1_read_cfg_r.take_no_seq
  };

  // Compare old and new configuration. Both resets apply only when the new configuration recovers,
  // so a stream that leaves recover mode keeps its recovery state until it returns.
  assign new_recover = s1_cfg_r.mode == MODE_RECOVER;
  assign old_recover = s1_read_cfg_r.mode == MODE_RECOVER;

  // Stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_op_r <= s1_op_r;
    s2_class_r <= s1_class_r;
    s2_cfg_r <= s1_cfg_r;
    s2_read_state_r <= s1_read_state_r;
    s2_read_counters_r <= s1_read_counters_r;
    s2_fwd_diff_r <= fwd_diff;
    s2_back_diff_r <= back_diff;
    s2_history_mask_r <= positions_below(s1_cfg_r.history);
    s2_fill_mask_r <= positions_below(s1_read_state_r.fill);
    s2_latent_value_r <= latent_value;
    s2_recover_r <= new_recover;
    s2_generate_r <= s1_cfg_r.mode == MODE_GENERATE;
    s2_remaining_zero_r <= s1_read_state_r.remaining == '0;
    s2_test_due_r <= s1_read_state_r.latent_test_count <= TICKS_W'(1);
    s2_reset_due_r <= s1_read_state_r.latent_reset_count <= TICKS_W'(1);
    s2_remaining_next_r <= s1_read_state_r.remaining - TICKS_W'(1);
    s2_test_next_r <= s1_read_state_r.latent_test_count - TICKS_W'(1);
    s2_reset_next_r <= s1_read_state_r.latent_reset_count - TICKS_W'(1);
    s2_gen_next_r <= s1_read_state_r.gen_seq + SEQ_W'(1);
    s2_cfg_rcvy_reset_r <= new_recover && (!old_recover
        || s1_cfg_r.alg != s1_read_cfg_r.alg
        || s1_cfg_r.history != s1_read_cfg_r.history);
    s2_cfg_latent_reset_r <= new_recover && s1_cfg_r.latent_en && (!(old_recover
        && s1_read_cfg_r.latent_en)
        || s1_cfg_r.paths != s1_read_cfg_r.paths
        || s1_cfg_r.latent_test_ticks != s1_read_cfg_r.latent_test_ticks
        || s1_cfg_r.latent_reset_ticks != s1_read_cfg_r.latent_reset_ticks);
    s2_cfg_gen_reset_r <= s1_cfg_r.mode == MODE_GENERATE && s1_read_cfg_r.mode != MODE_GENERATE;
  end

  // Read history bits at and above H as zero
  assign history_in = s2_read_state_r.history & s2_history_mask_r;
  assign fwd_shift  = s2_fwd_diff_r[SHIFT_W-1:0];
  assign back_index = s2_back_diff_r[SHIFT_W-1:0];

  // Stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_op_r <= s2_op_r;
    s3_class_r <= s2_class_r;
    s3_cfg_r <= s2_cfg_r;
    s3_read_state_r <= s2_read_state_r;
    s3_read_counters_r <= s2_read_counters_r;
    s3_past_r <= s2_back_diff_r[SEQ_W-1:HIST_LEN_W] == '0
        && s2_back_diff_r[HIST_LEN_W-1:0] < s2_cfg_r.history;
    s3_future_r <= s2_fwd_diff_r[SEQ_W-1:HIST_LEN_W] == '0
        && s2_fwd_diff_r[HIST_LEN_W-1:0] != '0
        && s2_fwd_diff_r[HIST_LEN_W-1:0] < s2_cfg_r.history;
    s3_duplicate_r <= !s2_back_diff_r[SHIFT_W] && history_in[back_index];
    s3_delta_zero_r <= s2_fwd_diff_r == '0;
    s3_delta_one_r <= s2_fwd_diff_r == SEQ_W'(1);
    s3_history_shift_r <= s2_fwd_diff_r[SHIFT_W] ? '0 : history_in << fwd_shift;
    s3_history_set_r <= history_in | (HISTORY_MAX'(1) << back_index);
    s3_lost_bits_r <= ~history_in & s2_fill_mask_r
        & s2_history_mask_r & ~(s2_history_mask_r >> fwd_shift);
    s3_fill_sum_r <= {1'b0, s2_read_state_r.fill} + {1'b0, s2_fwd_diff_r[HIST_LEN_W-1:0]};
    s3_latent_value_r <= s2_latent_value_r;
    s3_recover_r <= s2_recover_r;
    s3_generate_r <= s2_generate_r;
    s3_remaining_zero_r <= s2_remaining_zero_r;
    s3_test_due_r <= s2_test_due_r;
    s3_reset_due_r <= s2_reset_due_r;
    s3_remaining_next_r <= s2_remaining_next_r;
    s3_test_next_r <= s2_test_next_r;
    s3_reset_next_r <= s2_reset_next_r;
    s3_gen_next_r <= s2_gen_next_r;
    s3_cfg_rcvy_reset_r <= s2_cfg_rcvy_reset_r;
    s3_cfg_latent_reset_r <= s2_cfg_latent_reset_r;
    s3_cfg_gen_reset_r <= s2_cfg_gen_reset_r;
  end

  // Count the numbers that leave the window unseen
  assign lost_count = count_ones(s3_lost_bits_r);
  assign fill_fwd = s3_fill_sum_r > {1'b0, s3_cfg_r.history}
      ? s3_cfg_r.history : s3_fill_sum_r[HIST_LEN_W-1:0];

  // Classify a frame
  always_comb begin
    frame_off = s3_class_r.frame && !s3_recover_r && !s3_generate_r;
    frame_generate = s3_class_r.frame && s3_generate_r;
    tagless = s3_class_r.frame && s3_recover_r && !s3_op_r.has_seq;
    take_any_pass = s3_class_r.frame && s3_recover_r && s3_op_r.has_seq && s3_read_state_r.take_any;
    vector = s3_class_r.frame && s3_recover_r && s3_op_r.has_seq
        && !s3_read_state_r.take_any && s3_cfg_r.alg == ALG_VECTOR;
    match = s3_class_r.frame && s3_recover_r && s3_op_r.has_seq
        && !s3_read_state_r.take_any && s3_cfg_r.alg == ALG_MATCH;

    vector_rogue = vector && !s3_past_r && !s3_future_r;
    vector_duplicate = vector && s3_past_r && s3_duplicate_r;
    vector_back_pass = vector && s3_past_r && !s3_duplicate_r;
    vector_fwd_pass = vector && s3_future_r;
    match_duplicate = match && s3_delta_zero_r;
    match_pass = match && !s3_delta_zero_r;

    recovered = take_any_pass || vector_back_pass || vector_fwd_pass || match_pass;
    out_of_order = vector_back_pass || ((vector_fwd_pass || match_pass) && !s3_delta_one_r);
  end

  // Classify a visit and a command
  always_comb begin
    visit_recover = s3_class_r.visit && s3_recover_r;
    timeout = visit_recover && !s3_read_state_r.take_any && s3_remaining_zero_r;
    count_down = visit_recover && !s3_read_state_r.take_any && !s3_remaining_zero_r;
    test_run = visit_recover && s3_cfg_r.latent_en && s3_test_due_r;
    latent_reset = visit_recover && s3_cfg_r.latent_en && s3_reset_due_r;
    latent_step = visit_recover && s3_cfg_r.latent_en;

    rcvy_reset = timeout || s3_class_r.reset_rcvy || (s3_class_r.write_cfg && s3_cfg_rcvy_reset_r);
    latent_reload = s3_class_r.clear || (s3_class_r.write_cfg && s3_cfg_latent_reset_r);
    gen_reset = s3_class_r.reset_gen || (s3_class_r.write_cfg && s3_cfg_gen_reset_r);
  end

  // Update the stream state
  always_comb begin
    state_next = s3_read_state_r;

    if (frame_generate) begin
      state_next.gen_seq = s3_gen_next_r;
    end
    if (gen_reset) begin
      state_next.gen_seq = '0;
    end

    if (recovered) begin
      state_next.remaining = s3_cfg_r.reset_ticks;
    end
    if (take_any_pass) begin
      state_next.take_any = 1'b0;
      state_next.rec_seq  = s3_op_r.seq;
      state_next.history  = HISTORY_MAX'(1);
      state_next.fill     = FILL_W'(1);
    end
    if (vector_back_pass) begin
      state_next.history = s3_history_set_r & positions_below(s3_cfg_r.history);
    end
    if (vector_fwd_pass) begin
      state_next.history = (s3_history_shift_r | HISTORY_MAX'(1)) &
          positions_below(s3_cfg_r.history);
      state_next.rec_seq = s3_op_r.seq;
      state_next.fill = fill_fwd;
    end
    if (match_pass) begin
      state_next.rec_seq = s3_op_r.seq;
    end
    if (count_down) begin
      state_next.remaining = s3_remaining_next_r;
    end
    if (rcvy_reset) begin
      state_next.take_any  = 1'b1;
      state_next.rec_seq   = '0;
      state_next.history   = '0;
      state_next.fill      = '0;
      state_next.remaining = '0;
    end

    if (latent_step) begin
      state_next.latent_test_count = s3_test_due_r ? s3_cfg_r.latent_test_ticks : s3_test_next_r;
      state_next.latent_reset_count = s3_reset_due_r
          ? s3_cfg_r.latent_reset_ticks : s3_reset_next_r;
    end
    if (latent_reset) begin
      state_next.base_diff = s3_latent_value_r;
    end
    if (latent_reload) begin
      state_next.base_diff          = s3_class_r.clear ? '0 : s3_latent_value_r;
      state_next.latent_test_count  = s3_cfg_r.latent_test_ticks;
      state_next.latent_reset_count = s3_cfg_r.latent_reset_ticks;
    end
    if (s3_class_r.clear) begin
      state_next.latent_error = 1'b0;
    end
  end

  // Set the counter increments
  always_comb begin
    step                    = '0;
    step[CNT_PASSED]        = LOST_W'(frame_generate || recovered);
    step[CNT_DISCARDED]     = LOST_W'(vector_duplicate || match_duplicate);
    step[CNT_OUT_OF_ORDER]  = LOST_W'(out_of_order);
    step[CNT_ROGUE]         = LOST_W'(vector_rogue);
    step[CNT_LOST]          = vector_fwd_pass ? lost_count : '0;
    step[CNT_TAGLESS]       = LOST_W'(tagless);
    step[CNT_RESETS]        = LOST_W'(timeout);
    step[CNT_LATENT_RESETS] = LOST_W'(latent_reset);
  end

  // Build the answer of a frame
  always_comb begin
    answer = '0;
    if (frame_off) begin
      answer.pass   = 1'b1;
      answer.reason = RSN_OFF;
      answer.unconf = 1'b1;
    end
    if (frame_generate) begin
      answer.pass   = 1'b1;
      answer.edit   = 1'b1;
      answer.seq    = s3_read_state_r.gen_seq;
      answer.split  = s3_cfg_r.split_mask;
      answer.rtag   = s3_cfg_r.tag_mask;
      answer.reason = RSN_GENERATED;
    end
    if (recovered) begin
      answer.pass   = 1'b1;
      answer.edit   = 1'b1;
      answer.seq    = s3_op_r.seq;
      answer.split  = s3_cfg_r.split_mask;
      answer.rtag   = s3_cfg_r.tag_mask;
      answer.reason = RSN_PASSED;
    end
    if (tagless) begin
      answer.pass   = s3_cfg_r.take_no_seq;
      answer.reason = s3_cfg_r.take_no_seq ? RSN_TAGLESS_PASS : RSN_TAGLESS_DROP;
    end
    if (vector_duplicate || match_duplicate) begin
      answer.reason = RSN_DUPLICATE;
    end
    if (vector_rogue) begin
      answer.reason = RSN_ROGUE;
    end
  end

  // Stage 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_op_r            <= s3_op_r;
    s4_cfg_r           <= s3_cfg_r;
    s4_base_diff_r     <= s3_read_state_r.base_diff;
    s4_read_counters_r <= s3_read_counters_r;
    s4_state_r         <= state_next;
    s4_step_r          <= step;
    s4_clear_r         <= s3_class_r.clear;
    s4_test_run_r      <= test_run;
    s4_latent_value_r  <= s3_latent_value_r;
    s4_answer_r        <= answer;
  end

  // Add the increments to every counter
  for (genvar c = 0; c < int'(COUNTERS); c++) begin : g_counter
    assign counter_sum[c] = s4_read_counters_r[c] + CNT_W'(s4_step_r[c]);
  end

  // Stage 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_op_r          <= s4_op_r;
    s5_cfg_r         <= s4_cfg_r;
    s5_state_r       <= s4_state_r;
    s5_counters_r    <= s4_clear_r ? '0 : counter_sum;
    s5_test_run_r    <= s4_test_run_r;
    s5_latent_diff_r <= s4_base_diff_r - s4_latent_value_r;
    s5_latent_neg_r  <= s4_latent_value_r - s4_base_diff_r;
    s5_answer_r      <= s4_answer_r;
  end

  // Test the magnitude of BASE_DIFF - V, where the magnitude of -2^31 is 2^31
  assign latent_magnitude = s5_latent_diff_r[CNT_W-1] ? s5_latent_neg_r : s5_latent_diff_r;
  assign latent_fail = s5_valid_r && s5_test_run_r && latent_magnitude > s5_cfg_r.latent_diff;

  // Stage 6, outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid  <= 1'b0;
      o_answer <= '0;
    end else begin
      o_valid              <= s5_valid_r;
      o_answer             <= s5_answer_r;
      o_answer.unconf      <= s5_valid_r && s5_answer_r.unconf;
      o_answer.latent_fail <= latent_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    o_op                 <= s5_op_r;
    o_cfg                <= s5_cfg_r;
    o_state              <= s5_state_r;
    o_state.latent_error <= s5_state_r.latent_error || latent_fail;
    o_counters           <= s5_counters_r;
  end

`ifndef SYNTHESIS
  // A result leaves exactly DATAPATH_LAG cycles after its operation
  a_valid_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##DATAPATH_LAG o_valid);

  a_idle_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##DATAPATH_LAG !o_valid);

  a_op_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##DATAPATH_LAG o_op == $past(
      i_op, DATAPATH_LAG
  ));

  // A dropped frame leaves as it came
  a_drop_no_edit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_answer.pass |-> !o_answer.edit && o_answer.seq == '0
      && o_answer.split == '0 && o_answer.rtag == '0);

  // Only frames of a stream in off mode are unconfigured
  a_unconf_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_answer.unconf |-> o_valid && o_op.kind == OPK_FRAME
      && o_cfg.mode != MODE_GENERATE && o_cfg.mode != MODE_RECOVER);

  // An unconfigured frame changes nothing
  a_unconf_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_answer.unconf |-> o_state == $past(
      i_state, DATAPATH_LAG
  ) && o_counters == $past(
      i_counters, DATAPATH_LAG
  ));

  // Only a visit of a recovering stream tests for latent errors
  a_latent_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_answer.latent_fail |-> o_valid && o_op.kind == OPK_VISIT
      && o_cfg.mode == MODE_RECOVER && o_cfg.latent_en && o_state.latent_error);

  // Commands and visits answer nothing else
  a_no_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_op.kind != OPK_FRAME |-> !o_answer.pass && !o_answer.edit
      && !o_answer.unconf && o_answer.reason == RSN_OFF);

  // Only a write-configuration command changes the configuration
  a_cfg_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !(o_op.kind == OPK_CMD && o_op.cmd == CMD_WRITE_CFG)
      |-> o_cfg == $past(
      i_cfg, DATAPATH_LAG
  ));

  // A read command writes back what it read, which is also its answer
  a_read_no_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_op.kind == OPK_CMD && o_op.cmd == CMD_READ
      |-> o_state == $past(
      i_state, DATAPATH_LAG
  ) && o_counters == $past(
      i_counters, DATAPATH_LAG
  ));

  // A passed frame of a recovering stream carries its own number
  a_pass_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_answer.reason == RSN_PASSED |-> o_answer.pass && o_answer.edit
      && o_answer.seq == o_op.seq);

  // A passed frame leaves no vector history bit at or above H
  a_history_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_answer.reason == RSN_PASSED && o_cfg.alg == ALG_VECTOR
      |-> (o_state.history >> o_cfg.history) == '0);
`endif

endmodule
