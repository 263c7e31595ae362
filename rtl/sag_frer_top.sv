// Saguenay FRER unit top level

module sag_frer_top
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256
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
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // Request channels
    input  logic [PORTS-1:0]                      i_req_valid,
    output logic [PORTS-1:0]                      o_req_ready,
    input  logic [PORTS-1:0][      REQ_TAG_W-1:0] i_req_tag,
    input  logic [PORTS-1:0][$clog2(STREAMS)-1:0] i_req_stream,
    input  logic [PORTS-1:0]                      i_req_has_seq,
    input  logic [PORTS-1:0][          SEQ_W-1:0] i_req_seq,

    // Response channels
    output logic [PORTS-1:0]                o_rsp_valid,
    output logic [PORTS-1:0][REQ_TAG_W-1:0] o_rsp_tag,
    output logic [PORTS-1:0]                o_rsp_pass,
    output logic [PORTS-1:0]                o_rsp_edit,
    output logic [PORTS-1:0][    SEQ_W-1:0] o_rsp_seq,
    output logic [PORTS-1:0][    PORTS-1:0] o_rsp_split,
    output logic [PORTS-1:0][    PORTS-1:0] o_rsp_rtag,
    output logic [PORTS-1:0][          2:0] o_rsp_reason
);

  localparam int unsigned HANDLE_BITS = $clog2(STREAMS);
  localparam int unsigned CFG_BITS = $bits(frer_cfg_t);
  localparam int unsigned STATE_BITS = $bits(frer_state_t);
  localparam int unsigned COUNTER_BITS = $bits(frer_counters_t);

  // Registers and sweep
  logic           [           31:0] tick_cycles;
  logic                             tick_en;
  logic                             tick_restart;
  logic                             init_done;
  logic                             init_last;
  logic                             cmd_valid;
  frer_cmd_e                        cmd_op;
  logic           [   HANDLE_W-1:0] cmd_handle;
  frer_cfg_t                        cmd_cfg;
  logic                             cmd_grant;
  logic                             cmd_done;
  logic                             unconf;
  logic                             latent_fail;
  logic           [   HANDLE_W-1:0] latent_handle;
  logic                             overrun;
  logic                             sweep_busy;
  logic                             visit_valid;
  logic           [   HANDLE_W-1:0] visit_handle;
  logic                             visit_grant;
  logic                             visit_done;
  frer_cfg_t                        rb_cfg;
  frer_state_t                      rb_state;
  frer_counters_t                   rb_counters;

  // Issue and datapath
  logic                             issue_valid;
  frer_op_t                         issue_op;
  logic                             dp_in_valid;
  frer_op_t                         dp_in_op;
  frer_cfg_t                        dp_in_cfg;
  frer_state_t                      dp_in_state;
  frer_counters_t                   dp_in_counters;
  logic                             dp_out_valid;
  frer_op_t                         dp_out_op;
  frer_cfg_t                        dp_out_cfg;
  frer_state_t                      dp_out_state;
  frer_counters_t                   dp_out_counters;
  frer_answer_t                     dp_out_answer;

  // Stream RAMs
  logic                             cfg_en;
  logic                             cfg_we;
  logic           [HANDLE_BITS-1:0] cfg_addr;
  frer_cfg_t                        cfg_wdata;
  frer_cfg_t                        cfg_rdata;
  logic                             state_en;
  logic                             state_we;
  logic           [HANDLE_BITS-1:0] state_addr;
  frer_state_t                      state_wdata;
  frer_state_t                      state_rdata;
  logic                             counters_en;
  logic                             counters_we;
  logic           [HANDLE_BITS-1:0] counters_addr;
  frer_counters_t                   counters_wdata;
  frer_counters_t                   counters_rdata;

  // Register file and commands
  sag_frer_regs #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_irq          (o_irq),
      .o_tick_cycles  (tick_cycles),
      .o_tick_en      (tick_en),
      .o_tick_restart (tick_restart),
      .i_init_done    (init_done),
      .o_cmd_valid    (cmd_valid),
      .o_cmd_op       (cmd_op),
      .o_cmd_handle   (cmd_handle),
      .o_cmd_cfg      (cmd_cfg),
      .i_cmd_grant    (cmd_grant),
      .i_cmd_done     (cmd_done),
      .i_rb_cfg       (rb_cfg),
      .i_rb_state     (rb_state),
      .i_rb_counters  (rb_counters),
      .i_unconf       (unconf),
      .i_latent_fail  (latent_fail),
      .i_latent_handle(latent_handle),
      .i_overrun      (overrun),
      .i_sweep_busy   (sweep_busy)
  );

  // Tick prescaler and sweep walker
  sag_frer_sweep #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick_cycles (tick_cycles),
      .i_tick_en     (tick_en),
      .i_tick_restart(tick_restart),
      .i_init_done   (init_done),
      .o_visit_valid (visit_valid),
      .o_visit_handle(visit_handle),
      .i_visit_grant (visit_grant),
      .i_visit_done  (visit_done),
      .o_sweep_busy  (sweep_busy),
      .o_overrun     (overrun)
  );

  // Channel buffers and issue
  sag_frer_arb #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (init_done),
      .i_init_last   (init_last),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req_tag     (i_req_tag),
      .i_req_stream  (i_req_stream),
      .i_req_has_seq (i_req_has_seq),
      .i_req_seq     (i_req_seq),
      .i_cmd_valid   (cmd_valid),
      .i_cmd_op      (cmd_op),
      .i_cmd_handle  (cmd_handle),
      .o_cmd_grant   (cmd_grant),
      .i_visit_valid (visit_valid),
      .i_visit_handle(visit_handle),
      .o_visit_grant (visit_grant),
      .o_issue_valid (issue_valid),
      .o_issue_op    (issue_op)
  );

  // RAM control, walk and answers
  sag_frer_pipe #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_pipe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_valid   (issue_valid),
      .i_issue_op      (issue_op),
      .o_cfg_en        (cfg_en),
      .o_cfg_we        (cfg_we),
      .o_cfg_addr      (cfg_addr),
      .o_cfg_wdata     (cfg_wdata),
      .i_cfg_rdata     (cfg_rdata),
      .o_state_en      (state_en),
      .o_state_we      (state_we),
      .o_state_addr    (state_addr),
      .o_state_wdata   (state_wdata),
      .i_state_rdata   (state_rdata),
      .o_counters_en   (counters_en),
      .o_counters_we   (counters_we),
      .o_counters_addr (counters_addr),
      .o_counters_wdata(counters_wdata),
      .i_counters_rdata(counters_rdata),
      .o_dp_valid      (dp_in_valid),
      .o_dp_op         (dp_in_op),
      .o_dp_cfg        (dp_in_cfg),
      .o_dp_state      (dp_in_state),
      .o_dp_counters   (dp_in_counters),
      .i_dp_valid      (dp_out_valid),
      .i_dp_op         (dp_out_op),
      .i_dp_cfg        (dp_out_cfg),
      .i_dp_state      (dp_out_state),
      .i_dp_counters   (dp_out_counters),
      .i_dp_answer     (dp_out_answer),
      .o_init_done     (init_done),
      .o_init_last     (init_last),
      .o_rsp_valid     (o_rsp_valid),
      .o_rsp_tag       (o_rsp_tag),
      .o_rsp_pass      (o_rsp_pass),
      .o_rsp_edit      (o_rsp_edit),
      .o_rsp_seq       (o_rsp_seq),
      .o_rsp_split     (o_rsp_split),
      .o_rsp_rtag      (o_rsp_rtag),
      .o_rsp_reason    (o_rsp_reason),
      .o_cmd_done      (cmd_done),
      .o_visit_done    (visit_done),
      .o_unconf        (unconf),
      .o_latent_fail   (latent_fail),
      .o_latent_handle (latent_handle),
      .o_rb_cfg        (rb_cfg),
      .o_rb_state      (rb_state),
      .o_rb_counters   (rb_counters)
  );

  // Stream rules
  sag_frer_recover #(
      .PORTS(PORTS)
  ) u_recover (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (dp_in_valid),
      .i_op      (dp_in_op),
      .i_cmd_cfg (cmd_cfg),
      .i_cfg     (dp_in_cfg),
      .i_state   (dp_in_state),
      .i_counters(dp_in_counters),
      .o_valid   (dp_out_valid),
      .o_op      (dp_out_op),
      .o_cfg     (dp_out_cfg),
      .o_state   (dp_out_state),
      .o_counters(dp_out_counters),
      .o_answer  (dp_out_answer)
  );

  // Configuration, state and counter RAMs
  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(CFG_BITS)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_en),
      .i_we   (cfg_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .o_rdata(cfg_rdata)
  );

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(STATE_BITS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (state_en),
      .i_we   (state_we),
      .i_addr (state_addr),
      .i_wdata(state_wdata),
      .o_rdata(state_rdata)
  );

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(COUNTER_BITS)
  ) u_counters_ram (
      .i_clk  (i_clk),
      .i_en   (counters_en),
      .i_we   (counters_we),
      .i_addr (counters_addr),
      .i_wdata(counters_wdata),
      .o_rdata(counters_rdata)
  );

`ifndef SYNTHESIS
  // Check the answer order of each channel against its accepted tags
  localparam int unsigned SHADOW_DEPTH = 8;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  for (genvar c = 0; c < PORTS; c++) begin : g_order
    logic [REQ_TAG_W-1:0] shadow_r       [SHADOW_DEPTH];
    logic [   SHADOW_W:0] shadow_count_r;
    logic [ SHADOW_W-1:0] shadow_head_r;
    logic [ SHADOW_W-1:0] shadow_tail_r;
    logic                 accept;

    assign accept = i_req_valid[c] && o_req_ready[c];

    // Track the accepted tags in order
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shadow_count_r <= '0;
        shadow_head_r  <= '0;
        shadow_tail_r  <= '0;
      end else begin
        if (accept) begin
          shadow_r[shadow_tail_r] <= i_req_tag[c];
          shadow_tail_r <= shadow_tail_r + 1'b1;
        end
        if (o_rsp_valid[c]) begin
          shadow_head_r <= shadow_head_r + 1'b1;
        end
        shadow_count_r <= shadow_count_r + (SHADOW_W + 1)'(accept) - (SHADOW_W + 1)'(o_rsp_valid[c]);
      end
    end

    // Answer in acceptance order
    a_answer_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_valid[c] |-> shadow_count_r != '0);
    a_answer_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rsp_valid[c] |-> o_rsp_tag[c] == shadow_r[shadow_head_r]);
    a_shadow_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        shadow_count_r < (SHADOW_W + 1)'(SHADOW_DEPTH) || !accept);
  end

  // Measure the gap between accepted requests of each channel
  localparam int unsigned RATE_CYCLES = 358;
  localparam int unsigned RATE_W = $clog2(RATE_CYCLES + 1);

  logic [PORTS-1:0] fast;
  logic             burst_r;

  for (genvar c = 0; c < PORTS; c++) begin : g_rate
    logic [RATE_W-1:0] gap_r;
    logic              accept;

    assign accept  = i_req_valid[c] && o_req_ready[c];
    assign fast[c] = accept && (gap_r < RATE_W'(RATE_CYCLES));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        gap_r <= RATE_W'(RATE_CYCLES);
      end else if (accept) begin
        gap_r <= RATE_W'(1);
      end else if (gap_r < RATE_W'(RATE_CYCLES)) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // Note a faster channel since the start of the running sweep, the start cycle included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_r <= 1'b0;
    end else if (u_sweep.start) begin
      burst_r <= fast != '0;
    end else if (fast != '0) begin
      burst_r <= 1'b1;
    end
  end

  // A legal period leaves room for every sweep at the ports' rate
  a_no_overrun_at_legal_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_sweep.overrun |-> tick_cycles < TICK_CYCLES_MIN || burst_r || fast != '0);
`endif

endmodule
