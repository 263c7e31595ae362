// FRER unit top-level testbench

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`timescale 1ps / 1ps

module tb_frer_top #(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256
);
  import sag_frer_pkg::*;
  import sag_frer_ref_pkg::*;

  localparam int unsigned SLOTS = FRER_PORTS_MAX;
  localparam int unsigned HANDLE_BITS = $clog2(STREAMS);
  localparam time CLOCK_PERIOD = 1876;
  localparam int unsigned LATENCY_ALONE = 16;
  localparam int unsigned LATENCY_LOADED = 96;
  localparam int unsigned LATENCY_ANY = 88;
  localparam int unsigned READY_LOW_MAX = 96;
  localparam int unsigned SWEEP_MAX = 4096;
  localparam int unsigned WINDOW_GUARD = 32;
  localparam int unsigned CMD_TIMEOUT = 2000;
  localparam real LINE_RATE_GAP = 672_000.0 / 1876.0;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // DUT signals
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [     15:0]                  paddr;
  logic [     31:0]                  pwdata;
  logic [      3:0]                  pstrb;
  logic [      2:0]                  pprot;
  logic                              pready;
  logic [     31:0]                  prdata;
  logic                              pslverr;
  logic                              irq;
  logic [PORTS-1:0]                  req_valid;
  logic [PORTS-1:0]                  req_ready;
  logic [PORTS-1:0][            7:0] req_tag;
  logic [PORTS-1:0][HANDLE_BITS-1:0] req_stream;
  logic [PORTS-1:0]                  req_has_seq;
  logic [PORTS-1:0][      SEQ_W-1:0] req_seq;
  logic [PORTS-1:0]                  rsp_valid;
  logic [PORTS-1:0][            7:0] rsp_tag;
  logic [PORTS-1:0]                  rsp_pass;
  logic [PORTS-1:0]                  rsp_edit;
  logic [PORTS-1:0][      SEQ_W-1:0] rsp_seq;
  logic [PORTS-1:0][      PORTS-1:0] rsp_split;
  logic [PORTS-1:0][      PORTS-1:0] rsp_rtag;
  logic [PORTS-1:0][            2:0] rsp_reason;

  // Leave out the parameters for a netlist, which has none
  sag_frer_top
`ifndef GATE_NETLIST
  #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  )
`endif
  u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr[11:0]),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .i_req_valid  (req_valid),
      .o_req_ready  (req_ready),
      .i_req_tag    (req_tag),
      .i_req_stream (req_stream),
      .i_req_has_seq(req_has_seq),
      .i_req_seq    (req_seq),
      .o_rsp_valid  (rsp_valid),
      .o_rsp_tag    (rsp_tag),
      .o_rsp_pass   (rsp_pass),
      .o_rsp_edit   (rsp_edit),
      .o_rsp_seq    (rsp_seq),
      .o_rsp_split  (rsp_split),
      .o_rsp_rtag   (rsp_rtag),
      .o_rsp_reason (rsp_reason)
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

  // Run state
  longint      cycle = 0;
  logic        hold = 0;
  int unsigned quiet_lead = 400;
  string       test_name;
  int unsigned seed;
  int unsigned failures;
  string       first_failure;
  longint      watchdog_cycles;

  // Parser slots, one per channel and unused ones above PORTS, so that the bench can name
  // every slot at any size
  logic [SLOTS-1:0]                  slot_valid;
  logic [SLOTS-1:0]                  slot_ready;
  logic [SLOTS-1:0][            7:0] slot_tag;
  logic [SLOTS-1:0][HANDLE_BITS-1:0] slot_stream;
  logic [SLOTS-1:0]                  slot_has_seq;
  logic [SLOTS-1:0][      SEQ_W-1:0] slot_seq;

  // Mask each channel's ready in reset, since an output flop holds its old value until the
  // first edge in reset
  assign slot_ready = SLOTS'(req_ready) & {SLOTS{rst_n}};
  assign req_valid = slot_valid[PORTS-1:0];
  assign req_tag = slot_tag[PORTS-1:0];
  assign req_stream = slot_stream[PORTS-1:0];
  assign req_has_seq = slot_has_seq[PORTS-1:0];
  assign req_seq = slot_seq[PORTS-1:0];

  for (genvar p = 0; p < SLOTS; p++) begin : g_port
    tb_frer_parser #(
        .PORT       (p),
        .HANDLE_BITS(HANDLE_BITS)
    ) u_parser (
        .i_clk        (clk),
        .i_cycle      (cycle),
        .i_hold       (hold),
        .i_req_ready  (slot_ready[p]),
        .o_req_valid  (slot_valid[p]),
        .o_req_tag    (slot_tag[p]),
        .o_req_stream (slot_stream[p]),
        .o_req_has_seq(slot_has_seq[p]),
        .o_req_seq    (slot_seq[p])
    );
  end

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    $display("[%0d] ERROR %s", cycle, reason);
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

  `include "tb_frer_monitor.svh"
  `include "tb_frer_coverage.svh"
  `include "tb_frer_bench.svh"
  `include "frer_tests.svh"

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  frer_suite suite;

  `include "frer_reset_tests.svh"

  // Pick the test by name and report
  initial begin
    bit found;
    longint limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "frer_first_frame";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 3_000_000;
    watchdog_cycles = limit;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    $display("[0] test %s seed %0d", test_name, seed);

    suite = new();
    apply_reset();
    found = 0;
    suite.dispatch(test_name, found);
    if (!found) reset_dispatch(test_name, found);
    if (!found) fail($sformatf("unknown test %s", test_name));

    suite.final_checks();
    if (failures == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %s", first_failure);
    $finish;
  end

endmodule
