// Saguenay-TAS shared types

package sag_pkg;

  // Sizes
  localparam int unsigned PORTS_MAX = 8;
  localparam int unsigned CLASSES = 8;
  localparam int unsigned GCL_DEPTH = 256;
  localparam int unsigned SLOT_NS = 256;
  localparam int unsigned CYCLE_NS = 8_000_000;
  localparam int unsigned SLOTS = 31_250;
  localparam int unsigned OCC_WORDS = 489;
  localparam int unsigned OCC_LAST_BITS = 18;
  localparam int unsigned MAX_INST = 16;
  localparam int unsigned TIME_LEAD = 8;
  localparam int unsigned NS_PER_SEC = 1_000_000_000;
  localparam int unsigned HYPER_PER_SEC = 125;

  // Cycles from a filter table read to the placement record read of one request
  localparam int unsigned FLT_REC_LAG = 19;

  // Widths
  localparam int unsigned POS_W = 23;
  localparam int unsigned SLOT_W = 15;
  localparam int unsigned OCC_ADDR_W = 9;
  localparam int unsigned GCL_ADDR_W = 8;
  localparam int unsigned GCL_CNT_W = 9;
  localparam int unsigned BYTES_W = 11;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned INST_W = 4;
  localparam int unsigned L_W = 6;
  localparam int unsigned PCODE_W = 3;
  localparam int unsigned ITEM_W = 64;
  localparam int unsigned FAULT_W = 8;
  localparam int unsigned CNT32_W = 32;

  // Limits
  localparam int unsigned MIN_BYTES = 64;
  localparam int unsigned MAX_BYTES = 1522;
  localparam int unsigned MIN_HOLD_ADVANCE = 64;
  localparam int unsigned MIN_SWITCH_MARGIN = 4096;
  localparam int unsigned MAX_SWITCH_MARGIN = 4_000_000;
  localparam int unsigned HOLD_EDGE_NS = 64;
  localparam int unsigned MIN_START_GUARD = 16;
  localparam int unsigned MAX_GUARD_NS = 2047;

  // Commit modes
  typedef enum logic [1:0] {
    MODE_FULL   = 2'd0,
    MODE_ADD    = 2'd1,
    MODE_REMOVE = 2'd2,
    MODE_CANCEL = 2'd3
  } mode_e;

  // Commit fault codes
  typedef enum logic [FAULT_W-1:0] {
    F_NONE          = 8'd0,
    F_GEN           = 8'd1,
    F_TORN          = 8'd2,
    F_CONFIG        = 8'd3,
    F_STALE         = 8'd4,
    F_MODIFIED      = 8'd5,
    F_ADD_STATE     = 8'd6,
    F_REMOVE_STATE  = 8'd7,
    F_PORT_RANGE    = 8'd8,
    F_MASK          = 8'd9,
    F_PORT_DISABLED = 8'd10,
    F_CLASS         = 8'd11,
    F_BYTES         = 8'd12,
    F_PERIOD        = 8'd13,
    F_OFFSET        = 8'd14,
    F_BOUND_LOW     = 8'd15,
    F_BOUND_HIGH    = 8'd16,
    F_CRC           = 8'd17,
    F_LOAD          = 8'd18,
    F_DUP_ID        = 8'd19,
    F_UNPLACED      = 8'd20,
    F_OVERFLOW      = 8'd21
  } fault_e;

  // APB refusal reasons
  typedef enum logic [7:0] {
    ERR_NONE    = 8'd0,
    ERR_BUSY    = 8'd1,
    ERR_PENDING = 8'd2,
    ERR_ADDR    = 8'd3,
    ERR_CANCEL  = 8'd4,
    ERR_STRB    = 8'd5
  } apb_err_e;

  // Filter drop reasons
  typedef enum logic [3:0] {
    R_PASS        = 4'd0,
    R_UNMATCHED   = 4'd1,
    R_INACTIVE    = 4'd2,
    R_BLOCKED     = 4'd3,
    R_WRONG_PORT  = 4'd4,
    R_TOO_LONG    = 4'd5,
    R_GATE_CLOSED = 4'd6,
    R_DUPLICATE   = 4'd7,
    R_SWITCHED    = 4'd8
  } reason_e;

  // Read-back targets
  typedef enum logic [3:0] {
    RB_GCL      = 4'd0,
    RB_FILTER   = 4'd1,
    RB_RECORD   = 4'd2,
    RB_COUNTERS = 4'd3
  } rb_target_e;

  // Register offsets
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_CTRL = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_COMMIT = 16'h000C;
  localparam logic [15:0] A_COMMIT_CRC = 16'h0010;
  localparam logic [15:0] A_CHANGE_NS = 16'h0014;
  localparam logic [15:0] A_CHANGE_SEC_LO = 16'h0018;
  localparam logic [15:0] A_CHANGE_SEC_HI = 16'h001C;
  localparam logic [15:0] A_LAST_GEN = 16'h0020;
  localparam logic [15:0] A_FAULT = 16'h0024;
  localparam logic [15:0] A_FAULT_CLASSES = 16'h0028;
  localparam logic [15:0] A_COMMIT_CYCLES = 16'h002C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] A_APB_ERR = 16'h0038;
  localparam logic [15:0] A_PORT_ENABLE = 16'h0040;
  localparam logic [15:0] A_ARRIVAL_EARLY = 16'h0048;
  localparam logic [15:0] A_ARRIVAL_LATE = 16'h004C;
  localparam logic [15:0] A_FWD_LATENCY = 16'h0050;
  localparam logic [15:0] A_START_GUARD = 16'h0054;
  localparam logic [15:0] A_HOLD_ADVANCE = 16'h0058;
  localparam logic [15:0] A_SWITCH_MARGIN = 16'h005C;
  localparam logic [15:0] A_BASE_NS = 16'h0060;
  localparam logic [15:0] A_NOMINAL_INC = 16'h0064;
  localparam logic [15:0] A_INC_RANGE = 16'h0068;
  localparam logic [15:0] A_HOLDOVER = 16'h006C;
  localparam logic [15:0] A_BLOCK_THRESHOLD = 16'h0070;
  localparam logic [15:0] A_UNBLOCK = 16'h0074;
  localparam logic [15:0] A_LATE_COUNT = 16'h0078;
  localparam logic [15:0] A_STEP_COUNT = 16'h007C;
  localparam logic [15:0] A_SWITCH_COUNT = 16'h0080;
  localparam logic [15:0] A_RB_ADDR = 16'h0084;
  localparam logic [15:0] A_RB_DATA = 16'h0088;
  localparam logic [15:0] A_PORT_CFG = 16'h00C0;
  localparam logic [15:0] A_LOAD_CEILING = 16'h00E0;
  localparam logic [15:0] A_ENTRY_COUNT = 16'h0100;
  localparam logic [15:0] A_OVERRUN_COUNT = 16'h0120;
  localparam logic [15:0] A_UNMATCHED_DROPS = 16'h0140;
  localparam logic [15:0] A_UNPLACED = 16'h0180;
  localparam logic [15:0] A_DESC = 16'h1000;

  // Register reset values
  localparam logic [31:0] ID_VALUE = 32'h5341_4701;
  localparam logic [31:0] RST_NOMINAL_INC = 32'h01E0_418A;
  localparam logic [31:0] RST_PORT_CFG = 32'hFF00_00FF;

  // Descriptor entry, four APB words
  typedef struct packed {
    logic        valid;
    logic [10:0] rsvd3;
    logic [19:0] bound_ns;
    logic [8:0]  rsvd2;
    logic [22:0] offset_ns;
    logic        rsvd1c;
    logic [2:0]  crit;
    logic        rsvd1b;
    logic [10:0] bytes;
    logic [1:0]  rsvd1a;
    logic [13:0] period_us;
    logic        rsvd0b;
    logic [2:0]  cls;
    logic        rsvd0a;
    logic [2:0]  ingress;
    logic [7:0]  egress;
    logic [15:0] id;
  } desc_t;

  // Gate control list entry
  typedef struct packed {
    logic [7:0]       gate;
    logic             rsvd_b;
    logic [POS_W-1:0] rise_ns;
    logic [5:0]       rsvd_a;
    logic             rise;
    logic             hold;
    logic             rsvd_s;
    logic [POS_W-1:0] start_ns;
  } gcl_entry_t;

  // Stream whose window holds the first or the last slot of a list
  typedef struct packed {
    logic               valid;
    logic [CLASS_W-1:0] cls;
    logic [7:0]         idx;
  } owner_t;

  // Filter table entry
  typedef struct packed {
    logic [11:0]        rsvd;
    logic [PCODE_W-1:0] pcode;
    logic [POS_W-1:0]   offset_ns;
    logic [BYTES_W-1:0] bytes;
    logic [2:0]         cls;
    logic [7:0]         egress;
    logic [2:0]         ingress;
    logic               active;
  } ft_entry_t;

  // Port configuration register
  typedef struct packed {
    logic [7:0] express;
    logic [7:0] sched;
    logic [7:0] safe;
    logic [7:0] dflt;
  } port_cfg_t;

  // Configuration registers
  typedef struct packed {
    logic                             partial;
    logic [PORTS_MAX-1:0]             port_enable;
    logic [15:0]                      arrival_early;
    logic [15:0]                      arrival_late;
    logic [15:0]                      fwd_latency;
    logic [10:0]                      start_guard;
    logic [15:0]                      hold_advance;
    logic [POS_W-1:0]                 switch_margin;
    logic [29:0]                      base_ns;
    logic [31:0]                      nominal_inc;
    logic [7:0]                       inc_min;
    logic [7:0]                       inc_max;
    logic [31:0]                      holdover;
    logic [7:0]                       block_threshold;
    port_cfg_t [PORTS_MAX-1:0]        port_cfg;
    logic [PORTS_MAX-1:0][SLOT_W-1:0] load_ceiling;
  } cfg_t;

  // PTP time
  typedef struct packed {
    logic [47:0] sec;
    logic [29:0] ns;
  } ptp_t;

  // Filter request and response
  typedef struct packed {
    logic               match;
    logic [7:0]         handle;
    logic [2:0]         cls;
    logic [BYTES_W-1:0] len;
    logic [31:0]        ts_ns;
  } flt_req_t;

  typedef struct packed {
    logic                             pass;
    logic [3:0]                       reason;
    logic [7:0]                       egress;
    logic [2:0]                       cls;
    logic [PORTS_MAX-1:0][SLOT_W-1:0] elig;
  } flt_rsp_t;

  // Derived stream quantities
  function automatic logic [PCODE_W-1:0] period_code(input logic [13:0] period_us);
    unique case (period_us)
      14'd500:  return 3'd0;
      14'd1000: return 3'd1;
      14'd2000: return 3'd2;
      14'd4000: return 3'd3;
      default:  return 3'd4;
    endcase
  endfunction

  function automatic logic period_ok(input logic [13:0] period_us);
    return period_us == 14'd500 || period_us == 14'd1000 || period_us == 14'd2000
        || period_us == 14'd4000 || period_us == 14'd8000;
  endfunction

  // Window length in slots, ceil((8 * (bytes + 20) + guard) / 256)
  function automatic logic [L_W-1:0] window_slots(input logic [BYTES_W-1:0] bytes,
                                                  input logic [10:0] guard);
    logic [15:0] ns;
    ns = ({2'b00, bytes, 3'b000} + 16'd160) + {5'd0, guard} + 16'd255;
    return ns[13:8];
  endfunction

  // Earliest queue time after release, ARRIVAL_LATE + 8 * (bytes + 8) + FWD_LATENCY
  function automatic logic [17:0] queue_delay(input logic [BYTES_W-1:0] bytes,
                                              input logic [15:0] late, input logic [15:0] fwd);
    return {2'b00, late} + {2'b00, fwd} + {4'd0, bytes, 3'b000} + 18'd64;
  endfunction

endpackage
