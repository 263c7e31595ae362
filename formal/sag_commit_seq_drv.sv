// Commit sequencer property driver

`timescale 1ps / 1ps

module sag_commit_seq_drv;

  import sag_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned STREAMS = 16;
  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned LAT = 3;
  localparam int unsigned UNITS = 7;
  localparam int unsigned CYCLES = 40000;

  logic                    clk;
  logic                    rst_n = 1'b0;
  logic                    commit_start;
  mode_e                   commit_mode;
  logic        [IDX_W-1:0] commit_index;
  cfg_t                    ccfg;
  logic                    cancel;
  logic                    busy;
  logic                    pending;
  logic                    result_valid;
  logic                    result_accept;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  fault_e                  result_code;
  logic        [      7:0] result_index;
  logic        [     31:0] result_classes;
  logic                    val_start;
  mode_e                   val_mode;
  logic                    key_start;
  logic                    sort_clear;
  logic                    sort_start;
  logic                    sort_dup_check;
  logic                    clear_start;
  logic                    place_start;
  mode_e                   place_mode;
  logic        [IDX_W-1:0] place_index;
  logic                    accept;
  logic                    revert;
  logic                    cmp_start;
  logic                    sw_ready;
  logic                    sw_cancel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    sw_decided;
  logic                    sw_swap;
  logic        [UNITS-1:0] start;
  logic        [UNITS-1:0] done;
  logic                    val_fault;
  logic                    sort_dup;
  logic                    place_fail;
  logic                    cmp_overflow;
  int unsigned             seed;
  int unsigned             results;
  int unsigned             accepts;
  string                   test;

  // Run the clock at 1,876 ps
  initial begin
    clk = 1'b0;
    forever #938 clk = !clk;
  end

  sag_commit_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_commit_start     (commit_start),
      .i_commit_mode      (commit_mode),
      .i_commit_index     (commit_index),
      .i_ccfg             (ccfg),
      .i_cancel           (cancel),
      .o_busy             (busy),
      .o_pending          (pending),
      .o_result_valid     (result_valid),
      .o_result_accept    (result_accept),
      .o_result_code      (result_code),
      .o_result_index     (result_index),
      .o_result_classes   (result_classes),
      .o_val_start        (val_start),
      .o_val_mode         (val_mode),
      .i_val_done         (done[0]),
      .i_val_fault        (val_fault),
      .i_val_code         (val_fault ? F_UNPLACED : F_NONE),
      .i_val_index        (8'd1),
      .i_val_classes      (32'd1),
      .o_key_start        (key_start),
      .i_key_done         (done[1]),
      .o_sort_clear       (sort_clear),
      .o_sort_start       (sort_start),
      .o_sort_dup_check   (sort_dup_check),
      .i_sort_done        (done[2]),
      .i_sort_dup         (sort_dup),
      .i_sort_dup_index   (4'd2),
      .o_clear_start      (clear_start),
      .i_clear_done       (done[3]),
      .o_place_start      (place_start),
      .o_place_mode       (place_mode),
      .o_place_index      (place_index),
      .i_place_done       (done[4]),
      .i_place_fail       (place_fail),
      .i_place_fail_index (4'd3),
      .o_accept           (accept),
      .o_revert           (revert),
      .i_revert_done      (done[6]),
      .o_cmp_start        (cmp_start),
      .i_cmp_done         (done[5]),
      .i_cmp_overflow     (cmp_overflow),
      .i_cmp_overflow_port(3'd1),
      .o_sw_ready         (sw_ready),
      .o_sw_cancel        (sw_cancel),
      .i_sw_decided       (sw_decided),
      .i_sw_swap          (sw_swap)
  );

  sag_commit_seq_props u_props (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_partial       (ccfg.partial),
      .i_commit_start  (commit_start),
      .i_commit_mode   (commit_mode),
      .i_cancel        (cancel),
      .o_busy          (busy),
      .o_pending       (pending),
      .o_result_valid  (result_valid),
      .o_result_accept (result_accept),
      .o_accept        (accept),
      .o_sw_ready      (sw_ready),
      .i_sw_decided    (sw_decided),
      .i_sw_swap       (sw_swap),
      .o_sort_dup_check(sort_dup_check),
      .i_val_done      (done[0]),
      .i_val_fault     (val_fault),
      .i_sort_done     (done[2]),
      .i_sort_dup      (sort_dup),
      .i_place_done    (done[4]),
      .i_place_fail    (place_fail),
      .i_cmp_done      (done[5]),
      .i_cmp_overflow  (cmp_overflow)
  );

  assign start = {revert, cmp_start, place_start, clear_start, sort_start, key_start, val_start};

  // Answer each unit start once, one to LAT + 1 cycles after it
  int delay[UNITS];
  logic [UNITS-1:0] out_r;

  always_ff @(posedge clk) begin
    int draw;
    if (!rst_n) begin
      out_r <= '0;
      done  <= '0;
      for (int u = 0; u < UNITS; u++) delay[u] <= 0;
    end else begin
      done <= '0;
      for (int u = 0; u < UNITS; u++) begin
        if (start[u]) begin
          draw = $urandom % (LAT + 1);
          if (draw == 0) begin
            done[u] <= 1'b1;
          end else begin
            out_r[u] <= 1'b1;
            delay[u] <= draw - 1;
          end
        end else if (out_r[u]) begin
          if (delay[u] == 0) begin
            done[u]  <= 1'b1;
            out_r[u] <= 1'b0;
          end else begin
            delay[u] <= delay[u] - 1;
          end
        end
      end
    end
  end

  // Draw fault flags at random every cycle
  always_ff @(posedge clk) begin
    val_fault    <= ($urandom % 6) == 0;
    sort_dup     <= ($urandom % 6) == 0;
    place_fail   <= ($urandom % 4) == 0;
    cmp_overflow <= ($urandom % 5) == 0;
  end

  // Start commits while idle and settle pending switches
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_start <= 1'b0;
      commit_mode  <= MODE_FULL;
      commit_index <= '0;
      cancel       <= 1'b0;
      sw_decided   <= 1'b0;
      sw_swap      <= 1'b0;
      ccfg         <= '0;
      results      <= 0;
      accepts      <= 0;
    end else begin
      commit_start <= 1'b0;
      cancel       <= 1'b0;
      sw_decided   <= 1'b0;
      sw_swap      <= 1'b0;
      if (!busy && !pending && !commit_start && ($urandom % 4) == 0) begin
        commit_start <= 1'b1;
        commit_mode  <= mode_e'($urandom % 3);
        commit_index <= IDX_W'($urandom);
        ccfg.partial <= ($urandom % 2) == 0;
      end
      if (pending && !cancel && !sw_decided && !sw_swap) begin
        unique case ($urandom % 8)
          0: cancel <= 1'b1;
          1: sw_decided <= 1'b1;
          2: sw_swap <= 1'b1;
          default: ;
        endcase
      end
      if (result_valid) begin
        results <= results + 1;
        if (result_accept) accepts <= accepts + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("commit driver: test %s seed %0d", test, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("commit driver: %0d results, %0d accepted", results, accepts);
    if (results < 100 || accepts == 0 || accepts == results) begin
      $display("RESULT FAIL too few or one-sided results");
    end else begin
      $display("RESULT PASS");
    end
    $finish;
  end

endmodule
