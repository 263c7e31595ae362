// FRER unit concurrent properties

module sag_frer_props
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned STREAMS     = 256,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request and response channels
    input logic [PORTS-1:0]                  i_req_valid,
    input logic [PORTS-1:0]                  i_req_ready,
    input logic [PORTS-1:0][  REQ_TAG_W-1:0] i_req_tag,
    input logic [PORTS-1:0][HANDLE_BITS-1:0] i_req_stream,
    input logic [PORTS-1:0]                  i_req_has_seq,
    input logic [PORTS-1:0][      SEQ_W-1:0] i_req_seq,
    input logic [PORTS-1:0]                  i_rsp_valid,
    input logic [PORTS-1:0][  REQ_TAG_W-1:0] i_rsp_tag,

    // Arbiter and pipe
    input logic                    i_issue_valid,
    input logic                    i_wb_valid,
    // Fields that no property reads
    /* verilator lint_off UNUSEDSIGNAL */
    input frer_op_t                i_issue_op,
    input frer_op_t                i_wb_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    i_cmd_valid,
    input logic                    i_cmd_grant,
    input logic                    i_visit_valid,
    input logic     [HANDLE_W-1:0] i_visit_handle,
    input logic                    i_visit_grant,
    input logic                    i_visit_done,

    // Sweep
    input logic i_tick,
    input logic i_overrun,
    input logic i_sweep_busy
);

  localparam int unsigned CHANNEL_W = $bits(i_issue_op.channel);
  localparam int unsigned WAIT_BOUND = (OP_WRITE_LAG + 1) * (PORTS + 1) + OP_WRITE_LAG;
  localparam int unsigned ANSWER_BOUND = WAIT_BOUND + 1 + OP_ANSWER_LAG;
  localparam int unsigned SWEEP_BOUND = STREAMS * (WAIT_BOUND + 1) + OP_WRITE_LAG;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [HANDLE_BITS-1:0] issue_handle;
  logic [HANDLE_BITS-1:0] wb_handle;
  logic                   visit_issue;
  logic [      PORTS-1:0] accepted;
  logic [      PORTS-1:0] chan_issue;

  assign issue_handle = i_issue_op.handle[HANDLE_BITS-1:0];
  assign wb_handle    = i_wb_op.handle[HANDLE_BITS-1:0];
  assign visit_issue  = i_issue_valid && i_issue_op.kind == OPK_VISIT;
  assign accepted     = i_req_valid & i_req_ready;

  always_comb begin
    for (int c = 0; c < PORTS; c++) begin
      chan_issue[c] = i_issue_valid && i_issue_op.kind == OPK_FRAME
          && i_issue_op.channel == CHANNEL_W'(c);
    end
  end

  // Mark each stream from its issue to its write-back, and keep the recent issues
  logic [   STREAMS-1:0]                  busy_r;
  logic [OP_WRITE_LAG:1]                  issued_r;
  logic [OP_WRITE_LAG:1][HANDLE_BITS-1:0] issued_handle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      issued_r <= '0;
    end else begin
      if (i_wb_valid) begin
        busy_r[wb_handle] <= 1'b0;
      end
      if (i_issue_valid) begin
        busy_r[issue_handle] <= 1'b1;
      end
      issued_r <= {issued_r[OP_WRITE_LAG-1:1], i_issue_valid};
    end
    issued_handle_r <= {issued_handle_r[OP_WRITE_LAG-1:1], issue_handle};
  end

  // Stream interlock
  p_issue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> 32'(i_issue_op.handle) < STREAMS);
  p_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !busy_r[issue_handle]);
  p_wb_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_valid |-> busy_r[wb_handle] && issued_r[OP_WRITE_LAG]
      && issued_handle_r[OP_WRITE_LAG] == wb_handle);
  p_wb_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issued_r[OP_WRITE_LAG] |-> i_wb_valid);
  p_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue_valid && i_wb_valid));

  // Answers of each channel against a scoreboard of its accepted tags
  for (genvar c = 0; c < PORTS; c++) begin : g_chan
    logic        [REQ_TAG_W-1:0] tag_r     [DEPTH];
    int unsigned                 stamp_r   [DEPTH];
    logic        [    PTR_W-1:0] head_r;
    logic        [    PTR_W-1:0] tail_r;
    logic        [      PTR_W:0] count_r;
    int unsigned                 now_r;
    logic                        pending_r;
    int unsigned                 wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_r    <= '0;
        tail_r    <= '0;
        count_r   <= '0;
        now_r     <= 0;
        pending_r <= 1'b0;
        wait_r    <= 0;
      end else begin
        now_r <= now_r + 1;
        if (accepted[c]) begin
          tag_r[tail_r]   <= i_req_tag[c];
          stamp_r[tail_r] <= now_r;
          tail_r          <= tail_r + 1'b1;
        end
        if (i_rsp_valid[c]) begin
          head_r <= head_r + 1'b1;
        end
        count_r <= count_r + (PTR_W + 1)'(accepted[c]) - (PTR_W + 1)'(i_rsp_valid[c]);

        // Count the wait from the cycle after acceptance to the issue
        if (accepted[c]) begin
          pending_r <= 1'b1;
          wait_r    <= 0;
        end else if (chan_issue[c]) begin
          pending_r <= 1'b0;
        end else if (pending_r) begin
          wait_r <= wait_r + 1;
        end
      end
    end

    // Environment of the request channel
    m_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !i_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req_tag[c]
    ) && $stable(
        i_req_stream[c]
    ) && $stable(
        i_req_has_seq[c]
    ) && $stable(
        i_req_seq[c]
    ));

    // Answer only an outstanding request, the oldest one, with its own tag
    p_answer_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid[c] |-> count_r != '0);
    p_answer_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rsp_valid[c] |-> i_rsp_tag[c] == tag_r[head_r]);
    p_answer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r != '0 |-> now_r - stamp_r[head_r] <= ANSWER_BOUND);
    p_depth :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r < (PTR_W + 1)'(DEPTH));

    // Issue a waiting request within WAIT_BOUND cycles
    p_chan_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_issue[c] |-> pending_r);
    p_chan_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> wait_r <= WAIT_BOUND);
  end

  // Wait of the command and the sweep
  int unsigned cmd_wait_r;
  int unsigned visit_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_cmd_valid || i_cmd_grant) begin
      cmd_wait_r <= 0;
    end else begin
      cmd_wait_r <= cmd_wait_r + 1;
    end
    if (!i_rst_n || !i_visit_valid || i_visit_grant) begin
      visit_wait_r <= 0;
    end else begin
      visit_wait_r <= visit_wait_r + 1;
    end
  end

  p_cmd_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_grant |-> i_cmd_valid);
  p_visit_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit_grant |-> i_visit_valid);
  p_cmd_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_wait_r <= WAIT_BOUND);
  p_visit_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visit_wait_r <= WAIT_BOUND);

  // Follow the sweep from its tick to the write-back of its last visit
  logic        open_r;
  int unsigned next_r;
  int unsigned done_r;
  int unsigned sweep_age_r;
  logic        ending;
  logic        taken;

  assign ending = i_visit_done && done_r == STREAMS - 1;
  assign taken  = i_tick && (!open_r || ending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      next_r      <= 0;
      done_r      <= 0;
      sweep_age_r <= 0;
    end else if (taken) begin
      open_r      <= 1'b1;
      next_r      <= 0;
      done_r      <= 0;
      sweep_age_r <= 1;
    end else begin
      if (ending) begin
        open_r <= 1'b0;
      end
      if (visit_issue) begin
        next_r <= next_r + 1;
      end
      if (i_visit_done) begin
        done_r <= done_r + 1;
      end
      if (open_r) begin
        sweep_age_r <= sweep_age_r + 1;
      end
    end
  end

  // Take a tick with no sweep running and report any other
  p_tick_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken |=> !i_overrun && i_visit_valid && i_visit_handle == '0);
  p_tick_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && !taken |=> i_overrun);
  p_overrun_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tick |=> !i_overrun);

  // Visit every stream once, in increasing order, and end within SWEEP_BOUND cycles
  p_visit_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_visit_valid |-> open_r && next_r < STREAMS && i_visit_handle == HANDLE_W'(next_r));
  p_visit_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      visit_issue |-> i_visit_grant && i_issue_op.handle == HANDLE_W'(next_r));
  p_visit_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit_grant |-> visit_issue);
  p_visit_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_visit_done |-> open_r && done_r < next_r);
  p_sweep_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy == open_r);
  p_sweep_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> sweep_age_r <= SWEEP_BOUND);

endmodule
