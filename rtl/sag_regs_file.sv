// Configuration and status registers

module sag_regs_file
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register page access, decoded by the APB slave
    input  logic [ 6:0] i_word,
    input  logic        i_write,
    input  logic [31:0] i_wdata,
    input  logic        i_commit_go,
    output logic        o_hit,
    output logic        o_ro,
    output logic [31:0] o_rdata,
    output logic        o_irq,
    output logic        o_busy,

    // Read-back window
    input logic [7:0][31:0] i_rb_window,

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
    output logic  [     15:0] o_last_gen,
    output logic              o_result_accept,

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
    input logic                 i_safe,
    input logic                 i_synced,
    input logic                 i_holdover,
    input logic                 i_sweeping,
    input logic                 i_switched,
    input logic                 i_late,
    input logic                 i_step,
    input logic                 i_safe_enter,
    input logic                 i_blocked_event,
    input logic     [PORTS-1:0] i_overrun,
    input logic     [PORTS-1:0] i_unmatched_drop,
    input apb_err_e             i_apb_err,

    // Filter unblock
    output logic             o_unblock_valid,
    output logic [IDX_W-1:0] o_unblock_idx,

    // Read-back address
    output rb_target_e        o_rb_target,
    output logic       [ 2:0] o_rb_port,
    output logic       [11:0] o_rb_index
);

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

  logic                      reg_hit;
  logic                      reg_ro;
  logic  [       31:0]       reg_rdata;
  logic  [        3:0]       group;
  logic  [        2:0]       sub;
  logic                      sub_port_ok;
  logic                      result_accept;
  logic                      result_reject;
  logic  [      255:0]       unplaced_all;

  cfg_t                      cfg_r;
  cfg_t                      ccfg_r;
  logic                      base_written_r;
  logic  [       31:0]       commit_crc_r;
  logic  [       29:0]       change_ns_r;
  logic  [       31:0]       change_sec_lo_r;
  logic  [       15:0]       change_sec_hi_r;
  logic                      commit_start_r;
  mode_e                     commit_mode_r;
  logic  [  IDX_W-1:0]       commit_index_r;
  logic  [       15:0]       commit_gen_r;
  logic  [       31:0]       commit_crc_out_r;
  ptp_t                      change_time_r;
  logic  [       15:0]       last_gen_r;

  logic  [FAULT_W-1:0]       last_code_r;
  logic  [FAULT_W-1:0]       fault_code_r;
  logic  [        7:0]       fault_index_r;
  logic  [       31:0]       fault_classes_r;
  logic                      counting_r;
  logic  [       31:0]       cycle_count_r;
  logic  [       31:0]       commit_cycles_r;
  logic  [  IRQ_W-1:0]       irq_status_r;
  logic  [  IRQ_W-1:0]       irq_enable_r;
  logic  [  IRQ_W-1:0]       irq_status_nxt;
  logic  [  IRQ_W-1:0]       irq_enable_nxt;
  logic                      irq_r;
  logic  [  IRQ_W-1:0]       irq_event;
  logic  [  IRQ_W-1:0]       irq_clear;
  logic  [       31:0]       class_clear;
  logic  [       31:0]       class_event;
  logic  [       31:0]       late_count_r;
  logic  [       31:0]       step_count_r;
  logic  [       31:0]       switch_count_r;
  logic  [  PORTS-1:0][31:0] overrun_count_r;
  logic  [  PORTS-1:0][31:0] unmatched_count_r;

  logic                      unblock_valid_r;
  logic  [  IDX_W-1:0]       unblock_idx_r;
  logic  [        3:0]       rb_target_r;
  logic  [        2:0]       rb_port_r;
  logic  [       11:0]       rb_index_r;

  assign o_busy       = i_busy || commit_start_r;
  assign group        = i_word[6:3];
  assign sub          = i_word[2:0];
  assign sub_port_ok  = 32'(sub) < PORTS;
  assign unplaced_all = 256'(i_unplaced);

  // Decode and read the register page
  always_comb begin
    reg_hit   = 1'b1;
    reg_ro    = 1'b0;
    reg_rdata = '0;
    if (i_word >= W_RB_DATA && i_word <= W_RB_DATA_LAST) begin
      reg_ro    = 1'b1;
      reg_rdata = i_rb_window[3'(i_word-W_RB_DATA)];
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
      unique case (i_word)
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
            o_busy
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
          reg_rdata = 32'(i_apb_err);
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

  assign o_hit   = reg_hit;
  assign o_ro    = reg_ro;
  assign o_rdata = reg_rdata;

  // Write configuration registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r           <= CFG_RESET;
      commit_crc_r    <= '0;
      change_ns_r     <= '0;
      change_sec_lo_r <= '0;
      change_sec_hi_r <= '0;
      rb_target_r     <= '0;
      rb_port_r       <= '0;
      rb_index_r      <= '0;
    end else if (i_write) begin
      if (group == G_PORT_CFG) begin
        if (sub_port_ok) begin
          cfg_r.port_cfg[sub] <= port_cfg_t'(i_wdata);
        end
      end else if (group == G_LOAD_CEILING) begin
        if (sub_port_ok) begin
          cfg_r.load_ceiling[sub] <= i_wdata[SLOT_W-1:0];
        end
      end else begin
        unique case (i_word)
          W_CTRL: cfg_r.partial <= i_wdata[0];
          W_COMMIT_CRC: commit_crc_r <= i_wdata;
          W_CHANGE_NS: change_ns_r <= i_wdata[29:0];
          W_CHANGE_SEC_LO: change_sec_lo_r <= i_wdata;
          W_CHANGE_SEC_HI: change_sec_hi_r <= i_wdata[15:0];
          W_PORT_ENABLE: cfg_r.port_enable <= i_wdata[PORTS_MAX-1:0];
          W_ARRIVAL_EARLY: cfg_r.arrival_early <= i_wdata[15:0];
          W_ARRIVAL_LATE: cfg_r.arrival_late <= i_wdata[15:0];
          W_FWD_LATENCY: cfg_r.fwd_latency <= i_wdata[15:0];
          W_START_GUARD: cfg_r.start_guard <= i_wdata[10:0];
          W_HOLD_ADVANCE: cfg_r.hold_advance <= i_wdata[15:0];
          W_SWITCH_MARGIN: cfg_r.switch_margin <= i_wdata[POS_W-1:0];
          W_BASE_NS: cfg_r.base_ns <= i_wdata[29:0];
          W_NOMINAL_INC: cfg_r.nominal_inc <= i_wdata;
          W_INC_RANGE: begin
            cfg_r.inc_min <= i_wdata[7:0];
            cfg_r.inc_max <= i_wdata[15:8];
          end
          W_HOLDOVER: cfg_r.holdover <= i_wdata;
          W_BLOCK_THRESHOLD: cfg_r.block_threshold <= i_wdata[7:0];
          W_RB_ADDR: begin
            rb_target_r <= i_wdata[31:28];
            rb_port_r   <= i_wdata[26:24];
            rb_index_r  <= i_wdata[11:0];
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
      commit_start_r  <= i_commit_go;
      base_written_r  <= i_write && (i_word == W_BASE_NS);
      unblock_valid_r <= i_write && (i_word == W_UNBLOCK) && (32'(i_wdata[7:0]) < STREAMS);
      if (i_write && (i_word == W_UNBLOCK)) begin
        unblock_idx_r <= i_wdata[IDX_W-1:0];
      end
      if (i_commit_go) begin
        ccfg_r           <= cfg_r;
        commit_mode_r    <= mode_e'(i_wdata[1:0]);
        commit_index_r   <= i_wdata[8+:IDX_W];
        commit_gen_r     <= i_wdata[31:16];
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
  assign o_last_gen      = last_gen_r;
  assign o_unblock_valid = unblock_valid_r;
  assign o_unblock_idx   = unblock_idx_r;
  assign o_rb_target     = rb_target_e'(rb_target_r);
  assign o_rb_port       = rb_port_r;
  assign o_rb_index      = rb_index_r;

  // Record the commit result
  assign result_accept   = i_result_valid && i_result_accept;
  assign result_reject   = i_result_valid && !i_result_accept;
  assign o_result_accept = result_accept;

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
    end else if (i_commit_go) begin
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

  assign irq_clear = (i_write && i_word == W_IRQ_STATUS) ? i_wdata[IRQ_W-1:0] : '0;
  assign class_clear = (i_write && i_word == W_FAULT_CLASSES) ? i_wdata : '0;
  assign class_event = result_reject ? i_result_classes : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  assign irq_enable_nxt = (i_write && i_word == W_IRQ_ENABLE) ? i_wdata[IRQ_W-1:0] : irq_enable_r;

  // Drive the interrupt from a flop, in the cycle that its status and enable bits take effect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r    <= '0;
      irq_enable_r    <= '0;
      irq_r           <= 1'b0;
      fault_classes_r <= '0;
    end else begin
      irq_status_r    <= irq_status_nxt;
      irq_enable_r    <= irq_enable_nxt;
      irq_r           <= |(irq_status_nxt & irq_enable_nxt);
      fault_classes_r <= (fault_classes_r & ~class_clear) | class_event;
    end
  end

  assign o_irq = irq_r;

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
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
  a_commit_go_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_go |-> i_write && i_word == W_COMMIT && i_wdata[1:0] != MODE_CANCEL);
`endif

endmodule
