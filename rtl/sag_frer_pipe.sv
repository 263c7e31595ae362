// FRER stream RAM pipe

module sag_frer_pipe
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned STREAMS     = 256,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issued operation, cycle 0
    input logic     i_issue_valid,
    input frer_op_t i_issue_op,

    // Configuration RAM
    output logic                        o_cfg_en,
    output logic                        o_cfg_we,
    output logic      [HANDLE_BITS-1:0] o_cfg_addr,
    output frer_cfg_t                   o_cfg_wdata,
    input  frer_cfg_t                   i_cfg_rdata,

    // State RAM
    output logic                          o_state_en,
    output logic                          o_state_we,
    output logic        [HANDLE_BITS-1:0] o_state_addr,
    output frer_state_t                   o_state_wdata,
    input  frer_state_t                   i_state_rdata,

    // Counter RAM
    output logic                             o_counters_en,
    output logic                             o_counters_we,
    output logic           [HANDLE_BITS-1:0] o_counters_addr,
    output frer_counters_t                   o_counters_wdata,
    input  frer_counters_t                   i_counters_rdata,

    // To the datapath, cycle 1
    output logic           o_dp_valid,
    output frer_op_t       o_dp_op,
    output frer_cfg_t      o_dp_cfg,
    output frer_state_t    o_dp_state,
    output frer_counters_t o_dp_counters,

    // From the datapath, cycle 7
    input logic           i_dp_valid,
    input frer_op_t       i_dp_op,
    input frer_cfg_t      i_dp_cfg,
    input frer_state_t    i_dp_state,
    input frer_counters_t i_dp_counters,
    input frer_answer_t   i_dp_answer,

    // Initialisation walk
    output logic o_init_done,
    output logic o_init_last,

    // Response ports, cycle 8
    output logic [PORTS-1:0]                o_rsp_valid,
    output logic [PORTS-1:0][REQ_TAG_W-1:0] o_rsp_tag,
    output logic [PORTS-1:0]                o_rsp_pass,
    output logic [PORTS-1:0]                o_rsp_edit,
    output logic [PORTS-1:0][    SEQ_W-1:0] o_rsp_seq,
    output logic [PORTS-1:0][    PORTS-1:0] o_rsp_split,
    output logic [PORTS-1:0][    PORTS-1:0] o_rsp_rtag,
    output logic [PORTS-1:0][          2:0] o_rsp_reason,

    // Write-back events, cycle 7
    output logic                          o_cmd_done,
    output logic                          o_visit_done,
    output logic                          o_unconf,
    output logic                          o_latent_fail,
    output logic           [HANDLE_W-1:0] o_latent_handle,
    output frer_cfg_t                     o_rb_cfg,
    output frer_state_t                   o_rb_state,
    output frer_counters_t                o_rb_counters
);

  localparam logic [HANDLE_BITS-1:0] LAST_HANDLE = HANDLE_BITS'(STREAMS - 1);
  localparam int unsigned CHANNEL_W = $bits(i_issue_op.channel);

  // State of a stream after a SequenceRecoveryReset
  localparam frer_state_t INIT_STATE = '{take_any: 1'b1, default: '0};

  logic                                      walk_r;
  logic     [HANDLE_BITS-1:0]                walk_handle_r;
  logic                                      init_done_r;
  logic                                      write_back;
  logic                                      cfg_write;
  logic     [HANDLE_BITS-1:0]                write_handle;
  logic     [HANDLE_BITS-1:0]                issue_handle;
  logic     [HANDLE_BITS-1:0]                stream_handle;
  logic                                      answer;
  logic                                      dp_valid_r;
  frer_op_t                                  dp_op_r;

  logic     [      PORTS-1:0]                rsp_valid_r;
  logic     [      PORTS-1:0][REQ_TAG_W-1:0] rsp_tag_r;
  logic     [      PORTS-1:0]                rsp_pass_r;
  logic     [      PORTS-1:0]                rsp_edit_r;
  logic     [      PORTS-1:0][    SEQ_W-1:0] rsp_seq_r;
  logic     [      PORTS-1:0][    PORTS-1:0] rsp_split_r;
  logic     [      PORTS-1:0][    PORTS-1:0] rsp_rtag_r;
  logic     [      PORTS-1:0][          2:0] rsp_reason_r;

  // Walk every handle once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r        <= 1'b1;
      walk_handle_r <= '0;
      init_done_r   <= 1'b0;
    end else if (walk_r) begin
      walk_handle_r <= walk_handle_r + 1'b1;
      if (walk_handle_r == LAST_HANDLE) begin
        walk_r      <= 1'b0;
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_init_last = walk_r && walk_handle_r == LAST_HANDLE;

  // Select the RAM access of this cycle
  assign write_back = i_dp_valid;
  assign cfg_write = i_dp_valid && i_dp_op.kind == OPK_CMD && i_dp_op.cmd == CMD_WRITE_CFG;
  assign write_handle = i_dp_op.handle[HANDLE_BITS-1:0];
  assign issue_handle = i_issue_op.handle[HANDLE_BITS-1:0];

  // Write the configuration back only for a write-configuration command
  always_comb begin
    o_cfg_en    = walk_r || cfg_write || i_issue_valid;
    o_cfg_we    = walk_r || cfg_write;
    o_cfg_wdata = walk_r ? '0 : i_dp_cfg;
    if (walk_r) begin
      o_cfg_addr = walk_handle_r;
    end else if (cfg_write) begin
      o_cfg_addr = write_handle;
    end else begin
      o_cfg_addr = issue_handle;
    end
  end

  // Share the handle of the state and counter access
  always_comb begin
    if (walk_r) begin
      stream_handle = walk_handle_r;
    end else if (write_back) begin
      stream_handle = write_handle;
    end else begin
      stream_handle = issue_handle;
    end
  end

  always_comb begin
    o_state_en    = walk_r || write_back || i_issue_valid;
    o_state_we    = walk_r || write_back;
    o_state_wdata = walk_r ? INIT_STATE : i_dp_state;
    o_state_addr  = stream_handle;
  end

  always_comb begin
    o_counters_en    = walk_r || write_back || i_issue_valid;
    o_counters_we    = walk_r || write_back;
    o_counters_wdata = walk_r ? '0 : i_dp_counters;
    o_counters_addr  = stream_handle;
  end

  // Delay the operation to meet its read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_valid_r <= 1'b0;
    end else begin
      dp_valid_r <= i_issue_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      dp_op_r <= i_issue_op;
    end
  end

  assign o_dp_valid    = dp_valid_r;
  assign o_dp_op       = dp_op_r;
  assign o_dp_cfg      = i_cfg_rdata;
  assign o_dp_state    = i_state_rdata;
  assign o_dp_counters = i_counters_rdata;

  // Route the answer of a frame to its channel
  assign answer        = i_dp_valid && i_dp_op.kind == OPK_FRAME;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r  <= '0;
      rsp_tag_r    <= '0;
      rsp_pass_r   <= '0;
      rsp_edit_r   <= '0;
      rsp_seq_r    <= '0;
      rsp_split_r  <= '0;
      rsp_rtag_r   <= '0;
      rsp_reason_r <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (answer && i_dp_op.channel == CHANNEL_W'(c)) begin
          rsp_valid_r[c]  <= 1'b1;
          rsp_tag_r[c]    <= i_dp_op.tag;
          rsp_pass_r[c]   <= i_dp_answer.pass;
          rsp_edit_r[c]   <= i_dp_answer.edit;
          rsp_seq_r[c]    <= i_dp_answer.seq;
          rsp_split_r[c]  <= i_dp_answer.split[PORTS-1:0];
          rsp_rtag_r[c]   <= i_dp_answer.rtag[PORTS-1:0];
          rsp_reason_r[c] <= i_dp_answer.reason;
        end else begin
          rsp_valid_r[c]  <= 1'b0;
          rsp_tag_r[c]    <= '0;
          rsp_pass_r[c]   <= 1'b0;
          rsp_edit_r[c]   <= 1'b0;
          rsp_seq_r[c]    <= '0;
          rsp_split_r[c]  <= '0;
          rsp_rtag_r[c]   <= '0;
          rsp_reason_r[c] <= '0;
        end
      end
    end
  end

  assign o_rsp_valid     = rsp_valid_r;
  assign o_rsp_tag       = rsp_tag_r;
  assign o_rsp_pass      = rsp_pass_r;
  assign o_rsp_edit      = rsp_edit_r;
  assign o_rsp_seq       = rsp_seq_r;
  assign o_rsp_split     = rsp_split_r;
  assign o_rsp_rtag      = rsp_rtag_r;
  assign o_rsp_reason    = rsp_reason_r;

  // Report the write-back to the registers and the sweep
  assign o_cmd_done      = i_dp_valid && i_dp_op.kind == OPK_CMD;
  assign o_visit_done    = i_dp_valid && i_dp_op.kind == OPK_VISIT;
  assign o_unconf        = answer && i_dp_answer.unconf;
  assign o_latent_fail   = i_dp_valid && i_dp_answer.latent_fail;
  assign o_latent_handle = i_dp_op.handle;

  // Answer a read command from its write-back words, which are the words it read
  assign o_rb_cfg        = i_dp_cfg;
  assign o_rb_state      = i_dp_state;
  assign o_rb_counters   = i_dp_counters;

`ifndef SYNTHESIS
  // Keep each RAM to one access a cycle
  a_no_read_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> !walk_r && !i_dp_valid);
  a_no_issue_before_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> init_done_r);
  a_walk_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);

  // Write back exactly OP_WRITE_LAG cycles after the issue
  a_write_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dp_valid_r |-> ##(OP_WRITE_LAG - 1) i_dp_valid && i_dp_op == $past(
      dp_op_r, OP_WRITE_LAG - 1
  ));
  a_write_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dp_valid |-> $past(
      dp_valid_r, OP_WRITE_LAG - 1
  ));

  // Answer every frame on its own channel in cycle OP_ANSWER_LAG. Keep these checks out of
  // generate loops, because Verilator mixes up $past of signals declared inside one.
  logic        [    PORTS-1:0] read_channels;
  logic        [REQ_TAG_W-1:0] answer_tag;
  int unsigned                 since_reset_r;

  // Count the cycles since reset, so that $past never looks back before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= 0;
    end else if (since_reset_r < OP_ANSWER_LAG) begin
      since_reset_r <= since_reset_r + 1;
    end
  end

  always_comb begin
    read_channels = '0;
    answer_tag    = '0;
    for (int c = 0; c < PORTS; c++) begin
      read_channels[c] = dp_valid_r && dp_op_r.kind == OPK_FRAME &&
          dp_op_r.channel == CHANNEL_W'(c);
      answer_tag = answer_tag | o_rsp_tag[c];
    end
  end

  a_answer_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      since_reset_r >= OP_ANSWER_LAG - 1 |-> o_rsp_valid == $past(
      read_channels, OP_ANSWER_LAG - 1
  ));
  a_answer_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rsp_valid));
  a_answer_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid != '0 |=> o_rsp_valid == '0);
  a_answer_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid != '0 |-> answer_tag == $past(
      dp_op_r.tag, OP_ANSWER_LAG - 1
  ));
`endif

endmodule
