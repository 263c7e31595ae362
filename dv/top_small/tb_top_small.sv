// Top-level testbench, reduced size

`timescale 1ps / 1ps

module tb_top_small;

  tb_top #(
      .PORTS  (2),
      .STREAMS(16)
  ) u_bench ();

endmodule
