// FRER registers

module sag_frer_regs
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned STREAMS     = 256,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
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

    // Tick prescaler
    output logic [31:0] o_tick_cycles,
    output logic        o_tick_en,
    output logic        o_tick_restart,
    input  logic        i_init_done,

    // Command port
    output logic                          o_cmd_valid,
    output frer_cmd_e                     o_cmd_op,
    output logic           [HANDLE_W-1:0] o_cmd_handle,
    output frer_cfg_t                     o_cmd_cfg,
    input  logic                          i_cmd_grant,
    input  logic                          i_cmd_done,
    input  frer_cfg_t                     i_rb_cfg,
    input  frer_state_t                   i_rb_state,
    input  frer_counters_t                i_rb_counters,

    // Events
    input logic                i_unconf,
    input logic                i_latent_fail,
    input logic [HANDLE_W-1:0] i_latent_handle,
    input logic                i_overrun,
    input logic                i_sweep_busy
);

  localparam int unsigned WORD_W = 10;
  localparam int unsigned PATHS_MIN = 2;

  // Word addresses
  localparam logic [WORD_W-1:0] W_ID = FA_ID[11:2];
  localparam logic [WORD_W-1:0] W_CTRL = FA_CTRL[11:2];
  localparam logic [WORD_W-1:0] W_STATUS = FA_STATUS[11:2];
  localparam logic [WORD_W-1:0] W_TICK_CYCLES = FA_TICK_CYCLES[11:2];
  localparam logic [WORD_W-1:0] W_CMD = FA_CMD[11:2];
  localparam logic [WORD_W-1:0] W_APB_ERR = FA_APB_ERR[11:2];
  localparam logic [WORD_W-1:0] W_IRQ_STATUS = FA_IRQ_STATUS[11:2];
  localparam logic [WORD_W-1:0] W_IRQ_ENABLE = FA_IRQ_ENABLE[11:2];
  localparam logic [WORD_W-1:0] W_UNCONF_COUNT = FA_UNCONF_COUNT[11:2];
  localparam logic [WORD_W-1:0] W_LATENT_STREAM = FA_LATENT_STREAM[11:2];
  localparam logic [WORD_W-1:0] W_SIZES = FA_SIZES[11:2];
  localparam logic [WORD_W-1:0] W_CFG = FA_CFG[11:2];
  localparam logic [WORD_W-1:0] W_RB = FA_RB[11:2];
  localparam logic [WORD_W-1:0] W_RB_LAST = W_RB + WORD_W'(RB_WORDS - 1);

  // Pad the read-back table to a power of two, so every index reads a defined word
  localparam int unsigned RB_INDEX_W = $clog2(RB_WORDS);
  localparam int unsigned RB_SPAN = 2 ** RB_INDEX_W;

  // Sizes of this build
  localparam logic [31:0] SIZES_VALUE = {8'(HISTORY_MAX), 16'(STREAMS), 8'(PORTS)};

  // Present ports
  localparam logic [7:0] PORT_MASK = 8'((16'd1 << PORTS) - 16'd1);

  // Clear reserved bits and mask bits of absent ports
  function automatic frer_cfg_t cfg_clean(input frer_cfg_t cfg);
    frer_cfg_t clean;
    clean             = cfg;
    clean.reserved_05 = '0;
    clean.reserved_09 = '0;
    clean.reserved_0a = '0;
    clean.reserved_0b = '0;
    clean.split_mask  = cfg.split_mask & PORT_MASK;
    clean.tag_mask    = cfg.tag_mask & PORT_MASK;
    return clean;
  endfunction

  // Clear reserved bits and history bits at and above the stream's history length
  function automatic frer_state_t state_clean(input frer_state_t state,
                                              input logic [HIST_LEN_W-1:0] history);
    frer_state_t clean;
    clean             = state;
    clean.reserved_0b = '0;
    clean.reserved_0c = '0;
    for (int i = 0; i < int'(HISTORY_MAX); i++) begin
      clean.history[i] = state.history[i] && (HIST_LEN_W'(i) < history);
    end
    if (state.fill > FILL_W'(history)) begin
      clean.fill = FILL_W'(history);
    end
    return clean;
  endfunction

  logic                                 take;
  logic           [   WORD_W-1:0]       word;
  logic                                 cfg_hit;
  logic                                 rb_hit;
  logic                                 reg_hit;
  logic                                 reg_ro;
  logic           [         31:0]       reg_rdata;
  frer_apb_err_e                        err;
  logic                                 busy;
  logic                                 cmd_write;
  logic                                 opcode_ok;
  logic                                 handle_ok;
  logic                                 recover_ok;
  logic                                 cfg_ok;
  logic                                 accept;
  logic                                 write_ctrl;
  logic                                 write_tick;
  logic                                 write_cmd;
  logic                                 write_irq_status;
  logic                                 write_irq_enable;
  logic                                 write_cfg;
  logic                                 rb_capture;
  logic           [ IRQ_BITS-1:0]       irq_event;
  logic           [ IRQ_BITS-1:0]       irq_clear;
  logic           [CFG_WORDS-1:0][31:0] stage_words;
  logic           [  RB_SPAN-1:0][31:0] rb_words;
  frer_cfg_t                            stage_nxt;

  logic                                 pready_r;
  logic                                 pslverr_r;
  logic           [         31:0]       prdata_r;
  frer_apb_err_e                        apb_err_r;
  logic                                 tick_en_r;
  logic           [         31:0]       tick_cycles_r;
  logic                                 tick_restart_r;
  frer_cfg_t                            stage_r;
  logic                                 cmd_valid_r;
  logic                                 cmd_busy_r;
  frer_cmd_e                            cmd_op_r;
  logic           [ HANDLE_W-1:0]       cmd_handle_r;
  frer_cfg_t                            cmd_cfg_r;
  frer_cfg_t                            rb_cfg_r;
  frer_state_t                          rb_state_r;
  frer_counters_t                       rb_counters_r;
  logic           [ IRQ_BITS-1:0]       irq_status_r;
  logic           [ IRQ_BITS-1:0]       irq_enable_r;
  logic                                 irq_r;
  logic                                 overrun_seen_r;
  logic           [    CNT_W-1:0]       unconf_count_r;
  logic           [ HANDLE_W-1:0]       latent_stream_r;

  // Ignore the protection and the byte address
  logic                                 unused_bits;
  assign unused_bits = ^{i_pprot, i_paddr[1:0]};

  // Take a transfer in its setup phase
  assign take        = i_psel && !i_penable;
  assign word        = i_paddr[11:2];
  assign cfg_hit     = word[WORD_W-1:2] == W_CFG[WORD_W-1:2];
  assign rb_hit      = (word >= W_RB) && (word <= W_RB_LAST);
  assign stage_words = stage_r;
  assign rb_words    = {{RB_SPAN - RB_WORDS{32'd0}}, rb_counters_r, rb_state_r, rb_cfg_r};

  // Decode the register and its read value
  always_comb begin
    reg_hit   = 1'b1;
    reg_ro    = 1'b0;
    reg_rdata = '0;
    if (cfg_hit) begin
      reg_rdata = stage_words[word[1:0]];
    end else if (rb_hit) begin
      reg_ro    = 1'b1;
      reg_rdata = rb_words[RB_INDEX_W'(word-W_RB)];
    end else begin
      unique case (word)
        W_ID: begin
          reg_ro    = 1'b1;
          reg_rdata = FRER_ID_VALUE;
        end
        W_CTRL: reg_rdata = 32'(tick_en_r);
        W_STATUS: begin
          reg_ro    = 1'b1;
          reg_rdata = {28'd0, overrun_seen_r, i_sweep_busy, cmd_busy_r, i_init_done};
        end
        W_TICK_CYCLES: reg_rdata = tick_cycles_r;
        W_CMD: reg_rdata = {16'd0, cmd_handle_r, 5'd0, cmd_op_r};
        W_APB_ERR: begin
          reg_ro    = 1'b1;
          reg_rdata = 32'(apb_err_r);
        end
        W_IRQ_STATUS: reg_rdata = 32'(irq_status_r);
        W_IRQ_ENABLE: reg_rdata = 32'(irq_enable_r);
        W_UNCONF_COUNT: begin
          reg_ro    = 1'b1;
          reg_rdata = unconf_count_r;
        end
        W_LATENT_STREAM: begin
          reg_ro    = 1'b1;
          reg_rdata = 32'(latent_stream_r);
        end
        W_SIZES: begin
          reg_ro    = 1'b1;
          reg_rdata = SIZES_VALUE;
        end
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // Check the staged configuration
  assign recover_ok = (stage_r.history >= HIST_LEN_W'(HISTORY_MIN))
      && (stage_r.history <= HIST_LEN_W'(HISTORY_MAX))
      && (stage_r.paths >= PATHS_W'(PATHS_MIN))
      && (stage_r.paths <= PATHS_W'(PORTS))
      && (stage_r.reset_ticks != '0)
      && (!stage_r.latent_en
          || ((stage_r.latent_test_ticks != '0) && (stage_r.latent_reset_ticks != '0)));
  assign cfg_ok = (stage_r.mode != MODE_RESERVED) && ((stage_r.mode != MODE_RECOVER) || recover_ok);

  // Check the command word
  assign busy = cmd_busy_r || !i_init_done;
  assign cmd_write = i_pwrite && (word == W_CMD);
  assign opcode_ok = (i_pwdata[OP_W-1:0] >= OP_W'(CMD_WRITE_CFG))
      && (i_pwdata[OP_W-1:0] <= OP_W'(CMD_READ));

  // Refuse handle bits above the table
  if (HANDLE_BITS < HANDLE_W) begin : g_handle_check
    assign handle_ok = i_pwdata[8+HANDLE_BITS+:HANDLE_W-HANDLE_BITS] == '0;
  end else begin : g_handle_full
    assign handle_ok = 1'b1;
  end

  // Pick the refusal reason
  always_comb begin
    err = FERR_NONE;
    if (i_pwrite && (i_pstrb != 4'hf)) begin
      err = FERR_STRB;
    end else if (!reg_hit || (i_pwrite && reg_ro)) begin
      err = FERR_ADDR;
    end else if (cmd_write && busy) begin
      err = FERR_BUSY;
    end else if (cmd_write && !(opcode_ok && handle_ok)) begin
      err = FERR_OPCODE;
    end else if (cmd_write && (i_pwdata[OP_W-1:0] == OP_W'(CMD_WRITE_CFG)) && !cfg_ok) begin
      err = FERR_RANGE;
    end else if (i_pwrite && (word == W_TICK_CYCLES) && (i_pwdata < TICK_CYCLES_MIN)) begin
      err = FERR_RANGE;
    end
  end

  // Select the written register
  assign accept           = take && i_pwrite && (err == FERR_NONE);
  assign write_ctrl       = accept && (word == W_CTRL);
  assign write_tick       = accept && (word == W_TICK_CYCLES);
  assign write_cmd        = accept && (word == W_CMD);
  assign write_irq_status = accept && (word == W_IRQ_STATUS);
  assign write_irq_enable = accept && (word == W_IRQ_ENABLE);
  assign write_cfg        = accept && cfg_hit;

  // Answer the transfer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
      apb_err_r <= FERR_NONE;
    end else begin
      pready_r  <= take;
      pslverr_r <= take && (err != FERR_NONE);
      if (take) begin
        prdata_r <= (i_pwrite || (err != FERR_NONE)) ? '0 : reg_rdata;
      end
      if (take && (err != FERR_NONE)) begin
        apb_err_r <= err;
      end
    end
  end

  // Tick control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_en_r      <= 1'b1;
      tick_cycles_r  <= TICK_CYCLES_RESET;
      tick_restart_r <= 1'b0;
    end else begin
      tick_restart_r <= write_ctrl || write_tick;
      if (write_ctrl) begin
        tick_en_r <= i_pwdata[0];
      end
      if (write_tick) begin
        tick_cycles_r <= i_pwdata;
      end
    end
  end

  // Merge a staging word write
  always_comb begin
    stage_nxt                   = stage_r;
    stage_nxt[32*word[1:0]+:32] = i_pwdata;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else if (write_cfg) begin
      stage_r <= cfg_clean(stage_nxt);
    end
  end

  // Hold the command until its write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r  <= 1'b0;
      cmd_busy_r   <= 1'b0;
      cmd_op_r     <= CMD_NONE;
      cmd_handle_r <= '0;
      cmd_cfg_r    <= '0;
    end else if (write_cmd) begin
      cmd_valid_r  <= 1'b1;
      cmd_busy_r   <= 1'b1;
      cmd_op_r     <= frer_cmd_e'(i_pwdata[OP_W-1:0]);
      cmd_handle_r <= i_pwdata[8+:HANDLE_W];
      cmd_cfg_r    <= stage_r;
    end else begin
      if (i_cmd_grant) begin
        cmd_valid_r <= 1'b0;
      end
      if (i_cmd_done) begin
        cmd_busy_r <= 1'b0;
      end
    end
  end

  // Capture the read-back words
  assign rb_capture = i_cmd_done && (cmd_op_r == CMD_READ);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_cfg_r      <= '0;
      rb_state_r    <= '0;
      rb_counters_r <= '0;
    end else if (rb_capture) begin
      rb_cfg_r      <= cfg_clean(i_rb_cfg);
      rb_state_r    <= state_clean(i_rb_state, i_rb_cfg.history);
      rb_counters_r <= i_rb_counters;
    end
  end

  // Set and clear the interrupt status. An event wins over a clear in the same cycle.
  always_comb begin
    irq_event               = '0;
    irq_event[IRQ_CMD_DONE] = i_cmd_done;
    irq_event[IRQ_LATENT]   = i_latent_fail;
    irq_event[IRQ_OVERRUN]  = i_overrun;
  end

  assign irq_clear = write_irq_status ? i_pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
      irq_r        <= |(irq_status_r & irq_enable_r);
      if (write_irq_enable) begin
        irq_enable_r <= i_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  // Count events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_seen_r  <= 1'b0;
      unconf_count_r  <= '0;
      latent_stream_r <= '0;
    end else begin
      if (i_overrun) begin
        overrun_seen_r <= 1'b1;
      end
      if (i_unconf) begin
        unconf_count_r <= unconf_count_r + 1'b1;
      end
      if (i_latent_fail) begin
        latent_stream_r <= i_latent_handle;
      end
    end
  end

  assign o_prdata       = prdata_r;
  assign o_pready       = pready_r;
  assign o_pslverr      = pslverr_r;
  assign o_irq          = irq_r;
  assign o_tick_cycles  = tick_cycles_r;
  assign o_tick_en      = tick_en_r;
  assign o_tick_restart = tick_restart_r;
  assign o_cmd_valid    = cmd_valid_r;
  assign o_cmd_op       = cmd_op_r;
  assign o_cmd_handle   = cmd_handle_r;
  assign o_cmd_cfg      = cmd_cfg_r;

`ifndef SYNTHESIS
  // Legal sizes
  initial begin
    a_ports_legal : assert (PORTS >= 2 && PORTS <= FRER_PORTS_MAX);
    a_streams_legal : assert (STREAMS == 16 || STREAMS == FRER_STREAMS_MAX);
    a_handle_bits : assert (HANDLE_BITS == $clog2(STREAMS));
  end

  // APB protocol seen from the master
  a_penable_in_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable);
  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // Answer in the first access cycle
  a_ready_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> o_pready);
  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  a_error_with_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);
  a_error_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_prdata == '0);

  // Decode
  a_one_register :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        cfg_hit,
        rb_hit,
        word == W_ID,
        word == W_CTRL,
        word == W_STATUS,
        word == W_TICK_CYCLES,
        word == W_CMD,
        word == W_APB_ERR,
        word == W_IRQ_STATUS,
        word == W_IRQ_ENABLE,
        word == W_UNCONF_COUNT,
        word == W_LATENT_STREAM
      }
  ));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {write_ctrl, write_tick, write_cmd, write_irq_status, write_irq_enable, write_cfg}
  ));
  a_tick_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tick_cycles >= TICK_CYCLES_MIN);
  a_restart_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tick_restart |-> $past(
      write_ctrl || write_tick
  ));

  // Command handshake
  a_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && !i_cmd_grant |=> o_cmd_valid);
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_busy_r && !i_cmd_done |=> $stable(
      o_cmd_op
  ) && $stable(
      o_cmd_handle
  ) && $stable(
      o_cmd_cfg
  ));
  a_cmd_valid_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> cmd_busy_r);
  a_grant_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_grant |-> o_cmd_valid);
  a_done_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_done |-> cmd_busy_r && !o_cmd_valid);
  a_accept_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_cmd |-> !cmd_busy_r && i_init_done);
  a_cmd_opcode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid |-> o_cmd_op inside {CMD_WRITE_CFG, CMD_RESET_GEN, CMD_RESET_RCVY, CMD_CLEAR_CNT,
                                     CMD_READ});
  a_cmd_handle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid |-> 32'(o_cmd_handle) < STREAMS);
  a_cmd_cfg_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && o_cmd_op == CMD_WRITE_CFG |-> o_cmd_cfg.mode != MODE_RESERVED);

  // Events
  a_latent_handle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_latent_fail |-> 32'(i_latent_handle) < STREAMS);
`endif

endmodule
