// FRER reference model

// The model computes in 32-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package sag_frer_ref_pkg;
  import sag_frer_pkg::*;

  // Egress mask of the existing ports
  function automatic logic [7:0] ref_port_mask(int unsigned ports);
    logic [7:0] mask;
    mask = '0;
    for (int unsigned p = 0; p < FRER_PORTS_MAX; p++) if (p < ports) mask[p] = 1'b1;
    return mask;
  endfunction

  // Clear reserved bits and mask bits at and above ports
  function automatic frer_cfg_t ref_cfg_mask(frer_cfg_t cfg, int unsigned ports);
    frer_cfg_t masked;
    masked = cfg;
    masked.reserved_05 = '0;
    masked.reserved_09 = '0;
    masked.reserved_0a = '0;
    masked.reserved_0b = '0;
    masked.split_mask = cfg.split_mask & ref_port_mask(ports);
    masked.tag_mask = cfg.tag_mask & ref_port_mask(ports);
    return masked;
  endfunction

  // Range check of a write-configuration command
  function automatic bit ref_cfg_legal(frer_cfg_t cfg, int unsigned ports);
    if (cfg.mode == MODE_RESERVED) return 0;
    if (cfg.mode != MODE_RECOVER) return 1;
    if (cfg.history < HIST_LEN_W'(HISTORY_MIN) || cfg.history > HIST_LEN_W'(HISTORY_MAX)) return 0;
    if (cfg.paths < PATHS_W'(2) || int'(cfg.paths) > int'(ports)) return 0;
    if (cfg.reset_ticks == '0) return 0;
    if (cfg.latent_en && (cfg.latent_test_ticks == '0 || cfg.latent_reset_ticks == '0)) return 0;
    return 1;
  endfunction

  // SequenceRecoveryReset
  function automatic void ref_recovery_reset(inout frer_state_t state);
    state.take_any = 1'b1;
    state.rec_seq = '0;
    state.history = '0;
    state.fill = '0;
    state.remaining = '0;
  endfunction

  // State written by the initialisation walk
  function automatic frer_state_t ref_state_init();
    frer_state_t state;
    state = '0;
    ref_recovery_reset(state);
    return state;
  endfunction

  // Latent difference V of the stream
  function automatic logic [CNT_W-1:0] ref_latent_value(frer_cfg_t cfg, frer_counters_t counters);
    logic [CNT_W-1:0] factor;
    factor = CNT_W'(cfg.paths) - 1;
    return factor * counters[CNT_PASSED] - counters[CNT_DISCARDED];
  endfunction

  // LatentErrorReset, optionally reloading both countdowns
  function automatic void ref_latent_reset(frer_cfg_t cfg, frer_counters_t counters, bit reload,
                                           inout frer_state_t state);
    state.base_diff = ref_latent_value(cfg, counters);
    if (reload) begin
      state.latent_test_count  = cfg.latent_test_ticks;
      state.latent_reset_count = cfg.latent_reset_ticks;
    end
  endfunction

  // Latent error test, 1 when it fails
  function automatic bit ref_latent_test(frer_cfg_t cfg, frer_state_t state,
                                         frer_counters_t counters);
    logic [CNT_W-1:0] diff;
    logic [CNT_W-1:0] inverse;
    logic [  CNT_W:0] magnitude;
    diff = state.base_diff - ref_latent_value(cfg, counters);
    inverse = ~diff;
    if (diff[CNT_W-1]) magnitude = {1'b0, inverse} + 1'b1;
    else magnitude = {1'b0, diff};
    return magnitude > {1'b0, cfg.latent_diff};
  endfunction

  // Answer of a frame that passes with the stream's masks
  function automatic frer_answer_t ref_pass_answer(frer_cfg_t cfg, logic [SEQ_W-1:0] seq,
                                                   frer_reason_e reason);
    frer_answer_t answer;
    answer = '0;
    answer.pass = 1'b1;
    answer.edit = 1'b1;
    answer.seq = seq;
    answer.split = cfg.split_mask;
    answer.rtag = cfg.tag_mask;
    answer.reason = reason;
    return answer;
  endfunction

  // Drop answer
  function automatic frer_answer_t ref_drop_answer(frer_reason_e reason);
    frer_answer_t answer;
    answer = '0;
    answer.reason = reason;
    return answer;
  endfunction

  // Count a passed frame and restart the recovery timeout
  function automatic void ref_count_pass(frer_cfg_t cfg, inout frer_state_t state,
                                         inout frer_counters_t counters);
    counters[CNT_PASSED] += 1;
    state.remaining = cfg.reset_ticks;
  endfunction

  // Vector recovery with TakeAny clear
  function automatic frer_answer_t ref_vector(frer_cfg_t cfg, logic [SEQ_W-1:0] seq,
                                              inout frer_state_t state,
                                              inout frer_counters_t counters);
    int h;
    int delta;
    int lost;
    logic [HISTORY_MAX-1:0] window;
    h = int'(cfg.history);
    delta = int'($signed(SEQ_W'(seq - state.rec_seq)));
    window = '0;
    for (int n = 0; n < HISTORY_MAX; n++) if (n < h) window[n] = 1'b1;

    // Outside the window
    if (delta >= h || delta <= -h) begin
      counters[CNT_ROGUE] += 1;
      return ref_drop_answer(RSN_ROGUE);
    end

    // At or behind the newest number
    if (delta <= 0) begin
      if (state.history[-delta]) begin
        counters[CNT_DISCARDED] += 1;
        return ref_drop_answer(RSN_DUPLICATE);
      end
      state.history[-delta] = 1'b1;
      ref_count_pass(cfg, state, counters);
      counters[CNT_OUT_OF_ORDER] += 1;
      return ref_pass_answer(cfg, seq, RSN_PASSED);
    end

    // Ahead, count the positions that leave the window unseen
    lost = 0;
    for (int n = h - delta; n < h; n++) if (!state.history[n] && n < int'(state.fill)) lost++;
    state.history = (state.history << delta) & window;
    state.history[0] = 1'b1;
    state.rec_seq = seq;
    if (int'(state.fill) + delta < h) state.fill = FILL_W'(int'(state.fill) + delta);
    else state.fill = FILL_W'(h);
    ref_count_pass(cfg, state, counters);
    if (delta != 1) counters[CNT_OUT_OF_ORDER] += 1;
    counters[CNT_LOST] += CNT_W'(lost);
    return ref_pass_answer(cfg, seq, RSN_PASSED);
  endfunction

  // Match recovery with TakeAny clear
  function automatic frer_answer_t ref_match(frer_cfg_t cfg, logic [SEQ_W-1:0] seq,
                                             inout frer_state_t state,
                                             inout frer_counters_t counters);
    logic [SEQ_W-1:0] delta;
    delta = seq - state.rec_seq;
    if (delta == '0) begin
      counters[CNT_DISCARDED] += 1;
      return ref_drop_answer(RSN_DUPLICATE);
    end
    state.rec_seq = seq;
    ref_count_pass(cfg, state, counters);
    if (delta != SEQ_W'(1)) counters[CNT_OUT_OF_ORDER] += 1;
    return ref_pass_answer(cfg, seq, RSN_PASSED);
  endfunction

  // One frame request
  function automatic frer_answer_t ref_frame(frer_op_t op, frer_cfg_t cfg, inout frer_state_t state,
                                             inout frer_counters_t counters);
    frer_answer_t answer;
    case (cfg.mode)
      MODE_GENERATE: begin
        answer = ref_pass_answer(cfg, state.gen_seq, RSN_GENERATED);
        state.gen_seq += 1;
        counters[CNT_PASSED] += 1;
        return answer;
      end
      MODE_RECOVER: begin
        if (!op.has_seq) begin
          counters[CNT_TAGLESS] += 1;
          if (!cfg.take_no_seq) return ref_drop_answer(RSN_TAGLESS_DROP);
          answer = '0;
          answer.pass = 1'b1;
          answer.reason = RSN_TAGLESS_PASS;
          return answer;
        end
        if (state.take_any) begin
          state.take_any = 1'b0;
          state.rec_seq = op.seq;
          state.history = HISTORY_MAX'(1);
          state.fill = FILL_W'(1);
          ref_count_pass(cfg, state, counters);
          return ref_pass_answer(cfg, op.seq, RSN_PASSED);
        end
        if (cfg.alg == ALG_MATCH) return ref_match(cfg, op.seq, state, counters);
        return ref_vector(cfg, op.seq, state, counters);
      end
      default: begin
        // A reserved mode is never stored, and is handled as off
        answer = '0;
        answer.pass = 1'b1;
        answer.reason = RSN_OFF;
        answer.unconf = 1'b1;
        return answer;
      end
    endcase
  endfunction

  // Write-configuration command
  function automatic void ref_write_cfg(frer_cfg_t cmd_cfg, int unsigned ports,
                                        inout frer_cfg_t cfg, inout frer_state_t state,
                                        inout frer_counters_t counters);
    frer_cfg_t old_cfg;
    frer_cfg_t new_cfg;
    bit new_recover;
    bit old_recover;
    bit new_latent;
    bit old_latent;
    old_cfg = cfg;
    new_cfg = ref_cfg_mask(cmd_cfg, ports);
    new_recover = new_cfg.mode == MODE_RECOVER;
    old_recover = old_cfg.mode == MODE_RECOVER;
    new_latent = new_recover && new_cfg.latent_en;
    old_latent = old_recover && old_cfg.latent_en;

    // Restart recovery, only into recover mode
    if (new_recover && (!old_recover || new_cfg.alg != old_cfg.alg
                        || new_cfg.history != old_cfg.history))
      ref_recovery_reset(state);

    // Restart latent detection, only with it enabled in recover mode
    if (new_latent && (!old_latent || new_cfg.paths != old_cfg.paths
                       || new_cfg.latent_test_ticks != old_cfg.latent_test_ticks
                       || new_cfg.latent_reset_ticks != old_cfg.latent_reset_ticks))
      ref_latent_reset(new_cfg, counters, 1'b1, state);

    // Restart generation
    if (new_cfg.mode == MODE_GENERATE && old_cfg.mode != MODE_GENERATE) state.gen_seq = '0;

    cfg = new_cfg;
  endfunction

  // One command
  function automatic void ref_command(frer_cmd_e cmd, frer_cfg_t cmd_cfg, int unsigned ports,
                                      inout frer_cfg_t cfg, inout frer_state_t state,
                                      inout frer_counters_t counters);
    case (cmd)
      CMD_WRITE_CFG: ref_write_cfg(cmd_cfg, ports, cfg, state, counters);
      CMD_RESET_GEN: state.gen_seq = '0;
      CMD_RESET_RCVY: ref_recovery_reset(state);
      CMD_CLEAR_CNT: begin
        counters = '0;
        state.latent_error = 1'b0;
        ref_latent_reset(cfg, counters, 1'b1, state);
      end
      default: ;
    endcase
  endfunction

  // State as a read command shows it, with history bits at and above HISTORY as zero and FILL
  // at most HISTORY in every mode, because off and generate mode keep the recovery state but not
  // its window
  function automatic frer_state_t ref_state_view(frer_cfg_t cfg, frer_state_t state);
    frer_state_t view;
    view = state;
    for (int n = 0; n < HISTORY_MAX; n++) if (n >= int'(cfg.history)) view.history[n] = 1'b0;
    if (view.fill > cfg.history) view.fill = cfg.history;
    return view;
  endfunction

  // One sweep visit, 1 when the latent error test fails
  function automatic bit ref_visit(frer_cfg_t cfg, inout frer_state_t state,
                                   inout frer_counters_t counters);
    bit failed;
    failed = 0;
    if (cfg.mode != MODE_RECOVER) return 0;

    // Recovery timeout
    if (!state.take_any) begin
      if (state.remaining == '0) begin
        ref_recovery_reset(state);
        counters[CNT_RESETS] += 1;
      end else begin
        state.remaining -= 1;
      end
    end
    if (!cfg.latent_en) return 0;

    // Latent error test
    if (state.latent_test_count <= TICKS_W'(1)) begin
      failed = ref_latent_test(cfg, state, counters);
      if (failed) state.latent_error = 1'b1;
      state.latent_test_count = cfg.latent_test_ticks;
    end else begin
      state.latent_test_count -= 1;
    end

    // Latent error reset
    if (state.latent_reset_count <= TICKS_W'(1)) begin
      ref_latent_reset(cfg, counters, 1'b0, state);
      counters[CNT_LATENT_RESETS] += 1;
      state.latent_reset_count = cfg.latent_reset_ticks;
    end else begin
      state.latent_reset_count -= 1;
    end
    return failed;
  endfunction

  // Apply one operation to one stream and return its answer
  function automatic frer_answer_t ref_apply(
      input frer_op_t op, input frer_cfg_t cmd_cfg, input int unsigned ports, inout frer_cfg_t cfg,
      inout frer_state_t state, inout frer_counters_t counters);
    frer_answer_t answer;
    answer = '0;
    case (op.kind)
      OPK_FRAME: answer = ref_frame(op, cfg, state, counters);
      OPK_CMD:   ref_command(op.cmd, cmd_cfg, ports, cfg, state, counters);
      OPK_VISIT: answer.latent_fail = ref_visit(cfg, state, counters);
      default:   ;
    endcase
    return answer;
  endfunction

endpackage
