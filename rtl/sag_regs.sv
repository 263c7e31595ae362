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
    output logic o_base_setup,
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

  typedef enum logic [2:0] {
    S_IDLE,
    S_DESC,
    S_RB,
    S_CANCEL,
    S_DONE
  } apb_state_e;

  localparam int unsigned RB_WORDS = 8;
  localparam logic [6:0] W_COMMIT = A_COMMIT[8:2];
  localparam logic [6:0] W_RB_ADDR = A_RB_ADDR[8:2];
  localparam logic [6:0] W_BASE_NS = A_BASE_NS[8:2];

  apb_state_e                      state_r;
  apb_state_e                      state_nxt;
  logic                            take;
  logic       [         6:0]       word;
  logic                            page_hit;
  logic                            desc_hit;
  logic                            reg_hit;
  logic                            file_hit;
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
  logic                            base_write;
  logic                            rb_known;
  logic                            rb_go;
  logic                            result_accept;

  logic                            pready_r;
  logic                            pslverr_r;
  logic       [        31:0]       prdata_r;
  apb_err_e                        apb_err_r;
  logic                            desc_write_r;
  logic       [   IDX_W-1:0]       desc_idx_r;
  logic       [         1:0]       desc_word_r;
  logic                            desc_read;
  logic                            desc_write;
  logic       [   IDX_W-1:0]       desc_idx;
  logic       [        31:0]       desc_rdata;
  logic                            rb_req_r;
  logic       [RB_WORDS-1:0][31:0] rb_data_r;
  logic       [ STREAMS-1:0]       written;

  // Take a transfer in its setup phase. Writes take effect there, so a register access
  // completes in its access phase without a wait state.
  assign take     = i_psel && (state_r == S_IDLE);
  assign word     = i_paddr[8:2];
  assign page_hit = i_paddr[15:9] == '0;
  assign desc_hit = (i_paddr[15:12] == A_DESC[15:12]) && (32'(i_paddr[11:4]) < STREAMS);
  assign reg_hit  = page_hit && file_hit;

  sag_regs_file #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS),
      .IDX_W  (IDX_W)
  ) u_file (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_word          (word),
      .i_write         (wr_reg),
      .i_wdata         (i_pwdata),
      .i_commit_go     (commit_go),
      .o_hit           (file_hit),
      .o_ro            (reg_ro),
      .o_rdata         (reg_rdata),
      .o_irq           (o_irq),
      .o_busy          (busy),
      .i_rb_window     (rb_data_r),
      .o_cfg           (o_cfg),
      .o_ccfg          (o_ccfg),
      .o_base_written  (o_base_written),
      .o_commit_start  (o_commit_start),
      .o_commit_mode   (o_commit_mode),
      .o_commit_index  (o_commit_index),
      .o_commit_gen    (o_commit_gen),
      .o_commit_crc    (o_commit_crc),
      .o_change_time   (o_change_time),
      .o_last_gen      (o_last_gen),
      .o_result_accept (result_accept),
      .i_busy          (i_busy),
      .i_pending       (i_pending),
      .i_decided       (i_decided),
      .i_active        (i_active),
      .i_stale         (i_stale),
      .i_result_valid  (i_result_valid),
      .i_result_accept (i_result_accept),
      .i_result_code   (i_result_code),
      .i_result_index  (i_result_index),
      .i_result_classes(i_result_classes),
      .i_unplaced      (i_unplaced),
      .i_shadow_count  (i_shadow_count),
      .i_active_count  (i_active_count),
      .i_safe          (i_safe),
      .i_synced        (i_synced),
      .i_holdover      (i_holdover),
      .i_sweeping      (i_sweeping),
      .i_switched      (i_switched),
      .i_late          (i_late),
      .i_step          (i_step),
      .i_safe_enter    (i_safe_enter),
      .i_blocked_event (i_blocked_event),
      .i_overrun       (i_overrun),
      .i_unmatched_drop(i_unmatched_drop),
      .i_apb_err       (apb_err_r),
      .o_unblock_valid (o_unblock_valid),
      .o_unblock_idx   (o_unblock_idx),
      .o_rb_target     (o_rb_target),
      .o_rb_port       (o_rb_port),
      .o_rb_index      (o_rb_index)
  );

  // Classify the transfer and pick a refusal reason
  assign commit_write = i_pwrite && reg_hit && (word == W_COMMIT);
  assign rb_write     = i_pwrite && reg_hit && (word == W_RB_ADDR);
  assign base_write   = i_pwrite && reg_hit && (word == W_BASE_NS);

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
    end else if (base_write && (busy || i_pending)) begin
      // Keep the base that the change time was reduced with until the switch
      err = ERR_BUSY;
    end
  end

  assign wr_ok        = take && i_pwrite && (err == ERR_NONE);
  assign wr_reg       = wr_ok && reg_hit;
  assign commit_go    = wr_reg && (word == W_COMMIT) && (i_pwdata[1:0] != MODE_CANCEL);
  assign cancel_check = wr_reg && (word == W_COMMIT) && (i_pwdata[1:0] == MODE_CANCEL);
  assign rb_known     = i_pwdata[31:28] <= RB_COUNTERS;
  assign rb_go        = wr_reg && (word == W_RB_ADDR) && rb_known;

  // Flag a BASE_NS write in its setup phase, so that the gate outputs are kept from the next
  // cycle. The register file raises o_base_written only a cycle later.
  assign o_base_setup = wr_reg && (word == W_BASE_NS);

  // Check a cancel in the access phase, against the state the engine sees, and complete it one
  // cycle later so that the error response comes from a flop
  assign cancel_ok    = i_pending && !i_decided;
  assign cancel_fail  = (state_r == S_CANCEL) && !cancel_ok;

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
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      S_IDLE: begin
        if (take) begin
          if (desc_read) begin
            state_nxt = S_DESC;
          end else if (rb_go) begin
            state_nxt = S_RB;
          end else if (cancel_check) begin
            state_nxt = S_CANCEL;
          end else begin
            state_nxt = S_DONE;
          end
        end
      end
      S_DESC:   state_nxt = S_DONE;
      S_RB: begin
        if (i_rb_ack) begin
          state_nxt = S_DONE;
        end
      end
      S_CANCEL: state_nxt = S_DONE;
      default:  state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      pready_r     <= 1'b0;
      pslverr_r    <= 1'b0;
      prdata_r     <= '0;
      desc_write_r <= 1'b0;
      desc_idx_r   <= '0;
      desc_word_r  <= '0;
      rb_req_r     <= 1'b0;
      rb_data_r    <= '0;
    end else begin
      state_r   <= state_nxt;
      pready_r  <= state_nxt == S_DONE;
      pslverr_r <= (state_nxt == S_DONE) && ((take && err != ERR_NONE) || cancel_fail);
      if (take) begin
        prdata_r     <= i_pwrite ? '0 : reg_rdata;
        desc_write_r <= i_pwrite;
        desc_idx_r   <= i_paddr[4+:IDX_W];
        desc_word_r  <= i_paddr[3:2];
        if (rb_go) begin
          rb_req_r <= 1'b1;
        end else if (wr_reg && word == W_RB_ADDR) begin
          rb_data_r <= '0;
        end
      end
      if (state_r == S_DESC) begin
        prdata_r <= desc_write_r ? '0 : desc_rdata;
      end
      if (state_r == S_RB && i_rb_ack) begin
        rb_data_r <= i_rb_data;
        rb_req_r  <= 1'b0;
      end
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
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

  assign o_cancel = (state_r == S_CANCEL) && cancel_ok;
  assign o_rb_req = rb_req_r;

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
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_ready_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready == (state_r == S_DONE));
  a_cancel_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_CANCEL |=> o_pready);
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
