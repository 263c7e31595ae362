// FRER recovery datapath testbench

module tb_frer_recover;
  import sag_frer_pkg::*;
  import sag_frer_ref_pkg::*;

  localparam int unsigned CLOCK_PERIOD = 1876;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int unsigned STREAMS = FRER_STREAMS_MAX;
  localparam int unsigned WIDE_PORTS = FRER_PORTS_MAX;
  localparam int unsigned NARROW_PORTS = 2;

  // Keep operations on one handle as far apart as the arbiter does
  localparam int unsigned HANDLE_GAP = OP_ANSWER_LAG;
  localparam int unsigned PROGRESS_STEP = 2000;
  localparam int unsigned NOISE_W = 256;

  typedef enum int {
    T_RANDOM,
    T_VECTOR,
    T_MATCH,
    T_GENERATE,
    T_TIMEOUT,
    T_LATENT,
    T_COMMANDS,
    T_TAGLESS
  } test_e;

  // Operation choices
  typedef enum int {
    PICK_FRAME,
    PICK_WRITE,
    PICK_RESET_GEN,
    PICK_RESET_RCVY,
    PICK_CLEAR,
    PICK_READ,
    PICK_VISIT
  } pick_e;

  // Spacing between presented operations
  typedef enum int {
    SPACE_BACK_TO_BACK,
    SPACE_ALTERNATE,
    SPACE_SHORT,
    SPACE_SPARSE
  } spacing_e;

  // Extreme values placed into a stream between operations
  typedef enum int {
    POKE_COUNTERS,
    POKE_WINDOW,
    POKE_GEN_SEQ,
    POKE_REMAINING,
    POKE_COUNTDOWNS,
    POKE_BASE_DIFF,
    POKE_BOUNDARY,
    POKE_TAKE_ANY
  } poke_e;

  // One operation in the datapath
  typedef struct {
    longint unsigned due;
    int              handle;
    frer_op_t        op;
    frer_cfg_t       cmd_cfg;
    frer_cfg_t       cfg;
    frer_state_t     state;
    frer_counters_t  counters;
    frer_cfg_t       exp_cfg;
    frer_state_t     exp_state;
    frer_counters_t  exp_counters;
    frer_answer_t    exp_answer;
  } flight_t;

  logic           clk;
  logic           rst_n;

  // Inputs shared by both instances
  logic           in_valid;
  frer_op_t       in_op;
  frer_cfg_t      in_cmd_cfg;
  frer_cfg_t      in_cfg;
  frer_state_t    in_state;
  frer_counters_t in_counters;
  bit             narrow;
  logic           wide_in_valid;
  logic           narrow_in_valid;

  // Outputs at PORTS 8
  logic           wide_valid;
  frer_op_t       wide_op;
  frer_cfg_t      wide_cfg;
  frer_state_t    wide_state;
  frer_counters_t wide_counters;
  frer_answer_t   wide_answer;

  // Outputs at PORTS 2
  logic           narrow_valid;
  frer_op_t       narrow_op;
  frer_cfg_t      narrow_cfg;
  frer_state_t    narrow_state;
  frer_counters_t narrow_counters;
  frer_answer_t   narrow_answer;

  // Outputs of the instance under test
  logic           seen_valid;
  frer_op_t       seen_op;
  frer_cfg_t      seen_cfg;
  frer_state_t    seen_state;
  frer_counters_t seen_counters;
  frer_answer_t   seen_answer;

  // Drive both instances with the same data and give valid to the one under test only. This
  // keeps an illegal PORTS 8 configuration away from the PORTS 2 instance's checks.
  assign wide_in_valid   = in_valid && !narrow;
  assign narrow_in_valid = in_valid && narrow;

  sag_frer_recover #(
      .PORTS(WIDE_PORTS)
  ) u_wide (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (wide_in_valid),
      .i_op           (in_op),
      .i_cmd_cfg      (in_cmd_cfg),
      .i_cfg          (in_cfg),
      .i_state        (in_state),
      .i_counters     (in_counters),
      .o_valid        (wide_valid),
      .o_op           (wide_op),
      .o_cfg          (wide_cfg),
      .o_state        (wide_state),
      .o_counters     (wide_counters),
      .o_answer       (wide_answer)
  );

  sag_frer_recover #(
      .PORTS(NARROW_PORTS)
  ) u_narrow (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (narrow_in_valid),
      .i_op           (in_op),
      .i_cmd_cfg      (in_cmd_cfg),
      .i_cfg          (in_cfg),
      .i_state        (in_state),
      .i_counters     (in_counters),
      .o_valid        (narrow_valid),
      .o_op           (narrow_op),
      .o_cfg          (narrow_cfg),
      .o_state        (narrow_state),
      .o_counters     (narrow_counters),
      .o_answer       (narrow_answer)
  );

  assign seen_valid = narrow ? narrow_valid : wide_valid;
  assign seen_op = narrow ? narrow_op : wide_op;
  assign seen_cfg = narrow ? narrow_cfg : wide_cfg;
  assign seen_state = narrow ? narrow_state : wide_state;
  assign seen_counters = narrow ? narrow_counters : wide_counters;
  assign seen_answer = narrow ? narrow_answer : wide_answer;

  initial clk = 1'b0;
  always #(CLOCK_PERIOD / 2) clk = !clk;

  // Streams, standing in for the three RAMs
  frer_cfg_t       store_cfg     [STREAMS];
  frer_state_t     store_state   [STREAMS];
  frer_counters_t  store_counters[STREAMS];
  bit              in_flight     [STREAMS];
  longint unsigned next_free     [STREAMS];
  bit              needs_setup   [STREAMS];
  int              pool          [      $];
  flight_t         flight        [      $];

  // Track the run and its statistics
  test_e           test;
  string           test_name;
  int unsigned     ports;
  longint unsigned cycle;
  bit              checking;
  int unsigned     n_ops;
  int unsigned     n_frames;
  int unsigned     n_commands;
  int unsigned     n_visits;
  int unsigned     n_pokes;
  int unsigned     n_checked;
  int unsigned     n_resets;
  int unsigned     n_lost;
  int unsigned     hits          [string];

  // Report a mismatch and stop
  task automatic fail_now(input string msg);
    $display("tb_frer_recover: cycle %0d: %s", cycle, msg);
    $display("RESULT FAIL %s", test_name);
    $finish;
  endtask

  // Count a scenario
  function automatic void note(input string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // Draw random bits
  function automatic logic [NOISE_W-1:0] noise();
    logic [NOISE_W-1:0] value;
    for (int w = 0; w < NOISE_W / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  // Mask the history window
  function automatic logic [HISTORY_MAX-1:0] window_of(input int length);
    logic [HISTORY_MAX-1:0] window;
    window = '0;
    for (int n = 0; n < HISTORY_MAX; n++) if (n < length) window[n] = 1'b1;
    return window;
  endfunction

  // Use the longest history where the field is unchecked
  function automatic int history_of(input frer_cfg_t cfg);
    if (cfg.history >= HIST_LEN_W'(HISTORY_MIN) && cfg.history <= HIST_LEN_W'(HISTORY_MAX))
      return int'(cfg.history);
    return HISTORY_MAX;
  endfunction

  // Draw extreme values
  function automatic logic [31:0] edge_word();
    case ($urandom % 9)
      0: return 32'hFFFF_FFFF;
      1: return 32'hFFFF_FFFE;
      2: return 32'h7FFF_FFFF;
      3: return 32'h8000_0000;
      4: return 32'h8000_0001;
      5: return 32'hFFFF_FFF0 + 32'($urandom % 16);
      6: return 32'($urandom % 4);
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [TICKS_W-1:0] edge_ticks();
    case ($urandom % 8)
      0: return '0;
      1: return TICKS_W'(1);
      2: return TICKS_W'(2);
      3: return '1;
      4: return TICKS_W'(16'hFFFE);
      5: return TICKS_W'($urandom_range(8, 3));
      default: return TICKS_W'($urandom);
    endcase
  endfunction

  // Draw legal fields
  function automatic logic [HIST_LEN_W-1:0] pick_history();
    int roll;
    roll = $urandom % 20;
    if (roll < 5) return HIST_LEN_W'(HISTORY_MIN);
    if (roll < 10) return HIST_LEN_W'(HISTORY_MAX);
    if (roll < 12) return HIST_LEN_W'(HISTORY_MIN + 1);
    if (roll < 14) return HIST_LEN_W'(HISTORY_MAX - 1);
    return HIST_LEN_W'($urandom_range(HISTORY_MAX, HISTORY_MIN));
  endfunction

  function automatic logic [PATHS_W-1:0] pick_paths();
    int roll;
    roll = $urandom % 10;
    if (roll < 3) return PATHS_W'(2);
    if (roll < 6) return PATHS_W'(ports);
    return PATHS_W'($urandom_range(ports, 2));
  endfunction

  function automatic logic [TICKS_W-1:0] pick_reset_ticks();
    int roll;
    roll = $urandom % 20;
    if (test == T_TIMEOUT) begin
      if (roll < 6) return TICKS_W'(1);
      if (roll < 10) return TICKS_W'(2);
      if (roll < 17) return TICKS_W'($urandom_range(6, 3));
      if (roll < 18) return '1;
      return TICKS_W'($urandom_range(65_535, 1));
    end
    if (roll < 2) return TICKS_W'(1);
    if (roll < 4) return TICKS_W'(2);
    if (roll < 12) return TICKS_W'($urandom_range(40, 3));
    if (roll < 14) return '1;
    return TICKS_W'($urandom_range(65_535, 1));
  endfunction

  function automatic logic [TICKS_W-1:0] pick_latent_ticks();
    int roll;
    roll = $urandom % 20;
    if (roll < 5) return TICKS_W'(1);
    if (roll < 8) return TICKS_W'(2);
    if (roll < 10) return TICKS_W'(3);
    if (roll < 16) return TICKS_W'($urandom_range(10, 4));
    if (roll < 17) return '1;
    return TICKS_W'($urandom_range(65_535, 1));
  endfunction

  function automatic logic [31:0] pick_latent_diff();
    case ($urandom % 10)
      0, 1: return 32'h0;
      2: return 32'hFFFF_FFFF;
      3: return 32'h7FFF_FFFF;
      4: return 32'h8000_0000;
      5, 6, 7: return 32'($urandom_range(20, 1));
      default: return $urandom;
    endcase
  endfunction

  // Draw a legal configuration. The fields that the range check skips are left random outside
  // recover mode, because the registers store them as written.
  function automatic frer_cfg_t random_cfg(input frer_mode_e mode, input frer_alg_e alg,
                                           input bit latent);
    frer_cfg_t               cfg;
    logic      [NOISE_W-1:0] bits;
    bits = noise();
    cfg = bits[$bits(frer_cfg_t)-1:0];
    cfg.mode = mode;
    cfg.alg = alg;
    cfg.latent_en = latent;
    if (mode == MODE_RECOVER || ($urandom % 3) != 0) begin
      cfg.history = pick_history();
      cfg.paths = pick_paths();
      cfg.reset_ticks = pick_reset_ticks();
      if (latent || ($urandom % 2) == 0) begin
        cfg.latent_test_ticks  = pick_latent_ticks();
        cfg.latent_reset_ticks = pick_latent_ticks();
      end
    end
    if (($urandom % 4) != 0) cfg.latent_diff = pick_latent_diff();
    case ($urandom % 8)
      0: cfg.split_mask = '0;
      1: cfg.split_mask = '1;
      default: ;
    endcase
    if (($urandom % 8) == 0) cfg.tag_mask = '1;
    return ref_cfg_mask(cfg, ports);
  endfunction

  // Draw a configuration for the test
  function automatic frer_cfg_t test_cfg();
    int        roll;
    frer_alg_e alg;
    bit        latent;
    roll = $urandom % 100;
    alg = frer_alg_e'($urandom % 2);
    latent = 1'($urandom % 2);
    case (test)
      T_VECTOR: begin
        if (roll < 3) return random_cfg(MODE_OFF, alg, latent);
        return random_cfg(MODE_RECOVER, ALG_VECTOR, latent);
      end
      T_MATCH: begin
        if (roll < 10) return random_cfg(MODE_RECOVER, ALG_VECTOR, latent);
        return random_cfg(MODE_RECOVER, ALG_MATCH, latent);
      end
      T_GENERATE: begin
        if (roll < 15) return random_cfg(MODE_OFF, alg, latent);
        if (roll < 30) return random_cfg(MODE_RECOVER, alg, latent);
        return random_cfg(MODE_GENERATE, alg, latent);
      end
      T_TIMEOUT: begin
        if (roll < 8) return random_cfg(MODE_OFF, alg, latent);
        if (roll < 15) return random_cfg(MODE_GENERATE, alg, latent);
        return random_cfg(MODE_RECOVER, alg, latent);
      end
      T_LATENT: begin
        if (roll < 4) return random_cfg(MODE_OFF, alg, 1'b1);
        if (roll < 10) return random_cfg(MODE_RECOVER, alg, 1'b0);
        return random_cfg(MODE_RECOVER, alg, 1'b1);
      end
      T_TAGLESS: begin
        if (roll < 10) return random_cfg(MODE_OFF, alg, latent);
        if (roll < 20) return random_cfg(MODE_GENERATE, alg, latent);
        return random_cfg(MODE_RECOVER, alg, latent);
      end
      default: begin
        if (roll < 20) return random_cfg(MODE_OFF, alg, latent);
        if (roll < 45) return random_cfg(MODE_GENERATE, alg, latent);
        return random_cfg(MODE_RECOVER, alg, latent);
      end
    endcase
  endfunction

  // Change a few fields of the old configuration
  function automatic frer_cfg_t mutate_cfg(input frer_cfg_t old_cfg);
    frer_cfg_t cfg;
    frer_cfg_t fresh;
    int        changes;
    cfg = old_cfg;
    fresh = test_cfg();
    changes = $urandom % 4;
    for (int c = 0; c < changes; c++) begin
      case ($urandom % 9)
        0: cfg.mode = frer_mode_e'($urandom % 3);
        1: cfg.alg = frer_alg_e'(!cfg.alg);
        2: cfg.history = pick_history();
        3: cfg.latent_en = !cfg.latent_en;
        4: cfg.paths = pick_paths();
        5: cfg.latent_test_ticks = pick_latent_ticks();
        6: cfg.latent_reset_ticks = pick_latent_ticks();
        7: begin
          cfg.split_mask = fresh.split_mask;
          cfg.tag_mask = fresh.tag_mask;
          cfg.reset_ticks = fresh.reset_ticks;
          cfg.take_no_seq = fresh.take_no_seq;
          cfg.latent_diff = fresh.latent_diff;
        end
        default: cfg = fresh;
      endcase
    end

    // Repair refused fields
    if (cfg.mode == MODE_RECOVER) begin
      if (cfg.history < HIST_LEN_W'(HISTORY_MIN) || cfg.history > HIST_LEN_W'(HISTORY_MAX))
        cfg.history = pick_history();
      if (cfg.paths < PATHS_W'(2) || int'(cfg.paths) > int'(ports)) cfg.paths = pick_paths();
      if (cfg.reset_ticks == '0) cfg.reset_ticks = pick_reset_ticks();
      if (cfg.latent_en && cfg.latent_test_ticks == '0) cfg.latent_test_ticks = pick_latent_ticks();
      if (cfg.latent_en && cfg.latent_reset_ticks == '0)
        cfg.latent_reset_ticks = pick_latent_ticks();
    end
    return ref_cfg_mask(cfg, ports);
  endfunction

  // Pick a number around the newest one
  function automatic logic [SEQ_W-1:0] pick_seq(input int handle);
    frer_cfg_t   cfg;
    frer_state_t state;
    int          length;
    int          delta;
    int          roll;
    cfg = store_cfg[handle];
    state = store_state[handle];
    length = history_of(cfg);
    roll = $urandom % 100;
    if (cfg.mode == MODE_RECOVER && cfg.alg == ALG_MATCH) begin
      if (roll < 25) delta = 0;
      else if (roll < 65) delta = 1;
      else if (roll < 85) delta = $urandom_range(6, 0) - 3;
      else delta = $urandom_range(65_535, 0) - 32_768;
    end else begin
      if (roll < 35) delta = 1;
      else if (roll < 40) delta = 0;
      else if (roll < 50) delta = $urandom_range((length > 4) ? 4 : length - 1, 1) + 1;
      else if (roll < 55) delta = $urandom_range(length - 1, 1);
      else if (roll < 73) delta = -$urandom_range(length - 1, 1);
      else if (roll < 78) delta = (roll % 2 == 0) ? length - 1 : -(length - 1);
      else if (roll < 84) delta = (roll % 2 == 0) ? length : -length;
      else if (roll < 90)
        delta = (roll % 2 == 0) ? $urandom_range(
            3 * length, length + 1
        ) : -$urandom_range(
            3 * length, length + 1
        );
      else if (roll < 93) delta = (roll % 2 == 0) ? 32_767 : -32_768;
      else delta = $urandom_range(65_535, 0);
    end
    return state.rec_seq + SEQ_W'(delta);
  endfunction

  // Place extreme values into an idle stream
  function automatic void poke(input int handle, input poke_e kind);
    frer_cfg_t                  cfg;
    frer_state_t                state;
    frer_counters_t             counters;
    int                         length;
    logic           [CNT_W-1:0] value;
    logic           [CNT_W-1:0] offset;
    cfg = store_cfg[handle];
    state = store_state[handle];
    counters = store_counters[handle];
    length = history_of(cfg);
    case (kind)
      POKE_COUNTERS: begin
        for (int c = 0; c < COUNTERS; c++) if (($urandom % 3) == 0) counters[c] = edge_word();
      end
      POKE_WINDOW: begin
        state.take_any = 1'b0;
        case ($urandom % 8)
          0: state.rec_seq = 16'hFFFF;
          1: state.rec_seq = 16'hFFFE;
          2: state.rec_seq = 16'hFFFF - SEQ_W'($urandom % 40);
          3: state.rec_seq = SEQ_W'($urandom % 8);
          4: state.rec_seq = 16'h7FFF;
          5: state.rec_seq = 16'h8000;
          default: state.rec_seq = SEQ_W'($urandom);
        endcase
        state.history = ($urandom & window_of(length)) | HISTORY_MAX'(1);
        state.fill = FILL_W'($urandom_range(length, 1));
        if (($urandom % 3) == 0) state.remaining = edge_ticks();
      end
      POKE_GEN_SEQ: begin
        case ($urandom % 4)
          0: state.gen_seq = 16'hFFFF;
          1: state.gen_seq = 16'hFFFE;
          2: state.gen_seq = 16'h7FFF;
          default: state.gen_seq = SEQ_W'($urandom);
        endcase
      end
      POKE_REMAINING: state.remaining = edge_ticks();
      POKE_COUNTDOWNS: begin
        state.latent_test_count  = edge_ticks();
        state.latent_reset_count = edge_ticks();
      end
      POKE_BASE_DIFF: begin
        state.base_diff = edge_word();
        state.latent_error = 1'($urandom % 2);
      end
      POKE_BOUNDARY: begin
        value = ref_latent_value(cfg, counters);
        case ($urandom % 7)
          0: offset = cfg.latent_diff;
          1: offset = cfg.latent_diff + 1;
          2: offset = -cfg.latent_diff;
          3: offset = -(cfg.latent_diff + 1);
          4: offset = 32'h8000_0000;
          5: offset = '0;
          default: offset = edge_word();
        endcase
        state.base_diff = value + offset;
        if (($urandom % 5) != 0) state.latent_test_count = TICKS_W'($urandom % 2);
        if (($urandom % 3) == 0) state.latent_reset_count = TICKS_W'($urandom % 3);
      end
      default: begin
        state.take_any = 1'b1;
        state.rec_seq = '0;
        state.history = '0;
        state.fill = '0;
        state.remaining = '0;
      end
    endcase
    store_state[handle] = state;
    store_counters[handle] = counters;
    n_pokes++;
  endfunction

  // Pick a poke for the test
  function automatic void poke_for_test(input int handle, input pick_e pick);
    case (test)
      T_VECTOR, T_MATCH: poke(handle, ($urandom % 4 == 0) ? POKE_COUNTERS : POKE_WINDOW);
      T_GENERATE: poke(handle, ($urandom % 4 == 0) ? POKE_COUNTERS : POKE_GEN_SEQ);
      T_TIMEOUT: begin
        case ($urandom % 4)
          0: poke(handle, POKE_WINDOW);
          1: poke(handle, POKE_TAKE_ANY);
          default: poke(handle, POKE_REMAINING);
        endcase
      end
      T_LATENT: begin
        if (pick == PICK_VISIT && ($urandom % 4) != 0) poke(handle, POKE_BOUNDARY);
        else if ($urandom % 2 == 0) poke(handle, POKE_COUNTERS);
        else poke(handle, POKE_COUNTDOWNS);
      end
      default: poke(handle, poke_e'($urandom % 8));
    endcase
  endfunction

  // Pick the next operation
  function automatic pick_e choose_pick();
    int weights[7];
    int total;
    int roll;
    case (test)
      T_VECTOR, T_MATCH: weights = '{85, 2, 1, 3, 1, 1, 7};
      T_GENERATE: weights = '{70, 8, 6, 2, 3, 3, 8};
      T_TIMEOUT: weights = '{25, 4, 1, 6, 1, 2, 61};
      T_LATENT: weights = '{42, 5, 1, 2, 5, 1, 44};
      T_COMMANDS: weights = '{20, 36, 8, 8, 8, 8, 12};
      T_TAGLESS: weights = '{84, 8, 1, 1, 1, 2, 3};
      default: weights = '{50, 8, 3, 3, 3, 3, 30};
    endcase
    total = 0;
    foreach (weights[w]) total += weights[w];
    roll = $urandom % total;
    foreach (weights[w]) begin
      if (roll < weights[w]) return pick_e'(w);
      roll -= weights[w];
    end
    return PICK_FRAME;
  endfunction

  // Set the poke and tag rates
  function automatic int poke_rate();
    case (test)
      T_VECTOR, T_MATCH: return 20;
      T_GENERATE: return 8;
      T_TIMEOUT: return 4;
      T_LATENT: return 3;
      T_COMMANDS: return 6;
      T_TAGLESS: return 0;
      default: return 12;
    endcase
  endfunction

  function automatic int tagged_percent();
    case (test)
      T_GENERATE, T_TAGLESS: return 50;
      T_RANDOM, T_COMMANDS: return 85;
      default: return 95;
    endcase
  endfunction

  // Build the next operation. The command configuration is noise except on a write, because
  // the registers hold the last staged words for every command.
  function automatic void make_op(input int handle, output frer_op_t op, output frer_cfg_t cmd_cfg);
    logic  [NOISE_W-1:0] bits;
    pick_e               pick;
    int                  rate;
    bits = noise();
    cmd_cfg = bits[$bits(frer_cfg_t)-1:0];
    op = '0;
    op.handle = HANDLE_W'(handle);
    op.channel = 3'($urandom);
    op.tag = REQ_TAG_W'($urandom);
    op.cmd = CMD_NONE;

    if (needs_setup[handle]) begin
      needs_setup[handle] = 1'b0;
      pick = PICK_WRITE;
    end else begin
      pick = choose_pick();
      rate = poke_rate();
      if (rate != 0 && ($urandom % rate) == 0) poke_for_test(handle, pick);
    end

    case (pick)
      PICK_FRAME: begin
        op.kind = OPK_FRAME;
        op.has_seq = 1'(($urandom % 100) < tagged_percent());
        op.seq = op.has_seq ? pick_seq(handle) : SEQ_W'($urandom);
      end
      PICK_VISIT: op.kind = OPK_VISIT;
      default: begin
        op.kind = OPK_CMD;
        case (pick)
          PICK_WRITE: begin
            op.cmd = CMD_WRITE_CFG;
            if (test == T_COMMANDS && ($urandom % 4) != 0) cmd_cfg = mutate_cfg(store_cfg[handle]);
            else cmd_cfg = test_cfg();
          end
          PICK_RESET_GEN: op.cmd = CMD_RESET_GEN;
          PICK_RESET_RCVY: op.cmd = CMD_RESET_RCVY;
          PICK_CLEAR: op.cmd = CMD_CLEAR_CNT;
          default: op.cmd = CMD_READ;
        endcase
      end
    endcase
  endfunction

  // Count frame scenarios
  function automatic void classify_frame(input flight_t f);
    frer_cfg_t    cfg;
    frer_state_t  state;
    frer_reason_e reason;
    int           length;
    int           delta;
    cfg = f.cfg;
    state = f.state;
    reason = f.exp_answer.reason;
    note({"reason ", reason.name()});
    if (cfg.mode == MODE_GENERATE) begin
      note(f.op.has_seq ? "generate tagged" : "generate untagged");
      if (state.gen_seq == 16'hFFFF) note("generate wrap");
      return;
    end
    if (cfg.mode != MODE_RECOVER) begin
      note("off frame");
      return;
    end
    if (!f.op.has_seq) begin
      note(cfg.take_no_seq ? "tagless taken" : "tagless dropped");
      return;
    end
    if (state.take_any) begin
      note("take any pass");
      return;
    end

    delta = int'($signed(f.op.seq - state.rec_seq));
    if ((delta > 0 && f.op.seq < state.rec_seq) || (delta < 0 && f.op.seq > state.rec_seq))
      note("sequence wrap");
    if (cfg.alg == ALG_MATCH) begin
      if (delta == 0) note("match duplicate");
      else if (delta == 1) note("match in order");
      else note("match out of order");
      return;
    end

    length = int'(cfg.history);
    if (reason == RSN_ROGUE) note(delta > 0 ? "rogue ahead" : "rogue behind");
    else if (reason == RSN_DUPLICATE) note("vector duplicate");
    else if (delta <= 0) note("vector late pass");
    else begin
      note(delta == 1 ? "vector in order" : "vector gap");
      if (f.exp_counters[CNT_LOST] != f.counters[CNT_LOST]) note("lost counted");
      if (int'(state.fill) < length) note("fill growing");
      for (int n = length - delta; n < length; n++) begin
        if (!state.history[n] && n >= int'(state.fill)) begin
          note("fill limits lost");
          break;
        end
      end
    end
    if (reason == RSN_PASSED && length == HISTORY_MIN) note("history 2 pass");
    if (reason == RSN_PASSED && length == HISTORY_MAX) note("history 32 pass");
  endfunction

  // Count visit scenarios
  function automatic void classify_visit(input flight_t f);
    frer_cfg_t               cfg;
    frer_state_t             state;
    logic        [CNT_W-1:0] diff;
    logic        [  CNT_W:0] magnitude;
    cfg   = f.cfg;
    state = f.state;
    if (cfg.mode != MODE_RECOVER) begin
      note("visit idle mode");
      return;
    end
    if (state.take_any) note("visit take any");
    else if (state.remaining == '0) note("visit timeout reset");
    else if (state.remaining == TICKS_W'(1)) note("visit remaining 1");
    else note("visit remaining more");
    if (!cfg.latent_en) return;

    if (state.latent_test_count <= TICKS_W'(1)) begin
      note(state.latent_test_count == '0 ? "latent test at 0" : "latent test at 1");
      note(f.exp_answer.latent_fail ? "latent fail" : "latent pass");
      diff = state.base_diff - ref_latent_value(cfg, f.counters);
      if (diff[CNT_W-1]) magnitude = {1'b1, {CNT_W{1'b0}}} - {1'b0, diff};
      else magnitude = {1'b0, diff};
      if (magnitude == {1'b0, cfg.latent_diff}) note("latent boundary pass");
      if (magnitude == {1'b0, cfg.latent_diff} + 1) note("latent boundary fail");
      if (diff == 32'h8000_0000) note("latent magnitude 2^31");
      if (cfg.latent_diff == '0) note("latent diff 0");
      if (cfg.latent_diff == '1) note("latent diff max");
      if (cfg.paths == PATHS_W'(2)) note("paths 2");
      if (cfg.paths == PATHS_W'(ports)) note("paths max");
    end else begin
      note("latent countdown");
    end
    if (state.latent_reset_count <= TICKS_W'(1))
      note(state.latent_reset_count == '0 ? "latent reset at 0" : "latent reset at 1");
    else note("latent reset countdown");
  endfunction

  // Count write scenarios
  function automatic void classify_write(input flight_t f);
    frer_cfg_t old_cfg;
    frer_cfg_t new_cfg;
    bit        old_recover;
    bit        new_recover;
    bit        old_latent;
    bit        new_latent;
    bit        latent_fields;
    old_cfg = f.cfg;
    new_cfg = f.cmd_cfg;
    old_recover = old_cfg.mode == MODE_RECOVER;
    new_recover = new_cfg.mode == MODE_RECOVER;
    old_latent = old_recover && old_cfg.latent_en;
    new_latent = new_recover && new_cfg.latent_en;
    latent_fields = new_cfg.paths != old_cfg.paths
        || new_cfg.latent_test_ticks != old_cfg.latent_test_ticks
        || new_cfg.latent_reset_ticks != old_cfg.latent_reset_ticks;
    if (new_recover) begin
      if (!old_recover || new_cfg.alg != old_cfg.alg || new_cfg.history != old_cfg.history)
        note("write rule recovery");
      else note("write keeps recovery");
    end else if (new_cfg.alg != old_cfg.alg || new_cfg.history != old_cfg.history) begin
      note("write outside recover keeps state");
    end
    if (new_latent)
      note((!old_latent || latent_fields) ? "write rule latent" : "write keeps latent");
    else if (latent_fields) note("write latent fields unapplied");
    if (new_cfg.mode == MODE_GENERATE)
      note(old_cfg.mode != MODE_GENERATE ? "write rule generation" : "write keeps generation");
  endfunction

  // Count operations and scenarios
  function automatic void classify(input flight_t f);
    frer_cmd_e cmd;
    case (f.op.kind)
      OPK_FRAME: begin
        n_frames++;
        classify_frame(f);
      end
      OPK_CMD: begin
        n_commands++;
        cmd = f.op.cmd;
        note({"command ", cmd.name()});
        if (cmd == CMD_WRITE_CFG) classify_write(f);
      end
      default: begin
        n_visits++;
        classify_visit(f);
      end
    endcase
    if (f.exp_answer.unconf) note("unconf");
    if (!(f.op.kind == OPK_CMD && f.op.cmd == CMD_CLEAR_CNT)) begin
      for (int c = 0; c < COUNTERS; c++)
      if (f.exp_counters[c] < f.counters[c]) note("counter wrap");
    end
  endfunction

  // Compare fields
  function automatic string field(input string name, input logic [CNT_W-1:0] expected,
                                  input logic [CNT_W-1:0] seen);
    if (expected === seen) return "";
    return $sformatf("\n    %s expected 0x%0h seen 0x%0h", name, expected, seen);
  endfunction

  function automatic string cfg_diffs(input string name, input frer_cfg_t expected,
                                      input frer_cfg_t seen);
    string diffs;
    if (expected === seen) return "";
    diffs = "";
    diffs = {diffs, field({name, ".mode"}, 32'(expected.mode), 32'(seen.mode))};
    diffs = {diffs, field({name, ".alg"}, 32'(expected.alg), 32'(seen.alg))};
    diffs = {
      diffs, field({name, ".take_no_seq"}, 32'(expected.take_no_seq), 32'(seen.take_no_seq))
    };
    diffs = {diffs, field({name, ".latent_en"}, 32'(expected.latent_en), 32'(seen.latent_en))};
    diffs = {diffs, field({name, ".history"}, 32'(expected.history), 32'(seen.history))};
    diffs = {diffs, field({name, ".paths"}, 32'(expected.paths), 32'(seen.paths))};
    diffs = {diffs, field({name, ".split_mask"}, 32'(expected.split_mask), 32'(seen.split_mask))};
    diffs = {diffs, field({name, ".tag_mask"}, 32'(expected.tag_mask), 32'(seen.tag_mask))};
    diffs = {
      diffs, field({name, ".reset_ticks"}, 32'(expected.reset_ticks), 32'(seen.reset_ticks))
    };
    diffs = {
      diffs,
      field(
          {name, ".latent_test_ticks"}, 32'(expected.latent_test_ticks), 32'(seen.latent_test_ticks)
      )
    };
    diffs = {
      diffs,
      field(
          {
            name, ".latent_reset_ticks"
          },
          32'(expected.latent_reset_ticks),
          32'(seen.latent_reset_ticks)
      )
    };
    diffs = {diffs, field({name, ".latent_diff"}, expected.latent_diff, seen.latent_diff)};
    if (diffs == "")
      diffs = $sformatf("\n    %s reserved bits expected %h seen %h", name, expected, seen);
    return diffs;
  endfunction

  function automatic string state_diffs(input string name, input frer_state_t expected,
                                        input frer_state_t seen);
    string diffs;
    if (expected === seen) return "";
    diffs = "";
    diffs = {diffs, field({name, ".rec_seq"}, 32'(expected.rec_seq), 32'(seen.rec_seq))};
    diffs = {diffs, field({name, ".take_any"}, 32'(expected.take_any), 32'(seen.take_any))};
    diffs = {
      diffs, field({name, ".latent_error"}, 32'(expected.latent_error), 32'(seen.latent_error))
    };
    diffs = {diffs, field({name, ".fill"}, 32'(expected.fill), 32'(seen.fill))};
    diffs = {diffs, field({name, ".history"}, expected.history, seen.history)};
    diffs = {diffs, field({name, ".remaining"}, 32'(expected.remaining), 32'(seen.remaining))};
    diffs = {diffs, field({name, ".gen_seq"}, 32'(expected.gen_seq), 32'(seen.gen_seq))};
    diffs = {diffs, field({name, ".base_diff"}, expected.base_diff, seen.base_diff)};
    diffs = {
      diffs,
      field(
          {name, ".latent_test_count"}, 32'(expected.latent_test_count), 32'(seen.latent_test_count)
      )
    };
    diffs = {
      diffs,
      field(
          {
            name, ".latent_reset_count"
          },
          32'(expected.latent_reset_count),
          32'(seen.latent_reset_count)
      )
    };
    if (diffs == "")
      diffs = $sformatf("\n    %s reserved bits expected %h seen %h", name, expected, seen);
    return diffs;
  endfunction

  function automatic string counter_diffs(input string name, input frer_counters_t expected,
                                          input frer_counters_t seen);
    string diffs;
    string labels[COUNTERS];
    labels = '{
        "passed",
        "discarded",
        "out_of_order",
        "rogue",
        "lost",
        "tagless",
        "resets",
        "latent_resets"
    };
    diffs = "";
    for (int c = 0; c < COUNTERS; c++)
    diffs = {diffs, field({name, ".", labels[c]}, expected[c], seen[c])};
    return diffs;
  endfunction

  function automatic string answer_diffs(input frer_answer_t expected, input frer_answer_t seen);
    string diffs;
    if (expected === seen) return "";
    diffs = "";
    diffs = {diffs, field("o_answer.pass", 32'(expected.pass), 32'(seen.pass))};
    diffs = {diffs, field("o_answer.edit", 32'(expected.edit), 32'(seen.edit))};
    diffs = {diffs, field("o_answer.seq", 32'(expected.seq), 32'(seen.seq))};
    diffs = {diffs, field("o_answer.split", 32'(expected.split), 32'(seen.split))};
    diffs = {diffs, field("o_answer.rtag", 32'(expected.rtag), 32'(seen.rtag))};
    diffs = {diffs, field("o_answer.reason", 32'(expected.reason), 32'(seen.reason))};
    diffs = {diffs, field("o_answer.unconf", 32'(expected.unconf), 32'(seen.unconf))};
    diffs = {
      diffs, field("o_answer.latent_fail", 32'(expected.latent_fail), 32'(seen.latent_fail))
    };
    return diffs;
  endfunction

  // Describe an operation and what it read
  function automatic string describe(input flight_t f);
    string     what;
    frer_cmd_e cmd;
    case (f.op.kind)
      OPK_FRAME: begin
        if (f.op.has_seq) what = $sformatf("frame seq 0x%04h", f.op.seq);
        else what = "frame without R-TAG";
      end
      OPK_CMD: begin
        cmd  = f.op.cmd;
        what = {"command ", cmd.name()};
        if (cmd == CMD_WRITE_CFG) what = {what, $sformatf(" of cfg %h", f.cmd_cfg)};
      end
      default: what = "visit";
    endcase
    return $sformatf(
        {
          "handle %0d %s presented in cycle %0d at PORTS %0d",
          "\n    read cfg %h\n    read state %h\n    read counters %h"
        },
        f.handle,
        what,
        f.due - longint'(DATAPATH_LAG),
        ports,
        f.cfg,
        f.state,
        f.counters
    );
  endfunction

  // Compare the operation leaving the datapath and write its words back
  task automatic check_outputs();
    flight_t f;
    string   diffs;
    if (flight.size() == 0 || flight[0].due != cycle) begin
      if (checking && seen_valid !== 1'b0)
        fail_now($sformatf("o_valid is %b with no operation due", seen_valid));
      return;
    end
    f = flight.pop_front();
    if (seen_valid !== 1'b1)
      fail_now($sformatf("o_valid is %b for the operation on %s", seen_valid, describe(f)));
    diffs = "";
    if (seen_op !== f.op)
      diffs = {diffs, $sformatf("\n    o_op expected %h seen %h", f.op, seen_op)};
    diffs = {diffs, answer_diffs(f.exp_answer, seen_answer)};
    diffs = {diffs, cfg_diffs("o_cfg", f.exp_cfg, seen_cfg)};
    diffs = {diffs, state_diffs("o_state", f.exp_state, seen_state)};
    diffs = {diffs, counter_diffs("o_counters", f.exp_counters, seen_counters)};
    // Check that a read command writes back the words it read, since they are its answer
    if (f.op.kind == OPK_CMD && f.op.cmd == CMD_READ) begin
      diffs = {diffs, cfg_diffs("read o_cfg", f.cfg, seen_cfg)};
      diffs = {diffs, state_diffs("read o_state", f.state, seen_state)};
      diffs = {diffs, counter_diffs("read o_counters", f.counters, seen_counters)};
    end
    if (diffs != "") fail_now({"mismatch on ", describe(f), diffs});

    store_cfg[f.handle] = seen_cfg;
    store_state[f.handle] = seen_state;
    store_counters[f.handle] = seen_counters;
    in_flight[f.handle] = 1'b0;
    n_checked++;
  endtask

  // Drive an idle cycle with random data
  task automatic drive_idle();
    logic [NOISE_W-1:0] bits;
    in_valid = 1'b0;
    bits = noise();
    in_op = bits[$bits(frer_op_t)-1:0];
    in_cmd_cfg = bits[NOISE_W-1-:$bits(frer_cfg_t)];
    in_cfg = bits[$bits(frer_cfg_t)-1:0];
    bits = noise();
    in_state = bits[$bits(frer_state_t)-1:0];
    in_counters = noise();
  endtask

  // Present one operation and compute its expected result
  task automatic present(input int handle, input frer_op_t op, input frer_cfg_t cmd_cfg);
    flight_t        f;
    frer_cfg_t      cfg;
    frer_state_t    state;
    frer_counters_t counters;
    f.due = cycle + longint'(DATAPATH_LAG);
    f.handle = handle;
    f.op = op;
    f.cmd_cfg = cmd_cfg;
    f.cfg = store_cfg[handle];
    f.state = store_state[handle];
    f.counters = store_counters[handle];
    cfg = f.cfg;
    state = f.state;
    counters = f.counters;
    f.exp_answer = ref_apply(op, cmd_cfg, ports, cfg, state, counters);
    f.exp_cfg = cfg;
    f.exp_state = state;
    f.exp_counters = counters;
    classify(f);
    flight.push_back(f);
    in_flight[handle] = 1'b1;
    next_free[handle] = cycle + longint'(HANDLE_GAP);
    n_ops++;

    in_valid = 1'b1;
    in_op = op;
    in_cmd_cfg = cmd_cfg;
    in_cfg = f.cfg;
    in_state = f.state;
    in_counters = f.counters;
  endtask

  // Move to the next cycle and check what leaves the datapath
  task automatic advance();
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
  endtask

  // Restore the walk state
  function automatic void init_store();
    for (int h = 0; h < STREAMS; h++) begin
      store_cfg[h] = '0;
      store_state[h] = ref_state_init();
      store_counters[h] = '0;
      in_flight[h] = 1'b0;
      next_free[h] = 0;
      needs_setup[h] = 1'b0;
    end
  endfunction

  // Hold reset, lose what is in flight and restart from the walk state
  task automatic reset_unit(input int unsigned length);
    rst_n = 1'b0;
    n_lost += flight.size();
    flight.delete();
    drive_idle();
    repeat (length) begin
      @(posedge clk);
      #1;
      cycle++;

      // Check valid from the first edge in reset on, because the flops start random
      checking = 1'b1;
      if (seen_valid !== 1'b0) fail_now($sformatf("o_valid is %b in reset", seen_valid));
      drive_idle();
    end
    rst_n = 1'b1;
    init_store();
    n_resets++;
  endtask

  // Choose the handles, always with the first and the last
  task automatic build_pool(input int size, input bit setup);
    int handle;
    pool.delete();
    pool.push_back(0);
    pool.push_back(STREAMS - 1);
    while (pool.size() < size) begin
      handle = $urandom_range(STREAMS - 2, 1);
      if (!(handle inside {pool})) pool.push_back(handle);
    end
    pool.shuffle();
    foreach (pool[p]) needs_setup[pool[p]] = setup;
  endtask

  // Find a free handle among the active ones
  function automatic int pick_handle(input int active);
    int start;
    int handle;
    if (test == T_RANDOM && ($urandom % 50) == 0) begin
      handle = $urandom % STREAMS;
      if (!in_flight[handle] && cycle >= next_free[handle]) return handle;
    end
    start = $urandom % active;
    for (int p = 0; p < active; p++) begin
      handle = pool[(start+p)%active];
      if (!in_flight[handle] && cycle >= next_free[handle]) return handle;
    end
    return -1;
  endfunction

  // Draw the idle cycles before the next operation
  function automatic int gap_of(input spacing_e spacing);
    case (spacing)
      SPACE_BACK_TO_BACK: return 0;
      SPACE_ALTERNATE: return 1;
      SPACE_SHORT: return $urandom_range(4, 0);
      default: return $urandom_range(24, 5);
    endcase
  endfunction

  // Present operations in bursts of varied spacing and handle count
  task automatic run_ops(input int unsigned count);
    spacing_e    spacing;
    int          burst_left;
    int          gap;
    int          active;
    int          handle;
    int unsigned target;
    int unsigned next_report;
    bit          reset_done;
    frer_op_t    op;
    frer_cfg_t   cmd_cfg;
    target = n_ops + count;
    next_report = n_ops + PROGRESS_STEP;
    burst_left = 0;
    gap = 0;
    active = 1;
    spacing = SPACE_BACK_TO_BACK;
    reset_done = 1'b0;
    while (n_ops < target) begin
      advance();
      drive_idle();

      // Reset once in the middle of the random test
      if (test == T_RANDOM && !reset_done && n_ops >= target - count / 2) begin
        reset_done = 1'b1;
        $display("%s: reset with %0d operations in flight", test_name, flight.size());
        reset_unit($urandom_range(4, 1));
        continue;
      end

      // Choose the spacing and handles of the next burst
      if (burst_left <= 0) begin
        burst_left = $urandom_range(150, 20);
        spacing = spacing_e'($urandom % 4);
        case ($urandom % 5)
          0: active = 1;
          1: active = 2;
          2: active = 4;
          3: active = (pool.size() > 8) ? 8 : pool.size();
          default: active = pool.size();
        endcase
      end
      if (gap > 0) begin
        gap--;
        continue;
      end

      handle = pick_handle(active);
      if (handle < 0) continue;
      make_op(handle, op, cmd_cfg);
      present(handle, op, cmd_cfg);
      burst_left--;
      gap = gap_of(spacing);
      if (n_ops >= next_report) begin
        $display("%s: %0d operations, %0d checked, cycle %0d", test_name, n_ops, n_checked, cycle);
        next_report += PROGRESS_STEP;
      end
    end

    // Drain the pipeline
    while (flight.size() != 0) begin
      advance();
      drive_idle();
    end
    repeat (DATAPATH_LAG + 2) begin
      advance();
      drive_idle();
    end
  endtask

  // List the scenarios that each test must reach
  function automatic void required(output string names[$]);
    names.delete();
    case (test)
      T_VECTOR: begin
        names = '{
            "take any pass",
            "vector in order",
            "vector gap",
            "lost counted",
            "vector late pass",
            "vector duplicate",
            "rogue ahead",
            "rogue behind",
            "history 2 pass",
            "history 32 pass",
            "fill growing",
            "fill limits lost",
            "sequence wrap",
            "command CMD_RESET_RCVY"
        };
      end
      T_MATCH: begin
        names = '{
            "take any pass",
            "match in order",
            "match out of order",
            "match duplicate",
            "sequence wrap",
            "write rule recovery"
        };
      end
      T_GENERATE: begin
        names = '{
            "reason RSN_GENERATED",
            "generate wrap",
            "generate tagged",
            "generate untagged",
            "command CMD_RESET_GEN",
            "write rule generation",
            "write keeps generation",
            "counter wrap"
        };
      end
      T_TIMEOUT: begin
        names = '{
            "visit timeout reset",
            "visit remaining 1",
            "visit remaining more",
            "visit take any",
            "visit idle mode",
            "take any pass"
        };
      end
      T_LATENT: begin
        names = '{
            "latent test at 0",
            "latent test at 1",
            "latent countdown",
            "latent fail",
            "latent pass",
            "latent boundary pass",
            "latent boundary fail",
            "latent magnitude 2^31",
            "latent reset at 0",
            "latent reset at 1",
            "latent reset countdown",
            "paths 2",
            "paths max",
            "latent diff 0",
            "latent diff max",
            "command CMD_CLEAR_CNT",
            "write rule latent"
        };
      end
      T_COMMANDS: begin
        names = '{
            "command CMD_WRITE_CFG",
            "command CMD_RESET_GEN",
            "command CMD_RESET_RCVY",
            "command CMD_CLEAR_CNT",
            "command CMD_READ",
            "write rule recovery",
            "write keeps recovery",
            "write outside recover keeps state",
            "write rule latent",
            "write keeps latent",
            "write latent fields unapplied",
            "write rule generation",
            "write keeps generation"
        };
      end
      T_TAGLESS: begin
        names = '{
            "reason RSN_TAGLESS_PASS",
            "reason RSN_TAGLESS_DROP",
            "reason RSN_OFF",
            "reason RSN_PASSED",
            "unconf",
            "tagless taken",
            "tagless dropped"
        };
      end
      default: begin
        names = '{
            "reason RSN_OFF",
            "reason RSN_GENERATED",
            "reason RSN_PASSED",
            "reason RSN_TAGLESS_PASS",
            "reason RSN_DUPLICATE",
            "reason RSN_ROGUE",
            "reason RSN_TAGLESS_DROP",
            "command CMD_WRITE_CFG",
            "command CMD_RESET_GEN",
            "command CMD_RESET_RCVY",
            "command CMD_CLEAR_CNT",
            "command CMD_READ",
            "visit timeout reset",
            "latent fail",
            "lost counted",
            "counter wrap"
        };
      end
    endcase
  endfunction

  // Watchdog
  initial begin
    #(longint'(CLOCK_PERIOD) * WATCHDOG);
    $display("RESULT FAIL watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

  initial begin
    int unsigned seed;
    int unsigned count;
    string       base;
    string       names   [$];
    int          missing;
    rst_n = 1'b0;
    narrow = 1'b0;
    checking = 1'b0;
    cycle = 0;
    n_ops = 0;
    n_frames = 0;
    n_commands = 0;
    n_visits = 0;
    n_pokes = 0;
    n_checked = 0;
    n_resets = 0;
    n_lost = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rcv_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Select the instance and the test
    base = test_name;
    if (base.len() > 3 && base.substr(base.len() - 3, base.len() - 1) == "_p2") begin
      narrow = 1'b1;
      base   = base.substr(0, base.len() - 4);
    end
    ports = narrow ? NARROW_PORTS : WIDE_PORTS;
    case (base)
      "rcv_random": test = T_RANDOM;
      "rcv_vector": test = T_VECTOR;
      "rcv_match": test = T_MATCH;
      "rcv_generate": test = T_GENERATE;
      "rcv_timeout": test = T_TIMEOUT;
      "rcv_latent": test = T_LATENT;
      "rcv_commands": test = T_COMMANDS;
      "rcv_tagless": test = T_TAGLESS;
      default: begin
        $display("RESULT FAIL unknown test %s", test_name);
        $finish;
      end
    endcase
    $display("tb_frer_recover: test %s seed %0d PORTS %0d", test_name, seed, ports);

    reset_unit(4);
    case (test)
      T_RANDOM: begin
        build_pool(32, 1'b0);
        count = 100_000;
      end
      T_COMMANDS: begin
        build_pool(16, 1'b1);
        count = 30_000;
      end
      T_TIMEOUT, T_TAGLESS: begin
        // Leave two handles in the walk state
        build_pool(16, 1'b1);
        needs_setup[pool[0]] = 1'b0;
        needs_setup[pool[1]] = 1'b0;
        count = 30_000;
      end
      default: begin
        build_pool(16, 1'b1);
        count = 30_000;
      end
    endcase
    run_ops(count);

    $display("%s: %0d operations (%0d frames, %0d commands, %0d visits), %0d checked", test_name,
             n_ops, n_frames, n_commands, n_visits, n_checked);
    $display("%s: %0d pokes, %0d resets, %0d lost in reset, %0d cycles", test_name, n_pokes,
             n_resets, n_lost, cycle);
    foreach (hits[name]) $display("%s:   %s %0d", test_name, name, hits[name]);

    // Fail on an unreached scenario
    required(names);
    missing = 0;
    foreach (names[n]) begin
      if (!hits.exists(names[n])) begin
        $display("%s: scenario '%s' never occurred", test_name, names[n]);
        missing++;
      end
    end
    if (n_checked + n_lost != n_ops) begin
      $display("RESULT FAIL %0d operations presented, %0d checked, %0d lost in reset", n_ops,
               n_checked, n_lost);
    end else if (missing != 0) begin
      $display("RESULT FAIL %0d scenarios not reached", missing);
    end else begin
      $display("RESULT PASS %s", test_name);
    end
    $finish;
  end

endmodule
