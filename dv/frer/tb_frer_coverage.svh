// FRER functional coverage

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

  localparam int unsigned WRAP_GENERATE = 0;
  localparam int unsigned WRAP_VECTOR_AHEAD = 1;
  localparam int unsigned WRAP_VECTOR_BEHIND = 2;
  localparam int unsigned WRAP_MATCH = 3;

  localparam int unsigned EDGE_INSIDE = 0;
  localparam int unsigned EDGE_AHEAD_LAST = 1;
  localparam int unsigned EDGE_AHEAD_OUT = 2;
  localparam int unsigned EDGE_BEHIND_LAST = 3;
  localparam int unsigned EDGE_BEHIND_OUT = 4;

  localparam int unsigned TIMER_TAKE_ANY = 0;
  localparam int unsigned TIMER_COUNTDOWN = 1;
  localparam int unsigned TIMER_EXPIRED = 2;

  localparam int unsigned LATENT_PASSED = 0;
  localparam int unsigned LATENT_FAILED = 1;
  localparam int unsigned LATENT_RESET = 2;

  localparam int unsigned TRAFFIC_IDLE = 0;
  localparam int unsigned TRAFFIC_OTHER = 1;
  localparam int unsigned TRAFFIC_SAME = 2;

  localparam int unsigned REFUSE_BUSY = 0;
  localparam int unsigned REFUSE_OPCODE = 1;
  localparam int unsigned REFUSE_RANGE_CMD = 2;
  localparam int unsigned REFUSE_RANGE_TICK = 3;
  localparam int unsigned REFUSE_STRB = 4;
  localparam int unsigned REFUSE_ADDR_READ = 5;
  localparam int unsigned REFUSE_ADDR_WRITE = 6;

  // Answer of every frame by the stream's mode and algorithm
  covergroup cg_frer_answer with function sample (int unsigned mode, int unsigned alg,
                                                  int unsigned reason);
    cp_mode: coverpoint mode {
      bins off = {MODE_OFF};
      bins generate_mode = {MODE_GENERATE};
      bins recover = {MODE_RECOVER};
    }
    cp_alg: coverpoint alg {
      bins vector = {ALG_VECTOR};
      bins match = {ALG_MATCH};
    }
    cp_reason: coverpoint reason {
      bins off = {RSN_OFF};
      bins generated = {RSN_GENERATED};
      bins passed = {RSN_PASSED};
      bins tagless_pass = {RSN_TAGLESS_PASS};
      bins duplicate = {RSN_DUPLICATE};
      bins rogue = {RSN_ROGUE};
      bins tagless_drop = {RSN_TAGLESS_DROP};
    }
    x_mode_alg_reason: cross cp_mode, cp_alg, cp_reason;
  endgroup

  // Vector recovery decisions by history length and place in the window
  covergroup cg_frer_history with function sample (int unsigned history, int unsigned edge_place,
                                                   int unsigned reason);
    cp_history: coverpoint history {
      bins two = {2};
      bins three_to_31 = {[3 : 31]};
      bins thirty_two = {32};
    }
    cp_edge: coverpoint edge_place {
      bins middle = {EDGE_INSIDE};
      bins ahead_last = {EDGE_AHEAD_LAST};
      bins ahead_out = {EDGE_AHEAD_OUT};
      bins behind_last = {EDGE_BEHIND_LAST};
      bins behind_out = {EDGE_BEHIND_OUT};
    }
    cp_reason: coverpoint reason {
      bins passed = {RSN_PASSED};
      bins duplicate = {RSN_DUPLICATE};
      bins rogue = {RSN_ROGUE};
    }
    x_history_edge: cross cp_history, cp_edge;
    x_history_reason: cross cp_history, cp_reason;
  endgroup

  // Sequence numbers across the wrap from 65,535 to 0
  covergroup cg_frer_wrap with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins generate_wrap = {WRAP_GENERATE};
      bins vector_ahead = {WRAP_VECTOR_AHEAD};
      bins vector_behind = {WRAP_VECTOR_BEHIND};
      bins match_ahead = {WRAP_MATCH};
    }
  endgroup

  // Recovery timeout step of every visit of a recover stream
  covergroup cg_frer_timeout with function sample (int unsigned step, int unsigned alg);
    cp_step: coverpoint step {
      bins take_any = {TIMER_TAKE_ANY};
      bins countdown = {TIMER_COUNTDOWN};
      bins expired = {TIMER_EXPIRED};
    }
    cp_alg: coverpoint alg {
      bins vector = {ALG_VECTOR};
      bins match = {ALG_MATCH};
    }
    x_step_alg: cross cp_step, cp_alg;
  endgroup

  // Latent error test and reset of every visit
  covergroup cg_frer_latent with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins test_passed = {LATENT_PASSED};
      bins test_failed = {LATENT_FAILED};
      bins reset = {LATENT_RESET};
    }
  endgroup

  // Every command by the frames in flight when it takes effect
  covergroup cg_frer_command with function sample (int unsigned op, int unsigned traffic);
    cp_op: coverpoint op {
      bins write_cfg = {CMD_WRITE_CFG};
      bins reset_gen = {CMD_RESET_GEN};
      bins reset_rcvy = {CMD_RESET_RCVY};
      bins clear_cnt = {CMD_CLEAR_CNT};
      bins read = {CMD_READ};
    }
    cp_traffic: coverpoint traffic {
      bins idle = {TRAFFIC_IDLE};
      bins other_stream = {TRAFFIC_OTHER};
      bins same_stream = {TRAFFIC_SAME};
    }
    x_op_traffic: cross cp_op, cp_traffic;
  endgroup

  // Every refusal code, read back from APB_ERR
  covergroup cg_frer_refusal with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins busy = {REFUSE_BUSY};
      bins opcode = {REFUSE_OPCODE};
      bins range_cmd = {REFUSE_RANGE_CMD};
      bins range_tick = {REFUSE_RANGE_TICK};
      bins strb = {REFUSE_STRB};
      bins addr_read = {REFUSE_ADDR_READ};
      bins addr_write = {REFUSE_ADDR_WRITE};
    }
  endgroup

  cg_frer_answer  cov_answer = new();
  cg_frer_history cov_history = new();
  cg_frer_wrap    cov_wrap = new();
  cg_frer_timeout cov_timeout = new();
  cg_frer_latent  cov_latent = new();
  cg_frer_command cov_command = new();
  cg_frer_refusal cov_refusal = new();

  // Sample a frame the model has just decided, once its answer matched the port's
  function automatic void cover_frame(frer_cfg_t cfg, frer_state_t prior, bit has_seq,
                                      logic [15:0] seq, frer_answer_t answer);
    int delta;
    int h;
    int unsigned place;
    cov_answer.sample(cfg.mode, cfg.alg, answer.reason);

    // Take a generated 65,535, which wraps to 0
    if (cfg.mode == MODE_GENERATE && prior.gen_seq == 16'hffff) cov_wrap.sample(WRAP_GENERATE);
    if (cfg.mode != MODE_RECOVER || !has_seq || prior.take_any) return;
    delta = int'($signed(SEQ_W'(seq - prior.rec_seq)));

    // Take a match decision across the wrap
    if (cfg.alg == ALG_MATCH) begin
      if (delta > 0 && seq < prior.rec_seq) cov_wrap.sample(WRAP_MATCH);
      return;
    end

    // Place a vector decision against the wrap and the window's edges
    h = int'(cfg.history);
    if (delta > 0 && delta < h && seq < prior.rec_seq) cov_wrap.sample(WRAP_VECTOR_AHEAD);
    if (delta <= 0 && delta > -h && seq > prior.rec_seq) cov_wrap.sample(WRAP_VECTOR_BEHIND);
    place = EDGE_INSIDE;
    if (delta == h - 1) place = EDGE_AHEAD_LAST;
    else if (delta == h) place = EDGE_AHEAD_OUT;
    else if (delta == -(h - 1)) place = EDGE_BEHIND_LAST;
    else if (delta == -h) place = EDGE_BEHIND_OUT;
    cov_history.sample(cfg.history, place, answer.reason);
  endfunction

  // Sample one sweep visit from the stream's model before and after it
  function automatic void cover_visit(frer_cfg_t cfg, frer_state_t prior,
                                      frer_counters_t counts_prior, frer_counters_t counts_next,
                                      bit failed);
    if (cfg.mode != MODE_RECOVER) return;
    if (prior.take_any) cov_timeout.sample(TIMER_TAKE_ANY, cfg.alg);
    else if (prior.remaining == '0) cov_timeout.sample(TIMER_EXPIRED, cfg.alg);
    else cov_timeout.sample(TIMER_COUNTDOWN, cfg.alg);
    if (!cfg.latent_en) return;
    if (prior.latent_test_count <= TICKS_W'(1))
      cov_latent.sample(failed ? LATENT_FAILED : LATENT_PASSED);
    if (counts_next[CNT_LATENT_RESETS] != counts_prior[CNT_LATENT_RESETS])
      cov_latent.sample(LATENT_RESET);
  endfunction

  // Sample a command at its effect by the frames accepted and not yet answered
  function automatic void cover_command(frer_cmd_e op, int unsigned handle);
    int unsigned traffic;
    traffic = TRAFFIC_IDLE;
    for (int p = 0; p < PORTS; p++) begin
      for (int i = 0; i < outstanding[p].size(); i++) begin
        if (outstanding[p][i].stream == handle) traffic = TRAFFIC_SAME;
        else if (traffic == TRAFFIC_IDLE) traffic = TRAFFIC_OTHER;
      end
    end
    cov_command.sample(op, traffic);
  endfunction

  // Sample a refusal whose code APB_ERR gave as expected
  function automatic void cover_refusal(bit write, logic [11:0] addr, frer_apb_err_e code);
    case (code)
      FERR_BUSY: cov_refusal.sample(REFUSE_BUSY);
      FERR_OPCODE: cov_refusal.sample(REFUSE_OPCODE);
      FERR_RANGE: cov_refusal.sample(addr == FA_CMD ? REFUSE_RANGE_CMD : REFUSE_RANGE_TICK);
      FERR_STRB: cov_refusal.sample(REFUSE_STRB);
      FERR_ADDR: cov_refusal.sample(write ? REFUSE_ADDR_WRITE : REFUSE_ADDR_READ);
      default: ;
    endcase
  endfunction
