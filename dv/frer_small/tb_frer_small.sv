// FRER unit testbench, reduced size

`timescale 1ps / 1ps

module tb_frer_small;

  tb_frer_top #(
      .PORTS  (2),
      .STREAMS(16)
  ) u_bench ();

endmodule
