// Transmission selection of one port

module sag_tx_sel
  import sag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Gate state and time until close
    input logic [ 7:0] i_gate,
    input logic        i_hold,
    input logic [15:0] i_close_sched,
    input logic [15:0] i_close_other,
    input logic [ 7:0] i_sched,
    input logic [ 7:0] i_express,

    // Queue heads
    input  logic [7:0]              i_q_valid,
    input  logic [7:0][BYTES_W-1:0] i_q_len,
    output logic [7:0]              o_q_pop,
    output logic                    o_tx_express,

    // MAC merge
    input  logic i_mm_exp_busy,
    input  logic i_mm_pre_busy,
    output logic o_overrun
);

  // Express candidates whose wire time fits before the gate closes
  logic [7:0] fits;
  logic [7:0] exp_ready;
  logic [7:0] pre_ready;
  logic       exp_started_r;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [BYTES_W-1:0] bytes_ifg;
    logic [       15:0] wire_ns;
    logic [       15:0] close_ns;

    assign bytes_ifg = i_q_len[c] + BYTES_W'(20);
    assign wire_ns   = {2'b00, bytes_ifg, 3'b000};
    assign close_ns  = i_sched[c] ? i_close_sched : i_close_other;
    assign fits[c]   = wire_ns <= close_ns;
  end

  assign exp_ready = i_q_valid & i_gate & i_express & fits & {8{!i_mm_exp_busy && !exp_started_r}};
  assign pre_ready = i_q_valid & i_gate & ~i_express & {8{!i_hold && !i_mm_pre_busy}};

  // Pick the highest class, express first
  logic [        7:0] pop;
  logic               pop_express;
  logic [CLASS_W-1:0] pop_class;

  always_comb begin
    pop         = '0;
    pop_express = 1'b0;
    pop_class   = '0;
    if (exp_ready != '0) begin
      pop_express = 1'b1;
      for (int c = 0; c < CLASSES; c++) begin
        if (exp_ready[c]) begin
          pop       = '0;
          pop[c]    = 1'b1;
          pop_class = CLASS_W'(c);
        end
      end
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (pre_ready[c]) begin
          pop       = '0;
          pop[c]    = 1'b1;
          pop_class = CLASS_W'(c);
        end
      end
    end
  end

  assign o_q_pop      = pop;
  assign o_tx_express = pop_express;

  // Follow the express frame on the wire
  logic               track_r;
  logic               flagged_r;
  logic [CLASS_W-1:0] track_class_r;
  logic               overrun_r;
  logic               overrun;

  assign overrun = track_r && !flagged_r && i_mm_exp_busy && !i_gate[track_class_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_started_r <= 1'b0;
      track_r       <= 1'b0;
      flagged_r     <= 1'b0;
      track_class_r <= '0;
      overrun_r     <= 1'b0;
    end else begin
      exp_started_r <= pop_express;
      overrun_r     <= overrun;
      if (pop_express) begin
        track_r       <= 1'b1;
        flagged_r     <= 1'b0;
        track_class_r <= pop_class;
      end else begin
        // Drop the frame once the channel is idle again
        if (!i_mm_exp_busy && !exp_started_r) begin
          track_r <= 1'b0;
        end
        if (overrun) begin
          flagged_r <= 1'b1;
        end
      end
    end
  end

  assign o_overrun = overrun_r;

`ifndef SYNTHESIS
  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_q_pop));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_q_pop & ~i_q_valid) == '0);
  a_pop_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_q_pop & ~i_gate) == '0);
  a_express_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_pop != '0 |-> o_tx_express == ((o_q_pop & i_express) != '0));
  a_express_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_express |=> !o_tx_express);
  a_express_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_express |-> !i_mm_exp_busy);
  a_pre_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_pop != '0 && !o_tx_express |-> !i_hold && !i_mm_pre_busy);
  for (genvar c = 0; c < CLASSES; c++) begin : g_chk
    a_len_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid[c] |-> i_q_len[c] >= BYTES_W'(MIN_BYTES) && i_q_len[c] <= BYTES_W'(MAX_BYTES));
  end
  a_overrun_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun |=> !o_overrun);
`endif

endmodule
