// Validator unit testbench

`timescale 1ps / 1ps

module tb_validator;
  import sag_pkg::*;

  localparam int unsigned CLK_PS = 1876;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic  clk;
  logic  rst_n;
  string test;
  int    seed;
  int    cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = !clk;
  end

  tb_val_harness #(
      .PORTS  (8),
      .STREAMS(256)
  ) u_full (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  tb_val_harness #(
      .PORTS  (5),
      .STREAMS(64)
  ) u_mid (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  tb_val_harness #(
      .PORTS  (2),
      .STREAMS(16)
  ) u_small (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic t_clean();
    int sizes[] = '{0, 1, 2, 17, 128, 255, 256};
    foreach (sizes[k]) begin
      u_full.scen_clean(sizes[k], 1'b1);
    end
    for (int r = 0; r < 4; r++) begin
      u_full.scen_clean($urandom_range(256), 1'b0);
    end
    u_mid.scen_clean(64, 1'b1);
    u_small.scen_clean(16, 1'b1);
    u_small.scen_clean(0, 1'b1);
  endtask

  task automatic t_codes();
    for (int code = 1; code <= 19; code++) begin
      if (code != 8) begin
        u_full.scen_code(code);
      end
      u_mid.scen_code(code);
      u_small.scen_code(code);
    end

    // Every configuration fault once
    for (int pick = 0; pick <= 4; pick++) begin
      u_full.config_pick = pick;
      u_full.scen_code(3);
    end
    u_full.config_pick = -1;
  endtask

  task automatic t_multi();
    for (int r = 0; r < 30; r++) begin
      u_full.scen_multi(r);
      u_mid.scen_multi(r);
      u_small.scen_multi(r);
    end
  endtask

  task automatic t_incremental();
    for (int r = 0; r < 18; r++) begin
      u_full.scen_incremental(r);
      u_small.scen_incremental(r);
    end
  endtask

  task automatic t_load();
    for (int r = 0; r < 10; r++) begin
      u_full.scen_load(r);
      u_mid.scen_load(r);
    end
  endtask

  task automatic t_random();
    for (int r = 0; r < 40; r++) begin
      unique case ($urandom_range(
          4
      ))
        0: u_full.scen_code($urandom_range(1, 19));
        1: u_full.scen_multi(r);
        2: u_full.scen_incremental(r);
        3: u_mid.scen_code($urandom_range(1, 19));
        default: u_small.scen_multi(r);
      endcase
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "val_clean";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_validator: test %s, seed %0d", test, seed);
    if (!u_full.model_crc_selftest()) begin
      $display("RESULT FAIL reference CRC does not match the check value");
      $finish;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "val_clean":       t_clean();
      "val_codes":       t_codes();
      "val_multi":       t_multi();
      "val_incremental": t_incremental();
      "val_load":        t_load();
      "val_random":      t_random();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase

    repeat (4) @(posedge clk);
    $display("tb_validator: %0d passes checked, fault classes seen %h",
             u_full.checks + u_mid.checks + u_small.checks,
             u_full.seen_classes | u_mid.seen_classes | u_small.seen_classes);
    if (u_full.errors + u_mid.errors + u_small.errors == 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL %0d mismatches", u_full.errors + u_mid.errors + u_small.errors);
    end
    $finish;
  end

endmodule
