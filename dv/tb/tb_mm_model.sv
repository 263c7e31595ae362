// MAC merge model of one port

`timescale 1ps/1ps

module tb_mm_model
  import sag_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic                    i_clk,
  input  logic [7:0]              i_q_pop,
  input  logic [7:0][BYTES_W-1:0] i_q_len,
  input  logic                    i_tx_express,
  input  logic                    i_hold,
  output logic                    o_exp_busy,
  output logic                    o_pre_busy
);

  localparam longint CYCLE_PS = 1876;
  localparam longint BYTE_PS = 8000;
  localparam longint PREAMBLE_PS = 8 * BYTE_PS;
  localparam longint IFG_PS = 12 * BYTE_PS;
  localparam longint MCRC_PS = 4 * BYTE_PS;
  localparam int MIN_FRAGMENT = 64;

  typedef enum {
    WIRE_IDLE,
    WIRE_EXPRESS,
    WIRE_PREEMPTABLE
  } wire_e;

  typedef struct {
    longint cycle;
    int     pop_index;
    int     bytes;
    bit     express;
  } start_t;

  longint cycle;
  int     pop_count;
  start_t starts[$];

  // Express channel
  bit     exp_pending;
  int     exp_bytes;
  int     exp_index;

  // Preemptable channel
  bit     pre_active;
  int     pre_total;
  int     pre_sent;
  int     pre_index;
  int     fragment_bytes;
  bit     fragment_cut;
  longint fragment_start_ps;
  longint fragment_end_ps;

  wire_e  line_state;
  longint wire_free_ps;
  bit     pre_on_wire;
  bit     express_on_wire;
  int unsigned fragments;
  int unsigned preemptions;
  int unsigned protocol_errors;

  initial begin
    cycle = 0;
    pop_count = 0;
    exp_pending = 0;
    pre_active = 0;
    line_state = WIRE_IDLE;
    wire_free_ps = 0;
    pre_on_wire = 0;
    o_exp_busy = 0;
    o_pre_busy = 0;
  end

  function automatic void reset_state();
    exp_pending = 0;
    pre_active = 0;
    line_state = WIRE_IDLE;
    pre_on_wire = 0;
  endfunction

  always @(posedge i_clk) begin
    longint now;
    cycle <= cycle + 1;
    now = cycle * CYCLE_PS;

    // Take a started frame
    for (int c = 0; c < 8; c++) begin
      if (!i_q_pop[c]) continue;
      if (i_tx_express) begin
        if (exp_pending || line_state == WIRE_EXPRESS) begin
          protocol_errors++;
          $error("mm%0d: express frame started while the express channel is busy", PORT);
        end
        exp_pending = 1;
        exp_bytes = int'(i_q_len[c]);
        exp_index = pop_count;
      end else begin
        if (pre_active) begin
          protocol_errors++;
          $error("mm%0d: preemptable frame started while one is unfinished", PORT);
        end
        pre_active = 1;
        pre_total = int'(i_q_len[c]);
        pre_sent = 0;
        pre_index = pop_count;
      end
      pop_count++;
    end

    // End a fragment
    if (line_state == WIRE_PREEMPTABLE && now >= fragment_end_ps) begin
      pre_sent += fragment_bytes;
      fragments++;
      if (pre_sent >= pre_total) begin
        pre_active = 0;
        wire_free_ps = fragment_end_ps + IFG_PS;
      end else begin
        preemptions++;
        wire_free_ps = fragment_end_ps + MCRC_PS + IFG_PS;
      end
      line_state = WIRE_IDLE;
    end
    if (line_state == WIRE_EXPRESS && now >= wire_free_ps) line_state = WIRE_IDLE;

    // Cut the fragment at the next legal boundary
    if (line_state == WIRE_PREEMPTABLE && !fragment_cut && (i_hold || exp_pending)) begin
      automatic longint elapsed = now - fragment_start_ps - PREAMBLE_PS;
      automatic int done = elapsed <= 0 ? 0 : int'((elapsed + BYTE_PS - 1) / BYTE_PS);
      automatic int stop = done > MIN_FRAGMENT ? done : MIN_FRAGMENT;
      if (stop <= fragment_bytes - MIN_FRAGMENT) begin
        fragment_bytes = stop;
        fragment_end_ps = fragment_start_ps + PREAMBLE_PS + longint'(stop) * BYTE_PS;
        fragment_cut = 1;
      end
    end

    // Start the next transmission
    if (line_state == WIRE_IDLE && now >= wire_free_ps) begin
      start_t s;
      if (exp_pending) begin
        exp_pending = 0;
        line_state = WIRE_EXPRESS;
        wire_free_ps = now + longint'(exp_bytes + 20) * BYTE_PS;
        s.cycle = cycle;
        s.pop_index = exp_index;
        s.bytes = exp_bytes;
        s.express = 1;
        starts.push_back(s);
      end else if (pre_active && !i_hold) begin
        line_state = WIRE_PREEMPTABLE;
        fragment_start_ps = now;
        fragment_bytes = pre_total - pre_sent;
        fragment_cut = 0;
        fragment_end_ps = now + PREAMBLE_PS + longint'(fragment_bytes) * BYTE_PS;
        s.cycle = cycle;
        s.pop_index = pre_index;
        s.bytes = fragment_bytes;
        s.express = 0;
        starts.push_back(s);
      end
    end
    express_on_wire = line_state == WIRE_EXPRESS;
    pre_on_wire = line_state == WIRE_PREEMPTABLE
        || (line_state == WIRE_IDLE && pre_active && now < wire_free_ps - IFG_PS);
  end

  // Busy levels a test may impose: both channels busy, the express one free only in the
  // cycle exp_free_cycle, counted like cycle
  bit     busy_forced = 0;
  longint exp_free_cycle = -1;

  always @(negedge i_clk) begin
    if (busy_forced) begin
      o_exp_busy <= cycle != exp_free_cycle;
      o_pre_busy <= 1'b1;
    end else begin
      o_exp_busy <= exp_pending || line_state == WIRE_EXPRESS;
      o_pre_busy <= pre_active;
    end
  end

endmodule
