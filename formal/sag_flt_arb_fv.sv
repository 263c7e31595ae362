// Arbiter proof wrapper

module sag_flt_arb_fv #(
    parameter int unsigned N = 2
) (
    input logic         i_clk,
    input logic [N-1:0] i_valid,
    input logic         i_slot
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned CNT_W = 8;

  logic             rst_n;
  // Start in reset, the only initial value the proof relies on
  /* verilator lint_off PROCASSINIT */
  logic             init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic             phase_r;
  logic             take;
  logic [    N-1:0] grant;
  logic [    N-1:0] ready;
  logic [IDX_W-1:0] index;

  // Hold reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  // Sample and take on alternate cycles, as the filter's slot phase does
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // Open the next slot when it is free, and take a valid request that is ready
  assign take = rst_n && ((i_valid & ready) != '0);

  sag_flt_arb #(
      .N(N)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_valid (i_valid),
      .i_sample(phase_r),
      .i_open  (i_slot),
      .i_take  (take),
      .o_grant (grant),
      .o_ready (ready),
      .o_index (index)
  );

  // Count takes of others and cycles while each request waits
  logic [N-1:0][CNT_W-1:0] others_r;
  logic [N-1:0][CNT_W-1:0] cycles_r;
  logic [N-1:0]            valid_q;
  logic [N-1:0]            served;

  assign served = grant & {N{take}};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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
          if (take && valid_q[i]) begin
            others_r[i] <= others_r[i] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Keep a request valid until it is taken, as the requesters must
      for (int i = 0; i < N; i++) begin
        if (valid_q[i]) begin
          assume (i_valid[i]);
        end
      end

      // At most one grant
      a_grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_index_grant : assert (grant == '0 || grant[index]);

      // Ready only in a slot cycle and only to the granted request
      a_ready_granted : assert ((ready & ~grant) == '0);
      a_ready_slot : assert (ready == '0 || !phase_r);

      // Grant only to a valid request outside the sample cycle
      for (int i = 0; i < N; i++) begin
        if (!phase_r && grant[i]) begin
          assert (i_valid[i]);
        end
      end

      // Serve a waiting request before N other takes
      for (int i = 0; i < N; i++) begin
        assert (others_r[i] <= CNT_W'(N - 1));
      end

`ifdef SLOT_FREE
      // Serve a waiting request within 2N cycles when every slot is free
      assume (i_slot);
      for (int i = 0; i < N; i++) begin
        assert (cycles_r[i] <= CNT_W'(2 * N));
      end
`endif
    end
  end

endmodule
