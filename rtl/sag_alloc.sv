// Allocator: first-fit placement on every egress port

module sag_alloc
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_ccfg,

    // Occupancy clear
    input  logic i_clear_start,
    output logic o_clear_done,

    // Placement
    input  logic              i_place_start,
    input  mode_e             i_place_mode,
    input  logic  [IDX_W-1:0] i_place_index,
    output logic              o_place_done,
    output logic              o_place_fail,
    output logic  [IDX_W-1:0] o_place_fail_index,

    // Commit outcome
    input  logic i_accept,
    input  logic i_revert,
    output logic o_revert_done,
    input  logic i_cancel,
    input  logic i_swapped,

    // Sorted order
    output logic              o_sort_rd_en,
    output logic [ IDX_W-1:0] o_sort_rd_pos,
    input  logic [ITEM_W-1:0] i_sort_rd_item,
    input  logic [   IDX_W:0] i_sort_count,

    // Descriptor read port
    output logic              o_desc_en,
    output logic  [IDX_W-1:0] o_desc_idx,
    input  desc_t             i_desc_data,

    // Occupancy read port of the compiler, one cycle latency
    input  logic [PORTS-1:0]                 i_cmp_occ_en,
    input  logic [PORTS-1:0][OCC_ADDR_W-1:0] i_cmp_occ_addr,
    output logic [PORTS-1:0][          63:0] o_cmp_occ_data,

    // Shadow placement records
    output logic [PORTS-1:0]             o_rec_en,
    output logic [PORTS-1:0]             o_rec_we,
    output logic [PORTS-1:0][ REC_W-1:0] o_rec_addr,
    output logic [PORTS-1:0][SLOT_W-1:0] o_rec_wdata,
    input  logic [PORTS-1:0][SLOT_W-1:0] i_rec_rdata,

    // Active placement records, granted when the filter does not read
    output logic [PORTS-1:0]             o_rec_act_en,
    output logic [PORTS-1:0][ REC_W-1:0] o_rec_act_addr,
    input  logic [PORTS-1:0]             i_rec_act_gnt,
    input  logic [PORTS-1:0][SLOT_W-1:0] i_rec_act_rdata,

    // Placement state
    output logic [STREAMS-1:0] o_placed,
    output logic [STREAMS-1:0] o_unplaced,
    output logic               o_stale
);

  // Lane commands and parameters
  logic [     PORTS-1:0] lane_sel;
  logic                  cmd_clear;
  logic                  cmd_search;
  logic                  cmd_place;
  logic                  cmd_rollback;
  logic                  cmd_walk;
  logic                  cmd_align;
  logic                  cmd_log_reset;
  logic [OCC_ADDR_W-1:0] cmd_word;
  logic [           7:0] cmd_lo;
  logic [          17:0] cmd_hi;
  logic [       L_W-1:0] cmd_len;
  logic [           2:0] cmd_pow;
  logic [           4:0] cmd_rest;
  logic [     REC_W-1:0] cmd_rec_addr;
  logic                  cmd_set;
  logic [     PORTS-1:0] lane_busy;
  logic [     PORTS-1:0] lane_found;
  logic [   STREAMS-1:0] copy_streams;

  sag_alloc_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ccfg            (i_ccfg),
      .i_clear_start     (i_clear_start),
      .o_clear_done      (o_clear_done),
      .i_place_start     (i_place_start),
      .i_place_mode      (i_place_mode),
      .i_place_index     (i_place_index),
      .o_place_done      (o_place_done),
      .o_place_fail      (o_place_fail),
      .o_place_fail_index(o_place_fail_index),
      .i_accept          (i_accept),
      .i_revert          (i_revert),
      .o_revert_done     (o_revert_done),
      .i_cancel          (i_cancel),
      .i_swapped         (i_swapped),
      .o_sort_rd_en      (o_sort_rd_en),
      .o_sort_rd_pos     (o_sort_rd_pos),
      .i_sort_rd_item    (i_sort_rd_item),
      .i_sort_count      (i_sort_count),
      .o_desc_en         (o_desc_en),
      .o_desc_idx        (o_desc_idx),
      .i_desc_data       (i_desc_data),
      .o_lane_sel        (lane_sel),
      .o_clear           (cmd_clear),
      .o_search          (cmd_search),
      .o_place           (cmd_place),
      .o_rollback        (cmd_rollback),
      .o_walk            (cmd_walk),
      .o_align           (cmd_align),
      .o_log_reset       (cmd_log_reset),
      .o_word            (cmd_word),
      .o_lo              (cmd_lo),
      .o_hi              (cmd_hi),
      .o_len             (cmd_len),
      .o_pow             (cmd_pow),
      .o_rest            (cmd_rest),
      .o_rec_addr        (cmd_rec_addr),
      .o_set             (cmd_set),
      .i_lane_busy       (lane_busy),
      .i_lane_found      (lane_found),
      .o_copy            (copy_streams),
      .o_placed          (o_placed),
      .o_unplaced        (o_unplaced),
      .o_stale           (o_stale)
  );

  // One lane per port
  for (genvar p = 0; p < PORTS; p++) begin : g_lane
    sag_alloc_lane #(
        .STREAMS(STREAMS)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (cmd_clear && lane_sel[p]),
        .i_search   (cmd_search && lane_sel[p]),
        .i_place    (cmd_place && lane_sel[p]),
        .i_rollback (cmd_rollback && lane_sel[p]),
        .i_walk     (cmd_walk && lane_sel[p]),
        .i_align    (cmd_align && lane_sel[p]),
        .i_log_reset(cmd_log_reset && lane_sel[p]),
        .i_word     (cmd_word),
        .i_lo       (cmd_lo),
        .i_hi       (cmd_hi),
        .i_len      (cmd_len),
        .i_pow      (cmd_pow),
        .i_rest     (cmd_rest),
        .i_rec_addr (cmd_rec_addr),
        .i_set      (cmd_set),
        .i_copy     (copy_streams),
        .o_busy     (lane_busy[p]),
        .o_found    (lane_found[p]),
        .i_cmp_en   (i_cmp_occ_en[p]),
        .i_cmp_addr (i_cmp_occ_addr[p]),
        .o_cmp_data (o_cmp_occ_data[p]),
        .o_rec_en   (o_rec_en[p]),
        .o_rec_we   (o_rec_we[p]),
        .o_rec_addr (o_rec_addr[p]),
        .o_rec_wdata(o_rec_wdata[p]),
        .i_rec_rdata(i_rec_rdata[p]),
        .o_act_en   (o_rec_act_en[p]),
        .o_act_addr (o_rec_act_addr[p]),
        .i_act_gnt  (i_rec_act_gnt[p]),
        .i_act_rdata(i_rec_act_rdata[p])
    );
  end

  // Handshake invariants
`ifndef SYNTHESIS
  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_clear_done, o_place_done, o_revert_done}
  ));
  a_no_start_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_clear_start, i_place_start, i_revert}
  ));
  a_compiler_reads_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_cmp_occ_en |-> !(i_clear_start || i_place_start || i_revert));
`endif

endmodule
