// FRER operation arbiter

module sag_frer_arb
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned STREAMS     = 256,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialisation walk
    input logic i_enable,
    input logic i_init_last,

    // Request channels
    input  logic [PORTS-1:0]                  i_req_valid,
    output logic [PORTS-1:0]                  o_req_ready,
    input  logic [PORTS-1:0][  REQ_TAG_W-1:0] i_req_tag,
    input  logic [PORTS-1:0][HANDLE_BITS-1:0] i_req_stream,
    input  logic [PORTS-1:0]                  i_req_has_seq,
    input  logic [PORTS-1:0][      SEQ_W-1:0] i_req_seq,

    // Command source
    input  logic                     i_cmd_valid,
    input  frer_cmd_e                i_cmd_op,
    input  logic      [HANDLE_W-1:0] i_cmd_handle,
    output logic                     o_cmd_grant,

    // Sweep source
    input  logic                i_visit_valid,
    input  logic [HANDLE_W-1:0] i_visit_handle,
    output logic                o_visit_grant,

    // Issued operation, cycle 0
    output logic     o_issue_valid,
    output frer_op_t o_issue_op
);

  localparam int unsigned CHANNEL_W = $bits(o_issue_op.channel);
  localparam int unsigned SOURCES = PORTS + 2;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned COMMAND = PORTS;
  localparam int unsigned SWEEP = PORTS + 1;
  localparam int unsigned AGES = OP_WRITE_LAG;

  logic     [   PORTS-1:0]                  accept;
  logic     [   PORTS-1:0]                  taken;
  logic     [   PORTS-1:0]                  full_next;
  logic                                     open_next;
  logic     [   PORTS-1:0]                  full_r;
  logic     [   PORTS-1:0]                  ready_r;
  logic     [   PORTS-1:0][  REQ_TAG_W-1:0] tag_r;
  logic     [   PORTS-1:0][HANDLE_BITS-1:0] stream_r;
  logic     [   PORTS-1:0]                  has_seq_r;
  logic     [   PORTS-1:0][      SEQ_W-1:0] seq_r;

  logic                                     phase_r;
  logic     [SOURCE_W-1:0]                  last_r;
  logic     [ SOURCES-1:0]                  requesting;
  frer_op_t                                 source_op    [SOURCES];
  logic     [ SOURCES-1:0]                  after_last;
  logic     [SOURCE_W-1:0]                  turn;
  logic                                     found;
  frer_op_t                                 turn_op;
  logic                                     in_flight;
  logic                                     grant;
  logic     [      AGES:1]                  age_valid_r;
  logic     [      AGES:1][   HANDLE_W-1:0] age_handle_r;

  // Fill a channel on acceptance and empty it on its issue
  assign accept = i_req_valid & ready_r;

  always_comb begin
    for (int c = 0; c < PORTS; c++) begin
      taken[c] = grant && turn == SOURCE_W'(c);
    end
  end

  assign full_next = (full_r & ~taken) | accept;
  assign open_next = i_enable || i_init_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r  <= '0;
      ready_r <= '0;
    end else begin
      full_r  <= full_next;
      ready_r <= {PORTS{open_next}} & ~full_next;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < PORTS; c++) begin
      if (accept[c]) begin
        tag_r[c]     <= i_req_tag[c];
        stream_r[c]  <= i_req_stream[c];
        has_seq_r[c] <= i_req_has_seq[c];
        seq_r[c]     <= i_req_seq[c];
      end
    end
  end

  assign o_req_ready = ready_r;

  // Gather the sources in turn order
  always_comb begin
    for (int c = 0; c < PORTS; c++) begin
      requesting[c]        = full_r[c];
      source_op[c]         = '0;
      source_op[c].kind    = OPK_FRAME;
      source_op[c].handle  = HANDLE_W'(stream_r[c]);
      source_op[c].channel = CHANNEL_W'(c);
      source_op[c].tag     = tag_r[c];
      source_op[c].has_seq = has_seq_r[c];
      source_op[c].seq     = seq_r[c];
      source_op[c].cmd     = CMD_NONE;
    end
    requesting[COMMAND]       = i_cmd_valid;
    source_op[COMMAND]        = '0;
    source_op[COMMAND].kind   = OPK_CMD;
    source_op[COMMAND].handle = i_cmd_handle;
    source_op[COMMAND].cmd    = i_cmd_op;
    requesting[SWEEP]         = i_visit_valid;
    source_op[SWEEP]          = '0;
    source_op[SWEEP].kind     = OPK_VISIT;
    source_op[SWEEP].handle   = i_visit_handle;
    source_op[SWEEP].cmd      = CMD_NONE;
  end

  // Give the turn to the first requesting source after the last granted one
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      after_last[s] = SOURCE_W'(s) > last_r;
    end
  end

  always_comb begin
    found = 1'b0;
    turn  = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (requesting[s]) begin
        found = 1'b1;
        turn  = SOURCE_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (requesting[s] && after_last[s]) begin
        turn = SOURCE_W'(s);
      end
    end
  end

  always_comb begin
    turn_op = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (turn == SOURCE_W'(s)) begin
        turn_op = source_op[s];
      end
    end
  end

  // Hold the turn while its stream is in flight and leave the slot empty. Skipping the source
  // instead would let others on the same stream take it first for ever.
  always_comb begin
    in_flight = 1'b0;
    for (int age = 1; age <= AGES; age++) begin
      if (age_valid_r[age] && age_handle_r[age] == turn_op.handle) begin
        in_flight = 1'b1;
      end
    end
  end

  assign grant = i_enable && !phase_r && found && !in_flight;

  // Start the even phase in the first enabled cycle and move the turn on a grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
      last_r  <= SOURCE_W'(SWEEP);
    end else begin
      phase_r <= i_enable && !phase_r;
      if (grant) begin
        last_r <= turn;
      end
    end
  end

  // Keep the handles issued in the last OP_WRITE_LAG cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
    end else begin
      age_valid_r <= {age_valid_r[AGES-1:1], grant};
    end
  end

  always_ff @(posedge i_clk) begin
    age_handle_r <= {age_handle_r[AGES-1:1], turn_op.handle};
  end

  assign o_issue_valid = grant;
  assign o_issue_op    = turn_op;
  assign o_cmd_grant   = grant && turn == SOURCE_W'(COMMAND);
  assign o_visit_grant = grant && turn == SOURCE_W'(SWEEP);

`ifndef SYNTHESIS
  // Every source ahead of a waiting one is granted once, at most OP_WRITE_LAG + 1 cycles after
  // the grant before it, so the wait from the first requesting cycle to the issue is bounded.
  localparam int unsigned WAIT_BOUND = (OP_WRITE_LAG + 1) * (SOURCES - 1) + OP_WRITE_LAG;

  // Request handshake
  for (genvar c = 0; c < PORTS; c++) begin : g_channel
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] && i_enable |=> i_req_valid[c]);
    a_no_accept_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r[c] |-> !o_req_ready[c]);
    a_closed_before_walk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_enable && !i_init_last |=> !o_req_ready[c]);
    a_ready_after_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken[c] |=> o_req_ready[c]);
  end

  // Issue at most once every second cycle, in the even phase
  a_issue_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |=> !o_issue_valid);
  a_issue_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> i_enable);

  // Never issue a handle that is still in flight, checked against a history of its own
  logic [AGES:1]               check_valid_r;
  logic [AGES:1][HANDLE_W-1:0] check_handle_r;
  logic                        check_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[AGES-1:1], o_issue_valid};
    end
    check_handle_r <= {check_handle_r[AGES-1:1], o_issue_op.handle};
  end

  always_comb begin
    check_hit = 1'b0;
    for (int age = 1; age <= AGES; age++) begin
      check_hit = check_hit || (check_valid_r[age] && check_handle_r[age] == o_issue_op.handle);
    end
  end

  a_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> !check_hit);

  // Grant only a requesting source
  a_cmd_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_grant |-> i_cmd_valid);
  a_visit_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_visit_grant |-> i_visit_valid);
  a_handle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_issue_valid |-> 32'(o_issue_op.handle) < STREAMS);

  // Bound the wait of every source
  for (genvar s = 0; s < SOURCES; s++) begin : g_wait
    int unsigned wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !requesting[s] || (grant && turn == SOURCE_W'(s))) begin
        wait_r <= 0;
      end else begin
        wait_r <= wait_r + 1;
      end
    end

    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r <= WAIT_BOUND);
  end
`endif

endmodule
