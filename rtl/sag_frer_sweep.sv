// FRER tick prescaler and sweep walker

module sag_frer_sweep
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned STREAMS     = 256,
    parameter int unsigned HANDLE_BITS = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tick control
    input logic [31:0] i_tick_cycles,
    input logic        i_tick_en,
    input logic        i_tick_restart,
    input logic        i_init_done,

    // Visit source
    output logic                o_visit_valid,
    output logic [HANDLE_W-1:0] o_visit_handle,
    input  logic                i_visit_grant,
    input  logic                i_visit_done,

    // Status
    output logic o_sweep_busy,
    output logic o_overrun
);

  localparam logic [HANDLE_BITS-1:0] LAST_HANDLE = HANDLE_BITS'(STREAMS - 1);

  logic                   counting;
  logic                   reload;
  logic [           31:0] period_left;
  logic                   tick;
  logic                   last_done;
  logic                   sweep_running;
  logic                   start;
  logic                   overrun;

  logic                   running_r;
  logic [           31:0] left_r;
  logic                   visit_valid_r;
  logic [HANDLE_BITS-1:0] handle_r;
  logic [HANDLE_BITS-1:0] done_count_r;
  logic                   busy_r;
  logic                   overrun_r;

  // Count down the tick period. The cycle of a restart counts as the first of the period.
  assign counting    = i_tick_en && i_init_done;
  assign reload      = i_tick_restart || !running_r;
  assign period_left = reload ? i_tick_cycles : left_r;
  assign tick        = counting && (period_left == 32'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      left_r    <= '0;
    end else begin
      running_r <= counting;
      if (counting) begin
        left_r <= tick ? i_tick_cycles : period_left - 32'd1;
      end
    end
  end

  // Take the tick unless a sweep still runs. A sweep whose last write-back is in this cycle
  // has ended, which leaves the whole period to the next one.
  assign last_done     = i_visit_done && (done_count_r == LAST_HANDLE);
  assign sweep_running = busy_r && !last_done;
  assign start         = tick && !sweep_running;
  assign overrun       = tick && sweep_running;

  // Walk the handles in increasing order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_valid_r <= 1'b0;
      handle_r      <= '0;
      done_count_r  <= '0;
      busy_r        <= 1'b0;
      overrun_r     <= 1'b0;
    end else begin
      overrun_r <= overrun;
      if (start) begin
        visit_valid_r <= 1'b1;
        handle_r      <= '0;
        done_count_r  <= '0;
        busy_r        <= 1'b1;
      end else begin
        if (i_visit_grant) begin
          handle_r <= handle_r + 1'b1;
          if (handle_r == LAST_HANDLE) begin
            visit_valid_r <= 1'b0;
          end
        end
        if (i_visit_done) begin
          done_count_r <= done_count_r + 1'b1;
          if (last_done) begin
            busy_r <= 1'b0;
          end
        end
      end
    end
  end

  assign o_visit_valid  = visit_valid_r;
  assign o_visit_handle = HANDLE_W'(handle_r);
  assign o_sweep_busy   = busy_r;
  assign o_overrun      = overrun_r;

`ifndef SYNTHESIS
  // Legal sizes
  initial begin
    a_ports_legal : assert (PORTS >= 2 && PORTS <= FRER_PORTS_MAX);
    a_streams_legal : assert (STREAMS == 16 || STREAMS == FRER_STREAMS_MAX);
    a_handle_bits : assert (HANDLE_BITS == $clog2(STREAMS));
  end

  // Visit handshake
  a_grant_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit_grant |-> o_visit_valid);
  a_visit_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_visit_valid && !i_visit_grant |=> o_visit_valid && $stable(
      o_visit_handle
  ));
  a_visit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_visit_grant && o_visit_handle != HANDLE_W'(LAST_HANDLE) |=> o_visit_valid
      && o_visit_handle == $past(
      o_visit_handle
  ) + 1'b1);
  a_visit_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_visit_grant && o_visit_handle == HANDLE_W'(LAST_HANDLE) |=> !o_visit_valid);
  a_valid_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_visit_valid |-> o_sweep_busy);
  a_done_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit_done |-> o_sweep_busy);
  a_done_after_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_visit_done |-> (done_count_r < handle_r) || !o_visit_valid);

  // A new sweep starts only after the last one ended
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !o_visit_valid);
  a_start_or_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start && overrun));
`endif

endmodule
