// Saguenay-TAS top-level testbench

`timescale 1ps/1ps

module tb_top #(
  parameter int unsigned PORTS = 8,
  parameter int unsigned STREAMS = 256
);
  import sag_pkg::*;
  import sag_ref_pkg::*;

  localparam time CLOCK_PERIOD = 1876;
  localparam int unsigned RESYNC_CYCLES = 64;
  localparam int unsigned RESYNC_SLACK = 4;
  localparam int unsigned TWO_SLOT_CYCLES = 273;
  localparam logic [127:0] NS_PER_SEC_W = 128'd1_000_000_000;
  localparam logic [7:0] PORT_MASK = 8'((1 << PORTS) - 1);

  // Port model for a port named by a constant. A port at or above PORTS folds onto one that
  // exists, so that every test compiles at the reduced size. Such a case arm is never taken,
  // but a test that names such a port directly is only valid at full size.
  localparam int unsigned PORT_ARM[8] = '{
      0, 1, 2 % PORTS, 3 % PORTS, 4 % PORTS, 5 % PORTS, 6 % PORTS, 7 % PORTS
  };

  // Clock and reset
  logic clk = 0;
  logic rst_n = 0;
  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // DUT signals
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [15:0]                       paddr;
  logic [31:0]                       pwdata;
  logic [3:0]                        pstrb;
  logic [2:0]                        pprot;
  logic                              pready;
  logic [31:0]                       prdata;
  logic                              pslverr;
  logic                              irq;
  logic [47:0]                       ptp_sec;
  logic [31:0]                       ptp_ns;
  logic                              ptp_valid;
  logic [PORTS-1:0][7:0]             gate_state;
  logic [PORTS-1:0]                  hold;
  logic [SLOT_W-1:0]                 cur_slot;
  logic                              cur_slot_valid;
  logic [PORTS-1:0][7:0]             q_valid;
  logic [PORTS-1:0][7:0][BYTES_W-1:0] q_len;
  logic [PORTS-1:0][7:0]             q_pop;
  logic [PORTS-1:0]                  tx_express;
  logic [PORTS-1:0]                  mm_exp_busy;
  logic [PORTS-1:0]                  mm_pre_busy;
  logic [PORTS-1:0]                  flt_req_valid;
  logic [PORTS-1:0]                  flt_req_ready;
  flt_req_t [PORTS-1:0]              flt_req;
  logic [PORTS-1:0]                  flt_rsp_valid;
  flt_rsp_t [PORTS-1:0]              flt_rsp;
  logic [PORTS-1:0][31:0]            now_ns;

  // Leave out the parameters for a netlist, which has none
  sag_top
`ifndef GATE_NETLIST
  #(
    .PORTS  (PORTS),
    .STREAMS(STREAMS)
  )
`endif
  u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_psel          (psel),
    .i_penable       (penable),
    .i_pwrite        (pwrite),
    .i_paddr         (paddr),
    .i_pwdata        (pwdata),
    .i_pstrb         (pstrb),
    .i_pprot         (pprot),
    .o_pready        (pready),
    .o_prdata        (prdata),
    .o_pslverr       (pslverr),
    .o_irq           (irq),
    .i_ptp_sec       (ptp_sec),
    .i_ptp_ns        (ptp_ns),
    .i_ptp_valid     (ptp_valid),
    .o_gate_state    (gate_state),
    .o_hold          (hold),
    .o_cur_slot      (cur_slot),
    .o_cur_slot_valid(cur_slot_valid),
    .i_q_valid       (q_valid),
    .i_q_len         (q_len),
    .o_q_pop         (q_pop),
    .o_tx_express    (tx_express),
    .i_mm_exp_busy   (mm_exp_busy),
    .i_mm_pre_busy   (mm_pre_busy),
    .i_flt_req_valid (flt_req_valid),
    .o_flt_req_ready (flt_req_ready),
    .i_flt_req       (flt_req),
    .o_flt_rsp_valid (flt_rsp_valid),
    .o_flt_rsp       (flt_rsp)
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

  tb_ptp_source #(
    .LEAD(TIME_LEAD)
  ) u_ptp (
    .i_clk  (clk),
    .o_sec  (ptp_sec),
    .o_ns   (ptp_ns),
    .o_valid(ptp_valid)
  );

  // The port models share the block reset and ignore its outputs while it is low, because an
  // output flop keeps its value until the first edge in reset
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    tb_qm_model #(
      .PORT(p)
    ) u_qm (
      .i_clk           (clk),
      .i_cur_slot      (cur_slot),
      .i_cur_slot_valid(cur_slot_valid),
      .i_q_pop         (q_pop[p] & {8{rst_n}}),
      .o_q_valid       (q_valid[p]),
      .o_q_len         (q_len[p])
    );

    tb_parser_model #(
      .PORT(p)
    ) u_parser (
      .i_clk      (clk),
      .i_now_ns   (now_ns[p]),
      .o_req_valid(flt_req_valid[p]),
      .i_req_ready(flt_req_ready[p] && rst_n),
      .o_req      (flt_req[p])
    );

    tb_mm_model #(
      .PORT(p)
    ) u_mm (
      .i_clk       (clk),
      .i_q_pop     (q_pop[p] & {8{rst_n}}),
      .i_q_len     (q_len[p]),
      .i_tx_express(tx_express[p]),
      .i_hold      (hold[p]),
      .o_exp_busy  (mm_exp_busy[p]),
      .o_pre_busy  (mm_pre_busy[p])
    );
  end

  // Run state
  string       test_name;
  int unsigned seed;
  int unsigned failures;
  string       first_failure;
  longint      watchdog_cycles;
  sag_ref_model model = new(PORTS, STREAMS);

  function automatic void fail(string reason);
    failures++;
    if (failures == 1) first_failure = reason;
    $display("[%0d] ERROR %s", u_ptp.cycle, reason);
  endfunction

  function automatic void check(bit ok, string reason);
    if (!ok) fail(reason);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", u_ptp.cycle, text);
  endfunction

  function automatic longint cycle_now();
    return u_ptp.cycle;
  endfunction

  task automatic wait_cycles(longint n);
    repeat (n) @(negedge clk);
  endtask

  `include "tb_seed.svh"
  `include "tb_monitors.svh"
  `include "tb_coverage.svh"
  `include "tb_bench.svh"
  `include "tb_sw.svh"
  `include "commit_tests.svh"
  `include "time_tests.svh"
  `include "traffic_tests.svh"
  `include "review_tests.svh"
  `include "switch_traffic_tests.svh"
  `include "switch_frame_tests.svh"
  `include "perf_tests.svh"
  `include "fault_tests.svh"
  `include "switch_hold_tests.svh"
  `include "load_tests.svh"
  `include "gate_tests.svh"
  `include "switch_fault_tests.svh"
  `include "random_tests.svh"
  `include "boundary_tests.svh"
  `include "switch_head_tests.svh"
  `include "express_fragment_tests.svh"
  `include "step_output_tests.svh"
  `include "switch_resync_tests.svh"
  `include "late_hold_tests.svh"
  `include "late_hold_random_tests.svh"
  `include "switch_step_pair_tests.svh"
  `include "switch_step_random_tests.svh"
  `include "hold_lead_tests.svh"

  // Cycle watchdog
  always @(posedge clk) begin
    if (u_ptp.cycle > watchdog_cycles) begin
      $display("RESULT FAIL watchdog after %0d cycles", u_ptp.cycle);
      $finish;
    end
  end

  // Pick the test by name and report
  initial begin
    bit found;
    longint limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 40_000_000;
    watchdog_cycles = limit;
    void'($urandom(seed));
    $display("[0] test %s seed %0d", test_name, seed);

    apply_reset();
    wait_cycles(STREAMS + 16);
    found = 0;
    commit_dispatch(test_name, found);
    if (!found) time_dispatch(test_name, found);
    if (!found) traffic_dispatch(test_name, found);
    if (!found) review_dispatch(test_name, found);
    if (!found) switch_traffic_dispatch(test_name, found);
    if (!found) switch_frame_dispatch(test_name, found);
    if (!found) perf_dispatch(test_name, found);
    if (!found) fault_dispatch(test_name, found);
    if (!found) switch_hold_dispatch(test_name, found);
    if (!found) load_dispatch(test_name, found);
    if (!found) gate_dispatch(test_name, found);
    if (!found) switch_fault_dispatch(test_name, found);
    if (!found) random_dispatch(test_name, found);
    if (!found) boundary_dispatch(test_name, found);
    if (!found) switch_head_dispatch(test_name, found);
    if (!found) express_fragment_dispatch(test_name, found);
    if (!found) step_output_dispatch(test_name, found);
    if (!found) switch_resync_dispatch(test_name, found);
    if (!found) late_hold_dispatch(test_name, found);
    if (!found) late_hold_random_dispatch(test_name, found);
    if (!found) switch_step_pair_dispatch(test_name, found);
    if (!found) switch_step_random_dispatch(test_name, found);
    if (!found) hold_lead_dispatch(test_name, found);
    if (!found) fail($sformatf("unknown test %s", test_name));

    final_checks();
    if (failures == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %s", first_failure);
    $finish;
  end

endmodule
