// Arbiter concurrent properties

module sag_flt_arb_props #(
    parameter int unsigned N     = 2,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_free,
    input logic [    N-1:0] i_valid,
    input logic             i_sample,
    input logic             i_take,
    input logic [    N-1:0] o_grant,
    input logic [    N-1:0] o_ready,
    input logic [IDX_W-1:0] o_index
);

  localparam int unsigned CNT_W = 8;

  // Count takes of others and cycles while each request waits
  logic [N-1:0][CNT_W-1:0] others_r;
  logic [N-1:0][CNT_W-1:0] cycles_r;
  logic [N-1:0]            valid_q;
  logic [N-1:0]            served;

  assign served = o_grant & {N{i_take}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      others_r <= '0;
      cycles_r <= '0;
      valid_q  <= '0;
    end else begin
      valid_q <= i_valid & ~served;
      for (int i = 0; i < N; i++) begin
        if (!i_valid[i] || served[i]) begin
          others_r[i] <= '0;
          cycles_r[i] <= '0;
        end else begin
          cycles_r[i] <= cycles_r[i] + 1'b1;
          if (i_take && valid_q[i]) begin
            others_r[i] <= others_r[i] + 1'b1;
          end
        end
      end
    end
  end

  // Environment of the filter
  m_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_sample != $past(
      i_sample
  ));
  m_take_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> !i_sample && (i_valid & o_ready) != '0);

  for (genvar i = 0; i < N; i++) begin : g_req
    m_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[i] && !(i_take && o_grant[i]) |=> i_valid[i]);

    // Grant only to a valid request outside the sample cycle
    p_grant_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sample && o_grant[i] |-> i_valid[i]);

    // Serve a waiting request before N other takes
    p_others_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[i] && !served[i] && others_r[i] == CNT_W'(N - 1) |-> !(i_take && valid_q[i]));

    // Serve a waiting request within 2N cycles when every slot is free
    p_cycles_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free && i_valid[i] && !served[i] && cycles_r[i] == '0 |-> ##[1:2*N] served[i]);
  end

  // At most one grant, and the index names it
  p_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  p_index_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant != '0 |-> o_grant[o_index]);

  // Ready only in a slot cycle and only to the granted request
  p_ready_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~o_grant) == '0);
  p_ready_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready != '0 |-> !i_sample);

endmodule
