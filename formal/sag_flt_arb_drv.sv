// Arbiter property driver

`timescale 1ps / 1ps

module sag_flt_arb_drv;

  localparam int unsigned N = 4;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned CYCLES = 20000;

  logic                    clk;
  logic                    rst_n = 1'b0;
  logic                    free;
  logic                    slot;
  logic        [    N-1:0] valid;
  logic                    phase_r;
  logic                    take;
  logic        [    N-1:0] grant;
  logic        [    N-1:0] ready;
  logic        [IDX_W-1:0] index;
  int unsigned             seed;
  int unsigned             takes;
  string                   test;

  // Run the clock at 1,876 ps
  initial begin
    clk = 1'b0;
    forever #938 clk = !clk;
  end

  sag_flt_arb #(
      .N(N)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_sample(phase_r),
      .i_open  (slot),
      .i_take  (take),
      .o_grant (grant),
      .o_ready (ready),
      .o_index (index)
  );

  sag_flt_arb_props #(
      .N(N)
  ) u_props (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_free  (free),
      .i_valid (valid),
      .i_sample(phase_r),
      .i_take  (take),
      .o_grant (grant),
      .o_ready (ready),
      .o_index (index)
  );

  // Alternate sample and take cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  assign take = rst_n && ((valid & ready) != '0);

  // Raise requests at random and hold each until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      slot  <= 1'b0;
      takes <= 0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (take && grant[i]) begin
          valid[i] <= ($urandom % 4) == 0;
        end else if (!valid[i]) begin
          valid[i] <= ($urandom % 3) == 0;
        end
      end
      slot <= free || ($urandom % 3) != 0;
      if (take) begin
        takes <= takes + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    free = test == "free";
    $display("arbiter driver: test %s seed %0d", test, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("arbiter driver: %0d takes in %0d cycles", takes, CYCLES);
    if (takes < CYCLES / 8) begin
      $display("RESULT FAIL too few takes");
    end else begin
      $display("RESULT PASS");
    end
    $finish;
  end

endmodule
