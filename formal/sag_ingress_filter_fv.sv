// Ingress filter proof wrapper

module sag_ingress_filter_fv
  import sag_pkg::*;
  import sag_flt_pkg::*;
#(
    parameter int unsigned PORTS   = 2,
    parameter int unsigned STREAMS = 16,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic                              i_clk,
    input cfg_t                              i_cfg,
    input logic      [     15:0]             i_act_early,
    input logic      [     15:0]             i_act_late,
    input logic      [PORTS-1:0][       7:0] i_act_sched,
    input logic                              i_active,
    input logic                              i_decided,
    input logic                              i_swap,
    input logic      [     15:0]             i_new_early,
    input logic      [     15:0]             i_new_late,
    input logic                              i_ft_we,
    input logic      [IDX_W-1:0]             i_ft_waddr,
    input ft_entry_t                         i_ft_wdata,
    input logic                              i_bank,
    input logic      [PORTS-1:0]             i_req_valid,
    input flt_req_t  [PORTS-1:0]             i_req,
    input ft_entry_t                         i_ft_data,
    input logic      [PORTS-1:0][SLOT_W-1:0] i_rec_data,
    input logic                              i_unblock_valid,
    input logic      [IDX_W-1:0]             i_unblock_idx,
    input logic                              i_rb_req,
    input logic      [IDX_W-1:0]             i_rb_index,
    input logic                              i_sym_chan,
    input logic      [      7:0]             i_sym_seq
);

  localparam int unsigned LATENCY = 22;
  localparam int unsigned SEQ_W = 8;

  logic rst_n;
  // Start in reset, the only initial value the proof relies on
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Hold reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  logic     [PORTS-1:0]            req_ready;
  logic     [PORTS-1:0]            rsp_valid;
  flt_rsp_t [PORTS-1:0]            rsp;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            ft_en;
  logic     [IDX_W-1:0]            ft_addr;
  logic     [PORTS-1:0]            rec_en;
  logic                            rec_bank;
  logic     [PORTS-1:0][REC_W-1:0] rec_addr;
  logic                            rb_ack;
  logic     [    255:0]            rb_data;
  logic                            blocked_event;
  logic     [PORTS-1:0]            unmatched_drop;
  logic                            sweeping;
  /* verilator lint_on UNUSEDSIGNAL */

  sag_ingress_filter #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cfg           (i_cfg),
      .i_act_early     (i_act_early),
      .i_act_late      (i_act_late),
      .i_act_sched     (i_act_sched),
      .i_active        (i_active),
      .i_decided       (i_decided),
      .i_swap          (i_swap),
      .i_new_early     (i_new_early),
      .i_new_late      (i_new_late),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (req_ready),
      .i_req           (i_req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_bank          (i_bank),
      .o_ft_en         (ft_en),
      .o_ft_addr       (ft_addr),
      .i_ft_data       (i_ft_data),
      .o_rec_en        (rec_en),
      .o_rec_bank      (rec_bank),
      .o_rec_addr      (rec_addr),
      .i_rec_data      (i_rec_data),
      .i_ft_we         (i_ft_we),
      .i_ft_waddr      (i_ft_waddr),
      .i_ft_wdata      (i_ft_wdata),
      .i_unblock_valid (i_unblock_valid),
      .i_unblock_idx   (i_unblock_idx),
      .i_rb_req        (i_rb_req),
      .i_rb_index      (i_rb_index),
      .o_rb_ack        (rb_ack),
      .o_rb_data       (rb_data),
      .o_blocked_event (blocked_event),
      .o_unmatched_drop(unmatched_drop),
      .o_sweeping      (sweeping)
  );

  // Fix the symbolic channel and sequence number in the reset cycle
  logic             chan_r;
  logic [SEQ_W-1:0] seq_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      chan_r <= i_sym_chan;
      seq_r  <= i_sym_seq;
    end
  end

  // Count requests and responses of each channel
  logic     [PORTS-1:0]            accepted;
  logic     [PORTS-1:0][SEQ_W-1:0] acc_cnt_r;
  logic     [PORTS-1:0][SEQ_W-1:0] rsp_cnt_r;
  logic     [PORTS-1:0]            valid_q;
  flt_req_t [PORTS-1:0]            req_q;

  assign accepted = i_req_valid & req_ready;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      acc_cnt_r <= '0;
      rsp_cnt_r <= '0;
      valid_q   <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (accepted[c]) begin
          acc_cnt_r[c] <= acc_cnt_r[c] + 1'b1;
        end
        if (rsp_valid[c]) begin
          rsp_cnt_r[c] <= rsp_cnt_r[c] + 1'b1;
        end
      end
      valid_q <= i_req_valid & ~req_ready;
    end
    req_q <= i_req;
  end

  // Mark one request of the symbolic channel and follow it to its response
  logic       mark_open_r;
  logic       mark_done_r;
  logic       mark_plain_r;
  logic [2:0] mark_cls_r;
  logic [7:0] mark_age_r;
  logic       mark_take;
  logic       mark_rsp;

  assign mark_take = accepted[chan_r] && acc_cnt_r[chan_r] == seq_r && !mark_open_r && !mark_done_r;
  assign mark_rsp = rsp_valid[chan_r] && rsp_cnt_r[chan_r] == seq_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mark_open_r  <= 1'b0;
      mark_done_r  <= 1'b0;
      mark_plain_r <= 1'b0;
      mark_cls_r   <= '0;
      mark_age_r   <= '0;
    end else if (mark_take) begin
      mark_open_r  <= 1'b1;
      mark_plain_r <= !i_req[chan_r].match;
      mark_cls_r   <= i_req[chan_r].cls;
      mark_age_r   <= '0;
    end else if (mark_open_r) begin
      if (mark_rsp) begin
        mark_open_r <= 1'b0;
        mark_done_r <= 1'b1;
      end else begin
        mark_age_r <= mark_age_r + 1'b1;
      end
    end
  end

`ifdef INVARIANT
  // Look into the control pipeline of the filter
  localparam int unsigned LAST = LATENCY - 2;

  logic [LAST:0]      stage_frame;
  logic [LAST:0]      stage_chan;
  logic [LAST:0]      stage_match;
  logic [LAST:0][2:0] stage_cls;

  for (genvar s = 0; s <= LAST; s++) begin : g_peek
    assign stage_frame[s] = u_dut.ctl_r[s].op == OP_FRAME;
    assign stage_chan[s]  = u_dut.ctl_r[s].chan[0];
    assign stage_match[s] = u_dut.ctl_r[s].match;
    assign stage_cls[s]   = u_dut.ctl_r[s].cls;
  end

  // Count frames in flight per channel, and those ahead of the marked one
  logic [PORTS-1:0][SEQ_W-1:0] in_flight;
  logic [SEQ_W-1:0]            ahead;

  always_comb begin
    in_flight = '0;
    ahead     = '0;
    for (int c = 0; c < PORTS; c++) begin
      in_flight[c] = SEQ_W'(rsp_valid[c]);
      for (int s = 0; s <= LAST; s++) begin
        in_flight[c] = in_flight[c] + SEQ_W'(stage_frame[s] && stage_chan[s] == 1'(c));
      end
    end
    if (mark_age_r <= 8'(LAST)) begin
      ahead = SEQ_W'(rsp_valid[chan_r]);
      for (int s = 0; s <= LAST; s++) begin
        ahead = ahead + SEQ_W'(s > int'(mark_age_r) && stage_frame[s] && stage_chan[s] == chan_r);
      end
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
`ifdef INVARIANT
      // Strengthen induction with the pipeline contents
      for (int c = 0; c < PORTS; c++) begin
        assert (acc_cnt_r[c] - rsp_cnt_r[c] == in_flight[c]);
        assert (rsp_cnt_r[c] <= acc_cnt_r[c]);
      end
      if (!mark_open_r && !mark_done_r) begin
        assert (acc_cnt_r[chan_r] <= seq_r);
      end
      if (mark_done_r) begin
        assert (rsp_cnt_r[chan_r] > seq_r);
        assert (!mark_open_r);
      end
      if (mark_open_r) begin
        assert (acc_cnt_r[chan_r] > seq_r);
        if (mark_age_r <= 8'(LAST)) begin
          assert (stage_frame[mark_age_r[4:0]] && stage_chan[mark_age_r[4:0]] == chan_r);
          assert (stage_match[mark_age_r[4:0]] == !mark_plain_r);
          assert (stage_cls[mark_age_r[4:0]] == mark_cls_r);
          assert (rsp_cnt_r[chan_r] + ahead == seq_r);
        end else begin
          assert (mark_age_r == 8'(LAST + 1) && rsp_valid[chan_r] && rsp_cnt_r[chan_r] == seq_r);
        end
      end
`endif

      // Hold a request and its fields until it is taken, as the ingress ports do
      for (int c = 0; c < PORTS; c++) begin
        if (valid_q[c]) begin
          assume (i_req_valid[c] && i_req[c] == req_q[c]);
        end
      end

      // Keep the timestamp below one second, as the time base does
      for (int c = 0; c < PORTS; c++) begin
        assume (i_req[c].ts_ns < NS_PER_SEC);
      end

      // Keep the counters from wrapping within the run
      for (int c = 0; c < PORTS; c++) begin
        assume (acc_cnt_r[c] != '1);
      end

      // Respond only to an accepted request, never twice
      for (int c = 0; c < PORTS; c++) begin
        if (rsp_valid[c]) begin
          assert (rsp_cnt_r[c] != acc_cnt_r[c]);
        end
      end

      // Respond to the marked request in order, on its own channel, within LATENCY cycles
      if (mark_rsp) begin
        a_mark_order : assert (mark_open_r);
        if (mark_plain_r) begin
          a_mark_cls : assert (rsp[chan_r].cls == mark_cls_r);
        end
      end
      if (mark_open_r) begin
        a_mark_bound : assert (mark_age_r < 8'(LATENCY));
      end
    end
  end

endmodule
