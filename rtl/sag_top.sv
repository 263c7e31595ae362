// Saguenay-TAS top level

module sag_top
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [15:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // PTP time
    input logic [47:0] i_ptp_sec,
    input logic [31:0] i_ptp_ns,
    input logic        i_ptp_valid,

    // Gates and MAC merge hold
    output logic [ PORTS-1:0][7:0] o_gate_state,
    output logic [ PORTS-1:0]      o_hold,
    output logic [SLOT_W-1:0]      o_cur_slot,
    output logic                   o_cur_slot_valid,

    // Queue manager and MAC merge
    input  logic [PORTS-1:0][7:0]              i_q_valid,
    input  logic [PORTS-1:0][7:0][BYTES_W-1:0] i_q_len,
    output logic [PORTS-1:0][7:0]              o_q_pop,
    output logic [PORTS-1:0]                   o_tx_express,
    input  logic [PORTS-1:0]                   i_mm_exp_busy,
    input  logic [PORTS-1:0]                   i_mm_pre_busy,

    // Ingress filter channels
    input  logic     [PORTS-1:0] i_flt_req_valid,
    output logic     [PORTS-1:0] o_flt_req_ready,
    input  flt_req_t [PORTS-1:0] i_flt_req,
    output logic     [PORTS-1:0] o_flt_rsp_valid,
    output flt_rsp_t [PORTS-1:0] o_flt_rsp
);

  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned REC_W = IDX_W + INST_W;

  // Configuration and commit request
  cfg_t                                     cfg;
  cfg_t                                     ccfg;
  logic                                     base_setup;
  logic                                     base_written;
  logic                                     commit_start;
  mode_e                                    commit_mode;
  logic       [  IDX_W-1:0]                 commit_index;
  logic       [       15:0]                 commit_gen;
  logic       [       31:0]                 commit_crc;
  ptp_t                                     change_time;
  logic                                     cancel;
  logic       [       15:0]                 last_gen;
  logic       [STREAMS-1:0]                 open_entries;
  logic       [STREAMS-1:0]                 modified;

  // Descriptor port
  logic                                     desc_en;
  logic       [  IDX_W-1:0]                 desc_idx;
  desc_t                                    desc_data;
  logic                                     val_desc_en;
  logic       [  IDX_W-1:0]                 val_desc_idx;
  logic                                     alc_desc_en;
  logic       [  IDX_W-1:0]                 alc_desc_idx;
  logic                                     cmp_desc_en;
  logic       [  IDX_W-1:0]                 cmp_desc_idx;

  // Sequencer and unit handshakes
  logic                                     busy;
  logic                                     pending;
  logic                                     result_valid;
  logic                                     result_accept;
  fault_e                                   result_code;
  logic       [        7:0]                 result_index;
  logic       [       31:0]                 result_classes;
  logic                                     val_start;
  mode_e                                    val_mode;
  logic                                     val_done;
  logic                                     val_fault;
  fault_e                                   val_code;
  logic       [        7:0]                 val_index;
  logic       [       31:0]                 val_classes;
  logic                                     key_start;
  logic                                     key_done;
  logic                                     sort_clear;
  logic                                     sort_start;
  logic                                     sort_dup_check;
  logic                                     sort_done;
  logic                                     sort_dup;
  logic       [  IDX_W-1:0]                 sort_dup_index;
  logic       [    IDX_W:0]                 sort_count;
  logic                                     load_en;
  logic       [ ITEM_W-1:0]                 load_item;
  logic                                     sort_rd_en;
  logic       [  IDX_W-1:0]                 sort_rd_pos;
  logic       [ ITEM_W-1:0]                 sort_rd_item;
  logic                                     clear_start;
  logic                                     clear_done;
  logic                                     place_start;
  mode_e                                    place_mode;
  logic       [  IDX_W-1:0]                 place_index;
  logic                                     place_done;
  logic                                     place_fail;
  logic       [  IDX_W-1:0]                 place_fail_index;
  logic                                     accept;
  logic                                     revert;
  logic                                     revert_done;
  logic                                     cmp_start;
  logic                                     cmp_done;
  logic                                     cmp_overflow;
  logic       [        2:0]                 cmp_overflow_port;
  logic       [  PORTS-1:0][ GCL_CNT_W-1:0] entry_count;
  logic                                     sw_ready;
  logic                                     sw_cancel;
  logic                                     decided;
  logic                                     swap;
  logic                                     late;
  logic                                     active;
  logic       [STREAMS-1:0]                 placed;
  logic       [STREAMS-1:0]                 unplaced;
  logic                                     stale;

  // Occupancy, lists, records and filter table
  logic       [  PORTS-1:0]                 occ_en;
  logic       [  PORTS-1:0][OCC_ADDR_W-1:0] occ_addr;
  logic       [  PORTS-1:0][          63:0] occ_data;
  logic       [  PORTS-1:0]                 gcl_we;
  logic       [  PORTS-1:0][GCL_ADDR_W-1:0] gcl_addr;
  gcl_entry_t [  PORTS-1:0]                 gcl_wdata;
  logic       [  PORTS-1:0][ GCL_CNT_W-1:0] shadow_count;
  logic       [  PORTS-1:0][ GCL_CNT_W-1:0] active_count;
  logic       [  PORTS-1:0]                 ex_act_en;
  logic       [  PORTS-1:0][GCL_ADDR_W-1:0] ex_act_addr;
  gcl_entry_t [  PORTS-1:0]                 ex_act_data;
  logic       [  PORTS-1:0]                 ex_new_en;
  logic       [  PORTS-1:0][GCL_ADDR_W-1:0] ex_new_addr;
  gcl_entry_t [  PORTS-1:0]                 ex_new_data;
  owner_t     [  PORTS-1:0]                 cmp_tail;
  owner_t     [  PORTS-1:0]                 cmp_head;
  owner_t     [  PORTS-1:0]                 act_tail;
  owner_t     [  PORTS-1:0]                 new_head;
  logic       [  PORTS-1:0]                 cmp_rec_en;
  logic       [  PORTS-1:0][     REC_W-1:0] cmp_rec_addr;
  logic       [  PORTS-1:0]                 shd_rec_en;
  logic       [  PORTS-1:0][     REC_W-1:0] shd_rec_addr;
  logic       [  PORTS-1:0]                 rec_en;
  logic       [  PORTS-1:0]                 rec_we;
  logic       [  PORTS-1:0][     REC_W-1:0] rec_addr;
  logic       [  PORTS-1:0][    SLOT_W-1:0] rec_wdata;
  logic       [  PORTS-1:0][    SLOT_W-1:0] rec_rdata;
  logic       [  PORTS-1:0]                 alc_rec_en;
  logic       [  PORTS-1:0][     REC_W-1:0] alc_rec_addr;
  logic       [  PORTS-1:0]                 alc_rec_gnt;
  logic       [  PORTS-1:0][    SLOT_W-1:0] alc_rec_rdata;
  logic                                     bank;
  logic       [  PORTS-1:0]                 flt_rec_en;
  logic                                     flt_rec_bank;
  logic       [  PORTS-1:0][     REC_W-1:0] flt_rec_addr;
  logic       [  PORTS-1:0][    SLOT_W-1:0] flt_rec_rdata;
  logic                                     ft_we;
  logic       [  IDX_W-1:0]                 ft_addr;
  ft_entry_t                                ft_wdata;
  logic                                     flt_ft_en;
  logic       [  IDX_W-1:0]                 flt_ft_addr;
  ft_entry_t                                flt_ft_data;

  // Time, traffic and read-back
  logic       [       15:0]                 act_early;
  logic       [       15:0]                 act_late;
  logic       [  PORTS-1:0][           7:0] act_sched;
  logic       [  PORTS-1:0][          15:0] close_sched;
  logic       [  PORTS-1:0][          15:0] close_other;
  logic       [        7:0]                 next_inc;
  logic                                     safe;
  logic                                     synced;
  logic                                     holdover;
  logic                                     step;
  logic                                     safe_enter;
  logic       [  PORTS-1:0]                 overrun;
  logic       [  PORTS-1:0]                 unmatched_drop;
  logic                                     blocked_event;
  logic                                     sweeping;
  logic                                     unblock_valid;
  logic       [  IDX_W-1:0]                 unblock_idx;
  logic                                     rb_req;
  rb_target_e                               rb_target;
  logic       [        2:0]                 rb_port;
  logic       [       11:0]                 rb_index;
  logic                                     rb_bank_req;
  logic                                     rb_bank_ack;
  logic       [       63:0]                 rb_bank_data;
  logic                                     rb_flt_req;
  logic                                     rb_flt_ack;
  logic       [      255:0]                 rb_flt_data;
  logic       [      255:0]                 rb_data;

  // Share the descriptor port, one unit reads at a time
  assign desc_en = val_desc_en | alc_desc_en | cmp_desc_en;
  assign desc_idx = ({IDX_W{val_desc_en}} & val_desc_idx)
                  | ({IDX_W{alc_desc_en}} & alc_desc_idx)
                  | ({IDX_W{cmp_desc_en}} & cmp_desc_idx);

  // Route read-back to the banks or the filter counters
  assign rb_flt_req = rb_req && (rb_target == RB_COUNTERS);
  assign rb_bank_req = rb_req && (rb_target != RB_COUNTERS);
  assign rb_data = rb_flt_req ? rb_flt_data : {192'd0, rb_bank_data};

  sag_regs #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_pready        (o_pready),
      .o_prdata        (o_prdata),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_cfg           (cfg),
      .o_ccfg          (ccfg),
      .o_base_setup    (base_setup),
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
      .i_eng_desc_en   (desc_en),
      .i_eng_desc_idx  (desc_idx),
      .o_eng_desc_data (desc_data),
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
      .i_switched      (swap),
      .i_late          (late),
      .i_step          (step),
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
      .i_rb_ack        (rb_bank_ack | rb_flt_ack),
      .i_rb_data       (rb_data)
  );

  sag_commit_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .i_sw_swap          (swap)
  );

  sag_validator #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_val (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (val_start),
      .i_mode         (val_mode),
      .i_index        (commit_index),
      .i_gen          (commit_gen),
      .i_last_gen     (last_gen),
      .i_crc          (commit_crc),
      .i_ccfg         (ccfg),
      .i_open         (open_entries),
      .i_modified     (modified),
      .i_placed       (placed),
      .i_stale        (stale),
      .o_done         (val_done),
      .o_fault        (val_fault),
      .o_fault_code   (val_code),
      .o_fault_index  (val_index),
      .o_fault_classes(val_classes),
      .i_key_start    (key_start),
      .o_key_done     (key_done),
      .o_desc_en      (val_desc_en),
      .o_desc_idx     (val_desc_idx),
      .i_desc_data    (desc_data),
      .o_load_en      (load_en),
      .o_load_item    (load_item)
  );

  sag_sorter #(
      .STREAMS(STREAMS)
  ) u_sort (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (sort_clear),
      .i_load_en  (load_en),
      .i_load_item(load_item),
      .i_start    (sort_start),
      .i_dup_check(sort_dup_check),
      .o_done     (sort_done),
      .o_dup      (sort_dup),
      .o_dup_index(sort_dup_index),
      .o_count    (sort_count),
      .i_rd_en    (sort_rd_en),
      .i_rd_pos   (sort_rd_pos),
      .o_rd_item  (sort_rd_item)
  );

  sag_alloc #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_alloc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ccfg            (ccfg),
      .i_clear_start     (clear_start),
      .o_clear_done      (clear_done),
      .i_place_start     (place_start),
      .i_place_mode      (place_mode),
      .i_place_index     (place_index),
      .o_place_done      (place_done),
      .o_place_fail      (place_fail),
      .o_place_fail_index(place_fail_index),
      .i_accept          (accept),
      .i_revert          (revert),
      .o_revert_done     (revert_done),
      .i_cancel          (sw_cancel),
      .i_swapped         (swap),
      .o_sort_rd_en      (sort_rd_en),
      .o_sort_rd_pos     (sort_rd_pos),
      .i_sort_rd_item    (sort_rd_item),
      .i_sort_count      (sort_count),
      .o_desc_en         (alc_desc_en),
      .o_desc_idx        (alc_desc_idx),
      .i_desc_data       (desc_data),
      .i_cmp_occ_en      (occ_en),
      .i_cmp_occ_addr    (occ_addr),
      .o_cmp_occ_data    (occ_data),
      .o_rec_en          (rec_en),
      .o_rec_we          (rec_we),
      .o_rec_addr        (rec_addr),
      .o_rec_wdata       (rec_wdata),
      .i_rec_rdata       (rec_rdata),
      .o_rec_act_en      (alc_rec_en),
      .o_rec_act_addr    (alc_rec_addr),
      .i_rec_act_gnt     (alc_rec_gnt),
      .i_rec_act_rdata   (alc_rec_rdata),
      .o_placed          (placed),
      .o_unplaced        (unplaced),
      .o_stale           (stale)
  );

  sag_gcl_compiler #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_gcl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ccfg         (ccfg),
      .i_start        (cmp_start),
      .o_done         (cmp_done),
      .o_overflow     (cmp_overflow),
      .o_overflow_port(cmp_overflow_port),
      .o_entry_count  (entry_count),
      .o_occ_en       (occ_en),
      .o_occ_addr     (occ_addr),
      .i_occ_data     (occ_data),
      .o_gcl_we       (gcl_we),
      .o_gcl_addr     (gcl_addr),
      .o_gcl_wdata    (gcl_wdata),
      .o_desc_en      (cmp_desc_en),
      .o_desc_idx     (cmp_desc_idx),
      .i_desc_data    (desc_data),
      .i_placed       (placed),
      .o_ft_we        (ft_we),
      .o_ft_addr      (ft_addr),
      .o_ft_wdata     (ft_wdata),
      .o_rec_en       (cmp_rec_en),
      .o_rec_addr     (cmp_rec_addr),
      .i_rec_rdata    (rec_rdata),
      .o_tail         (cmp_tail),
      .o_head         (cmp_head)
  );

  // Share the shadow record port, the allocator being idle while the compiler reads
  assign shd_rec_en = rec_en | cmp_rec_en;

  for (genvar p = 0; p < PORTS; p++) begin : g_shd_rec
    assign shd_rec_addr[p] = cmp_rec_en[p] ? cmp_rec_addr[p] : rec_addr[p];
  end

  sag_banks #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_swap         (swap),
      .o_bank         (bank),
      .i_gcl_we       (gcl_we),
      .i_gcl_addr     (gcl_addr),
      .i_gcl_wdata    (gcl_wdata),
      .i_count_valid  (cmp_done),
      .i_count        (entry_count),
      .o_shadow_count (shadow_count),
      .o_active_count (active_count),
      .i_tail         (cmp_tail),
      .i_head         (cmp_head),
      .o_act_tail     (act_tail),
      .o_new_head     (new_head),
      .i_ex_act_en    (ex_act_en),
      .i_ex_act_addr  (ex_act_addr),
      .o_ex_act_data  (ex_act_data),
      .i_ex_new_en    (ex_new_en),
      .i_ex_new_addr  (ex_new_addr),
      .o_ex_new_data  (ex_new_data),
      .i_rec_en       (shd_rec_en),
      .i_rec_we       (rec_we),
      .i_rec_addr     (shd_rec_addr),
      .i_rec_wdata    (rec_wdata),
      .o_rec_rdata    (rec_rdata),
      .i_flt_rec_en   (flt_rec_en),
      .i_flt_rec_bank (flt_rec_bank),
      .i_flt_rec_addr (flt_rec_addr),
      .o_flt_rec_rdata(flt_rec_rdata),
      .i_alc_rec_en   (alc_rec_en),
      .i_alc_rec_addr (alc_rec_addr),
      .o_alc_rec_gnt  (alc_rec_gnt),
      .o_alc_rec_rdata(alc_rec_rdata),
      .i_ft_we        (ft_we),
      .i_ft_addr      (ft_addr),
      .i_ft_wdata     (ft_wdata),
      .i_flt_ft_en    (flt_ft_en),
      .i_flt_ft_addr  (flt_ft_addr),
      .o_flt_ft_data  (flt_ft_data),
      .i_rb_req       (rb_bank_req),
      .i_rb_target    (rb_target),
      .i_rb_port      (rb_port),
      .i_rb_index     (rb_index),
      .o_rb_ack       (rb_bank_ack),
      .o_rb_data      (rb_bank_data)
  );

  sag_gate_unit #(
      .PORTS(PORTS)
  ) u_gate (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_ccfg          (ccfg),
      .i_base_setup    (base_setup),
      .i_base_written  (base_written),
      .i_ptp_sec       (i_ptp_sec),
      .i_ptp_ns        (i_ptp_ns),
      .i_ptp_valid     (i_ptp_valid),
      .i_sw_ready      (sw_ready),
      .i_sw_cancel     (sw_cancel),
      .i_change_time   (change_time),
      .o_decided       (decided),
      .o_swap          (swap),
      .o_late          (late),
      .o_active        (active),
      .o_act_early     (act_early),
      .o_act_late      (act_late),
      .o_act_sched     (act_sched),
      .o_ex_act_en     (ex_act_en),
      .o_ex_act_addr   (ex_act_addr),
      .i_ex_act_data   (ex_act_data),
      .o_ex_new_en     (ex_new_en),
      .o_ex_new_addr   (ex_new_addr),
      .i_ex_new_data   (ex_new_data),
      .i_shadow_count  (shadow_count),
      .i_active_count  (active_count),
      .i_act_tail      (act_tail),
      .i_new_head      (new_head),
      .o_gate_state    (o_gate_state),
      .o_hold          (o_hold),
      .o_close_sched   (close_sched),
      .o_close_other   (close_other),
      .o_next_inc      (next_inc),
      .o_cur_slot      (o_cur_slot),
      .o_cur_slot_valid(o_cur_slot_valid),
      .o_safe          (safe),
      .o_synced        (synced),
      .o_holdover      (holdover),
      .o_step          (step),
      .o_safe_enter    (safe_enter)
  );

  // Keep the HOLD_ADVANCE of the active lists and of the pending commit. From the decision to
  // the boundary the hold of either list can run, so the remainder allowance takes the larger
  // value and the wait of a scheduled class the smaller one.
  logic [15:0] hold_new_r;
  logic [15:0] hold_act_r;
  logic [15:0] hold_allow_r;
  logic [15:0] hold_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_new_r   <= '0;
      hold_act_r   <= '0;
      hold_allow_r <= '0;
      hold_wait_r  <= '0;
    end else begin
      if (sw_ready) begin
        hold_new_r <= ccfg.hold_advance;
      end
      if (swap) begin
        hold_act_r <= hold_new_r;
      end
      if (decided && !swap) begin
        hold_allow_r <= (hold_new_r > hold_act_r) ? hold_new_r : hold_act_r;
        hold_wait_r  <= (hold_new_r > hold_act_r) ? hold_act_r : hold_new_r;
      end else begin
        hold_allow_r <= swap ? hold_new_r : hold_act_r;
        hold_wait_r  <= swap ? hold_new_r : hold_act_r;
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    sag_tx_sel u_tx (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_gate        (o_gate_state[p]),
        .i_hold        (o_hold[p]),
        .i_close_sched (close_sched[p]),
        .i_close_other (close_other[p]),
        .i_next_inc    (next_inc),
        .i_sched       (act_sched[p]),
        .i_express     (cfg.port_cfg[p].express),
        .i_hold_advance(hold_allow_r),
        .i_hold_wait   (hold_wait_r),
        .i_q_valid     (i_q_valid[p]),
        .i_q_len       (i_q_len[p]),
        .o_q_pop       (o_q_pop[p]),
        .o_tx_express  (o_tx_express[p]),
        .i_mm_exp_busy (i_mm_exp_busy[p]),
        .i_mm_pre_busy (i_mm_pre_busy[p]),
        .o_overrun     (overrun[p])
    );
  end

  sag_ingress_filter #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_flt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_act_early     (act_early),
      .i_act_late      (act_late),
      .i_act_sched     (act_sched),
      .i_active        (active),
      .i_decided       (decided),
      .i_swap          (swap),
      .i_new_early     (ccfg.arrival_early),
      .i_new_late      (ccfg.arrival_late),
      .i_req_valid     (i_flt_req_valid),
      .o_req_ready     (o_flt_req_ready),
      .i_req           (i_flt_req),
      .o_rsp_valid     (o_flt_rsp_valid),
      .o_rsp           (o_flt_rsp),
      .i_bank          (bank),
      .o_ft_en         (flt_ft_en),
      .o_ft_addr       (flt_ft_addr),
      .i_ft_data       (flt_ft_data),
      .o_rec_en        (flt_rec_en),
      .o_rec_bank      (flt_rec_bank),
      .o_rec_addr      (flt_rec_addr),
      .i_rec_data      (flt_rec_rdata),
      .i_ft_we         (ft_we),
      .i_ft_waddr      (ft_addr),
      .i_ft_wdata      (ft_wdata),
      .i_unblock_valid (unblock_valid),
      .i_unblock_idx   (unblock_idx),
      .i_rb_req        (rb_flt_req),
      .i_rb_index      (rb_index[IDX_W-1:0]),
      .o_rb_ack        (rb_flt_ack),
      .o_rb_data       (rb_flt_data),
      .o_blocked_event (blocked_event),
      .o_unmatched_drop(unmatched_drop),
      .o_sweeping      (sweeping)
  );

  // Interface invariants
`ifndef SYNTHESIS
  a_one_desc_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {val_desc_en, alc_desc_en, cmp_desc_en}
  ));
  a_rec_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((rec_en | rec_we) & cmp_rec_en) == '0);
  a_rb_target_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rb_req |-> rb_target inside {RB_GCL, RB_FILTER, RB_RECORD, RB_COUNTERS});

  // An express frame ends before its gate closes, seen from the cycle of its pop. A
  // resynchronization that starts in that cycle reads the close time as zero.
  logic [PORTS-1:0][7:0][BYTES_W-1:0] q_len_d1;
  logic [PORTS-1:0][7:0][BYTES_W-1:0] q_len_d2;
  logic [PORTS-1:0][7:0]              sched_d;
  logic                               live_d1;
  logic                               live_d2;

  always_ff @(posedge i_clk) begin
    q_len_d1 <= i_q_len;
    q_len_d2 <= q_len_d1;
    sched_d  <= act_sched;
    live_d1  <= i_rst_n;
    live_d2  <= live_d1;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_fit_chk
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      logic [15:0] close_now;
      logic [15:0] wire_ns;

      assign close_now = sched_d[p][c] ? close_sched[p] : close_other[p];
      assign wire_ns   = 16'(8 * (32'(q_len_d2[p][c]) + 20));

      a_express_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        live_d2 && o_q_pop[p][c] && o_tx_express[p] |-> close_now == '0 || wire_ns <= close_now);
    end
  end
`endif

endmodule
