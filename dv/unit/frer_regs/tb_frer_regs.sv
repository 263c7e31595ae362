// FRER registers and sweep testbench

module tb_frer_regs;

  localparam int unsigned CLK_PS = 1876;
  localparam int unsigned WATCHDOG = 600_000;

  logic        clk;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = !clk;
  end

  tb_frer_regs_harness #(
      .PORTS  (8),
      .STREAMS(256)
  ) u_full (
      .i_clk(clk)
  );

  tb_frer_regs_harness #(
      .PORTS  (2),
      .STREAMS(16)
  ) u_small (
      .i_clk(clk)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    string test;
    int    seed;
    int    errors;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_frer_regs: test %s seed %0d", test, seed);
    u_full.run_test(test);
    u_small.run_test(test);
    errors = u_full.errors + u_small.errors;
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

endmodule
