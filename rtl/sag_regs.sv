// Registers and stream store

module sag_regs
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // Configuration, live and latched at the commit write
    output cfg_t o_cfg,
    output cfg_t o_ccfg,
    output logic o_base_written,

    // Commit request
    output logic              o_commit_start,
    output mode_e             o_commit_mode,
    output logic  [IDX_W-1:0] o_commit_index,
    output logic  [     15:0] o_commit_gen,
    output logic  [     31:0] o_commit_crc,
    output ptp_t              o_change_time,
    output logic              o_cancel,
    output logic  [     15:0] o_last_gen,

    // Entry tracking
    output logic [STREAMS-1:0] o_open,
    output logic [STREAMS-1:0] o_modified,

    // Descriptor read port of the commit engine, one cycle latency
    input  logic              i_eng_desc_en,
    input  logic  [IDX_W-1:0] i_eng_desc_idx,
    output desc_t             o_eng_desc_data,

    // Commit engine status
    input logic                                i_busy,
    input logic                                i_pending,
    input logic                                i_decided,
    input logic                                i_active,
    input logic                                i_stale,
    input logic                                i_result_valid,
    input logic                                i_result_accept,
    input fault_e                              i_result_code,
    input logic   [        7:0]                i_result_index,
    input logic   [       31:0]                i_result_classes,
    input logic   [STREAMS-1:0]                i_unplaced,
    input logic   [  PORTS-1:0][GCL_CNT_W-1:0] i_shadow_count,
    input logic   [  PORTS-1:0][GCL_CNT_W-1:0] i_active_count,

    // Time and traffic status
    input logic             i_safe,
    input logic             i_synced,
    input logic             i_holdover,
    input logic             i_sweeping,
    input logic             i_switched,
    input logic             i_late,
    input logic             i_step,
    input logic             i_safe_enter,
    input logic             i_blocked_event,
    input logic [PORTS-1:0] i_overrun,
    input logic [PORTS-1:0] i_unmatched_drop,

    // Filter unblock
    output logic             o_unblock_valid,
    output logic [IDX_W-1:0] o_unblock_idx,

    // Read-back window
    output logic               o_rb_req,
    output rb_target_e         o_rb_target,
    output logic       [  2:0] o_rb_port,
    output logic       [ 11:0] o_rb_index,
    input  logic               i_rb_ack,
    input  logic       [255:0] i_rb_data
);


  typedef enum logic [1:0] {
    S_IDLE,
    S_DESC,
    S_RB,
    S_DONE
  } apb_state_e;

  localparam int unsigned IRQ_W = 6;
  localparam int unsigned RB_WORDS = 8;

  // Word addresses inside the register page
  localparam logic [6:0] W_ID = A_ID[8:2];
  localparam logic [6:0] W_CTRL = A_CTRL[8:2];
  localparam logic [6:0] W_STATUS = A_STATUS[8:2];
  localparam logic [6:0] W_COMMIT = A_COMMIT[8:2];
  localparam logic [6:0] W_COMMIT_CRC = A_COMMIT_CRC[8:2];
  localparam logic [6:0] W_CHANGE_NS = A_CHANGE_NS[8:2];
  localparam logic [6:0] W_CHANGE_SEC_LO = A_CHANGE_SEC_LO[8:2];
  localparam logic [6:0] W_CHANGE_SEC_HI = A_CHANGE_SEC_HI[8:2];
  localparam logic [6:0] W_LAST_GEN = A_LAST_GEN[8:2];
  localparam logic [6:0] W_FAULT = A_FAULT[8:2];
  localparam logic [6:0] W_FAULT_CLASSES = A_FAULT_CLASSES[8:2];
  localparam logic [6:0] W_COMMIT_CYCLES = A_COMMIT_CYCLES[8:2];
  localparam logic [6:0] W_IRQ_STATUS = A_IRQ_STATUS[8:2];
  localparam logic [6:0] W_IRQ_ENABLE = A_IRQ_ENABLE[8:2];
  localparam logic [6:0] W_APB_ERR = A_APB_ERR[8:2];
  localparam logic [6:0] W_PORT_ENABLE = A_PORT_ENABLE[8:2];
  localparam logic [6:0] W_ARRIVAL_EARLY = A_ARRIVAL_EARLY[8:2];
  localparam logic [6:0] W_ARRIVAL_LATE = A_ARRIVAL_LATE[8:2];
  localparam logic [6:0] W_FWD_LATENCY = A_FWD_LATENCY[8:2];
  localparam logic [6:0] W_START_GUARD = A_START_GUARD[8:2];
  localparam logic [6:0] W_HOLD_ADVANCE = A_HOLD_ADVANCE[8:2];
  localparam logic [6:0] W_SWITCH_MARGIN = A_SWITCH_MARGIN[8:2];
  localparam logic [6:0] W_BASE_NS = A_BASE_NS[8:2];
  localparam logic [6:0] W_NOMINAL_INC = A_NOMINAL_INC[8:2];
  localparam logic [6:0] W_INC_RANGE = A_INC_RANGE[8:2];
  localparam logic [6:0] W_HOLDOVER = A_HOLDOVER[8:2];
  localparam logic [6:0] W_BLOCK_THRESHOLD = A_BLOCK_THRESHOLD[8:2];
  localparam logic [6:0] W_UNBLOCK = A_UNBLOCK[8:2];
  localparam logic [6:0] W_LATE_COUNT = A_LATE_COUNT[8:2];
  localparam logic [6:0] W_STEP_COUNT = A_STEP_COUNT[8:2];
  localparam logic [6:0] W_SWITCH_COUNT = A_SWITCH_COUNT[8:2];
  localparam logic [6:0] W_RB_ADDR = A_RB_ADDR[8:2];
  localparam logic [6:0] W_RB_DATA = A_RB_DATA[8:2];
  localparam logic [6:0] W_RB_DATA_LAST = W_RB_DATA + 7'(RB_WORDS - 1);

  // Eight-word groups, selected by address bits 8:5
  localparam logic [3:0] G_PORT_CFG = A_PORT_CFG[8:5];
  localparam logic [3:0] G_LOAD_CEILING = A_LOAD_CEILING[8:5];
  localparam logic [3:0] G_ENTRY_COUNT = A_ENTRY_COUNT[8:5];
  localparam logic [3:0] G_OVERRUN_COUNT = A_OVERRUN_COUNT[8:5];
  localparam logic [3:0] G_UNMATCHED_DROPS = A_UNMATCHED_DROPS[8:5];
  localparam logic [3:0] G_UNPLACED = A_UNPLACED[8:5];

  // Reset values of the configuration
  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg                 = '0;
    cfg.port_enable     = '1;
    cfg.arrival_early   = 16'd500;
    cfg.arrival_late    = 16'd500;
    cfg.fwd_latency     = 16'd1000;
    cfg.start_guard     = 11'd64;
    cfg.hold_advance    = 16'd1024;
    cfg.switch_margin   = POS_W'(65_536);
    cfg.nominal_inc     = RST_NOMINAL_INC;
    cfg.inc_min         = 8'd1;
    cfg.inc_max         = 8'd3;
    cfg.holdover        = 32'd533_000;
    cfg.block_threshold = 8'd16;
    for (int p = 0; p < int'(PORTS); p++) begin
      cfg.port_cfg[p]     = port_cfg_t'(RST_PORT_CFG);
      cfg.load_ceiling[p] = SLOT_W'(SLOTS);
    end
    return cfg;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset();

  apb_state_e                      state_r;
  logic                            take;
  logic       [         6:0]       word;
  logic       [         3:0]       group;
  logic       [         2:0]       sub;
  logic                            sub_port_ok;
  logic                            page_hit;
  logic                            desc_hit;
  logic                            reg_hit;
  logic                            reg_ro;
  logic       [        31:0]       reg_rdata;
  apb_err_e                        err;
  logic                            busy;
  logic                            wr_ok;
  logic                            wr_reg;
  logic                            commit_write;
  logic                            commit_go;
  logic                            cancel_check;
  logic                            cancel_ok;
  logic                            cancel_fail;
  logic                            rb_write;
  logic                            rb_known;
  logic                            result_accept;
  logic                            result_reject;

  logic                            pslverr_r;
  logic       [        31:0]       prdata_r;
  apb_err_e                        apb_err_r;
  logic                            cancel_check_r;
  logic                            desc_write_r;
  logic       [   IDX_W-1:0]       desc_idx_r;
  logic       [         1:0]       desc_word_r;
  logic                            desc_read;
  logic                            desc_write;
  logic       [   IDX_W-1:0]       desc_idx;
  logic       [        31:0]       desc_rdata;

  cfg_t                            cfg_r;
  cfg_t                            ccfg_r;
  logic                            base_written_r;
  logic       [        31:0]       commit_crc_r;
  logic       [        29:0]       change_ns_r;
  logic       [        31:0]       change_sec_lo_r;
  logic       [        15:0]       change_sec_hi_r;
  logic                            commit_start_r;
  mode_e                           commit_mode_r;
  logic       [   IDX_W-1:0]       commit_index_r;
  logic       [        15:0]       commit_gen_r;
  logic       [        31:0]       commit_crc_out_r;
  ptp_t                            change_time_r;
  logic       [        15:0]       last_gen_r;

  logic       [ FAULT_W-1:0]       last_code_r;
  logic       [ FAULT_W-1:0]       fault_code_r;
  logic       [         7:0]       fault_index_r;
  logic       [        31:0]       fault_classes_r;
  logic                            counting_r;
  logic       [        31:0]       cycle_count_r;
  logic       [        31:0]       commit_cycles_r;
  logic       [   IRQ_W-1:0]       irq_status_r;
  logic       [   IRQ_W-1:0]       irq_enable_r;
  logic       [   IRQ_W-1:0]       irq_event;
  logic       [   IRQ_W-1:0]       irq_clear;
  logic       [        31:0]       class_clear;
  logic       [        31:0]       class_event;
  logic       [        31:0]       late_count_r;
  logic       [        31:0]       step_count_r;
  logic       [        31:0]       switch_count_r;
  logic       [   PORTS-1:0][31:0] overrun_count_r;
  logic       [   PORTS-1:0][31:0] unmatched_count_r;

  logic                            unblock_valid_r;
  logic       [   IDX_W-1:0]       unblock_idx_r;
  logic                            rb_req_r;
  logic       [         3:0]       rb_target_r;
  logic       [         2:0]       rb_port_r;
  logic       [        11:0]       rb_index_r;
  logic       [RB_WORDS-1:0][31:0] rb_data_r;

  logic       [ STREAMS-1:0]       written;
  logic       [       255:0]       unplaced_all;

  // Take a transfer in its setup phase. Writes take effect there, so a register access
  // completes in its access phase without a wait state.
  assign take = i_psel && (state_r == S_IDLE);
  assign word = i_paddr[8:2];
  assign group = i_paddr[8:5];
  assign sub = i_paddr[4:2];
  assign sub_port_ok = 32'(sub) < PORTS;
  assign page_hit = i_paddr[15:9] == '0;
  assign desc_hit = (i_paddr[15:12] == A_DESC[15:12]) && (32'(i_paddr[11:4]) < STREAMS);
  assign busy = i_busy || commit_start_r;
  assign unplaced_all = 256'(i_unplaced);

  // Decode and read the register page
  always_comb begin
    reg_hit   = page_hit;
    reg_ro    = 1'b0;
    reg_rdata = '0;
    if (word >= W_RB_DATA && word <= W_RB_DATA_LAST) begin
      reg_ro    = 1'b1;
      reg_rdata = rb_data_r[3'(word-W_RB_DATA)];
    end else if (group == G_PORT_CFG) begin
      reg_rdata = sub_port_ok ? 32'(cfg_r.port_cfg[sub]) : '0;
    end else if (group == G_LOAD_CEILING) begin
      reg_rdata = sub_port_ok ? 32'(cfg_r.load_ceiling[sub]) : '0;
    end else if (group == G_ENTRY_COUNT) begin
      reg_ro = 1'b1;
      if (sub_port_ok) begin
        reg_rdata[GCL_CNT_W-1:0] = i_shadow_count[sub];
        reg_rdata[16+:GCL_CNT_W] = i_active_count[sub];
      end
    end else if (group == G_OVERRUN_COUNT) begin
      reg_ro    = 1'b1;
      reg_rdata = sub_port_ok ? overrun_count_r[sub] : '0;
    end else if (group == G_UNMATCHED_DROPS) begin
      reg_ro    = 1'b1;
      reg_rdata = sub_port_ok ? unmatched_count_r[sub] : '0;
    end else if (group == G_UNPLACED) begin
      reg_ro    = 1'b1;
      reg_rdata = unplaced_all[32*sub+:32];
    end else begin
      unique case (word)
        W_ID: begin
          reg_ro    = 1'b1;
          reg_rdata = ID_VALUE;
        end
        W_CTRL: reg_rdata = 32'(cfg_r.partial);
        W_STATUS: begin
          reg_ro    = 1'b1;
          reg_rdata = {
            8'd0,
            last_code_r,
            7'd0,
            i_decided,
            i_sweeping,
            i_holdover,
            i_synced,
            i_safe,
            i_stale,
            i_active,
            i_pending,
            busy
          };
        end
        W_COMMIT: reg_rdata = '0;
        W_COMMIT_CRC: reg_rdata = commit_crc_r;
        W_CHANGE_NS: reg_rdata = 32'(change_ns_r);
        W_CHANGE_SEC_LO: reg_rdata = change_sec_lo_r;
        W_CHANGE_SEC_HI: reg_rdata = 32'(change_sec_hi_r);
        W_LAST_GEN: begin
          reg_ro    = 1'b1;
          reg_rdata = 32'(last_gen_r);
        end
        W_FAULT: begin
          reg_ro    = 1'b1;
          reg_rdata = {8'd0, fault_index_r, 8'd0, fault_code_r};
        end
        W_FAULT_CLASSES: reg_rdata = fault_classes_r;
        W_COMMIT_CYCLES: begin
          reg_ro    = 1'b1;
          reg_rdata = commit_cycles_r;
        end
        W_IRQ_STATUS: reg_rdata = 32'(irq_status_r);
        W_IRQ_ENABLE: reg_rdata = 32'(irq_enable_r);
        W_APB_ERR: begin
          reg_ro    = 1'b1;
          reg_rdata = 32'(apb_err_r);
        end
        W_PORT_ENABLE: reg_rdata = 32'(cfg_r.port_enable);
        W_ARRIVAL_EARLY: reg_rdata = 32'(cfg_r.arrival_early);
        W_ARRIVAL_LATE: reg_rdata = 32'(cfg_r.arrival_late);
        W_FWD_LATENCY: reg_rdata = 32'(cfg_r.fwd_latency);
        W_START_GUARD: reg_rdata = 32'(cfg_r.start_guard);
        W_HOLD_ADVANCE: reg_rdata = 32'(cfg_r.hold_advance);
        W_SWITCH_MARGIN: reg_rdata = 32'(cfg_r.switch_margin);
        W_BASE_NS: reg_rdata = 32'(cfg_r.base_ns);
        W_NOMINAL_INC: reg_rdata = cfg_r.nominal_inc;
        W_INC_RANGE: reg_rdata = {16'd0, cfg_r.inc_max, cfg_r.inc_min};
        W_HOLDOVER: reg_rdata = cfg_r.holdover;
        W_BLOCK_THRESHOLD: reg_rdata = 32'(cfg_r.block_threshold);
        W_UNBLOCK: reg_rdata = '0;
        W_LATE_COUNT: begin
          reg_ro    = 1'b1;
          reg_rdata = late_count_r;
        end
        W_STEP_COUNT: begin
          reg_ro    = 1'b1;
          reg_rdata = step_count_r;
        end
        W_SWITCH_COUNT: begin
          reg_ro    = 1'b1;
          reg_rdata = switch_count_r;
        end
        W_RB_ADDR: reg_rdata = {rb_target_r, 1'b0, rb_port_r, 12'd0, rb_index_r};
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // Classify the transfer and pick a refusal reason
  assign commit_write = i_pwrite && reg_hit && (word == W_COMMIT);
  assign rb_write     = i_pwrite && reg_hit && (word == W_RB_ADDR);

  always_comb begin
    err = ERR_NONE;
    if (i_pwrite && i_pstrb != 4'hf) begin
      err = ERR_STRB;
    end else if (!reg_hit && !desc_hit) begin
      err = ERR_ADDR;
    end else if (i_pwrite && reg_hit && reg_ro) begin
      err = ERR_ADDR;
    end else if (desc_hit && busy) begin
      err = ERR_BUSY;
    end else if (desc_hit && i_pwrite && i_pending) begin
      err = ERR_PENDING;
    end else if (commit_write && i_pwdata[1:0] != MODE_CANCEL && busy) begin
      err = ERR_BUSY;
    end else if (commit_write && i_pwdata[1:0] != MODE_CANCEL && i_pending) begin
      err = ERR_PENDING;
    end else if (rb_write && i_pwdata[31:28] <= RB_RECORD && busy) begin
      err = ERR_BUSY;
    end
  end

  assign wr_ok        = take && i_pwrite && (err == ERR_NONE);
  assign wr_reg       = wr_ok && reg_hit;
  assign commit_go    = wr_reg && (word == W_COMMIT) && (i_pwdata[1:0] != MODE_CANCEL);
  assign cancel_check = wr_reg && (word == W_COMMIT) && (i_pwdata[1:0] == MODE_CANCEL);
  assign rb_known     = i_pwdata[31:28] <= RB_COUNTERS;

  // Check a cancel in the access phase, against the state the engine sees
  assign cancel_ok    = i_pending && !i_decided;
  assign cancel_fail  = (state_r == S_DONE) && cancel_check_r && !cancel_ok;

  // Descriptor port
  assign desc_read    = take && desc_hit && (err == ERR_NONE);
  assign desc_write   = (state_r == S_DESC) && desc_write_r;
  assign desc_idx     = (state_r == S_DESC) ? desc_idx_r : i_paddr[4+:IDX_W];

  sag_regs_desc #(
      .STREAMS(STREAMS),
      .IDX_W  (IDX_W)
  ) u_desc (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_read      (desc_read),
      .i_apb_write     (desc_write),
      .i_apb_idx       (desc_idx),
      .i_apb_word      (desc_word_r),
      .i_apb_wdata     (i_pwdata),
      .o_apb_rdata     (desc_rdata),
      .i_eng_en        (i_eng_desc_en),
      .i_eng_idx       (i_eng_desc_idx),
      .o_eng_data      (o_eng_desc_data),
      .i_clear_modified(result_accept),
      .o_written       (written),
      .o_open          (o_open),
      .o_modified      (o_modified)
  );

  // Sequence the transfer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= S_IDLE;
      pslverr_r      <= 1'b0;
      prdata_r       <= '0;
      cancel_check_r <= 1'b0;
      desc_write_r   <= 1'b0;
      desc_idx_r     <= '0;
      desc_word_r    <= '0;
      rb_req_r       <= 1'b0;
      rb_data_r      <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          if (take) begin
            pslverr_r      <= err != ERR_NONE;
            prdata_r       <= i_pwrite ? '0 : reg_rdata;
            cancel_check_r <= cancel_check;
            desc_write_r   <= i_pwrite;
            desc_idx_r     <= i_paddr[4+:IDX_W];
            desc_word_r    <= i_paddr[3:2];
            if (desc_read) begin
              state_r <= S_DESC;
            end else if (wr_reg && word == W_RB_ADDR && rb_known) begin
              rb_req_r <= 1'b1;
              state_r  <= S_RB;
            end else begin
              if (wr_reg && word == W_RB_ADDR) begin
                rb_data_r <= '0;
              end
              state_r <= S_DONE;
            end
          end
        end
        S_DESC: begin
          prdata_r <= desc_write_r ? '0 : desc_rdata;
          state_r  <= S_DONE;
        end
        S_RB: begin
          if (i_rb_ack) begin
            rb_data_r <= i_rb_data;
            rb_req_r  <= 1'b0;
            state_r   <= S_DONE;
          end
        end
        S_DONE: begin
          cancel_check_r <= 1'b0;
          state_r        <= S_IDLE;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  assign o_pready  = i_rst_n && (state_r == S_DONE);
  assign o_pslverr = o_pready && (pslverr_r || cancel_fail);
  assign o_prdata  = prdata_r;

  // Record the reason of a refused access
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_err_r <= ERR_NONE;
    end else if (take && err != ERR_NONE) begin
      apb_err_r <= err;
    end else if (cancel_fail) begin
      apb_err_r <= ERR_CANCEL;
    end
  end

  // Write configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r           <= CFG_RESET;
      commit_crc_r    <= '0;
      change_ns_r     <= '0;
      change_sec_lo_r <= '0;
      change_sec_hi_r <= '0;
      irq_enable_r    <= '0;
      rb_target_r     <= '0;
      rb_port_r       <= '0;
      rb_index_r      <= '0;
    end else if (wr_reg) begin
      if (group == G_PORT_CFG) begin
        if (sub_port_ok) begin
          cfg_r.port_cfg[sub] <= port_cfg_t'(i_pwdata);
        end
      end else if (group == G_LOAD_CEILING) begin
        if (sub_port_ok) begin
          cfg_r.load_ceiling[sub] <= i_pwdata[SLOT_W-1:0];
        end
      end else begin
        unique case (word)
          W_CTRL: cfg_r.partial <= i_pwdata[0];
          W_COMMIT_CRC: commit_crc_r <= i_pwdata;
          W_CHANGE_NS: change_ns_r <= i_pwdata[29:0];
          W_CHANGE_SEC_LO: change_sec_lo_r <= i_pwdata;
          W_CHANGE_SEC_HI: change_sec_hi_r <= i_pwdata[15:0];
          W_IRQ_ENABLE: irq_enable_r <= i_pwdata[IRQ_W-1:0];
          W_PORT_ENABLE: cfg_r.port_enable <= i_pwdata[PORTS_MAX-1:0];
          W_ARRIVAL_EARLY: cfg_r.arrival_early <= i_pwdata[15:0];
          W_ARRIVAL_LATE: cfg_r.arrival_late <= i_pwdata[15:0];
          W_FWD_LATENCY: cfg_r.fwd_latency <= i_pwdata[15:0];
          W_START_GUARD: cfg_r.start_guard <= i_pwdata[10:0];
          W_HOLD_ADVANCE: cfg_r.hold_advance <= i_pwdata[15:0];
          W_SWITCH_MARGIN: cfg_r.switch_margin <= i_pwdata[POS_W-1:0];
          W_BASE_NS: cfg_r.base_ns <= i_pwdata[29:0];
          W_NOMINAL_INC: cfg_r.nominal_inc <= i_pwdata;
          W_INC_RANGE: begin
            cfg_r.inc_min <= i_pwdata[7:0];
            cfg_r.inc_max <= i_pwdata[15:8];
          end
          W_HOLDOVER: cfg_r.holdover <= i_pwdata;
          W_BLOCK_THRESHOLD: cfg_r.block_threshold <= i_pwdata[7:0];
          W_RB_ADDR: begin
            rb_target_r <= i_pwdata[31:28];
            rb_port_r   <= i_pwdata[26:24];
            rb_index_r  <= i_pwdata[11:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Latch the commit request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ccfg_r           <= CFG_RESET;
      commit_start_r   <= 1'b0;
      commit_mode_r    <= MODE_FULL;
      commit_index_r   <= '0;
      commit_gen_r     <= '0;
      commit_crc_out_r <= '0;
      change_time_r    <= '0;
      base_written_r   <= 1'b0;
      unblock_valid_r  <= 1'b0;
      unblock_idx_r    <= '0;
    end else begin
      commit_start_r  <= commit_go;
      base_written_r  <= wr_reg && (word == W_BASE_NS);
      unblock_valid_r <= wr_reg && (word == W_UNBLOCK) && (32'(i_pwdata[7:0]) < STREAMS);
      if (wr_reg && (word == W_UNBLOCK)) begin
        unblock_idx_r <= i_pwdata[IDX_W-1:0];
      end
      if (commit_go) begin
        ccfg_r           <= cfg_r;
        commit_mode_r    <= mode_e'(i_pwdata[1:0]);
        commit_index_r   <= i_pwdata[8+:IDX_W];
        commit_gen_r     <= i_pwdata[31:16];
        commit_crc_out_r <= commit_crc_r;
        change_time_r    <= '{sec: {change_sec_hi_r, change_sec_lo_r}, ns: change_ns_r};
      end
    end
  end

  assign o_cfg           = cfg_r;
  assign o_ccfg          = ccfg_r;
  assign o_base_written  = base_written_r;
  assign o_commit_start  = commit_start_r;
  assign o_commit_mode   = commit_mode_r;
  assign o_commit_index  = commit_index_r;
  assign o_commit_gen    = commit_gen_r;
  assign o_commit_crc    = commit_crc_out_r;
  assign o_change_time   = change_time_r;
  assign o_cancel        = (state_r == S_DONE) && cancel_check_r && cancel_ok;
  assign o_last_gen      = last_gen_r;
  assign o_unblock_valid = unblock_valid_r;
  assign o_unblock_idx   = unblock_idx_r;
  assign o_rb_req        = rb_req_r;
  assign o_rb_target     = rb_target_e'(rb_target_r);
  assign o_rb_port       = rb_port_r;
  assign o_rb_index      = rb_index_r;

  // Record the commit result
  assign result_accept   = i_result_valid && i_result_accept;
  assign result_reject   = i_result_valid && !i_result_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_gen_r      <= '0;
      last_code_r     <= F_NONE;
      fault_code_r    <= F_NONE;
      fault_index_r   <= '0;
      commit_cycles_r <= '0;
    end else begin
      if (result_accept) begin
        last_gen_r  <= commit_gen_r;
        last_code_r <= F_NONE;
      end
      if (result_reject) begin
        last_code_r   <= i_result_code;
        fault_code_r  <= i_result_code;
        fault_index_r <= i_result_index;
      end
      if (i_result_valid && counting_r) begin
        commit_cycles_r <= cycle_count_r;
      end
    end
  end

  // Count cycles from the commit write to its result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r    <= 1'b0;
      cycle_count_r <= '0;
    end else if (commit_go) begin
      counting_r    <= 1'b1;
      cycle_count_r <= '0;
    end else if (counting_r) begin
      counting_r    <= !i_result_valid;
      cycle_count_r <= cycle_count_r + 32'd1;
    end
  end

  // Collect interrupt events, an event wins over a clear
  assign irq_event = {
    i_blocked_event, i_safe_enter, i_late, i_switched, result_reject, result_accept
  };

  assign irq_clear = (wr_reg && word == W_IRQ_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  assign class_clear = (wr_reg && word == W_FAULT_CLASSES) ? i_pwdata : '0;
  assign class_event = result_reject ? i_result_classes : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r    <= '0;
      fault_classes_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
      fault_classes_r <= (fault_classes_r & ~class_clear) | class_event;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // Count events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r      <= '0;
      step_count_r      <= '0;
      switch_count_r    <= '0;
      overrun_count_r   <= '0;
      unmatched_count_r <= '0;
    end else begin
      late_count_r   <= late_count_r + 32'(i_late);
      step_count_r   <= step_count_r + 32'(i_step);
      switch_count_r <= switch_count_r + 32'(i_switched);
      for (int p = 0; p < int'(PORTS); p++) begin
        overrun_count_r[p]   <= overrun_count_r[p] + 32'(i_overrun[p]);
        unmatched_count_r[p] <= unmatched_count_r[p] + 32'(i_unmatched_drop[p]);
      end
    end
  end

`ifndef SYNTHESIS
  // APB protocol seen from the master
  a_penable_in_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);
  a_stable_while_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_desc_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_read |-> ##[1:8] o_pready);

  // Read-back handshake
  a_rb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_req && !i_rb_ack |=> o_rb_req && $stable(
      o_rb_target
  ) && $stable(
      o_rb_port
  ) && $stable(
      o_rb_index
  ));
  a_rb_ack_on_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rb_ack |-> o_rb_req);

  // Commit requests
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit_start |-> !i_busy && !i_pending);
  a_cancel_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cancel |-> i_pending && !i_decided);
  a_result_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_valid |-> i_busy);

  // Descriptor port ownership
  a_engine_reads_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eng_desc_en |-> i_busy);
  a_engine_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_eng_desc_en |-> !$isunknown(
      i_eng_desc_idx
  ));
  a_written_covers_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_open & ~written) == '0);
`endif

endmodule
