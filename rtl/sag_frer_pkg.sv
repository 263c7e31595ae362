// Saguenay FRER shared types

package sag_frer_pkg;

  // Sizes
  localparam int unsigned FRER_PORTS_MAX = 8;
  localparam int unsigned FRER_STREAMS_MAX = 256;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned HISTORY_MAX = 32;
  localparam int unsigned HISTORY_MIN = 2;
  localparam int unsigned FILL_W = 6;
  localparam int unsigned HIST_LEN_W = 6;
  localparam int unsigned PATHS_W = 4;
  localparam int unsigned TICKS_W = 16;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned COUNTERS = 8;
  localparam int unsigned REQ_TAG_W = 8;
  localparam int unsigned HANDLE_W = 8;
  localparam int unsigned OP_W = 3;
  localparam int unsigned APB_ERR_W = 4;

  // Pipeline timing, in cycles after the issue cycle
  localparam int unsigned OP_WRITE_LAG = 7;
  localparam int unsigned OP_ANSWER_LAG = 8;
  localparam int unsigned OP_SPACING = 2;

  // Sweep and initialisation
  localparam int unsigned TICK_CYCLES_MIN = 4096;
  localparam logic [31:0] TICK_CYCLES_RESET = 32'd533_333;
  localparam int unsigned INIT_CYCLES_MAX = 300;

  // Register file words
  localparam int unsigned CFG_WORDS = 4;
  localparam int unsigned STATE_WORDS = 5;
  localparam int unsigned RB_WORDS = CFG_WORDS + STATE_WORDS + COUNTERS;

  // Stream modes
  typedef enum logic [1:0] {
    MODE_OFF      = 2'd0,
    MODE_GENERATE = 2'd1,
    MODE_RECOVER  = 2'd2,
    MODE_RESERVED = 2'd3
  } frer_mode_e;

  // Recovery algorithms
  typedef enum logic {
    ALG_VECTOR = 1'b0,
    ALG_MATCH  = 1'b1
  } frer_alg_e;

  // Stream commands
  typedef enum logic [OP_W-1:0] {
    CMD_NONE       = 3'd0,
    CMD_WRITE_CFG  = 3'd1,
    CMD_RESET_GEN  = 3'd2,
    CMD_RESET_RCVY = 3'd3,
    CMD_CLEAR_CNT  = 3'd4,
    CMD_READ       = 3'd5
  } frer_cmd_e;

  // Answer reasons
  typedef enum logic [2:0] {
    RSN_OFF          = 3'd0,
    RSN_GENERATED    = 3'd1,
    RSN_PASSED       = 3'd2,
    RSN_TAGLESS_PASS = 3'd3,
    RSN_DUPLICATE    = 3'd4,
    RSN_ROGUE        = 3'd5,
    RSN_TAGLESS_DROP = 3'd6
  } frer_reason_e;

  // APB refusal codes
  typedef enum logic [APB_ERR_W-1:0] {
    FERR_NONE   = 4'd0,
    FERR_BUSY   = 4'd1,
    FERR_OPCODE = 4'd2,
    FERR_RANGE  = 4'd3,
    FERR_STRB   = 4'd4,
    FERR_ADDR   = 4'd5
  } frer_apb_err_e;

  // Counter indices
  localparam int unsigned CNT_PASSED = 0;
  localparam int unsigned CNT_DISCARDED = 1;
  localparam int unsigned CNT_OUT_OF_ORDER = 2;
  localparam int unsigned CNT_ROGUE = 3;
  localparam int unsigned CNT_LOST = 4;
  localparam int unsigned CNT_TAGLESS = 5;
  localparam int unsigned CNT_RESETS = 6;
  localparam int unsigned CNT_LATENT_RESETS = 7;

  // Stream configuration, CFG3 down to CFG0
  typedef struct packed {
    logic [31:0]           latent_diff;
    logic [TICKS_W-1:0]    latent_reset_ticks;
    logic [TICKS_W-1:0]    latent_test_ticks;
    logic [TICKS_W-1:0]    reset_ticks;
    logic [7:0]            tag_mask;
    logic [7:0]            split_mask;
    logic [7:0]            reserved_0b;
    logic [3:0]            reserved_0a;
    logic [PATHS_W-1:0]    paths;
    logic [1:0]            reserved_09;
    logic [HIST_LEN_W-1:0] history;
    logic [2:0]            reserved_05;
    logic                  latent_en;
    logic                  take_no_seq;
    frer_alg_e             alg;
    frer_mode_e            mode;
  } frer_cfg_t;

  // Stream state, ST4 down to ST0
  typedef struct packed {
    logic [TICKS_W-1:0]     latent_reset_count;
    logic [TICKS_W-1:0]     latent_test_count;
    logic [CNT_W-1:0]       base_diff;
    logic [SEQ_W-1:0]       gen_seq;
    logic [TICKS_W-1:0]     remaining;
    logic [HISTORY_MAX-1:0] history;
    logic [1:0]             reserved_0c;
    logic [FILL_W-1:0]      fill;
    logic [5:0]             reserved_0b;
    logic                   latent_error;
    logic                   take_any;
    logic [SEQ_W-1:0]       rec_seq;
  } frer_state_t;

  // Eight stream counters, index 0 in the low word
  typedef logic [COUNTERS-1:0][CNT_W-1:0] frer_counters_t;

  // Operation kinds
  typedef enum logic [1:0] {
    OPK_FRAME = 2'd0,
    OPK_CMD   = 2'd1,
    OPK_VISIT = 2'd2
  } frer_op_kind_e;

  // One issued operation
  typedef struct packed {
    frer_op_kind_e        kind;
    logic [HANDLE_W-1:0]  handle;
    logic [2:0]           channel;
    logic [REQ_TAG_W-1:0] tag;
    logic                 has_seq;
    logic [SEQ_W-1:0]     seq;
    frer_cmd_e            cmd;
  } frer_op_t;

  // Datapath result of one operation, valid in its write-back cycle
  typedef struct packed {
    logic             pass;
    logic             edit;
    logic [SEQ_W-1:0] seq;
    logic [7:0]       split;
    logic [7:0]       rtag;
    frer_reason_e     reason;
    logic             unconf;
    logic             latent_fail;
  } frer_answer_t;

  // Cycles from the RAM read data to the datapath result
  localparam int unsigned DATAPATH_LAG = OP_WRITE_LAG - 1;

  // Register offsets
  localparam logic [11:0] FA_ID = 12'h000;
  localparam logic [11:0] FA_CTRL = 12'h004;
  localparam logic [11:0] FA_STATUS = 12'h008;
  localparam logic [11:0] FA_TICK_CYCLES = 12'h00C;
  localparam logic [11:0] FA_CMD = 12'h010;
  localparam logic [11:0] FA_APB_ERR = 12'h014;
  localparam logic [11:0] FA_IRQ_STATUS = 12'h018;
  localparam logic [11:0] FA_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] FA_UNCONF_COUNT = 12'h020;
  localparam logic [11:0] FA_LATENT_STREAM = 12'h024;
  localparam logic [11:0] FA_SIZES = 12'h028;
  localparam logic [11:0] FA_CFG = 12'h040;
  localparam logic [11:0] FA_RB = 12'h080;

  // Register values
  localparam logic [31:0] FRER_ID_VALUE = 32'h4652_0100;
  localparam int unsigned IRQ_CMD_DONE = 0;
  localparam int unsigned IRQ_LATENT = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_BITS = 3;

endpackage
