// Allocator sequencer

module sag_alloc_seq
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the timing fields of the configuration are used
    input cfg_t i_ccfg,
    /* verilator lint_on UNUSEDSIGNAL */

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
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the stream index of a sorted item and the placement fields of a
    // descriptor are used
    input  logic [ITEM_W-1:0] i_sort_rd_item,
    input  logic [   IDX_W:0] i_sort_count,

    // Descriptor read port
    output logic              o_desc_en,
    output logic  [IDX_W-1:0] o_desc_idx,
    input  desc_t             i_desc_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lane commands
    output logic [     PORTS-1:0] o_lane_sel,
    output logic                  o_clear,
    output logic                  o_search,
    output logic                  o_place,
    output logic                  o_rollback,
    output logic                  o_walk,
    output logic                  o_align,
    output logic                  o_log_reset,
    output logic [OCC_ADDR_W-1:0] o_word,
    output logic [           7:0] o_lo,
    output logic [          17:0] o_hi,
    output logic [       L_W-1:0] o_len,
    output logic [           2:0] o_pow,
    output logic [           4:0] o_rest,
    output logic [     REC_W-1:0] o_rec_addr,
    output logic                  o_set,
    input  logic [     PORTS-1:0] i_lane_busy,
    input  logic [     PORTS-1:0] i_lane_found,

    // Placed streams whose records the align step copies
    output logic [STREAMS-1:0] o_copy,

    // Placement state
    output logic [STREAMS-1:0] o_placed,
    output logic [STREAMS-1:0] o_unplaced,
    output logic               o_stale
);

  localparam int unsigned META_W = 24;
  localparam int unsigned CNT_W = IDX_W + 1;
  localparam logic [15:0] SLOTS_16 = 16'(SLOTS);

  typedef enum logic [4:0] {
    SQ_IDLE,
    SQ_CLEAR_GO,
    SQ_CLEAR_WAIT,
    SQ_ALIGN_GO,
    SQ_ALIGN_WAIT,
    SQ_SORT_READ,
    SQ_SORT_WAIT,
    SQ_DESC_READ,
    SQ_DESC_WAIT,
    SQ_PREP,
    SQ_PREP_LEN,
    SQ_INST,
    SQ_SEARCH_WAIT,
    SQ_PLACE_WAIT,
    SQ_ROLL_WAIT,
    SQ_STREAM_END,
    SQ_META_READ,
    SQ_META_WAIT,
    SQ_WALK_GO,
    SQ_WALK_WAIT,
    SQ_WALK_END,
    SQ_DONE
  } seq_state_e;

  typedef enum logic [1:0] {
    OP_NONE,
    OP_ADD,
    OP_REMOVE
  } last_op_e;

  typedef enum logic [2:0] {
    JOB_FULL,
    JOB_ADD,
    JOB_REMOVE,
    JOB_REVERT,
    JOB_CLEAR
  } job_e;

  // Per-stream metadata word
  typedef struct packed {
    logic [5:0]         rsvd;
    logic [L_W-1:0]     len;
    logic [PCODE_W-1:0] pcode;
    logic [7:0]         egress;
    logic               placed;
  } meta_t;

  seq_state_e                  state_r;
  seq_state_e                  state_nxt;
  job_e                        job_r;
  last_op_e                    last_op_r;
  logic                        all_idle;
  logic                        all_found;

  // Stream under work
  logic       [     CNT_W-1:0] pos_r;
  logic       [     IDX_W-1:0] stream_r;
  logic       [           7:0] egress_r;
  logic       [   PCODE_W-1:0] pcode_r;
  logic       [          22:0] offset_r;
  logic       [          19:0] bound_r;
  logic       [   BYTES_W-1:0] bytes_r;
  logic       [          13:0] period_r;
  logic       [       L_W-1:0] len_r;
  logic       [          17:0] delay_r;
  logic       [          23:0] period_ns_r;
  logic       [           4:0] count_r;
  logic       [           2:0] pow_r;
  logic       [           4:0] rest_r;
  logic       [      INST_W:0] inst_r;
  logic                        inst_last;
  logic                        walk_set_r;

  // Instance generator
  logic                        gen_on_r;
  logic       [           2:0] gen_step_r;
  logic       [      INST_W:0] gen_inst_r;
  logic                        gen_go;
  logic       [          23:0] rel_r;
  logic       [          23:0] queue_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot part of the deadline and the reduced slot are used
  logic       [          23:0] deadline_r;
  logic       [          15:0] first_slot_r;
  logic       [          15:0] dead_slot_r;
  logic       [          17:0] last_start_r;
  logic       [          15:0] first_red_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [           7:0] lo_r;
  logic       [          17:0] diff_r;
  logic                        buf_valid_r;
  logic       [OCC_ADDR_W-1:0] buf_word_r;
  logic       [           7:0] buf_lo_r;
  logic       [          17:0] buf_hi_r;

  // Metadata RAM
  logic                        meta_en;
  logic                        meta_we;
  meta_t                       meta_wdata;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stored placed bit is written for read-back only
  meta_t                       meta_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    META_W-1:0] meta_rword;

  // Flags
  logic       [   STREAMS-1:0] placed_r;
  logic       [   STREAMS-1:0] changed_r;
  logic       [   STREAMS-1:0] unplaced_r;
  logic                        stale_r;
  logic                        aligned_r;
  logic                        full_r;
  logic                        fail_r;
  logic       [     IDX_W-1:0] fail_index_r;
  logic                        stream_ok_r;

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(META_W)
  ) u_meta (
      .i_clk  (i_clk),
      .i_en   (meta_en),
      .i_we   (meta_we),
      .i_addr (stream_r),
      .i_wdata(meta_wdata),
      .o_rdata(meta_rword)
  );

  assign meta_rdata = meta_t'(meta_rword);

  // Lane status over the selected lanes
  assign all_idle   = ~|i_lane_busy;
  assign all_found  = &(i_lane_found | ~o_lane_sel);
  assign inst_last  = inst_r == (INST_W + 1)'(count_r - 1'b1);

  // Next state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SQ_IDLE: begin
        if (i_clear_start) begin
          state_nxt = SQ_CLEAR_GO;
        end else if (i_revert) begin
          state_nxt = (last_op_r == OP_NONE) ? SQ_DONE : SQ_META_READ;
        end else if (i_place_start) begin
          unique case (i_place_mode)
            MODE_FULL:   state_nxt = (i_sort_count == '0) ? SQ_DONE : SQ_SORT_READ;
            MODE_ADD:    state_nxt = aligned_r ? SQ_DESC_READ : SQ_ALIGN_GO;
            MODE_REMOVE: state_nxt = aligned_r ? SQ_META_READ : SQ_ALIGN_GO;
            default:     state_nxt = SQ_DONE;
          endcase
        end
      end
      SQ_CLEAR_GO:   state_nxt = SQ_CLEAR_WAIT;
      SQ_CLEAR_WAIT: state_nxt = all_idle ? SQ_DONE : SQ_CLEAR_WAIT;
      SQ_ALIGN_GO:   state_nxt = SQ_ALIGN_WAIT;
      SQ_ALIGN_WAIT: begin
        if (all_idle) begin
          state_nxt = (job_r == JOB_ADD) ? SQ_DESC_READ : SQ_META_READ;
        end
      end
      SQ_SORT_READ:  state_nxt = SQ_SORT_WAIT;
      SQ_SORT_WAIT:  state_nxt = SQ_DESC_READ;
      SQ_DESC_READ:  state_nxt = SQ_DESC_WAIT;
      SQ_DESC_WAIT:  state_nxt = SQ_PREP;
      SQ_PREP:       state_nxt = SQ_PREP_LEN;
      SQ_PREP_LEN:   state_nxt = SQ_INST;
      SQ_INST:       state_nxt = buf_valid_r ? SQ_SEARCH_WAIT : SQ_INST;
      SQ_SEARCH_WAIT: begin
        if (all_idle) begin
          state_nxt = all_found ? SQ_PLACE_WAIT : SQ_ROLL_WAIT;
        end
      end
      SQ_PLACE_WAIT: begin
        if (all_idle && inst_last) begin
          state_nxt = SQ_STREAM_END;
        end else if (all_idle) begin
          state_nxt = buf_valid_r ? SQ_SEARCH_WAIT : SQ_INST;
        end
      end
      SQ_ROLL_WAIT:  state_nxt = all_idle ? SQ_STREAM_END : SQ_ROLL_WAIT;
      SQ_STREAM_END: begin
        if (job_r == JOB_FULL && pos_r != i_sort_count - 1'b1) begin
          state_nxt = SQ_SORT_READ;
        end else begin
          state_nxt = SQ_DONE;
        end
      end
      SQ_META_READ:  state_nxt = SQ_META_WAIT;
      SQ_META_WAIT: begin
        if (job_r == JOB_REMOVE && !placed_r[stream_r]) begin
          state_nxt = SQ_WALK_END;
        end else begin
          state_nxt = SQ_WALK_GO;
        end
      end
      SQ_WALK_GO:    state_nxt = SQ_WALK_WAIT;
      SQ_WALK_WAIT: begin
        if (all_idle) begin
          state_nxt = inst_last ? SQ_WALK_END : SQ_WALK_GO;
        end
      end
      SQ_WALK_END:   state_nxt = SQ_DONE;
      SQ_DONE:       state_nxt = SQ_IDLE;
      default:       state_nxt = SQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SQ_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Job of the current request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= JOB_FULL;
    end else if (state_r == SQ_IDLE) begin
      if (i_clear_start) begin
        job_r <= JOB_CLEAR;
      end else if (i_revert) begin
        job_r <= JOB_REVERT;
      end else if (i_place_start) begin
        unique case (i_place_mode)
          MODE_ADD:    job_r <= JOB_ADD;
          MODE_REMOVE: job_r <= JOB_REMOVE;
          default:     job_r <= JOB_FULL;
        endcase
      end
    end
  end

  // Sorted position and stream index
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_IDLE) begin
      pos_r <= '0;
      if (i_place_start && i_place_mode != MODE_FULL) begin
        stream_r <= i_place_index;
      end
    end else if (state_r == SQ_SORT_WAIT) begin
      stream_r <= i_sort_rd_item[IDX_W-1:0];
    end else if (state_r == SQ_STREAM_END) begin
      pos_r <= pos_r + 1'b1;
    end
  end

  assign o_sort_rd_en  = state_r == SQ_SORT_READ;
  assign o_sort_rd_pos = pos_r[IDX_W-1:0];
  assign o_desc_en     = state_r == SQ_DESC_READ;
  assign o_desc_idx    = stream_r;

  // Latch the descriptor
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_DESC_WAIT) begin
      egress_r <= i_desc_data.egress & 8'((1 << PORTS) - 1);
      offset_r <= i_desc_data.offset_ns;
      bound_r  <= i_desc_data.bound_ns;
      bytes_r  <= i_desc_data.bytes;
      period_r <= i_desc_data.period_us;
    end else if (state_r == SQ_META_WAIT) begin
      egress_r <= meta_rdata.egress & 8'((1 << PORTS) - 1);
    end
  end

  // Derived stream quantities
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_PREP) begin
      pcode_r <= period_code(period_r);
      len_r   <= window_slots(bytes_r, i_ccfg.start_guard);
      delay_r <= queue_delay(bytes_r, i_ccfg.arrival_late, i_ccfg.fwd_latency);
    end else if (state_r == SQ_META_WAIT) begin
      pcode_r <= meta_rdata.pcode;
      len_r   <= meta_rdata.len;
    end
  end

  // Instances, period in ns and the split of L into powers of two
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_PREP_LEN) begin
      unique case (pcode_r)
        3'd0:    period_ns_r <= 24'd500_000;
        3'd1:    period_ns_r <= 24'd1_000_000;
        3'd2:    period_ns_r <= 24'd2_000_000;
        3'd3:    period_ns_r <= 24'd4_000_000;
        default: period_ns_r <= 24'd8_000_000;
      endcase
      count_r <= (pcode_r > 3'd4) ? 5'd1 : 5'd16 >> pcode_r;
      pow_r   <= '0;
      rest_r  <= '0;
      for (int k = 0; k < L_W; k++) begin
        if (len_r[k]) begin
          pow_r  <= 3'(k);
          rest_r <= 5'(len_r & ~(L_W'(1) << k));
        end
      end
    end else if (state_r == SQ_META_WAIT) begin
      count_r <= (meta_rdata.pcode > 3'd4) ? 5'd1 : 5'd16 >> meta_rdata.pcode;
    end
  end

  // Instance index
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_PREP_LEN || state_r == SQ_META_WAIT) begin
      inst_r <= '0;
    end else if ((state_r == SQ_PLACE_WAIT || state_r == SQ_WALK_WAIT) && all_idle) begin
      inst_r <= inst_r + 1'b1;
    end
  end

  // Instance generator, one instance ahead of the lanes
  assign gen_go = gen_on_r && gen_step_r == 3'd0 && !buf_valid_r
               && gen_inst_r != (INST_W + 1)'(count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_on_r    <= 1'b0;
      gen_step_r  <= '0;
      buf_valid_r <= 1'b0;
    end else begin
      if (state_r == SQ_PREP_LEN) begin
        gen_on_r    <= 1'b1;
        buf_valid_r <= 1'b0;
      end else if (state_r == SQ_STREAM_END || state_r == SQ_IDLE) begin
        gen_on_r    <= 1'b0;
        buf_valid_r <= 1'b0;
      end else if (o_search) begin
        buf_valid_r <= 1'b0;
      end else if (gen_step_r == 3'd5) begin
        buf_valid_r <= 1'b1;
      end
      if (state_r == SQ_STREAM_END || state_r == SQ_IDLE) begin
        gen_step_r <= '0;
      end else if (gen_go || gen_step_r != 3'd0) begin
        gen_step_r <= (gen_step_r == 3'd5) ? 3'd0 : gen_step_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SQ_PREP_LEN) begin
      gen_inst_r <= '0;
    end else if (gen_step_r == 3'd5) begin
      gen_inst_r <= gen_inst_r + 1'b1;
    end
    unique case (gen_step_r)
      3'd0: begin
        if (gen_go) begin
          rel_r <= (gen_inst_r == '0) ? {1'b0, offset_r} : rel_r + period_ns_r;
        end
      end
      3'd1: begin
        queue_r    <= rel_r + 24'(delay_r);
        deadline_r <= rel_r + 24'(bound_r);
      end
      3'd2: begin
        first_slot_r <= 16'((queue_r + 24'd255) >> 8);
        dead_slot_r  <= deadline_r[23:8];
      end
      3'd3: begin
        last_start_r <= {2'b00, dead_slot_r} - 18'(len_r);
        first_red_r  <= (first_slot_r >= SLOTS_16) ? first_slot_r - SLOTS_16 : first_slot_r;
      end
      3'd4: begin
        lo_r   <= 8'(first_red_r[5:0]) + 8'(len_r) - 8'd1;
        diff_r <= last_start_r - {2'b00, first_slot_r};
      end
      default: begin
        buf_word_r <= first_red_r[SLOT_W-1:6];
        buf_lo_r   <= lo_r;
        buf_hi_r   <= 18'(lo_r) + diff_r;
      end
    endcase
  end

  // Lane commands
  always_comb begin
    o_lane_sel = egress_r[PORTS-1:0];
    o_clear = state_r == SQ_CLEAR_GO;
    o_align = state_r == SQ_ALIGN_GO;
    o_search    = buf_valid_r && (state_r == SQ_INST
                                  || (state_r == SQ_PLACE_WAIT && all_idle && !inst_last));
    o_place = state_r == SQ_SEARCH_WAIT && all_idle && all_found;
    o_rollback = state_r == SQ_SEARCH_WAIT && all_idle && !all_found;
    o_walk = state_r == SQ_WALK_GO;
    o_log_reset = state_r == SQ_PREP;
    if (o_clear || o_align || o_log_reset) begin
      o_lane_sel = '1;
    end
  end

  assign o_word     = buf_word_r;
  assign o_lo       = buf_lo_r;
  assign o_hi       = buf_hi_r;
  assign o_len      = len_r;
  assign o_pow      = pow_r;
  assign o_rest     = rest_r;
  assign o_rec_addr = {stream_r, inst_r[INST_W-1:0]};
  assign o_set      = walk_set_r;

  // Walk direction: remove and revert of an add clear, revert of a remove sets
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_IDLE) begin
      walk_set_r <= i_revert && last_op_r == OP_REMOVE;
    end
  end

  // Stream outcome
  always_ff @(posedge i_clk) begin
    if (state_r == SQ_PREP) begin
      stream_ok_r <= 1'b1;
    end else if (o_rollback) begin
      stream_ok_r <= 1'b0;
    end
  end

  // Metadata port
  always_comb begin
    meta_en    = 1'b0;
    meta_we    = 1'b0;
    meta_wdata = '0;
    meta_wdata.len    = len_r;
    meta_wdata.pcode  = pcode_r;
    meta_wdata.egress = egress_r;
    if (state_r == SQ_STREAM_END) begin
      meta_en = 1'b1;
      meta_we = 1'b1;
      meta_wdata.placed = stream_ok_r;
    end else if (state_r == SQ_WALK_END) begin
      meta_en = 1'b1;
      meta_we = 1'b1;
      meta_wdata.placed = walk_set_r;
    end else if (state_r == SQ_META_READ) begin
      meta_en = 1'b1;
    end
  end

  // Placed and unplaced streams
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r   <= '0;
      unplaced_r <= '0;
    end else if (state_r == SQ_IDLE && i_place_start && i_place_mode == MODE_FULL) begin
      placed_r   <= '0;
      unplaced_r <= '0;
    end else if (state_r == SQ_STREAM_END) begin
      placed_r[stream_r] <= stream_ok_r;
      if (job_r == JOB_FULL && !stream_ok_r) begin
        unplaced_r[stream_r] <= 1'b1;
      end
    end else if (state_r == SQ_WALK_END) begin
      placed_r[stream_r] <= walk_set_r;
    end
  end

  // Streams whose shadow records may differ from the active ones. Placement writes the shadow
  // records of its streams, and an align leaves both banks equal.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r <= '1;
    end else if (state_r == SQ_ALIGN_WAIT && all_idle) begin
      changed_r <= '0;
    end else if (state_r == SQ_STREAM_END) begin
      changed_r[stream_r] <= 1'b1;
    end
  end

  assign o_copy = placed_r & changed_r;

  // Failure report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r       <= 1'b0;
      fail_index_r <= '0;
    end else if (state_r == SQ_IDLE && i_place_start) begin
      fail_r       <= 1'b0;
      fail_index_r <= '1;
    end else if (state_r == SQ_STREAM_END && !stream_ok_r) begin
      fail_r <= 1'b1;
      if (!fail_r || stream_r < fail_index_r) begin
        fail_index_r <= stream_r;
      end
    end
  end

  // Last incremental operation, for a revert
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_op_r <= OP_NONE;
    end else if (state_r == SQ_IDLE && (i_place_start || i_revert || i_clear_start)) begin
      last_op_r <= OP_NONE;
    end else if (state_r == SQ_STREAM_END && job_r == JOB_ADD && stream_ok_r) begin
      last_op_r <= OP_ADD;
    end else if (state_r == SQ_WALK_END && job_r == JOB_REMOVE) begin
      last_op_r <= OP_REMOVE;
    end
  end

  // Stale occupancy and aligned records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r   <= 1'b1;
      aligned_r <= 1'b0;
      full_r    <= 1'b0;
    end else begin
      if (i_clear_start || i_cancel) begin
        stale_r <= 1'b1;
      end else if (i_accept && full_r) begin
        stale_r <= 1'b0;
      end
      if (i_swapped || i_cancel) begin
        aligned_r <= 1'b0;
      end else if (state_r == SQ_IDLE && i_place_start && i_place_mode == MODE_FULL) begin
        aligned_r <= 1'b0;
      end else if (state_r == SQ_ALIGN_WAIT && all_idle) begin
        aligned_r <= 1'b1;
      end
      if (state_r == SQ_IDLE && i_place_start) begin
        full_r <= i_place_mode == MODE_FULL;
      end
    end
  end

  // Done pulses
  assign o_clear_done       = state_r == SQ_DONE && job_r == JOB_CLEAR;
  assign o_place_done       = state_r == SQ_DONE && job_r != JOB_REVERT && job_r != JOB_CLEAR;
  assign o_revert_done      = state_r == SQ_DONE && job_r == JOB_REVERT;
  assign o_place_fail       = fail_r;
  assign o_place_fail_index = fail_index_r;
  assign o_placed           = placed_r;
  assign o_unplaced         = unplaced_r;
  assign o_stale            = stale_r;

`ifndef SYNTHESIS
  // Requests arrive only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_place_start || i_clear_start || i_revert) |-> state_r == SQ_IDLE);

  // Selected lanes start together from idle
  a_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_clear || o_search || o_place || o_rollback || o_walk || o_align) |-> all_idle);

  // An add places a stream that is not placed, a remove one that is
  a_add_unplaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SQ_IDLE && i_place_start && i_place_mode == MODE_ADD)
      |-> !placed_r[i_place_index]);

  a_remove_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SQ_IDLE && i_place_start && i_place_mode == MODE_REMOVE)
      |-> placed_r[i_place_index]);

  // The streams to copy hold still while the lanes align
  a_copy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SQ_ALIGN_WAIT && !all_idle) |-> $stable(
      o_copy
  ));

  // The generator never overruns its buffer
  a_gen_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gen_step_r == 3'd5 |-> !buf_valid_r || o_search);
`endif

endmodule
