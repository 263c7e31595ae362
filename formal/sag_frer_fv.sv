// FRER unit proof wrapper

module sag_frer_fv
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 2,
    parameter int unsigned STREAMS     = 16,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_psel,
    input logic                              i_penable,
    input logic                              i_pwrite,
    input logic [     11:0]                  i_paddr,
    input logic [     31:0]                  i_pwdata,
    input logic [      3:0]                  i_pstrb,
    input logic [      2:0]                  i_pprot,
    input logic [PORTS-1:0]                  i_req_valid,
    input logic [PORTS-1:0][  REQ_TAG_W-1:0] i_req_tag,
    input logic [PORTS-1:0][HANDLE_BITS-1:0] i_req_stream,
    input logic [PORTS-1:0]                  i_req_has_seq,
    input logic [PORTS-1:0][      SEQ_W-1:0] i_req_seq
);

  localparam int unsigned WAIT_BOUND = (OP_WRITE_LAG + 1) * (PORTS + 1) + OP_WRITE_LAG;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned WAIT_W = 6;
  localparam int unsigned COUNT_W = HANDLE_BITS + 1;

  logic rst_n;
  // Start in reset, the only initial value the proof relies on
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Reset in the first cycle and whenever the environment asks
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r && i_rst_n;

  logic [PORTS-1:0]                req_ready;
  logic [PORTS-1:0]                rsp_valid;
  logic [PORTS-1:0][REQ_TAG_W-1:0] rsp_tag;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            pready;
  logic [     31:0]                prdata;
  logic                            pslverr;
  logic                            irq;
  logic [PORTS-1:0]                rsp_pass;
  logic [PORTS-1:0]                rsp_edit;
  logic [PORTS-1:0][    SEQ_W-1:0] rsp_seq;
  logic [PORTS-1:0][    PORTS-1:0] rsp_split;
  logic [PORTS-1:0][    PORTS-1:0] rsp_rtag;
  logic [PORTS-1:0][          2:0] rsp_reason;
  /* verilator lint_on UNUSEDSIGNAL */

  sag_frer_top #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_req_valid  (i_req_valid),
      .o_req_ready  (req_ready),
      .i_req_tag    (i_req_tag),
      .i_req_stream (i_req_stream),
      .i_req_has_seq(i_req_has_seq),
      .i_req_seq    (i_req_seq),
      .o_rsp_valid  (rsp_valid),
      .o_rsp_tag    (rsp_tag),
      .o_rsp_pass   (rsp_pass),
      .o_rsp_edit   (rsp_edit),
      .o_rsp_seq    (rsp_seq),
      .o_rsp_split  (rsp_split),
      .o_rsp_rtag   (rsp_rtag),
      .o_rsp_reason (rsp_reason)
  );

  // Remember the requests that wait, to hold them as the requesters must
  logic [PORTS-1:0]                  accepted;
  logic [PORTS-1:0]                  hold_r;
  logic [PORTS-1:0][  REQ_TAG_W-1:0] tag_q;
  logic [PORTS-1:0][HANDLE_BITS-1:0] stream_q;
  logic [PORTS-1:0]                  has_seq_q;
  logic [PORTS-1:0][      SEQ_W-1:0] seq_q;

  assign accepted = {PORTS{rst_n}} & i_req_valid & req_ready;

  always_ff @(posedge i_clk) begin
    hold_r    <= {PORTS{rst_n}} & i_req_valid & ~req_ready;
    tag_q     <= i_req_tag;
    stream_q  <= i_req_stream;
    has_seq_q <= i_req_has_seq;
    seq_q     <= i_req_seq;
  end

  // Observe the issue, the write-back and the sweep at the arbiter's and the pipe's ports
  logic                    issue_valid;
  logic                    wb_valid;
  // Fields that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  frer_op_t                issue_op;
  frer_op_t                wb_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    cmd_valid;
  logic                    cmd_grant;
  logic                    visit_valid;
  logic     [HANDLE_W-1:0] visit_handle;
  logic                    visit_grant;
  logic                    visit_done;
  logic                    overrun;
  logic                    tick;

  localparam int unsigned CHANNEL_W = $bits(issue_op.channel);

  assign issue_valid  = u_dut.u_arb.o_issue_valid;
  assign issue_op     = u_dut.u_arb.o_issue_op;
  assign wb_valid     = u_dut.u_pipe.i_dp_valid;
  assign wb_op        = u_dut.u_pipe.i_dp_op;
  assign cmd_valid    = u_dut.u_arb.i_cmd_valid;
  assign cmd_grant    = u_dut.u_arb.o_cmd_grant;
  assign visit_valid  = u_dut.u_arb.i_visit_valid;
  assign visit_handle = u_dut.u_arb.i_visit_handle;
  assign visit_grant  = u_dut.u_arb.o_visit_grant;
  assign visit_done   = u_dut.u_pipe.o_visit_done;
  assign overrun      = u_dut.u_sweep.o_overrun;
  assign tick         = u_dut.u_sweep.tick;

  // Name the issue of each channel's frames
  logic [PORTS-1:0] chan_issue;

  always_comb begin
    for (int c = 0; c < PORTS; c++) begin
      chan_issue[c] = issue_valid && issue_op.kind == OPK_FRAME
          && issue_op.channel == CHANNEL_W'(c);
    end
  end

`ifdef INTERLOCK
  // Follow every stream from its issue to its write-back
  logic [STREAMS-1:0]      busy_r;
  logic [STREAMS-1:0][3:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      busy_r <= '0;
      age_r  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (issue_valid && issue_op.handle == HANDLE_W'(s)) begin
          busy_r[s] <= 1'b1;
          age_r[s]  <= 4'd1;
        end else if (wb_valid && wb_op.handle == HANDLE_W'(s)) begin
          busy_r[s] <= 1'b0;
          age_r[s]  <= '0;
        end else if (busy_r[s]) begin
          age_r[s] <= age_r[s] + 1'b1;
        end
      end
    end
  end
`endif

`ifdef ORDER
  // Keep the tags of each channel's outstanding requests in order
  logic [PORTS-1:0][DEPTH-1:0][REQ_TAG_W-1:0] fifo_tag_r;
  logic [PORTS-1:0][PTR_W-1:0]                head_r;
  logic [PORTS-1:0][PTR_W-1:0]                tail_r;
  logic [PORTS-1:0][  PTR_W:0]                count_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (accepted[c]) begin
          fifo_tag_r[c][tail_r[c]] <= i_req_tag[c];
          tail_r[c]                <= tail_r[c] + 1'b1;
        end
        if (rsp_valid[c]) begin
          head_r[c] <= head_r[c] + 1'b1;
        end
        count_r[c] <= count_r[c] + (PTR_W + 1)'(accepted[c]) - (PTR_W + 1)'(rsp_valid[c]);
      end
    end
  end

  // Keep each channel's request from acceptance to issue, and each issued frame to its answer
  logic [      PORTS-1:0]                pend_r;
  logic [      PORTS-1:0][REQ_TAG_W-1:0] pend_tag_r;
  logic [OP_ANSWER_LAG:1]                hist_valid_r;
  logic [OP_ANSWER_LAG:1][CHANNEL_W-1:0] hist_channel_r;
  logic [OP_ANSWER_LAG:1][REQ_TAG_W-1:0] hist_tag_r;
  logic [      PORTS-1:0][      PTR_W:0] flight;
  logic [OP_ANSWER_LAG:1][    PTR_W-1:0] rank;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pend_r       <= '0;
      hist_valid_r <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (accepted[c]) begin
          pend_r[c]     <= 1'b1;
          pend_tag_r[c] <= i_req_tag[c];
        end else if (chan_issue[c]) begin
          pend_r[c] <= 1'b0;
        end
      end
      hist_valid_r <= {hist_valid_r[OP_ANSWER_LAG-1:1], issue_valid && issue_op.kind == OPK_FRAME};
    end
    hist_channel_r <= {hist_channel_r[OP_ANSWER_LAG-1:1], issue_op.channel};
    hist_tag_r     <= {hist_tag_r[OP_ANSWER_LAG-1:1], issue_op.tag};
  end

  // Count each channel's frames in flight, and rank each one from the oldest
  always_comb begin
    flight = '0;
    rank   = '0;
    for (int c = 0; c < PORTS; c++) begin
      flight[c] = (PTR_W + 1)'(pend_r[c]);
      for (int age = 1; age <= OP_ANSWER_LAG; age++) begin
        flight[c] = flight[c] + (PTR_W + 1)'(hist_valid_r[age] && hist_channel_r[age] == CHANNEL_W'(c));
      end
    end
    for (int age = 1; age <= OP_ANSWER_LAG; age++) begin
      for (int older = age + 1; older <= OP_ANSWER_LAG; older++) begin
        rank[age] = rank[age] + PTR_W'(hist_valid_r[older] && hist_channel_r[older] == hist_channel_r[age]);
      end
    end
  end
`endif

`ifdef WAIT
  // Count the cycles that each source waits, from its first waiting cycle
  logic [ PORTS-1:0]             pending_r;
  logic [ PORTS-1:0][WAIT_W-1:0] chan_wait_r;
  logic [WAIT_W-1:0]             cmd_wait_r;
  logic [WAIT_W-1:0]             visit_wait_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r    <= '0;
      chan_wait_r  <= '0;
      cmd_wait_r   <= '0;
      visit_wait_r <= '0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (accepted[c]) begin
          pending_r[c]   <= 1'b1;
          chan_wait_r[c] <= '0;
        end else if (chan_issue[c]) begin
          pending_r[c] <= 1'b0;
        end else if (pending_r[c] && chan_wait_r[c] != '1) begin
          chan_wait_r[c] <= chan_wait_r[c] + 1'b1;
        end
      end
      if (!cmd_valid || cmd_grant) begin
        cmd_wait_r <= '0;
      end else if (cmd_wait_r != '1) begin
        cmd_wait_r <= cmd_wait_r + 1'b1;
      end
      if (!visit_valid || visit_grant) begin
        visit_wait_r <= '0;
      end else if (visit_wait_r != '1) begin
        visit_wait_r <= visit_wait_r + 1'b1;
      end
    end
  end
`endif

`ifdef SWEEP
  // Follow the sweep from its tick to the write-back of its last visit
  logic                  open_r;
  logic [   COUNT_W-1:0] next_r;
  logic [   COUNT_W-1:0] done_r;
  logic                  tick_r;
  logic                  taken_r;
  logic                  ending;
  logic                  taken;
  logic                  visit_issue;
  logic [OP_WRITE_LAG:1] visit_hist_r;
  logic [   COUNT_W-1:0] visit_flight;

  assign visit_issue = issue_valid && issue_op.kind == OPK_VISIT;

  // Count the visits between issue and write-back
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      visit_hist_r <= '0;
    end else begin
      visit_hist_r <= {visit_hist_r[OP_WRITE_LAG-1:1], visit_issue};
    end
  end

  always_comb begin
    visit_flight = '0;
    for (int age = 1; age <= OP_WRITE_LAG; age++) begin
      visit_flight = visit_flight + COUNT_W'(visit_hist_r[age]);
    end
  end

  // Take a tick when no sweep runs or in the write-back cycle of the last visit
  assign ending = visit_done && done_r == COUNT_W'(STREAMS - 1);
  assign taken  = tick && (!open_r || ending);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r  <= 1'b0;
      next_r  <= '0;
      done_r  <= '0;
      tick_r  <= 1'b0;
      taken_r <= 1'b0;
    end else begin
      tick_r  <= tick;
      taken_r <= taken;
      if (taken) begin
        open_r <= 1'b1;
        next_r <= '0;
        done_r <= '0;
      end else begin
        if (ending) begin
          open_r <= 1'b0;
        end
        if (visit_issue) begin
          next_r <= next_r + 1'b1;
        end
        if (visit_done) begin
          done_r <= done_r + 1'b1;
        end
      end
    end
  end
`endif

  always_comb begin
    if (!init_r) begin
      // Hold a request and its fields until it is accepted, as the requesters must
      for (int c = 0; c < PORTS; c++) begin
        if (rst_n && hold_r[c]) begin
          assume (i_req_valid[c] && i_req_tag[c] == tag_q[c] && i_req_stream[c] == stream_q[c]
                  && i_req_has_seq[c] == has_seq_q[c] && i_req_seq[c] == seq_q[c]);
        end
      end
    end

    if (rst_n) begin
`ifdef INTERLOCK
      // Issue only a stream with no operation between its issue and its write-back
      if (issue_valid) begin
        a_issue_range : assert (32'(issue_op.handle) < STREAMS);
        a_issue_free : assert (!busy_r[issue_op.handle[HANDLE_BITS-1:0]]);
      end

      // Write back each operation exactly OP_WRITE_LAG cycles after its issue
      if (wb_valid) begin
        a_wb_range : assert (32'(wb_op.handle) < STREAMS);
        a_wb_issued :
        assert (busy_r[wb_op.handle[HANDLE_BITS-1:0]]
                              && age_r[wb_op.handle[HANDLE_BITS-1:0]] == 4'(OP_WRITE_LAG));
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (busy_r[s]) begin
          assert (age_r[s] <= 4'(OP_WRITE_LAG));
        end
      end

      // Keep the RAMs to one access a cycle
      a_one_access : assert (!(issue_valid && wb_valid));

      // Close the induction with the command handle, which the registers check on the write
      a_cmd_range : assert (32'(u_dut.u_arb.i_cmd_handle) < STREAMS);
`endif

`ifdef ORDER
      // Answer only an outstanding request, the oldest one, with its own tag
      for (int c = 0; c < PORTS; c++) begin
        if (rsp_valid[c]) begin
          assert (count_r[c] != '0);
          assert (rsp_tag[c] == fifo_tag_r[c][head_r[c]]);
        end
        assert (count_r[c] < (PTR_W + 1)'(DEPTH));
      end

      // Issue the accepted request of a channel with its tag
      for (int c = 0; c < PORTS; c++) begin
        if (chan_issue[c]) begin
          assert (pend_r[c] && issue_op.tag == pend_tag_r[c]);
        end
      end

      // Answer each frame on its channel OP_ANSWER_LAG cycles after its issue
      for (int c = 0; c < PORTS; c++) begin
        assert (rsp_valid[c] == (hist_valid_r[OP_ANSWER_LAG]
                                 && hist_channel_r[OP_ANSWER_LAG] == CHANNEL_W'(c)));
        if (rsp_valid[c]) begin
          assert (rsp_tag[c] == hist_tag_r[OP_ANSWER_LAG]);
        end
      end

      // Close the induction with the frames in flight, the arbiter's buffer and the scoreboard
      for (int c = 0; c < PORTS; c++) begin
        assert (count_r[c] == flight[c]);
        assert (tail_r[c] - head_r[c] == count_r[c][PTR_W-1:0]);
        assert (pend_r[c] == u_dut.u_arb.full_r[c]);
        if (pend_r[c]) begin
          assert (u_dut.u_arb.tag_r[c] == pend_tag_r[c]);
          assert (fifo_tag_r[c][tail_r[c]-1'b1] == pend_tag_r[c]);
        end
      end
      for (int age = 1; age <= OP_ANSWER_LAG; age++) begin
        for (int c = 0; c < PORTS; c++) begin
          if (hist_valid_r[age] && hist_channel_r[age] == CHANNEL_W'(c)) begin
            assert (fifo_tag_r[c][head_r[c]+rank[age]] == hist_tag_r[age]);
          end
        end
      end
`endif

`ifdef WAIT
      // Issue every waiting source within WAIT_BOUND cycles of its first waiting cycle
      for (int c = 0; c < PORTS; c++) begin
        if (chan_issue[c]) begin
          assert (pending_r[c]);
        end
        if (pending_r[c]) begin
          assert (chan_wait_r[c] <= WAIT_W'(WAIT_BOUND));
        end
      end
      if (cmd_grant) begin
        a_cmd_grant : assert (cmd_valid);
      end
      if (visit_grant) begin
        a_visit_grant : assert (visit_valid);
      end
      a_cmd_wait : assert (cmd_wait_r <= WAIT_W'(WAIT_BOUND));
      a_visit_wait : assert (visit_wait_r <= WAIT_W'(WAIT_BOUND));
`endif

`ifdef SWEEP
      // Start a sweep at handle 0 on a tick with no sweep running, and report any other tick
      if (tick_r) begin
        a_tick_overrun : assert (overrun == !taken_r);
      end else begin
        a_overrun_tick : assert (!overrun);
      end
      if (taken_r) begin
        a_sweep_start : assert (visit_valid && visit_handle == '0);
      end

      // Offer and issue every handle once, in increasing order, inside the sweep
      if (visit_valid) begin
        a_visit_next :
        assert (open_r && 32'(next_r) < STREAMS && visit_handle == HANDLE_W'(next_r));
      end
      if (visit_issue) begin
        a_visit_issue : assert (visit_grant && issue_op.handle == HANDLE_W'(next_r));
      end
      if (visit_grant) begin
        a_visit_granted : assert (visit_issue);
      end
      if (visit_done) begin
        a_visit_done : assert (open_r && done_r < next_r);
      end

      // Close the induction with the visits in flight and the sweep's own count
      a_visit_lag : assert (visit_done == visit_hist_r[OP_WRITE_LAG]);
      a_visit_count :
      assert (done_r <= next_r && 32'(next_r) <= STREAMS && next_r - done_r == visit_flight);
      a_sweep_busy : assert (open_r == u_dut.u_sweep.o_sweep_busy);
      if (open_r) begin
        a_sweep_count : assert (u_dut.u_sweep.done_count_r == done_r[HANDLE_BITS-1:0]);
      end

      // Keep offering visits until every handle has issued
      if (open_r && 32'(next_r) < STREAMS) begin
        a_visit_offered : assert (visit_valid);
      end
`endif
    end
  end

endmodule
