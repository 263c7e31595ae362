// Commit sequencer concurrent properties

module sag_commit_seq_props
  import sag_pkg::*;
#(
    parameter int unsigned BOUND = 36
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_partial,
    input logic  i_commit_start,
    input mode_e i_commit_mode,
    input logic  i_cancel,
    input logic  o_busy,
    input logic  o_pending,
    input logic  o_result_valid,
    input logic  o_result_accept,
    input logic  o_accept,
    input logic  o_sw_ready,
    input logic  i_sw_decided,
    input logic  i_sw_swap,
    input logic  o_sort_dup_check,
    input logic  i_val_done,
    input logic  i_val_fault,
    input logic  i_sort_done,
    input logic  i_sort_dup,
    input logic  i_place_done,
    input logic  i_place_fail,
    input logic  i_cmp_done,
    input logic  i_cmp_overflow
);

  // Track the open commit, its mode and any failed step
  logic open_r;
  logic full_r;
  logic failed_r;
  logic fail_now;
  logic start_taken;

  assign start_taken = i_commit_start && !o_busy;

  assign fail_now = (i_val_done && i_val_fault)
      || (i_sort_done && o_sort_dup_check && i_sort_dup)
      || (i_place_done && i_place_fail && !(full_r && i_partial))
      || (i_cmp_done && i_cmp_overflow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= 1'b0;
      full_r   <= 1'b0;
      failed_r <= 1'b0;
    end else if (start_taken) begin
      open_r   <= 1'b1;
      full_r   <= i_commit_mode == MODE_FULL;
      failed_r <= 1'b0;
    end else begin
      if (o_result_valid) begin
        open_r <= 1'b0;
      end
      if (fail_now) begin
        failed_r <= 1'b1;
      end
    end
  end

  // Environment of the registers and the switchover
  m_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_start |-> !o_busy && !o_pending && i_commit_mode != MODE_CANCEL);
  m_switch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cancel || i_sw_decided |-> o_pending);
  m_swap_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sw_swap |-> $past(o_pending && !i_cancel));

  // Never accept a failed commit
  p_accept_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && o_result_accept |-> !failed_r && !fail_now);
  p_accept_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_accept |-> !failed_r);

  // Switch ready only with an accepted result
  p_ready_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sw_ready |-> o_result_valid && o_result_accept);

  // Busy and pending never together
  p_busy_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_busy && o_pending));

  // Exactly one result for each started commit, within BOUND + 1 cycles
  p_result_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> open_r);
  p_open_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r == o_busy);
  p_result_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_taken |-> ##[1:BOUND+1] o_result_valid);

endmodule
