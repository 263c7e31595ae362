// Per-stream filter state and counters

module sag_flt_state
  import sag_pkg::*;
  import sag_flt_pkg::*;
#(
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_threshold,

    // Operation in its read cycle
    input flt_op_e               i_op,
    input logic    [  IDX_W-1:0] i_idx,
    input logic                  i_inactive,
    input logic                  i_wrong_port,
    input logic                  i_too_long,
    input logic                  i_closed,
    input logic    [HYPER_W-1:0] i_hyper,
    input logic    [ INST_W-1:0] i_inst,
    input logic                  i_late,

    // Frame verdict, three cycles after the read
    output reason_e o_reason,
    output logic    o_blocked_event,

    // Outcome of a late pass, four cycles after the read
    input logic i_switched,

    // Counter read-back, two cycles after the read
    output logic         o_rb_ack,
    output logic [255:0] o_rb_data,

    output logic o_sweeping,
    output logic o_sweeping_nxt
);

  localparam int unsigned WORD_W = $bits(flt_word_t);

  // Clear every stream after reset
  logic             sweeping_r;
  logic [IDX_W-1:0] sweep_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r  <= 1'b1;
      sweep_idx_r <= '0;
    end else if (sweeping_r) begin
      sweep_idx_r <= sweep_idx_r + 1'b1;
      if (sweep_idx_r == IDX_W'(STREAMS - 1)) begin
        sweeping_r <= 1'b0;
      end
    end
  end

  assign o_sweeping     = sweeping_r;
  assign o_sweeping_nxt = !i_rst_n || (sweeping_r && sweep_idx_r != IDX_W'(STREAMS - 1));

  // Read data stage
  flt_op_e                 m1_op_r;
  logic      [  IDX_W-1:0] m1_idx_r;
  logic      [        3:0] m1_flags_r;
  logic      [HYPER_W-1:0] m1_hyper_r;
  logic      [ INST_W-1:0] m1_inst_r;
  logic                    m1_late_r;

  // Update stage
  flt_op_e                 m2_op_r;
  logic      [  IDX_W-1:0] m2_idx_r;
  logic      [HYPER_W-1:0] m2_hyper_r;
  logic      [ INST_W-1:0] m2_inst_r;
  flt_word_t               m2_word_r;
  logic                    m2_late_r;

  // Write stage
  logic                    wr_valid_r;
  logic      [  IDX_W-1:0] wr_idx_r;
  flt_word_t               wr_word_r;
  reason_e                 reason_r;
  logic                    blocked_event_r;

  logic      [ WORD_W-1:0] ram_rdata;
  logic                    ram_en;
  logic                    ram_we;
  logic      [  IDX_W-1:0] ram_addr;
  logic      [ WORD_W-1:0] ram_wdata;
  logic                    read_op;

  // Reads and writes fall on opposite cycles, so one port serves both
  assign read_op = (i_op != OP_NONE) && !sweeping_r;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = i_idx;
    ram_wdata = wr_word_r;
    if (sweeping_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_idx_r;
      ram_wdata = '0;
    end else if (wr_valid_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = wr_idx_r;
    end else if (read_op) begin
      ram_en = 1'b1;
    end
  end

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Register the operation alongside the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_op_r <= OP_NONE;
    end else begin
      m1_op_r <= read_op ? i_op : OP_NONE;
    end
    m1_idx_r   <= i_idx;
    m1_flags_r <= {i_inactive, i_wrong_port, i_too_long, i_closed};
    m1_hyper_r <= i_hyper;
    m1_inst_r  <= i_inst;
    m1_late_r  <= i_late;
  end

  // Take the word in the write register when it is newer than the RAM
  flt_word_t word_m1;
  logic      dup;
  reason_e   reason;

  assign word_m1 = (wr_valid_r && wr_idx_r == m1_idx_r) ? wr_word_r : flt_word_t'(ram_rdata);

  // Decide the verdict a stage ahead of the counter update
  assign dup = word_m1.state.last_valid && (word_m1.state.last_hyper == m1_hyper_r)
            && (word_m1.state.last_inst == m1_inst_r);

  always_comb begin
    if (m1_flags_r[3]) begin
      reason = R_INACTIVE;
    end else if (word_m1.state.block) begin
      reason = R_BLOCKED;
    end else if (m1_flags_r[2]) begin
      reason = R_WRONG_PORT;
    end else if (m1_flags_r[1]) begin
      reason = R_TOO_LONG;
    end else if (m1_flags_r[0]) begin
      reason = R_GATE_CLOSED;
    end else if (dup) begin
      reason = R_DUPLICATE;
    end else begin
      reason = R_PASS;
    end
  end

  reason_e                m2_reason_r;
  logic                   m2_violation_r;
  logic    [COUNTERS-1:0] m2_count_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m2_op_r <= OP_NONE;
    end else begin
      m2_op_r <= m1_op_r;
    end
    m2_idx_r       <= m1_idx_r;
    m2_hyper_r     <= m1_hyper_r;
    m2_inst_r      <= m1_inst_r;
    m2_word_r      <= word_m1;
    m2_late_r      <= m1_late_r;
    m2_reason_r    <= reason;
    m2_violation_r <= reason inside {R_BLOCKED, R_TOO_LONG, R_GATE_CLOSED, R_DUPLICATE};
    for (int k = 0; k < COUNTERS; k++) begin
      m2_count_sel_r[k] <= (k == 0) ? (reason == R_PASS) : (int'(reason) == k + 1);
    end
  end

  // Show the counters and the visible state bits
  always_comb begin
    o_rb_ack = (m2_op_r == OP_READ);
    o_rb_data = m2_word_r;
    o_rb_data[WORD_W-1-:12] = '0;
  end

  // Count the verdict and update the word
  logic                                  violation;
  logic      [  VIOL_W-1:0]              viol_inc;
  flt_word_t                             word_nxt;
  logic                                  block_now;
  logic      [COUNTERS-1:0][CNT32_W-1:0] count_inc;

  assign violation = m2_violation_r;
  assign viol_inc = (m2_word_r.state.viol == '1) ? m2_word_r.state.viol
                                                 : m2_word_r.state.viol + 1'b1;
  assign block_now = violation && (i_threshold != '0) && (viol_inc >= i_threshold);

  for (genvar k = 0; k < COUNTERS; k++) begin : g_inc
    assign count_inc[k] = m2_word_r.count[k] + 1'b1;
  end

  always_comb begin
    word_nxt = m2_word_r;
    if (m2_op_r == OP_UNBLOCK) begin
      word_nxt.state.block = 1'b0;
      word_nxt.state.viol  = '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (m2_count_sel_r[k] && !(k == 0 && m2_late_r)) begin
          word_nxt.count[k] = count_inc[k];
        end
      end
      if (m2_count_sel_r[0]) begin
        word_nxt.state.last_valid = 1'b1;
        word_nxt.state.last_hyper = m2_hyper_r;
        word_nxt.state.last_inst  = m2_inst_r;
      end
      if (violation) begin
        word_nxt.state.viol = viol_inc;
      end
      if (block_now) begin
        word_nxt.state.block = 1'b1;
      end
    end
  end

  // Hold the word of a late frame for two cycles and count its pass or switch then. The
  // slot after a late frame stays empty, so no other operation reads or writes meanwhile.
  logic                       hold_first_r;
  logic                       hold_last_r;
  logic                       hold_pass_r;
  logic      [     IDX_W-1:0] hold_idx_r;
  flt_word_t                  hold_word_r;
  logic      [   CNT32_W-1:0] hold_pass_inc_r;
  logic      [SWITCHED_W-1:0] hold_switched_inc_r;
  flt_word_t                  hold_word_done;
  logic                       late_frame;

  assign late_frame = (m2_op_r == OP_FRAME) && m2_late_r;

  always_comb begin
    hold_word_done = hold_word_r;
    if (hold_pass_r && i_switched) begin
      hold_word_done.state.switched = hold_switched_inc_r;
    end else if (hold_pass_r) begin
      hold_word_done.count[0] = hold_pass_inc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_first_r <= 1'b0;
      hold_last_r  <= 1'b0;
    end else begin
      hold_first_r <= late_frame;
      hold_last_r  <= hold_first_r;
    end
    if (late_frame) begin
      hold_pass_r         <= m2_count_sel_r[0];
      hold_idx_r          <= m2_idx_r;
      hold_word_r         <= word_nxt;
      hold_pass_inc_r     <= count_inc[0];
      hold_switched_inc_r <= m2_word_r.state.switched + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r      <= 1'b0;
      blocked_event_r <= 1'b0;
    end else begin
      wr_valid_r <= ((m2_op_r == OP_FRAME) && !m2_late_r) || (m2_op_r == OP_UNBLOCK) || hold_last_r;
      blocked_event_r <= (m2_op_r == OP_FRAME) && block_now && !m2_word_r.state.block;
    end
    wr_idx_r  <= hold_last_r ? hold_idx_r : m2_idx_r;
    wr_word_r <= hold_last_r ? hold_word_done : word_nxt;
    reason_r  <= m2_reason_r;
  end

  assign o_reason        = reason_r;
  assign o_blocked_event = blocked_event_r;

`ifndef SYNTHESIS
  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_valid_r && read_op));
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_first_r || hold_last_r |-> m2_op_r == OP_NONE);
  a_no_sweep_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweeping_r |-> i_op == OP_NONE);
  a_no_sweep_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweeping_r |-> !wr_valid_r);
  a_sweep_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      sweeping_r
  ) |-> $past(
      sweep_idx_r
  ) == IDX_W'(STREAMS - 1));
`endif

endmodule
