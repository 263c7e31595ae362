// Commit sequencer proof wrapper

module sag_commit_seq_fv
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 2,
    parameter int unsigned STREAMS = 16,
    parameter int unsigned LAT     = 3,
    parameter int unsigned BOUND   = 36
) (
    input logic          i_clk,
    input logic          i_commit_start,
    input mode_e         i_commit_mode,
    input logic   [ 3:0] i_commit_index,
    input logic          i_partial,
    input logic          i_cancel,
    input logic          i_val_done,
    input logic          i_val_fault,
    input fault_e        i_val_code,
    input logic   [ 7:0] i_val_index,
    input logic   [31:0] i_val_classes,
    input logic          i_key_done,
    input logic          i_sort_done,
    input logic          i_sort_dup,
    input logic   [ 3:0] i_sort_dup_index,
    input logic          i_clear_done,
    input logic          i_place_done,
    input logic          i_place_fail,
    input logic   [ 3:0] i_place_fail_index,
    input logic          i_revert_done,
    input logic          i_cmp_done,
    input logic          i_cmp_overflow,
    input logic   [ 2:0] i_cmp_overflow_port,
    input logic          i_sw_decided,
    input logic          i_sw_swap
);

  localparam int unsigned UNITS = 7;
  localparam int unsigned CNT_W = 8;

  logic rst_n;
  // Start in reset, the only initial value the proof relies on
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Hold reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  cfg_t ccfg;
  logic busy;
  logic pending;
  logic pending_q;

  always_ff @(posedge i_clk) begin
    pending_q <= rst_n && pending && !i_cancel;
  end

  // Count cycles since the last swap, saturating
  logic [7:0] since_swap_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      since_swap_r <= 8'hff;
    end else if (i_sw_swap) begin
      since_swap_r <= '0;
    end else if (since_swap_r != 8'hff) begin
      since_swap_r <= since_swap_r + 1'b1;
    end
  end
  logic result_valid;
  logic result_accept;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  fault_e result_code;
  logic [7:0] result_index;
  logic [31:0] result_classes;
  logic val_start;
  mode_e val_mode;
  logic key_start;
  logic sort_clear;
  logic sort_start;
  logic sort_dup_check;
  logic clear_start;
  logic place_start;
  mode_e place_mode;
  logic [3:0] place_index;
  logic accept;
  logic revert;
  logic cmp_start;
  logic sw_ready;
  logic sw_cancel;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ccfg         = '0;
    ccfg.partial = i_partial;
  end

  sag_commit_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_commit_start     (i_commit_start),
      .i_commit_mode      (i_commit_mode),
      .i_commit_index     (i_commit_index),
      .i_ccfg             (ccfg),
      .i_cancel           (i_cancel),
      .o_busy             (busy),
      .o_pending          (pending),
      .o_result_valid     (result_valid),
      .o_result_accept    (result_accept),
      .o_result_code      (result_code),
      .o_result_index     (result_index),
      .o_result_classes   (result_classes),
      .o_val_start        (val_start),
      .o_val_mode         (val_mode),
      .i_val_done         (i_val_done),
      .i_val_fault        (i_val_fault),
      .i_val_code         (i_val_code),
      .i_val_index        (i_val_index),
      .i_val_classes      (i_val_classes),
      .o_key_start        (key_start),
      .i_key_done         (i_key_done),
      .o_sort_clear       (sort_clear),
      .o_sort_start       (sort_start),
      .o_sort_dup_check   (sort_dup_check),
      .i_sort_done        (i_sort_done),
      .i_sort_dup         (i_sort_dup),
      .i_sort_dup_index   (i_sort_dup_index),
      .o_clear_start      (clear_start),
      .i_clear_done       (i_clear_done),
      .o_place_start      (place_start),
      .o_place_mode       (place_mode),
      .o_place_index      (place_index),
      .i_place_done       (i_place_done),
      .i_place_fail       (i_place_fail),
      .i_place_fail_index (i_place_fail_index),
      .o_accept           (accept),
      .o_revert           (revert),
      .i_revert_done      (i_revert_done),
      .o_cmp_start        (cmp_start),
      .i_cmp_done         (i_cmp_done),
      .i_cmp_overflow     (i_cmp_overflow),
      .i_cmp_overflow_port(i_cmp_overflow_port),
      .o_sw_ready         (sw_ready),
      .o_sw_cancel        (sw_cancel),
      .i_sw_decided       (i_sw_decided),
      .i_sw_swap          (i_sw_swap)
  );

  // Model each unit as answering once per start within LAT cycles
  logic [UNITS-1:0]            start;
  logic [UNITS-1:0]            done;
  logic [UNITS-1:0]            out_r;
  logic [UNITS-1:0][CNT_W-1:0] age_r;

  assign start = {revert, cmp_start, place_start, clear_start, sort_start, key_start, val_start};
  assign done = {
    i_revert_done, i_cmp_done, i_place_done, i_clear_done, i_sort_done, i_key_done, i_val_done
  };

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_r <= '0;
      age_r <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (start[u]) begin
          out_r[u] <= 1'b1;
          age_r[u] <= '0;
        end else if (done[u]) begin
          out_r[u] <= 1'b0;
        end else if (out_r[u]) begin
          age_r[u] <= age_r[u] + 1'b1;
        end
      end
    end
  end

  // Track the open commit, its mode and any failed step
  logic             open_r;
  logic             full_r;
  logic             failed_r;
  logic             fail_now;
  logic [CNT_W-1:0] open_age_r;
  logic             start_taken;

  assign start_taken = i_commit_start && !busy;

  assign fail_now = (i_val_done && i_val_fault)
      || (i_sort_done && sort_dup_check && i_sort_dup)
      || (i_place_done && i_place_fail && !(full_r && i_partial))
      || (i_cmp_done && i_cmp_overflow);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r     <= 1'b0;
      full_r     <= 1'b0;
      failed_r   <= 1'b0;
      open_age_r <= '0;
    end else begin
      if (start_taken) begin
        open_r     <= 1'b1;
        full_r     <= i_commit_mode == MODE_FULL;
        failed_r   <= 1'b0;
        open_age_r <= '0;
      end else begin
        if (result_valid) begin
          open_r <= 1'b0;
        end else if (open_r) begin
          open_age_r <= open_age_r + 1'b1;
        end
        if (fail_now) begin
          failed_r <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Start a commit only while idle and not pending, in a real mode, as the registers do
      if (i_commit_start) begin
        assume (!busy && !pending);
        assume (i_commit_mode != MODE_CANCEL);
      end

      // Cancel, decide and swap only while a switch is pending, as the switchover does
      if (i_cancel) begin
        assume (pending && !i_sw_decided);
      end
      if (i_sw_decided) begin
        assume (pending);
      end

      // Pending reads low in the swap cycle itself, so swap only after a pending cycle
      if (i_sw_swap) begin
        assume (pending_q);
      end

      // Answer only an outstanding start, once, by LAT cycles after it
      for (int u = 0; u < UNITS; u++) begin
        if (done[u]) begin
          assume (out_r[u] && !start[u]);
        end
        if (out_r[u] && !start[u] && age_r[u] >= CNT_W'(LAT)) begin
          assume (done[u]);
        end
      end

      // Report an overflow only on a present port, as the compiler does
      if (i_cmp_done && i_cmp_overflow) begin
        assume (32'(i_cmp_overflow_port) < PORTS);
      end

      // Never accept a failed commit
      if (result_valid && result_accept) begin
        a_accept_clean : assert (!failed_r && !fail_now);
      end
      if (accept) begin
        a_accept_ok : assert (!failed_r);
      end

      // Switch ready only with an accepted result
      if (sw_ready) begin
        a_ready_accept : assert (result_valid && result_accept);
      end

      // Busy and pending never together
      a_busy_pending : assert (!(busy && pending));

      // Exactly one result for each started commit, within BOUND cycles
      if (result_valid) begin
        a_result_open : assert (open_r);
      end
      a_open_busy : assert (open_r == busy);
      a_bound : assert (open_age_r <= CNT_W'(BOUND));

      // No placement starts within FLT_REC_LAG + 1 cycles after a swap
      a_place_settled : assert (!place_start || since_swap_r > CNT_W'(FLT_REC_LAG + 1));
    end
  end

endmodule
