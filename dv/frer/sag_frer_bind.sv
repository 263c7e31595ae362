// FRER unit property binding

bind sag_frer_top sag_frer_props #(
    .PORTS  (PORTS),
    .STREAMS(STREAMS)
) u_frer_props (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req_valid   (i_req_valid),
    .i_req_ready   (o_req_ready),
    .i_req_tag     (i_req_tag),
    .i_req_stream  (i_req_stream),
    .i_req_has_seq (i_req_has_seq),
    .i_req_seq     (i_req_seq),
    .i_rsp_valid   (o_rsp_valid),
    .i_rsp_tag     (o_rsp_tag),
    .i_issue_valid (u_arb.o_issue_valid),
    .i_issue_op    (u_arb.o_issue_op),
    .i_wb_valid    (u_pipe.i_dp_valid),
    .i_wb_op       (u_pipe.i_dp_op),
    .i_cmd_valid   (u_arb.i_cmd_valid),
    .i_cmd_grant   (u_arb.o_cmd_grant),
    .i_visit_valid (u_arb.i_visit_valid),
    .i_visit_handle(u_arb.i_visit_handle),
    .i_visit_grant (u_arb.o_visit_grant),
    .i_visit_done  (u_pipe.o_visit_done),
    .i_tick        (u_sweep.tick),
    .i_overrun     (u_sweep.o_overrun),
    .i_sweep_busy  (u_sweep.o_sweep_busy)
);
