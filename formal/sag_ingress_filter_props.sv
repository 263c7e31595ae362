// Ingress filter concurrent properties

module sag_ingress_filter_props
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 2,
    parameter int unsigned LATENCY = 22
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic     [PORTS-1:0] i_req_valid,
    input logic     [PORTS-1:0] o_req_ready,
    input flt_req_t [PORTS-1:0] i_req,
    input logic     [PORTS-1:0] o_rsp_valid,
    input flt_rsp_t [PORTS-1:0] o_rsp
);

  localparam int unsigned SEQ_W = 4;
  localparam int unsigned TAGS = 1 << SEQ_W;

  // Count requests and responses of each channel and keep each request's tag
  logic [PORTS-1:0]                 accepted;
  logic [PORTS-1:0][SEQ_W-1:0]      acc_cnt_r;
  logic [PORTS-1:0][SEQ_W-1:0]      rsp_cnt_r;
  logic [PORTS-1:0][  SEQ_W:0]      open_r;
  logic [PORTS-1:0][ TAGS-1:0]      tag_plain_r;
  logic [PORTS-1:0][ TAGS-1:0][2:0] tag_cls_r;

  assign accepted = i_req_valid & o_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_cnt_r <= '0;
      rsp_cnt_r <= '0;
      open_r    <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (accepted[c]) begin
          acc_cnt_r[c]                 <= acc_cnt_r[c] + 1'b1;
          tag_plain_r[c][acc_cnt_r[c]] <= !i_req[c].match;
          tag_cls_r[c][acc_cnt_r[c]]   <= i_req[c].cls;
        end
        if (o_rsp_valid[c]) begin
          rsp_cnt_r[c] <= rsp_cnt_r[c] + 1'b1;
        end
        open_r[c] <= open_r[c] + (SEQ_W + 1)'(accepted[c]) - (SEQ_W + 1)'(o_rsp_valid[c]);
      end
    end
  end

  for (genvar c = 0; c < PORTS; c++) begin : g_chan
    // Environment of the ingress ports
    m_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ));
    m_ts_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[c] |-> i_req[c].ts_ns < NS_PER_SEC);
    m_open_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r[c] < (SEQ_W + 1)'(TAGS));

    // Respond only to an accepted request, never twice
    p_rsp_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid[c] |-> open_r[c] != '0);

    // Respond in order, checked through the class of requests without a match
    p_rsp_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid[c] && tag_plain_r[c][rsp_cnt_r[c]] |-> o_rsp[c].cls == tag_cls_r[c][rsp_cnt_r[c]]);

    // Respond to every accepted request within LATENCY cycles
    p_rsp_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted[c] |-> ##[1:LATENCY] o_rsp_valid[c]);
  end

endmodule
