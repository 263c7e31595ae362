// gPTP registers

module sag_ptp_regs
  import sag_ptp_pkg::*;
#(
    parameter int unsigned PORTS      = 8,
    parameter int unsigned FIFO_DEPTH = 64,
    parameter int unsigned SYNC_SLOTS = 4,
    parameter int unsigned SOURCES    = 2 * PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // Clock control
    output logic                             o_clock_cmd_valid,
    output ptp_clock_cmd_t                   o_clock_cmd,
    output logic                             o_nominal_valid,
    output logic           [  NOMINAL_W-1:0] o_nominal,
    output logic                             o_adjust_valid,
    output logic signed    [      ADJ_W-1:0] o_adjust,
    output logic           [PPS_WIDTH_W-1:0] o_pps_width,

    // Clock state
    input ptp_time_t                      i_time,
    input logic                           i_time_valid,
    input logic        [STEP_COUNT_W-1:0] i_step_count,
    input logic signed [       ADJ_W-1:0] i_adjust_in_force,
    input logic        [            31:0] i_clamp,
    input logic                           i_cmd_busy,
    input logic                           i_nominal_busy,

    // Servo control
    output logic           o_servo_enable,
    output ptp_servo_cfg_t o_servo_cfg,
    output logic           o_slave_write,
    output logic           o_sample_valid,
    output ptp_sample_t    o_sample,

    // Servo state
    input logic                                 i_busy,
    input logic                                 i_locked,
    input logic                                 i_holdover,
    input logic             [ DROP_COUNT_W-1:0] i_miss_count,
    input logic             [ DROP_COUNT_W-1:0] i_stale_count,
    input logic signed      [LAST_OFFSET_W-1:0] i_last_offset,
    input ptp_servo_event_t                     i_event,

    // Record store
    output logic                               o_pop,
    input  logic                               i_pop_done,
    input  logic                               i_pop_hit,
    input  ptp_record_t                        i_pop_record,
    input  logic        [     REC_COUNT_W-1:0] i_count,
    input  logic        [OVERFLOW_COUNT_W-1:0] i_overflow_count,
    input  logic                               i_record_event,
    input  logic                               i_overflow_event,

    // Time-stamp units
    output logic [SOURCES-1:0][      COMP_W-1:0] o_comp,
    input  logic [SOURCES-1:0][MISS_COUNT_W-1:0] i_report_miss,
    input  logic [SOURCES-1:0][MISS_COUNT_W-1:0] i_capture_miss
);

  localparam int unsigned WORD_W = 10;
  localparam int unsigned SOURCE_FIELD_W = 5;
  localparam logic [31:0] PARAMS_VALUE = {12'd0, 4'(SYNC_SLOTS), 12'(FIFO_DEPTH), 4'(PORTS)};
  localparam logic [29:0] NS_LIMIT = NS_PER_SEC;
  localparam logic signed [31:0] CORR_MAX = 32'(CORR_NS_LIMIT);
  localparam logic signed [31:0] CORR_MIN = -32'(CORR_NS_LIMIT);

  // Word addresses
  localparam logic [WORD_W-1:0] W_ID = REG_ID[11:2];
  localparam logic [WORD_W-1:0] W_CTRL = REG_CTRL[11:2];
  localparam logic [WORD_W-1:0] W_STATUS = REG_STATUS[11:2];
  localparam logic [WORD_W-1:0] W_APB_ERR = REG_APB_ERR[11:2];
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = REG_IRQ_STATUS[11:2];
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = REG_IRQ_ENABLE[11:2];
  localparam logic [WORD_W-1:0] W_PARAMS = REG_PARAMS[11:2];
  localparam logic [WORD_W-1:0] W_TIME_SEC_LO = REG_TIME_SEC_LO[11:2];
  localparam logic [WORD_W-1:0] W_TIME_SEC_HI = REG_TIME_SEC_HI[11:2];
  localparam logic [WORD_W-1:0] W_TIME_NS = REG_TIME_NS[11:2];
  localparam logic [WORD_W-1:0] W_CLOCK_CMD = REG_CLOCK_CMD[11:2];
  localparam logic [WORD_W-1:0] W_NOMINAL_FRAC = REG_NOMINAL_FRAC[11:2];
  localparam logic [WORD_W-1:0] W_NOMINAL_NS = REG_NOMINAL_NS[11:2];
  localparam logic [WORD_W-1:0] W_ADJUST = REG_ADJUST[11:2];
  localparam logic [WORD_W-1:0] W_ADJUST_IN_FORCE = REG_ADJUST_IN_FORCE[11:2];
  localparam logic [WORD_W-1:0] W_CLAMP = REG_CLAMP[11:2];
  localparam logic [WORD_W-1:0] W_NOW_NS = REG_NOW_NS[11:2];
  localparam logic [WORD_W-1:0] W_NOW_SEC_LO = REG_NOW_SEC_LO[11:2];
  localparam logic [WORD_W-1:0] W_NOW_SEC_HI = REG_NOW_SEC_HI[11:2];
  localparam logic [WORD_W-1:0] W_PPS_WIDTH = REG_PPS_WIDTH[11:2];
  localparam logic [WORD_W-1:0] W_KP = REG_KP[11:2];
  localparam logic [WORD_W-1:0] W_KI = REG_KI[11:2];
  localparam logic [WORD_W-1:0] W_STEP_THRESHOLD = REG_STEP_THRESHOLD[11:2];
  localparam logic [WORD_W-1:0] W_LOCK_THRESHOLD = REG_LOCK_THRESHOLD[11:2];
  localparam logic [WORD_W-1:0] W_LOCK_COUNT = REG_LOCK_COUNT[11:2];
  localparam logic [WORD_W-1:0] W_HOLDOVER_TIMEOUT = REG_HOLDOVER_TIMEOUT[11:2];
  localparam logic [WORD_W-1:0] W_HOLDOVER_LIMIT = REG_HOLDOVER_LIMIT[11:2];
  localparam logic [WORD_W-1:0] W_SLAVE = REG_SLAVE[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_SEC_LO = REG_SAMPLE_SEC_LO[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_SEC_HI = REG_SAMPLE_SEC_HI[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_NS = REG_SAMPLE_NS[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_CORR_NS = REG_SAMPLE_CORR_NS[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_CORR_FRAC = REG_SAMPLE_CORR_FRAC[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_DELAY_NS = REG_SAMPLE_DELAY_NS[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_DELAY_FRAC = REG_SAMPLE_DELAY_FRAC[11:2];
  localparam logic [WORD_W-1:0] W_SAMPLE_SEQ = REG_SAMPLE_SEQ[11:2];
  localparam logic [WORD_W-1:0] W_OVERFLOW_COUNT = REG_OVERFLOW_COUNT[11:2];
  localparam logic [WORD_W-1:0] W_SERVO_DROPS = REG_SERVO_DROPS[11:2];
  localparam logic [WORD_W-1:0] W_LAST_OFFSET = REG_LAST_OFFSET[11:2];
  localparam logic [WORD_W-1:0] W_REC0 = REG_REC0[11:2];
  localparam logic [WORD_W-1:0] W_REC1 = REG_REC1[11:2];
  localparam logic [WORD_W-1:0] W_REC2 = REG_REC2[11:2];
  localparam logic [WORD_W-1:0] W_REC3 = REG_REC3[11:2];
  localparam logic [WORD_W-SOURCE_FIELD_W-1:0] W_COMP_BLOCK = REG_COMP_BASE[11:7];
  localparam logic [WORD_W-SOURCE_FIELD_W-1:0] W_MISS_BLOCK = REG_MISS_BASE[11:7];

  // Transfer decode
  logic                                            take;
  logic           [        WORD_W-1:0]             word;
  logic           [SOURCE_FIELD_W-1:0]             source_field;
  logic                                            source_hit;
  logic           [      SOURCE_W-1:0]             source;
  logic                                            comp_hit;
  logic                                            miss_hit;
  logic                                            mapped;
  logic                                            writable;
  logic           [              31:0]             read_data;
  ptp_apb_err_e                                    err;
  logic                                            accept;
  logic                                            write_ok;
  logic                                            range_bad;
  logic                                            sample_bad;

  // APB answer
  logic                                            pready_r;
  logic                                            pslverr_r;
  logic           [              31:0]             prdata_r;
  ptp_apb_err_e                                    apb_err_r;
  logic           [               1:0]             rec_wait_r;
  logic                                            pop_r;

  // Registers
  logic                                            servo_enable_r;
  logic           [      IRQ_BITS-1:0]             irq_status_r;
  logic           [      IRQ_BITS-1:0]             irq_enable_r;
  logic           [      IRQ_BITS-1:0]             irq_event;
  logic                                            irq_r;
  logic           [              31:0]             time_sec_lo_r;
  logic           [              15:0]             time_sec_hi_r;
  logic           [          NS_W-1:0]             time_ns_r;
  logic           [               1:0]             clock_cmd_r;
  logic           [        FRAC_W-1:0]             nominal_frac_r;
  logic           [  NOMINAL_NS_W-1:0]             nominal_ns_r;
  logic signed    [         ADJ_W-1:0]             adjust_r;
  logic           [         SEC_W-1:0]             now_sec_r;
  logic           [   PPS_WIDTH_W-1:0]             pps_width_r;
  ptp_servo_cfg_t                                  cfg_r;
  logic           [              31:0]             sample_sec_lo_r;
  logic           [              15:0]             sample_sec_hi_r;
  logic           [          NS_W-1:0]             sample_ns_r;
  logic signed    [     CORR_NS_W-1:0]             sample_corr_ns_r;
  logic           [         Q16_W-1:0]             sample_corr_frac_r;
  logic           [          NS_W-1:0]             sample_delay_ns_r;
  logic           [         Q16_W-1:0]             sample_delay_frac_r;
  logic           [      SEQ_ID_W-1:0]             sample_seq_r;
  logic           [       SOURCES-1:0][COMP_W-1:0] comp_r;
  logic           [               3:1][      31:0] rec_words_r;
  logic           [               3:0][      31:0] pop_words;

  // Pulses to the other units
  logic                                            clock_cmd_valid_r;
  ptp_clock_cmd_t                                  clock_cmd_out_r;
  logic                                            nominal_valid_r;
  logic           [     NOMINAL_W-1:0]             nominal_out_r;
  logic                                            adjust_valid_r;
  logic                                            slave_write_r;
  logic                                            sample_valid_r;
  ptp_sample_t                                     sample_out_r;

  // Take a transfer in its setup cycle, unless a record read waits
  assign take         = i_psel && !i_penable && (rec_wait_r == '0);
  assign word         = i_paddr[11:2];

  // Find the source of a per-source register
  assign source_field = word[SOURCE_FIELD_W-1:0];
  assign source       = SOURCE_W'(source_field[SOURCE_W-1:0]);
  assign source_hit   = !source_field[SOURCE_FIELD_W-1] && (32'(source) < SOURCES);
  assign comp_hit     = (word[WORD_W-1:SOURCE_FIELD_W] == W_COMP_BLOCK) && source_hit;
  assign miss_hit     = (word[WORD_W-1:SOURCE_FIELD_W] == W_MISS_BLOCK) && source_hit;

  // Decode the map
  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    case (word)
      W_ID, W_STATUS, W_APB_ERR, W_PARAMS, W_ADJUST_IN_FORCE, W_CLAMP, W_NOW_NS, W_NOW_SEC_LO,
          W_NOW_SEC_HI, W_OVERFLOW_COUNT, W_SERVO_DROPS, W_LAST_OFFSET, W_REC0, W_REC1,
          W_REC2, W_REC3: begin
        writable = 1'b0;
      end
      W_CTRL, W_IRQ_STATUS, W_IRQ_ENABLE, W_TIME_SEC_LO, W_TIME_SEC_HI, W_TIME_NS, W_CLOCK_CMD,
          W_NOMINAL_FRAC, W_NOMINAL_NS, W_ADJUST, W_PPS_WIDTH, W_KP, W_KI, W_STEP_THRESHOLD,
          W_LOCK_THRESHOLD, W_LOCK_COUNT, W_HOLDOVER_TIMEOUT, W_HOLDOVER_LIMIT, W_SLAVE,
          W_SAMPLE_SEC_LO, W_SAMPLE_SEC_HI, W_SAMPLE_NS, W_SAMPLE_CORR_NS, W_SAMPLE_CORR_FRAC,
          W_SAMPLE_DELAY_NS, W_SAMPLE_DELAY_FRAC, W_SAMPLE_SEQ: begin
        writable = 1'b1;
      end
      default: begin
        mapped   = comp_hit || miss_hit;
        writable = comp_hit;
      end
    endcase
  end

  // Check the sample words latched by SAMPLE_SEQ
  assign sample_bad = (sample_ns_r >= NS_LIMIT) || (sample_delay_ns_r >= NS_LIMIT) ||
      (sample_corr_ns_r > CORR_MAX) || (sample_corr_ns_r < CORR_MIN);

  // Check the value of a write
  always_comb begin
    range_bad = 1'b0;
    case (word)
      W_CLOCK_CMD: begin
        range_bad = (time_ns_r >= NS_LIMIT) || ((i_pwdata[1:0] != CMD_OP_SET) && time_sec_hi_r[15]);
      end
      W_NOMINAL_NS: range_bad = (i_pwdata[NOMINAL_NS_W-1:0] == '0) && (nominal_frac_r == '0);
      W_KP, W_KI: range_bad = i_pwdata[21:16] > 6'(GAIN_SHIFT_MAX);
      W_STEP_THRESHOLD, W_HOLDOVER_TIMEOUT, W_HOLDOVER_LIMIT, W_PPS_WIDTH: begin
        range_bad = (i_pwdata[23:0] == '0);
      end
      W_LOCK_THRESHOLD: range_bad = (i_pwdata[15:0] == '0);
      W_LOCK_COUNT: range_bad = (i_pwdata[7:0] == '0);
      W_SLAVE: range_bad = (32'(i_pwdata[PORT_W-1:0]) >= PORTS);
      W_SAMPLE_SEQ: range_bad = sample_bad;
      default: range_bad = 1'b0;
    endcase
  end

  // Refuse in the stated order
  always_comb begin
    err = PERR_NONE;
    if (i_pwrite && (i_pstrb != 4'hf)) begin
      err = PERR_STRB;
    end else if (!mapped || (i_pwrite && !writable)) begin
      err = PERR_ADDR;
    end else if (i_pwrite && (((word == W_CLOCK_CMD) && i_cmd_busy) ||
                              ((word == W_NOMINAL_NS) && i_nominal_busy) ||
                              ((word == W_SAMPLE_SEQ) && i_busy))) begin
      err = PERR_BUSY;
    end else if (i_pwrite && (word == W_CLOCK_CMD) && (i_pwdata[1:0] == CMD_OP_NONE)) begin
      err = PERR_OPCODE;
    end else if (i_pwrite && range_bad) begin
      err = PERR_RANGE;
    end else if (i_pwrite && (word == W_ADJUST) && servo_enable_r) begin
      err = PERR_SERVO_ON;
    end else if (i_pwrite && (word == W_SAMPLE_SEQ) && !servo_enable_r) begin
      err = PERR_SERVO_OFF;
    end
  end

  assign accept   = take && (err == PERR_NONE);
  assign write_ok = accept && i_pwrite;

  // Select the read word of the setup cycle
  always_comb begin
    read_data = '0;
    case (word)
      W_ID: read_data = PTP_ID_VALUE;
      W_CTRL: read_data = 32'(servo_enable_r);
      W_STATUS: begin
        read_data[STATUS_TIME_VALID] = i_time_valid;
        read_data[STATUS_SERVO_ON] = servo_enable_r;
        read_data[STATUS_LOCKED] = i_locked;
        read_data[STATUS_HOLDOVER] = i_holdover;
        read_data[STATUS_CMD_BUSY] = i_cmd_busy;
        read_data[STATUS_NOMINAL_BUSY] = i_nominal_busy;
        read_data[STATUS_SAMPLE_BUSY] = i_busy;
        read_data[STATUS_STEP_COUNT_LSB+:STEP_COUNT_W] = i_step_count;
        read_data[STATUS_REC_COUNT_LSB+:REC_COUNT_W] = i_count;
      end
      W_APB_ERR: read_data = 32'(apb_err_r);
      W_IRQ_STATUS: read_data = 32'(irq_status_r);
      W_IRQ_ENABLE: read_data = 32'(irq_enable_r);
      W_PARAMS: read_data = PARAMS_VALUE;
      W_TIME_SEC_LO: read_data = time_sec_lo_r;
      W_TIME_SEC_HI: read_data = 32'(time_sec_hi_r);
      W_TIME_NS: read_data = 32'(time_ns_r);
      W_CLOCK_CMD: read_data = 32'(clock_cmd_r);
      W_NOMINAL_FRAC: read_data = nominal_frac_r;
      W_NOMINAL_NS: read_data = 32'(nominal_ns_r);
      W_ADJUST: read_data = adjust_r;
      W_ADJUST_IN_FORCE: read_data = i_adjust_in_force;
      W_CLAMP: read_data = i_clamp;
      W_NOW_NS: read_data = 32'(i_time.ns);
      W_NOW_SEC_LO: read_data = now_sec_r[31:0];
      W_NOW_SEC_HI: read_data = 32'(now_sec_r[SEC_W-1:32]);
      W_PPS_WIDTH: read_data = 32'(pps_width_r);
      W_KP: read_data = {10'd0, cfg_r.kp_shift, cfg_r.kp_mant};
      W_KI: read_data = {10'd0, cfg_r.ki_shift, cfg_r.ki_mant};
      W_STEP_THRESHOLD: read_data = 32'(cfg_r.step_threshold);
      W_LOCK_THRESHOLD: read_data = 32'(cfg_r.lock_threshold);
      W_LOCK_COUNT: read_data = 32'(cfg_r.lock_count);
      W_HOLDOVER_TIMEOUT: read_data = 32'(cfg_r.holdover_timeout);
      W_HOLDOVER_LIMIT: read_data = 32'(cfg_r.holdover_limit);
      W_SLAVE: read_data = {16'd0, cfg_r.slave_domain, 5'd0, cfg_r.slave_port};
      W_SAMPLE_SEC_LO: read_data = sample_sec_lo_r;
      W_SAMPLE_SEC_HI: read_data = 32'(sample_sec_hi_r);
      W_SAMPLE_NS: read_data = 32'(sample_ns_r);
      W_SAMPLE_CORR_NS: read_data = sample_corr_ns_r;
      W_SAMPLE_CORR_FRAC: read_data = 32'(sample_corr_frac_r);
      W_SAMPLE_DELAY_NS: read_data = 32'(sample_delay_ns_r);
      W_SAMPLE_DELAY_FRAC: read_data = 32'(sample_delay_frac_r);
      W_SAMPLE_SEQ: read_data = 32'(sample_seq_r);
      W_OVERFLOW_COUNT: read_data = i_overflow_count;
      W_SERVO_DROPS: read_data = {i_stale_count, i_miss_count};
      W_LAST_OFFSET: read_data = i_last_offset;
      W_REC1: read_data = rec_words_r[1];
      W_REC2: read_data = rec_words_r[2];
      W_REC3: read_data = rec_words_r[3];
      default: begin
        if (comp_hit) begin
          read_data = 32'(comp_r[source]);
        end else if (miss_hit) begin
          read_data = {i_capture_miss[source], i_report_miss[source]};
        end
      end
    endcase
  end

  // Answer in the first access cycle, or after two wait states for REC0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r   <= 1'b0;
      pslverr_r  <= 1'b0;
      prdata_r   <= '0;
      apb_err_r  <= PERR_NONE;
      rec_wait_r <= '0;
      pop_r      <= 1'b0;
    end else begin
      pop_r <= accept && !i_pwrite && (word == W_REC0);
      if (accept && !i_pwrite && (word == W_REC0)) begin
        pready_r   <= 1'b0;
        pslverr_r  <= 1'b0;
        rec_wait_r <= 2'd1;
      end else if (rec_wait_r == 2'd1) begin
        rec_wait_r <= 2'd2;
      end else if (rec_wait_r == 2'd2) begin
        pready_r   <= 1'b1;
        pslverr_r  <= 1'b0;
        prdata_r   <= pop_words[0];
        rec_wait_r <= '0;
      end else begin
        pready_r  <= take;
        pslverr_r <= take && (err != PERR_NONE);
        if (take) begin
          prdata_r <= (i_pwrite || (err != PERR_NONE)) ? '0 : read_data;
        end
      end
      if (take && (err != PERR_NONE)) begin
        apb_err_r <= err;
      end
    end
  end

  // Form the read words of a popped record, zero when the FIFO was empty
  always_comb begin
    pop_words = '0;
    if (i_pop_hit) begin
      pop_words[0] = {
        1'b1, i_pop_record.port, i_pop_record.msg_type, i_pop_record.domain, i_pop_record.seq_id
      };
      pop_words[1] = i_pop_record.sec[31:0];
      pop_words[2] = {15'd0, i_pop_record.tx, i_pop_record.sec[SEC_W-1:32]};
      pop_words[3] = 32'(i_pop_record.ns);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_words_r <= '0;
    end else if (i_pop_done) begin
      rec_words_r <= pop_words[3:1];
    end
  end

  // Latch the seconds with a NOW_NS read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_sec_r <= '0;
    end else if (accept && !i_pwrite && (word == W_NOW_NS)) begin
      now_sec_r <= i_time.sec;
    end
  end

  // Control, interrupt enable and clock registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      servo_enable_r <= 1'b0;
      irq_enable_r   <= '0;
      time_sec_lo_r  <= '0;
      time_sec_hi_r  <= '0;
      time_ns_r      <= '0;
      clock_cmd_r    <= '0;
      nominal_frac_r <= NOMINAL_FRAC_RESET;
      nominal_ns_r   <= NOMINAL_NS_RESET;
      adjust_r       <= '0;
      pps_width_r    <= PPS_WIDTH_RESET;
    end else if (write_ok) begin
      case (word)
        W_CTRL: servo_enable_r <= i_pwdata[0];
        W_IRQ_ENABLE: irq_enable_r <= i_pwdata[IRQ_BITS-1:0];
        W_TIME_SEC_LO: time_sec_lo_r <= i_pwdata;
        W_TIME_SEC_HI: time_sec_hi_r <= i_pwdata[15:0];
        W_TIME_NS: time_ns_r <= i_pwdata[NS_W-1:0];
        W_CLOCK_CMD: clock_cmd_r <= i_pwdata[1:0];
        W_NOMINAL_FRAC: nominal_frac_r <= i_pwdata;
        W_NOMINAL_NS: nominal_ns_r <= i_pwdata[NOMINAL_NS_W-1:0];
        W_ADJUST: adjust_r <= i_pwdata;
        W_PPS_WIDTH: pps_width_r <= i_pwdata[PPS_WIDTH_W-1:0];
        default: ;
      endcase
    end
  end

  // Servo registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r                  <= '0;
      cfg_r.kp_mant          <= KP_MANT_RESET;
      cfg_r.kp_shift         <= KP_SHIFT_RESET;
      cfg_r.ki_mant          <= KI_MANT_RESET;
      cfg_r.ki_shift         <= KI_SHIFT_RESET;
      cfg_r.step_threshold   <= STEP_THRESHOLD_RESET;
      cfg_r.lock_threshold   <= LOCK_THRESHOLD_RESET;
      cfg_r.lock_count       <= LOCK_COUNT_RESET;
      cfg_r.holdover_timeout <= HOLDOVER_TIMEOUT_RESET;
      cfg_r.holdover_limit   <= HOLDOVER_LIMIT_RESET;
    end else if (write_ok) begin
      case (word)
        W_KP: begin
          cfg_r.kp_mant  <= i_pwdata[15:0];
          cfg_r.kp_shift <= i_pwdata[21:16];
        end
        W_KI: begin
          cfg_r.ki_mant  <= i_pwdata[15:0];
          cfg_r.ki_shift <= i_pwdata[21:16];
        end
        W_STEP_THRESHOLD: cfg_r.step_threshold <= i_pwdata[STEP_THRESHOLD_W-1:0];
        W_LOCK_THRESHOLD: cfg_r.lock_threshold <= i_pwdata[LOCK_THRESHOLD_W-1:0];
        W_LOCK_COUNT: cfg_r.lock_count <= i_pwdata[LOCK_COUNT_W-1:0];
        W_HOLDOVER_TIMEOUT: cfg_r.holdover_timeout <= i_pwdata[HOLDOVER_W-1:0];
        W_HOLDOVER_LIMIT: cfg_r.holdover_limit <= i_pwdata[HOLDOVER_W-1:0];
        W_SLAVE: begin
          cfg_r.slave_port   <= i_pwdata[PORT_W-1:0];
          cfg_r.slave_domain <= i_pwdata[15:8];
        end
        default: ;
      endcase
    end
  end

  // Sample staging words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_sec_lo_r     <= '0;
      sample_sec_hi_r     <= '0;
      sample_ns_r         <= '0;
      sample_corr_ns_r    <= '0;
      sample_corr_frac_r  <= '0;
      sample_delay_ns_r   <= '0;
      sample_delay_frac_r <= '0;
      sample_seq_r        <= '0;
    end else if (write_ok) begin
      case (word)
        W_SAMPLE_SEC_LO: sample_sec_lo_r <= i_pwdata;
        W_SAMPLE_SEC_HI: sample_sec_hi_r <= i_pwdata[15:0];
        W_SAMPLE_NS: sample_ns_r <= i_pwdata[NS_W-1:0];
        W_SAMPLE_CORR_NS: sample_corr_ns_r <= i_pwdata;
        W_SAMPLE_CORR_FRAC: sample_corr_frac_r <= i_pwdata[Q16_W-1:0];
        W_SAMPLE_DELAY_NS: sample_delay_ns_r <= i_pwdata[NS_W-1:0];
        W_SAMPLE_DELAY_FRAC: sample_delay_frac_r <= i_pwdata[Q16_W-1:0];
        W_SAMPLE_SEQ: sample_seq_r <= i_pwdata[SEQ_ID_W-1:0];
        default: ;
      endcase
    end
  end

  // Compensation of each source
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_r <= '0;
    end else if (write_ok && comp_hit) begin
      comp_r[source] <= i_pwdata[COMP_W-1:0];
    end
  end

  // Pass accepted writes on in cycle S + 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clock_cmd_valid_r <= 1'b0;
      clock_cmd_out_r   <= '0;
      nominal_valid_r   <= 1'b0;
      nominal_out_r     <= {NOMINAL_NS_RESET, NOMINAL_FRAC_RESET};
      adjust_valid_r    <= 1'b0;
      slave_write_r     <= 1'b0;
      sample_valid_r    <= 1'b0;
      sample_out_r      <= '0;
    end else begin
      clock_cmd_valid_r <= write_ok && (word == W_CLOCK_CMD);
      nominal_valid_r   <= write_ok && (word == W_NOMINAL_NS);
      adjust_valid_r    <= write_ok && (word == W_ADJUST);
      slave_write_r     <= write_ok && (word == W_SLAVE);
      sample_valid_r    <= write_ok && (word == W_SAMPLE_SEQ);
      if (write_ok && (word == W_CLOCK_CMD)) begin
        clock_cmd_out_r.op       <= (i_pwdata[1:0] == CMD_OP_SET) ? CLK_SET : CLK_STEP;
        clock_cmd_out_r.negative <= (i_pwdata[1:0] == CMD_OP_STEP_BWD);
        clock_cmd_out_r.sec      <= {time_sec_hi_r, time_sec_lo_r};
        clock_cmd_out_r.ns       <= time_ns_r;
      end
      if (write_ok && (word == W_NOMINAL_NS)) begin
        nominal_out_r <= {i_pwdata[NOMINAL_NS_W-1:0], nominal_frac_r};
      end
      if (write_ok && (word == W_SAMPLE_SEQ)) begin
        sample_out_r.origin_sec <= {sample_sec_hi_r, sample_sec_lo_r};
        sample_out_r.origin_ns  <= sample_ns_r;
        sample_out_r.corr       <= {sample_corr_ns_r, sample_corr_frac_r};
        sample_out_r.delay      <= {sample_delay_ns_r, sample_delay_frac_r};
        sample_out_r.seq_id     <= i_pwdata[SEQ_ID_W-1:0];
      end
    end
  end

  // Gather the events, a set wins over a clear of the same cycle
  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_RECORD]      = i_record_event;
    irq_event[IRQ_OVERFLOW]    = i_overflow_event;
    irq_event[IRQ_STEP]        = i_event.step;
    irq_event[IRQ_LOCK_GAINED] = i_event.lock_gained;
    irq_event[IRQ_LOCK_LOST]   = i_event.lock_lost;
    irq_event[IRQ_HOLDOVER]    = i_event.holdover;
    irq_event[IRQ_INVALID]     = i_event.invalid;
    irq_event[IRQ_DROP]        = i_event.drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_r <= |(irq_status_r & irq_enable_r);
      if (write_ok && (word == W_IRQ_STATUS)) begin
        irq_status_r <= (irq_status_r & ~i_pwdata[IRQ_BITS-1:0]) | irq_event;
      end else begin
        irq_status_r <= irq_status_r | irq_event;
      end
    end
  end

  assign o_prdata          = prdata_r;
  assign o_pready          = pready_r;
  assign o_pslverr         = pslverr_r;
  assign o_irq             = irq_r;
  assign o_clock_cmd_valid = clock_cmd_valid_r;
  assign o_clock_cmd       = clock_cmd_out_r;
  assign o_nominal_valid   = nominal_valid_r;
  assign o_nominal         = nominal_out_r;
  assign o_adjust_valid    = adjust_valid_r;
  assign o_adjust          = adjust_r;
  assign o_pps_width       = pps_width_r;
  assign o_servo_enable    = servo_enable_r;
  assign o_servo_cfg       = cfg_r;
  assign o_slave_write     = slave_write_r;
  assign o_sample_valid    = sample_valid_r;
  assign o_sample          = sample_out_r;
  assign o_pop             = pop_r;
  assign o_comp            = comp_r;

  // Protection bits are ignored
  logic unused;
  assign unused = ^{i_pprot, i_paddr[1:0], i_pop_record.step_count};

`ifndef SYNTHESIS
  // APB handshake
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);
  a_answer_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !(accept && !i_pwrite && word == W_REC0) |=> o_pready);
  a_rec0_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_pwrite && word == W_REC0 |=> !o_pready ##1 !o_pready ##1 o_pready);

  // Record store answers a pop in the next cycle
  a_pop_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop |=> i_pop_done);
  a_pop_done_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_done |-> $past(o_pop));

  // Accepted values stay legal
  a_pps_width_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pps_width_r != '0);
  a_slave_port_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(cfg_r.slave_port) < PORTS);
`endif

endmodule
