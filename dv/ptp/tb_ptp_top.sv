// gPTP core top-level testbench

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`timescale 1ps / 1ps

module tb_ptp_top #(
    parameter int unsigned PORTS      = 8,
    parameter int unsigned FIFO_DEPTH = 64,
    parameter int unsigned SYNC_SLOTS = 4
);
  import sag_ptp_pkg::ptp_report_t;
  import sag_ptp_ref_pkg::*;
  import tb_ptp_bench_pkg::*;

  localparam int unsigned SOURCES = 2 * PORTS;
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned QUIET_CYCLES = 1100;
  localparam int unsigned RECORD_BUDGET = 32;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;
  initial begin
    forever begin
      #938 clk = 1;
      #937 clk = 0;
    end
  end

  // DUT signals
  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [            15:0] paddr;
  logic        [            31:0] pwdata;
  logic        [             3:0] pstrb;
  logic        [             2:0] pprot;
  logic                           pready;
  logic        [            31:0] prdata;
  logic                           pslverr;
  logic                           irq;
  logic        [       PORTS-1:0] rx_clk;
  logic        [       PORTS-1:0] rx_rst_n;
  logic        [       PORTS-1:0] tx_clk;
  logic        [       PORTS-1:0] tx_rst_n;
  logic        [       PORTS-1:0] rx_sfd;
  logic        [       PORTS-1:0] tx_sfd;
  logic        [       PORTS-1:0] rx_report_valid;
  logic        [       PORTS-1:0] rx_report_ready;
  ptp_report_t [       PORTS-1:0] rx_report;
  logic        [       PORTS-1:0] tx_report_valid;
  logic        [       PORTS-1:0] tx_report_ready;
  ptp_report_t [       PORTS-1:0] tx_report;
  logic        [            47:0] ptp_sec;
  logic        [            31:0] ptp_ns;
  logic                           ptp_valid;
  logic                           pps;

  sag_ptp_top #(
      .PORTS     (PORTS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .SYNC_SLOTS(SYNC_SLOTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_rx_clk         (rx_clk),
      .i_rx_rst_n       (rx_rst_n),
      .i_tx_clk         (tx_clk),
      .i_tx_rst_n       (tx_rst_n),
      .i_rx_sfd         (rx_sfd),
      .i_tx_sfd         (tx_sfd),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr[11:0]),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
      .o_pready         (pready),
      .o_prdata         (prdata),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .i_rx_report_valid(rx_report_valid),
      .o_rx_report_ready(rx_report_ready),
      .i_rx_report      (rx_report),
      .i_tx_report_valid(tx_report_valid),
      .o_tx_report_ready(tx_report_ready),
      .i_tx_report      (tx_report),
      .o_ptp_sec        (ptp_sec),
      .o_ptp_ns         (ptp_ns),
      .o_ptp_valid      (ptp_valid),
      .o_pps            (pps)
  );

  tb_apb_master u_apb (
      .i_clk    (clk),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  tb_ptp_grandmaster u_gm ();

  // Run state
  longint      cycle = 0;
  string       test_name;
  int unsigned seed;
  int unsigned failures;
  string       first_failure;
  longint      watchdog_cycles;

  // MAC models, one per source and unused ones above SOURCES, so that the bench can name every
  // source at any size
  logic        [SOURCES_MAX-1:0] mac_clk;
  logic        [SOURCES_MAX-1:0] mac_rst_n;
  logic        [SOURCES_MAX-1:0] mac_sfd;
  logic        [SOURCES_MAX-1:0] mac_report_valid;
  logic        [SOURCES_MAX-1:0] mac_report_ready;
  ptp_report_t [SOURCES_MAX-1:0] mac_report;

  for (genvar s = 0; s < SOURCES_MAX; s++) begin : g_source
    tb_ptp_mac #(
        .SOURCE(s)
    ) u_mac (
        .i_core_clk    (clk),
        .i_core_rst_n  (rst_n),
        .i_cycle       (cycle),
        .i_report_ready(mac_report_ready[s]),
        .o_mac_clk     (mac_clk[s]),
        .o_mac_rst_n   (mac_rst_n[s]),
        .o_sfd         (mac_sfd[s]),
        .o_report_valid(mac_report_valid[s]),
        .o_report      (mac_report[s])
    );
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign rx_clk[p] = mac_clk[2*p];
    assign rx_rst_n[p] = mac_rst_n[2*p];
    assign rx_sfd[p] = mac_sfd[2*p];
    assign rx_report_valid[p] = mac_report_valid[2*p];
    assign rx_report[p] = mac_report[2*p];
    assign tx_clk[p] = mac_clk[2*p+1];
    assign tx_rst_n[p] = mac_rst_n[2*p+1];
    assign tx_sfd[p] = mac_sfd[2*p+1];
    assign tx_report_valid[p] = mac_report_valid[2*p+1];
    assign tx_report[p] = mac_report[2*p+1];
    assign mac_report_ready[2*p] = rx_report_ready[p];
    assign mac_report_ready[2*p+1] = tx_report_ready[p];
  end
  for (genvar s = SOURCES; s < SOURCES_MAX; s++) begin : g_unused
    assign mac_report_ready[s] = 1'b0;
  end

  // Report a mismatch, and end the test at the fifth, which is enough to diagnose it
  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    $display("[%0d] ERROR %s", cycle, reason);
    if (failures >= 5) begin
      $display("RESULT FAIL %s", first_failure);
      $finish;
    end
  endfunction

  function automatic void check(bit ok, string reason);
    if (!ok) fail(reason);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  `include "tb_ptp_monitor.svh"
  `include "tb_ptp_bench.svh"
  `include "ptp_tests.svh"

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Pick the test by name and report
  initial begin
    bit found;
    longint limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ptp_clock_exact";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 4_000_000;
    watchdog_cycles = limit;
    void'($urandom(seed));
    skew_seed = seed;
    $display("[0] test %s seed %0d ports %0d", test_name, seed, PORTS);
    bench_init();

    found = 0;
    run_test(test_name, found);
    if (!found) fail($sformatf("unknown test %s", test_name));

    final_checks();
    if (failures == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %s", first_failure);
    $finish;
  end

endmodule
