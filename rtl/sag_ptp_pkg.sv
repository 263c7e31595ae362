// Saguenay gPTP shared types

package sag_ptp_pkg;

  // Sizes
  localparam int unsigned PTP_PORTS_MAX = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned SOURCE_W = 4;
  localparam int unsigned FIFO_DEPTH_DEFAULT = 64;
  localparam int unsigned SYNC_SLOTS_DEFAULT = 4;
  localparam int unsigned SYNC_SLOTS_MAX = 8;
  localparam int unsigned SYNC_STAGES_DEFAULT = 2;
  localparam int unsigned CAPTURE_SLOTS = 4;
  localparam int unsigned QUIET_CYCLES_DEFAULT = 1100;

  // Time fields
  localparam int unsigned SEC_W = 48;
  localparam int unsigned NS_W = 30;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned NOMINAL_NS_W = 4;
  localparam int unsigned NOMINAL_W = NOMINAL_NS_W + FRAC_W;
  localparam int unsigned INC_NS_W = 5;
  localparam int unsigned ADJ_W = 32;
  localparam int unsigned CLAMP_W = 26;
  localparam int unsigned STEP_COUNT_W = 8;
  localparam int unsigned OUT_NS_W = 32;
  localparam logic [NS_W-1:0] NS_PER_SEC = 30'd1_000_000_000;

  // Frame report fields
  localparam int unsigned EVENT_NUM_W = 4;
  localparam int unsigned MSG_TYPE_W = 4;
  localparam int unsigned DOMAIN_W = 8;
  localparam int unsigned SEQ_ID_W = 16;

  // gPTP messageType values
  localparam logic [MSG_TYPE_W-1:0] MSG_SYNC = 4'd0;
  localparam logic [MSG_TYPE_W-1:0] MSG_PDELAY_REQ = 4'd2;
  localparam logic [MSG_TYPE_W-1:0] MSG_PDELAY_RESP = 4'd3;

  // Pairing, compensation and counters
  localparam int unsigned REPORT_WAIT = 264;
  localparam int unsigned COMP_W = 16;
  localparam int unsigned MISS_COUNT_W = 16;
  localparam int unsigned OVERFLOW_COUNT_W = 32;
  localparam int unsigned REC_COUNT_W = 8;
  localparam int unsigned RECORD_BUDGET = 32;

  // Clock latencies, in cycles from the clock's input
  localparam int unsigned CLOCK_LAG = 8;
  localparam int unsigned NOMINAL_LAG = 48;
  localparam logic [21:0] CLAMP_FACTOR = 22'd2_147_484;

  // Servo arithmetic
  localparam int unsigned SERVO_LAG = 40;
  localparam int unsigned Q16_W = 16;
  localparam int unsigned CORR_NS_W = 32;
  localparam int unsigned CORR_W = CORR_NS_W + Q16_W;
  localparam int unsigned DELAY_W = NS_W + Q16_W;
  localparam int unsigned GAIN_MANT_W = 16;
  localparam int unsigned GAIN_SHIFT_W = 6;
  localparam int unsigned GAIN_SHIFT_MAX = 47;
  localparam int unsigned STEP_THRESHOLD_W = 24;
  localparam int unsigned LOCK_THRESHOLD_W = 16;
  localparam int unsigned LOCK_COUNT_W = 8;
  localparam int unsigned HOLDOVER_W = 24;
  localparam int unsigned HOLDOVER_UNIT_W = 10;
  localparam int unsigned OFFSET_Q16_W = STEP_THRESHOLD_W + Q16_W + 1;
  localparam int unsigned PRODUCT_W = OFFSET_Q16_W + GAIN_MANT_W;
  localparam int unsigned DROP_COUNT_W = 16;
  localparam int unsigned LAST_OFFSET_W = 32;
  localparam int signed CORR_NS_LIMIT = 999_999_999;

  // Pulse per second
  localparam int unsigned PPS_WIDTH_W = 24;

  // Register reset values
  localparam logic [31:0] PTP_ID_VALUE = 32'h5054_0100;
  localparam logic [NOMINAL_NS_W-1:0] NOMINAL_NS_RESET = 4'd1;
  localparam logic [FRAC_W-1:0] NOMINAL_FRAC_RESET = 32'hE000_0000;
  localparam logic [CLAMP_W-1:0] CLAMP_RESET = 26'd4_026_532;
  localparam logic [PPS_WIDTH_W-1:0] PPS_WIDTH_RESET = 24'd53_333;
  localparam logic [GAIN_MANT_W-1:0] KP_MANT_RESET = 16'd32_212;
  localparam logic [GAIN_SHIFT_W-1:0] KP_SHIFT_RESET = 6'd14;
  localparam logic [GAIN_MANT_W-1:0] KI_MANT_RESET = 16'd12_885;
  localparam logic [GAIN_SHIFT_W-1:0] KI_SHIFT_RESET = 6'd15;
  localparam logic [STEP_THRESHOLD_W-1:0] STEP_THRESHOLD_RESET = 24'd10_000;
  localparam logic [LOCK_THRESHOLD_W-1:0] LOCK_THRESHOLD_RESET = 16'd16;
  localparam logic [LOCK_COUNT_W-1:0] LOCK_COUNT_RESET = 8'd8;
  localparam logic [HOLDOVER_W-1:0] HOLDOVER_TIMEOUT_RESET = 24'd128;
  localparam logic [HOLDOVER_W-1:0] HOLDOVER_LIMIT_RESET = 24'd520_834;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_APB_ERR = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_PARAMS = 12'h018;
  localparam logic [11:0] REG_TIME_SEC_LO = 12'h020;
  localparam logic [11:0] REG_TIME_SEC_HI = 12'h024;
  localparam logic [11:0] REG_TIME_NS = 12'h028;
  localparam logic [11:0] REG_CLOCK_CMD = 12'h02C;
  localparam logic [11:0] REG_NOMINAL_FRAC = 12'h030;
  localparam logic [11:0] REG_NOMINAL_NS = 12'h034;
  localparam logic [11:0] REG_ADJUST = 12'h038;
  localparam logic [11:0] REG_ADJUST_IN_FORCE = 12'h03C;
  localparam logic [11:0] REG_CLAMP = 12'h040;
  localparam logic [11:0] REG_NOW_NS = 12'h044;
  localparam logic [11:0] REG_NOW_SEC_LO = 12'h048;
  localparam logic [11:0] REG_NOW_SEC_HI = 12'h04C;
  localparam logic [11:0] REG_PPS_WIDTH = 12'h050;
  localparam logic [11:0] REG_KP = 12'h060;
  localparam logic [11:0] REG_KI = 12'h064;
  localparam logic [11:0] REG_STEP_THRESHOLD = 12'h068;
  localparam logic [11:0] REG_LOCK_THRESHOLD = 12'h06C;
  localparam logic [11:0] REG_LOCK_COUNT = 12'h070;
  localparam logic [11:0] REG_HOLDOVER_TIMEOUT = 12'h074;
  localparam logic [11:0] REG_HOLDOVER_LIMIT = 12'h078;
  localparam logic [11:0] REG_SLAVE = 12'h07C;
  localparam logic [11:0] REG_SAMPLE_SEC_LO = 12'h080;
  localparam logic [11:0] REG_SAMPLE_SEC_HI = 12'h084;
  localparam logic [11:0] REG_SAMPLE_NS = 12'h088;
  localparam logic [11:0] REG_SAMPLE_CORR_NS = 12'h08C;
  localparam logic [11:0] REG_SAMPLE_CORR_FRAC = 12'h090;
  localparam logic [11:0] REG_SAMPLE_DELAY_NS = 12'h094;
  localparam logic [11:0] REG_SAMPLE_DELAY_FRAC = 12'h098;
  localparam logic [11:0] REG_SAMPLE_SEQ = 12'h09C;
  localparam logic [11:0] REG_OVERFLOW_COUNT = 12'h0A0;
  localparam logic [11:0] REG_SERVO_DROPS = 12'h0A4;
  localparam logic [11:0] REG_LAST_OFFSET = 12'h0A8;
  localparam logic [11:0] REG_REC0 = 12'h0C0;
  localparam logic [11:0] REG_REC1 = 12'h0C4;
  localparam logic [11:0] REG_REC2 = 12'h0C8;
  localparam logic [11:0] REG_REC3 = 12'h0CC;
  localparam logic [11:0] REG_COMP_BASE = 12'h100;
  localparam logic [11:0] REG_MISS_BASE = 12'h180;

  // STATUS bits
  localparam int unsigned STATUS_TIME_VALID = 0;
  localparam int unsigned STATUS_SERVO_ON = 1;
  localparam int unsigned STATUS_LOCKED = 2;
  localparam int unsigned STATUS_HOLDOVER = 3;
  localparam int unsigned STATUS_CMD_BUSY = 4;
  localparam int unsigned STATUS_NOMINAL_BUSY = 5;
  localparam int unsigned STATUS_SAMPLE_BUSY = 6;
  localparam int unsigned STATUS_STEP_COUNT_LSB = 8;
  localparam int unsigned STATUS_REC_COUNT_LSB = 16;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_BITS = 8;
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;
  localparam int unsigned IRQ_STEP = 2;
  localparam int unsigned IRQ_LOCK_GAINED = 3;
  localparam int unsigned IRQ_LOCK_LOST = 4;
  localparam int unsigned IRQ_HOLDOVER = 5;
  localparam int unsigned IRQ_INVALID = 6;
  localparam int unsigned IRQ_DROP = 7;

  // Record word fields
  localparam int unsigned REC0_DOMAIN_LSB = 16;
  localparam int unsigned REC0_MSG_TYPE_LSB = 24;
  localparam int unsigned REC0_PORT_LSB = 28;
  localparam int unsigned REC0_VALID = 31;
  localparam int unsigned REC2_TX = 16;

  // APB refusal codes
  localparam int unsigned APB_ERR_W = 4;
  typedef enum logic [APB_ERR_W-1:0] {
    PERR_NONE      = 4'd0,
    PERR_BUSY      = 4'd1,
    PERR_OPCODE    = 4'd2,
    PERR_RANGE     = 4'd3,
    PERR_STRB      = 4'd4,
    PERR_ADDR      = 4'd5,
    PERR_SERVO_ON  = 4'd6,
    PERR_SERVO_OFF = 4'd7
  } ptp_apb_err_e;

  // Clock command opcodes of CLOCK_CMD
  typedef enum logic [1:0] {
    CMD_OP_NONE     = 2'd0,
    CMD_OP_SET      = 2'd1,
    CMD_OP_STEP_FWD = 2'd2,
    CMD_OP_STEP_BWD = 2'd3
  } ptp_cmd_op_e;

  // Clock input kinds
  typedef enum logic {
    CLK_SET  = 1'b0,
    CLK_STEP = 1'b1
  } ptp_clock_op_e;

  // Time of day, without the fraction
  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } ptp_time_t;

  // Step as sign and magnitude
  typedef struct packed {
    logic             negative;
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } ptp_step_t;

  // Set or step from software
  typedef struct packed {
    ptp_clock_op_e    op;
    logic             negative;
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } ptp_clock_cmd_t;

  // Frame report, event_num in the top bits
  typedef struct packed {
    logic [EVENT_NUM_W-1:0] event_num;
    logic                   is_event;
    logic [MSG_TYPE_W-1:0]  msg_type;
    logic [DOMAIN_W-1:0]    domain;
    logic [SEQ_ID_W-1:0]    seq_id;
  } ptp_report_t;

  // Record of an event message
  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic                    tx;
    logic [MSG_TYPE_W-1:0]   msg_type;
    logic [DOMAIN_W-1:0]     domain;
    logic [SEQ_ID_W-1:0]     seq_id;
    logic [SEC_W-1:0]        sec;
    logic [NS_W-1:0]         ns;
    logic [STEP_COUNT_W-1:0] step_count;
  } ptp_record_t;

  // Record as stored in the FIFO, without the step count
  localparam int unsigned RECORD_W = $bits(ptp_record_t);
  localparam int unsigned FIFO_WORD_W = RECORD_W - STEP_COUNT_W;

  // Follow_Up sample
  typedef struct packed {
    logic [SEC_W-1:0]    origin_sec;
    logic [NS_W-1:0]     origin_ns;
    logic [CORR_W-1:0]   corr;
    logic [DELAY_W-1:0]  delay;
    logic [SEQ_ID_W-1:0] seq_id;
  } ptp_sample_t;

  // Servo configuration
  typedef struct packed {
    logic [GAIN_MANT_W-1:0]      kp_mant;
    logic [GAIN_SHIFT_W-1:0]     kp_shift;
    logic [GAIN_MANT_W-1:0]      ki_mant;
    logic [GAIN_SHIFT_W-1:0]     ki_shift;
    logic [STEP_THRESHOLD_W-1:0] step_threshold;
    logic [LOCK_THRESHOLD_W-1:0] lock_threshold;
    logic [LOCK_COUNT_W-1:0]     lock_count;
    logic [HOLDOVER_W-1:0]       holdover_timeout;
    logic [HOLDOVER_W-1:0]       holdover_limit;
    logic [PORT_W-1:0]           slave_port;
    logic [DOMAIN_W-1:0]         slave_domain;
  } ptp_servo_cfg_t;

  // Servo event pulses
  typedef struct packed {
    logic step;
    logic lock_gained;
    logic lock_lost;
    logic holdover;
    logic invalid;
    logic drop;
  } ptp_servo_event_t;

endpackage
