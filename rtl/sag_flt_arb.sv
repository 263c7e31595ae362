// Round-robin request arbiter

module sag_flt_arb #(
    parameter int unsigned N     = 8,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_valid,
    input  logic             i_sample,
    input  logic             i_open,
    input  logic             i_take,
    output logic [    N-1:0] o_grant,
    output logic [    N-1:0] o_ready,
    output logic [IDX_W-1:0] o_index
);

  logic [    N-1:0] mask_r;
  logic [    N-1:0] grant_r;
  logic [    N-1:0] ready_r;
  logic [IDX_W-1:0] index_r;
  logic [    N-1:0] masked;
  logic [    N-1:0] pick;
  logic [IDX_W-1:0] pick_index;

  // Prefer requesters above the last winner
  assign masked = i_valid & mask_r;

  always_comb begin
    pick       = '0;
    pick_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_valid[i]) begin
        pick       = '0;
        pick[i]    = 1'b1;
        pick_index = IDX_W'(i);
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (masked[i]) begin
        pick       = '0;
        pick[i]    = 1'b1;
        pick_index = IDX_W'(i);
      end
    end
  end

  // Register the pick ahead of the slot, so ready never depends on valid in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r  <= '0;
      grant_r <= '0;
      ready_r <= '0;
      index_r <= '0;
    end else begin
      ready_r <= (i_sample && i_open) ? pick : '0;
      if (i_sample) begin
        grant_r <= pick;
        index_r <= pick_index;
      end
      if (i_take) begin
        for (int i = 0; i < N; i++) begin
          mask_r[i] <= (IDX_W'(i) > index_r);
        end
      end
    end
  end

  assign o_grant = grant_r;
  assign o_ready = ready_r;
  assign o_index = index_r;

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_sample_or_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sample && i_take));
  a_take_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_grant != '0);
  a_ready_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~o_grant) == '0);
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready != '0 |=> o_ready == '0);
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_ready == '0);
  a_ready_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sample && i_open && i_valid != '0 |=> o_ready != '0);
  a_no_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample && i_valid != '0 |=> o_grant != '0);
`endif

endmodule
