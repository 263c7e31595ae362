// gPTP core testbench, reduced size

`timescale 1ps / 1ps

module tb_ptp_small;

  tb_ptp_top #(
      .PORTS     (2),
      .FIFO_DEPTH(16),
      .SYNC_SLOTS(2)
  ) u_bench ();

endmodule
