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
    input logic [ 7:0] i_next_inc,
    input logic [ 7:0] i_sched,
    input logic [ 7:0] i_express,
    input logic [15:0] i_hold_advance,
    input logic [15:0] i_hold_wait,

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

  // Preamble and inter-packet gap
  localparam int unsigned OVERHEAD_NS = 8 * 20;

  // Register the queue heads with their wire time, alone and with the remainder allowance
  logic [ 7:0]       head_valid_r;
  logic [ 7:0][15:0] head_wire_r;
  logic [ 7:0][16:0] head_wait_r;
  logic [16:0]       allowance_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      allowance_r  <= '0;
    end else begin
      head_valid_r <= i_q_valid;
      allowance_r  <= 17'(i_hold_advance) + 17'(OVERHEAD_NS);
    end
  end

  // Time for which hold has been high, from the start of the cycle in which it rose to the end
  // of this cycle. The cycle timer gives each cycle's increment, and the nominal one in a cycle
  // with a step, so a step adds no time. The sum stops once its top bit is set.
  logic [16:0] held_r;
  logic        held_long;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (!i_hold) begin
      held_r <= 17'(i_next_inc);
    end else if (!held_r[16]) begin
      held_r <= held_r + 17'(i_next_inc);
    end
  end

  assign held_long = i_hold && (held_r >= 17'(i_hold_wait));

  // Carry the time until close into the cycle of the pop. The cycle timer gives the length of
  // the output cycle after next, so one register aligns it with the current cycle.
  logic [ 7:0] inc_r;
  logic [15:0] close_sched_pop;
  logic [15:0] close_other_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
    end else begin
      inc_r <= i_next_inc;
    end
  end

  assign close_sched_pop = (i_close_sched > 16'(inc_r)) ? i_close_sched - 16'(inc_r) : '0;
  assign close_other_pop = (i_close_other > 16'(inc_r)) ? i_close_other - 16'(inc_r) : '0;

  // Express candidates whose wire time fits before the gate closes
  logic [7:0] pop_r;
  logic       express_r;
  logic [7:0] popped_r;
  logic       exp_started_r;
  logic       pre_started_r;
  logic [7:0] fresh;
  logic [7:0] fits;
  logic [7:0] fits_wait;
  logic [7:0] remainder;
  logic [7:0] hold_short;
  logic       pre_on_wire;
  logic [7:0] exp_ready;
  logic [7:0] pre_ready;
  logic       exp_free;
  logic       pre_free;

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [BYTES_W-1:0] bytes_ifg;
    logic [       15:0] close_ns;

    assign bytes_ifg = i_q_len[c] + BYTES_W'(20);

    // Add the allowance to the bare length so that the wait sum needs one adder as well
    always_ff @(posedge i_clk) begin
      head_wire_r[c] <= {2'b00, bytes_ifg, 3'b000};
      head_wait_r[c] <= {3'b000, i_q_len[c], 3'b000} + allowance_r;
    end

    // Measure from the first bit, which leaves at the end of the cycle of the pop
    assign close_ns     = i_sched[c] ? close_sched_pop : close_other_pop;
    assign fits[c]      = head_wire_r[c] + 16'(i_next_inc) <= close_ns;
    assign fits_wait[c] = head_wait_r[c] + 17'(i_next_inc) <= 17'(close_ns);
  end

  // A preemptable frame in progress can send its remainder ahead of an express frame. Hold
  // stops that for the scheduled classes, which wait below until it has been high that long.
  assign pre_on_wire = i_mm_pre_busy || (pop_r != '0 && !express_r) || pre_started_r;
  assign remainder = {8{pre_on_wire}} & ~({8{i_hold}} & i_sched);

  // Keep a scheduled class back behind a preemptable frame until hold has been high for
  // HOLD_ADVANCE. Abutting windows share one time until close, so an allowance would not keep a
  // delayed frame out of the next stream's window. A frame kept back past START_GUARD is
  // withdrawn by the queue manager.
  assign hold_short = {8{pre_on_wire && i_hold && !held_long}} & i_sched;

  // A class popped in this or the previous cycle still shows its old head. Each channel waits
  // two cycles after its own pop, because the MAC merge sublayer may raise busy only then.
  assign fresh = ~(pop_r | popped_r);
  assign exp_free = !i_mm_exp_busy && !express_r && !exp_started_r;
  assign pre_free = !i_hold && !i_mm_pre_busy && !(pop_r != '0 && !express_r) && !pre_started_r;

  assign exp_ready = head_valid_r & fresh & i_gate & i_express & {8{exp_free}} & ~hold_short
      & ((remainder & fits_wait) | (~remainder & fits));
  assign pre_ready = head_valid_r & fresh & i_gate & ~i_express & {8{pre_free}};

  // Pick the highest class, express first
  logic [        7:0] pop;
  logic               pop_express;
  logic [CLASS_W-1:0] pop_class;
  logic [CLASS_W-1:0] pop_class_r;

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

  // Pop from a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r         <= '0;
      express_r     <= 1'b0;
      pop_class_r   <= '0;
      popped_r      <= '0;
      exp_started_r <= 1'b0;
      pre_started_r <= 1'b0;
    end else begin
      pop_r         <= pop;
      express_r     <= pop_express;
      pop_class_r   <= pop_class;
      popped_r      <= pop_r;
      exp_started_r <= express_r;
      pre_started_r <= pop_r != '0 && !express_r;
    end
  end

  assign o_q_pop      = pop_r;
  assign o_tx_express = express_r;

  // Follow the express frame on the wire
  logic               track_r;
  logic               flagged_r;
  logic [CLASS_W-1:0] track_class_r;
  logic               overrun_r;
  logic               overrun;

  assign overrun = track_r && !flagged_r && i_mm_exp_busy && !i_gate[track_class_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r       <= 1'b0;
      flagged_r     <= 1'b0;
      track_class_r <= '0;
      overrun_r     <= 1'b0;
    end else begin
      overrun_r <= overrun;
      if (express_r) begin
        track_r       <= 1'b1;
        flagged_r     <= 1'b0;
        track_class_r <= pop_class_r;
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
  // Keep the decision inputs for checks in the cycle of the pop
  logic       live_d;
  logic [7:0] valid_d;
  logic [7:0] gate_d;
  logic [7:0] express_d;
  logic       hold_d;
  logic       exp_busy_d;
  logic       pre_busy_d;
  logic [7:0] popped_d;

  always_ff @(posedge i_clk) begin
    live_d     <= i_rst_n;
    valid_d    <= head_valid_r;
    gate_d     <= i_gate;
    express_d  <= i_express;
    hold_d     <= i_hold;
    exp_busy_d <= i_mm_exp_busy;
    pre_busy_d <= i_mm_pre_busy;
    popped_d   <= popped_r;
  end

  a_pop_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_q_pop));
  a_express_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_express |-> o_q_pop != '0);
  a_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_q_pop & (popped_r | popped_d)) == '0);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_d |-> (o_q_pop & ~valid_d) == '0);
  a_pop_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_d |-> (o_q_pop & ~gate_d) == '0);
  a_express_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live_d && o_q_pop != '0 |-> o_tx_express == ((o_q_pop & express_d) != '0));
  a_express_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_express |=> !o_tx_express ##1 !o_tx_express);
  a_express_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_d && o_tx_express |-> !exp_busy_d);
  a_pre_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_q_pop != '0 && !o_tx_express |=> (o_q_pop == '0 || o_tx_express)
        ##1 (o_q_pop == '0 || o_tx_express));
  a_pre_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    live_d && o_q_pop != '0 && !o_tx_express |-> !hold_d && !pre_busy_d);
  for (genvar c = 0; c < CLASSES; c++) begin : g_chk
    a_len_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_q_valid[c] |-> i_q_len[c] >= BYTES_W'(MIN_BYTES) && i_q_len[c] <= BYTES_W'(MAX_BYTES));
  end
  a_overrun_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overrun |=> !o_overrun);
`endif

endmodule
