// Descriptor write against accepted result, formal harness

module m04_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic ram_we,
    input logic i_clear_modified
);

  // Check the descriptor RAM write never lands in the clearing cycle
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      a_write_vs_clear : assert (!(ram_we && i_clear_modified));
      c_write : cover (ram_we);
      c_clear : cover (i_clear_modified);
    end
  end

endmodule

bind sag_regs_desc m04_check u_m04_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .ram_we          (ram_we),
    .i_clear_modified(i_clear_modified)
);

// Registers and commit sequencer wired as in the product, every other input free
module m04_top (
    input logic clk,
    input logic rst_n
);
  import sag_pkg::*;

  localparam int unsigned PORTS = 8;
  localparam int unsigned STREAMS = 256;
  localparam int unsigned IDX_W = $clog2(STREAMS);

  // Start from reset
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      a_reset_first : assume (!rst_n);
    end
  end

  // APB
  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic       [       15:0]                paddr;
  logic       [       31:0]                pwdata;
  logic       [        3:0]                pstrb;
  logic                                    pready;
  logic       [       31:0]                prdata;
  logic                                    pslverr;
  logic                                    irq;

  // Registers to sequencer
  cfg_t                                    cfg;
  cfg_t                                    ccfg;
  logic                                    base_written;
  logic                                    commit_start;
  mode_e                                   commit_mode;
  logic       [  IDX_W-1:0]                commit_index;
  logic       [       15:0]                commit_gen;
  logic       [       31:0]                commit_crc;
  ptp_t                                    change_time;
  logic                                    cancel;
  logic       [       15:0]                last_gen;
  logic       [STREAMS-1:0]                open_entries;
  logic       [STREAMS-1:0]                modified;

  // Engine side driven by the testbench
  logic                                    eng_en;
  logic       [  IDX_W-1:0]                eng_idx;
  desc_t                                   eng_data;
  logic                                    decided;
  logic                                    active;
  logic                                    stale;
  logic       [STREAMS-1:0]                unplaced;
  logic       [  PORTS-1:0][GCL_CNT_W-1:0] shadow_count;
  logic       [  PORTS-1:0][GCL_CNT_W-1:0] active_count;
  logic                                    safe;
  logic                                    synced;
  logic                                    holdover;
  logic                                    sweeping;
  logic                                    switched;
  logic                                    late;
  logic                                    step_ev;
  logic                                    safe_enter;
  logic                                    blocked_event;
  logic       [  PORTS-1:0]                overrun;
  logic       [  PORTS-1:0]                unmatched_drop;
  logic                                    unblock_valid;
  logic       [  IDX_W-1:0]                unblock_idx;
  logic                                    rb_req;
  rb_target_e                              rb_target;
  logic       [        2:0]                rb_port;
  logic       [       11:0]                rb_index;
  logic                                    rb_ack;
  logic       [      255:0]                rb_data;

  // Sequencer and unit models
  logic                                    busy;
  logic                                    pending;
  logic                                    result_valid;
  logic                                    result_accept;
  fault_e                                  result_code;
  logic       [        7:0]                result_index;
  logic       [       31:0]                result_classes;
  logic                                    val_start;
  mode_e                                   val_mode;
  logic                                    val_done;
  logic                                    val_fault;
  fault_e                                  val_code;
  logic       [        7:0]                val_index;
  logic       [       31:0]                val_classes;
  logic                                    key_start;
  logic                                    key_done;
  logic                                    sort_clear;
  logic                                    sort_start;
  logic                                    sort_dup_check;
  logic                                    sort_done;
  logic                                    sort_dup;
  logic       [  IDX_W-1:0]                sort_dup_index;
  logic                                    clear_start;
  logic                                    clear_done;
  logic                                    place_start;
  mode_e                                   place_mode;
  logic       [  IDX_W-1:0]                place_index;
  logic                                    place_done;
  logic                                    place_fail;
  logic       [  IDX_W-1:0]                place_fail_index;
  logic                                    accept;
  logic                                    revert;
  logic                                    revert_done;
  logic                                    cmp_start;
  logic                                    cmp_done;
  logic                                    cmp_overflow;
  logic       [        2:0]                cmp_overflow_port;
  logic                                    sw_ready;
  logic                                    sw_cancel;

  sag_regs #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .o_ccfg          (ccfg),
      .o_base_setup    (),
      .o_base_written  (base_written),
      .o_commit_start  (commit_start),
      .o_commit_mode   (commit_mode),
      .o_commit_index  (commit_index),
      .o_commit_gen    (commit_gen),
      .o_commit_crc    (commit_crc),
      .o_change_time   (change_time),
      .o_cancel        (cancel),
      .o_last_gen      (last_gen),
      .o_open          (open_entries),
      .o_modified      (modified),
      .i_eng_desc_en   (eng_en),
      .i_eng_desc_idx  (eng_idx),
      .o_eng_desc_data (eng_data),
      .i_busy          (busy),
      .i_pending       (pending),
      .i_decided       (decided),
      .i_active        (active),
      .i_stale         (stale),
      .i_result_valid  (result_valid),
      .i_result_accept (result_accept),
      .i_result_code   (result_code),
      .i_result_index  (result_index),
      .i_result_classes(result_classes),
      .i_unplaced      (unplaced),
      .i_shadow_count  (shadow_count),
      .i_active_count  (active_count),
      .i_safe          (safe),
      .i_synced        (synced),
      .i_holdover      (holdover),
      .i_sweeping      (sweeping),
      .i_switched      (switched),
      .i_late          (late),
      .i_step          (step_ev),
      .i_safe_enter    (safe_enter),
      .i_blocked_event (blocked_event),
      .i_overrun       (overrun),
      .i_unmatched_drop(unmatched_drop),
      .o_unblock_valid (unblock_valid),
      .o_unblock_idx   (unblock_idx),
      .o_rb_req        (rb_req),
      .o_rb_target     (rb_target),
      .o_rb_port       (rb_port),
      .o_rb_index      (rb_index),
      .i_rb_ack        (rb_ack),
      .i_rb_data       (rb_data)
  );

  sag_commit_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_seq (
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
      .i_val_done         (val_done),
      .i_val_fault        (val_fault),
      .i_val_code         (val_code),
      .i_val_index        (val_index),
      .i_val_classes      (val_classes),
      .o_key_start        (key_start),
      .i_key_done         (key_done),
      .o_sort_clear       (sort_clear),
      .o_sort_start       (sort_start),
      .o_sort_dup_check   (sort_dup_check),
      .i_sort_done        (sort_done),
      .i_sort_dup         (sort_dup),
      .i_sort_dup_index   (sort_dup_index),
      .o_clear_start      (clear_start),
      .i_clear_done       (clear_done),
      .o_place_start      (place_start),
      .o_place_mode       (place_mode),
      .o_place_index      (place_index),
      .i_place_done       (place_done),
      .i_place_fail       (place_fail),
      .i_place_fail_index (place_fail_index),
      .o_accept           (accept),
      .o_revert           (revert),
      .i_revert_done      (revert_done),
      .o_cmp_start        (cmp_start),
      .i_cmp_done         (cmp_done),
      .i_cmp_overflow     (cmp_overflow),
      .i_cmp_overflow_port(cmp_overflow_port),
      .o_sw_ready         (sw_ready),
      .o_sw_cancel        (sw_cancel),
      .i_sw_decided       (decided),
      .i_sw_swap          (switched)
  );

endmodule
