// Allocator search lane of one port

module sag_alloc_lane
  import sag_pkg::*;
#(
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commands, one-cycle pulses
    input logic i_clear,
    input logic i_search,
    input logic i_place,
    input logic i_rollback,
    input logic i_walk,
    input logic i_align,
    input logic i_log_reset,

    // Command parameters
    input logic [OCC_ADDR_W-1:0] i_word,
    input logic [           7:0] i_lo,
    input logic [          17:0] i_hi,
    input logic [       L_W-1:0] i_len,
    input logic [           2:0] i_pow,
    input logic [           4:0] i_rest,
    input logic [     REC_W-1:0] i_rec_addr,
    input logic                  i_set,
    input logic [   STREAMS-1:0] i_copy,

    // Status
    output logic o_busy,
    output logic o_found,

    // Occupancy read port of the compiler, used while idle
    input  logic                  i_cmp_en,
    input  logic [OCC_ADDR_W-1:0] i_cmp_addr,
    output logic [          63:0] o_cmp_data,

    // Shadow placement records
    output logic              o_rec_en,
    output logic              o_rec_we,
    output logic [ REC_W-1:0] o_rec_addr,
    output logic [SLOT_W-1:0] o_rec_wdata,
    input  logic [SLOT_W-1:0] i_rec_rdata,

    // Active placement records
    output logic              o_act_en,
    output logic [ REC_W-1:0] o_act_addr,
    input  logic              i_act_gnt,
    input  logic [SLOT_W-1:0] i_act_rdata
);

  localparam logic [OCC_ADDR_W-1:0] LAST_WORD = OCC_ADDR_W'(OCC_WORDS - 1);
  localparam int unsigned LOG_DEPTH = MAX_INST;
  localparam int unsigned LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned RMW_WORDS = 3;
  localparam logic [REC_W-1:0] REC_LAST = REC_W'(STREAMS * MAX_INST - 1);

  typedef enum logic [3:0] {
    LS_IDLE,
    LS_CLEAR,
    LS_SEARCH,
    LS_RMW_READ,
    LS_RMW_WRITE,
    LS_WALK_READ,
    LS_WALK_WAIT,
    LS_ROLLBACK,
    LS_ALIGN
  } lane_state_e;

  lane_state_e                  state_r;
  lane_state_e                  state_nxt;

  // Occupancy RAM port
  logic                         ram_en;
  logic                         ram_we;
  logic        [OCC_ADDR_W-1:0] ram_addr;
  logic        [          63:0] ram_wdata;
  logic        [          63:0] ram_rdata;

  // Search state
  logic        [OCC_ADDR_W-1:0] rd_addr_r;
  logic        [           7:0] lo_r;
  logic        [          17:0] hi_r;
  logic                         first_r;
  logic                         issuing_r;
  logic        [       L_W-1:0] len_r;
  logic        [           2:0] pow_r;
  logic        [           4:0] rest_r;
  logic                         issue;
  logic        [           6:0] width;
  logic                         last_word;
  logic        [           6:0] lo_clamp;
  logic        [           5:0] hi_clamp;
  logic                         tag_valid_r;
  logic        [OCC_ADDR_W-1:0] tag_addr_r;
  logic                         tag_first_r;
  logic                         tag_last_r;
  logic        [           6:0] tag_lo_r;
  logic        [           5:0] tag_hi_r;
  logic                         res_valid;
  logic                         res_found;
  logic                         res_last;
  logic        [OCC_ADDR_W-1:0] res_addr;
  logic        [           5:0] res_pos;
  logic                         search_end;
  logic        [          15:0] run_end;
  logic        [          15:0] start_plain;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 15 of the wrapped start is never set
  logic        [          15:0] start_wrap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         found_r;
  logic        [    SLOT_W-1:0] start_r;

  // Read-modify-write of up to three words. A window that starts near the end
  // of word 487 covers all 18 slots of word 488 and reaches into word 0.
  logic        [OCC_ADDR_W-1:0] rmw_addr_r;
  logic        [           5:0] rmw_bit_r;
  logic        [         L_W:0] rmw_rem_r;
  logic                         rmw_set_r;
  logic        [           1:0] rmw_count_r;
  logic        [           1:0] rmw_wr_r;
  logic        [OCC_ADDR_W-1:0] rmw_q_addr_r      [2 ** $clog2(RMW_WORDS)];
  logic        [          63:0] rmw_q_mask_r      [2 ** $clog2(RMW_WORDS)];
  logic        [          63:0] rmw_q_data_r      [2 ** $clog2(RMW_WORDS)];
  logic                         cap_valid_r;
  logic        [           1:0] cap_index_r;
  logic        [           6:0] rmw_avail;
  logic        [           6:0] rmw_take;
  logic        [           6:0] rmw_end;
  logic        [          63:0] rmw_mask;
  logic                         rmw_read_last;
  logic                         rmw_can_write;
  logic                         rmw_write_last;
  logic        [          63:0] rmw_old;
  logic        [          63:0] rmw_new;
  logic                         rmw_start;
  logic        [    SLOT_W-1:0] rmw_slot;
  logic                         rmw_set;

  // Undo log
  logic        [    SLOT_W-1:0] log_r             [             LOG_DEPTH];
  logic        [ LOG_CNT_W-1:0] log_count_r;
  logic                         rolling_r;
  logic                         log_push;
  logic        [ LOG_CNT_W-2:0] log_top;
  logic                         walk_set_r;

  // Records
  logic        [     REC_W-1:0] rec_addr_r;
  logic                         rec_write_r;

  // Clear and align
  logic        [OCC_ADDR_W-1:0] clear_addr_r;
  logic        [     REC_W-1:0] align_addr_r;
  logic                         align_issue_r;
  logic                         align_wr_r;
  logic        [     REC_W-1:0] align_wr_addr_r;
  logic        [     IDX_W-1:0] align_stream;
  logic                         align_last_stream;

  // Occupancy RAM
  sag_ram_sp #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_occ (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Search pipeline
  sag_alloc_search u_search (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(search_end),
      .i_valid(tag_valid_r),
      .i_word (ram_rdata),
      .i_addr (tag_addr_r),
      .i_first(tag_first_r),
      .i_last (tag_last_r),
      .i_lo   (tag_lo_r),
      .i_hi   (tag_hi_r),
      .i_pow  (pow_r),
      .i_rest (rest_r),
      .o_valid(res_valid),
      .o_found(res_found),
      .o_last (res_last),
      .o_addr (res_addr),
      .o_pos  (res_pos)
  );

  // Word geometry of the search read
  assign last_word = rd_addr_r == LAST_WORD;
  assign width = last_word ? 7'(OCC_LAST_BITS) : 7'd64;

  always_comb begin
    if (lo_r[7]) begin
      lo_clamp = '0;
    end else if (lo_r > 8'd63) begin
      lo_clamp = 7'd64;
    end else begin
      lo_clamp = lo_r[6:0];
    end
    hi_clamp = (hi_r > 18'd63) ? 6'd63 : hi_r[5:0];
  end

  // Stop reading once a run is found
  assign issue = (state_r == LS_SEARCH) && issuing_r && !(res_valid && res_found);
  assign search_end = (state_r == LS_SEARCH) && res_valid && (res_found || res_last);

  // Start slot from the run end, wrapped below slot 0
  assign run_end = {1'b0, res_addr, res_pos};
  assign start_plain = run_end - 16'(len_r) + 16'd1;
  assign start_wrap = run_end + 16'(SLOTS) - 16'(len_r) + 16'd1;

  // Mask of the next read-modify-write word
  always_comb begin
    rmw_avail = ((rmw_addr_r == LAST_WORD) ? 7'(OCC_LAST_BITS) : 7'd64) - 7'(rmw_bit_r);
    rmw_take  = (7'(rmw_rem_r) < rmw_avail) ? 7'(rmw_rem_r) : rmw_avail;
    rmw_end   = 7'(rmw_bit_r) + rmw_take;
    for (int j = 0; j < 64; j++) begin
      rmw_mask[j] = (6'(j) >= rmw_bit_r) && (7'(j) < rmw_end);
    end
    rmw_read_last = rmw_take == 7'(rmw_rem_r);
  end

  // Write a word once its read data is held
  assign rmw_can_write = !(cap_valid_r && cap_index_r == rmw_wr_r);
  assign rmw_write_last = rmw_wr_r == rmw_count_r - 2'd1;
  assign rmw_old = rmw_q_data_r[rmw_wr_r];
  assign rmw_new = rmw_set_r ? (rmw_old | rmw_q_mask_r[rmw_wr_r])
                             : (rmw_old & ~rmw_q_mask_r[rmw_wr_r]);

  assign log_top = (LOG_CNT_W - 1)'(log_count_r - 1'b1);

  // Windows to read-modify-write
  always_comb begin
    rmw_start = 1'b0;
    rmw_slot  = start_r;
    rmw_set   = 1'b1;
    log_push  = 1'b0;
    if (state_r == LS_IDLE && i_place) begin
      rmw_start = 1'b1;
      log_push  = 1'b1;
    end else if (state_r == LS_WALK_WAIT) begin
      rmw_start = 1'b1;
      rmw_slot  = i_rec_rdata;
      rmw_set   = walk_set_r;
    end else if (state_r == LS_ROLLBACK && log_count_r != '0) begin
      rmw_start = 1'b1;
      rmw_slot  = log_r[log_top];
      rmw_set   = 1'b0;
    end
  end

  // Align walks the records of placed streams whose banks differ
  assign align_stream = align_addr_r[REC_W-1:INST_W];
  assign align_last_stream = align_stream == IDX_W'(STREAMS - 1);

  // Next state
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      LS_IDLE: begin
        if (i_clear) begin
          state_nxt = LS_CLEAR;
        end else if (i_search && !i_hi[17]) begin
          state_nxt = LS_SEARCH;
        end else if (i_place) begin
          state_nxt = LS_RMW_READ;
        end else if (i_rollback) begin
          state_nxt = LS_ROLLBACK;
        end else if (i_walk) begin
          state_nxt = LS_WALK_READ;
        end else if (i_align) begin
          state_nxt = LS_ALIGN;
        end
      end
      LS_CLEAR: begin
        if (clear_addr_r == LAST_WORD) begin
          state_nxt = LS_IDLE;
        end
      end
      LS_SEARCH: begin
        if (search_end) begin
          state_nxt = LS_IDLE;
        end
      end
      LS_RMW_READ: begin
        if (rmw_read_last) begin
          state_nxt = LS_RMW_WRITE;
        end
      end
      LS_RMW_WRITE: begin
        if (rmw_can_write && rmw_write_last) begin
          state_nxt = rolling_r ? LS_ROLLBACK : LS_IDLE;
        end
      end
      LS_WALK_READ: state_nxt = LS_WALK_WAIT;
      LS_WALK_WAIT: state_nxt = LS_RMW_READ;
      LS_ROLLBACK: begin
        state_nxt = (log_count_r != '0) ? LS_RMW_READ : LS_IDLE;
      end
      LS_ALIGN: begin
        if (!align_issue_r && !align_wr_r) begin
          state_nxt = LS_IDLE;
        end
      end
      default: state_nxt = LS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LS_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // Occupancy RAM port
  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = i_cmp_addr;
    ram_wdata = rmw_new;
    unique case (state_r)
      LS_IDLE: begin
        ram_en = i_cmp_en;
      end
      LS_CLEAR: begin
        ram_en    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = clear_addr_r;
        ram_wdata = '0;
      end
      LS_SEARCH: begin
        ram_en   = issue;
        ram_addr = rd_addr_r;
      end
      LS_RMW_READ: begin
        ram_en   = 1'b1;
        ram_addr = rmw_addr_r;
      end
      LS_RMW_WRITE: begin
        ram_en   = rmw_can_write;
        ram_we   = 1'b1;
        ram_addr = rmw_q_addr_r[rmw_wr_r];
      end
      default: begin
      end
    endcase
  end

  assign o_cmp_data = ram_rdata;

  // Clear sweep
  always_ff @(posedge i_clk) begin
    if (state_r == LS_IDLE) begin
      clear_addr_r <= '0;
    end else if (state_r == LS_CLEAR) begin
      clear_addr_r <= clear_addr_r + 1'b1;
    end
  end

  // Search read issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r   <= 1'b0;
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= issue;
      if (state_r == LS_IDLE && i_search) begin
        issuing_r <= !i_hi[17];
      end else if (issue && hi_r < 18'(width)) begin
        issuing_r <= 1'b0;
      end else if (search_end) begin
        issuing_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LS_IDLE && i_search) begin
      rd_addr_r <= i_word;
      lo_r      <= i_lo;
      hi_r      <= i_hi;
      first_r   <= 1'b1;
    end else if (issue) begin
      rd_addr_r <= last_word ? '0 : rd_addr_r + 1'b1;
      lo_r      <= lo_r[7] ? lo_r : lo_r - 8'(width);
      hi_r      <= hi_r - 18'(width);
      first_r   <= 1'b0;
    end
    if (issue) begin
      tag_addr_r  <= rd_addr_r;
      tag_first_r <= first_r;
      tag_last_r  <= hi_r < 18'(width);
      tag_lo_r    <= lo_clamp;
      tag_hi_r    <= hi_clamp;
    end
  end

  // Command parameters
  always_ff @(posedge i_clk) begin
    if (state_r == LS_IDLE && (i_search || i_rollback || i_walk)) begin
      len_r  <= i_len;
      pow_r  <= i_pow;
      rest_r <= i_rest;
    end
    if (state_r == LS_IDLE && (i_place || i_walk)) begin
      rec_addr_r <= i_rec_addr;
    end
    if (state_r == LS_IDLE && i_walk) begin
      walk_set_r <= i_set;
    end
  end

  // Search result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_r <= 1'b0;
    end else if (state_r == LS_IDLE && i_search) begin
      found_r <= 1'b0;
    end else if (search_end && res_found) begin
      found_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (search_end && res_found) begin
      start_r <= start_plain[15] ? start_wrap[SLOT_W-1:0] : start_plain[SLOT_W-1:0];
    end
  end

  // Read-modify-write engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= 1'b0;
    end else begin
      cap_valid_r <= state_r == LS_RMW_READ;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rmw_start) begin
      rmw_addr_r  <= rmw_slot[SLOT_W-1:6];
      rmw_bit_r   <= rmw_slot[5:0];
      rmw_rem_r   <= (L_W + 1)'(len_r);
      rmw_set_r   <= rmw_set;
      rmw_count_r <= '0;
      rmw_wr_r    <= '0;
    end else if (state_r == LS_RMW_READ) begin
      rmw_q_addr_r[rmw_count_r] <= rmw_addr_r;
      rmw_q_mask_r[rmw_count_r] <= rmw_mask;
      rmw_addr_r <= (rmw_addr_r == LAST_WORD) ? '0 : rmw_addr_r + 1'b1;
      rmw_bit_r <= '0;
      rmw_rem_r <= rmw_rem_r - (L_W + 1)'(rmw_take);
      rmw_count_r <= rmw_count_r + 2'd1;
    end else if (state_r == LS_RMW_WRITE && rmw_can_write) begin
      rmw_wr_r <= rmw_wr_r + 2'd1;
    end
    cap_index_r <= rmw_count_r;
    if (cap_valid_r) begin
      rmw_q_data_r[cap_index_r] <= ram_rdata;
    end
  end

  // Undo log
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_count_r <= '0;
      rolling_r   <= 1'b0;
    end else begin
      if (state_r == LS_IDLE && i_log_reset) begin
        log_count_r <= '0;
      end else if (log_push) begin
        log_count_r <= log_count_r + 1'b1;
      end else if (state_r == LS_ROLLBACK && log_count_r != '0) begin
        log_count_r <= log_count_r - 1'b1;
      end
      if (state_r == LS_IDLE && i_rollback) begin
        rolling_r <= 1'b1;
      end else if (state_r == LS_ROLLBACK && log_count_r == '0) begin
        rolling_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (log_push) begin
      log_r[log_count_r[LOG_CNT_W-2:0]] <= start_r;
    end
  end

  // Place writes its record in the first read cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_write_r <= 1'b0;
    end else begin
      rec_write_r <= state_r == LS_IDLE && i_place;
    end
  end

  // Align copies active records to the shadow bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_issue_r <= 1'b0;
      align_wr_r    <= 1'b0;
    end else begin
      align_wr_r <= 1'b0;
      if (state_r == LS_IDLE && i_align) begin
        align_issue_r <= 1'b1;
      end else if (state_r == LS_ALIGN && align_issue_r) begin
        if (!i_copy[align_stream]) begin
          align_issue_r <= !align_last_stream;
        end else if (i_act_gnt) begin
          align_wr_r    <= 1'b1;
          align_issue_r <= align_addr_r != REC_LAST;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LS_IDLE) begin
      align_addr_r <= '0;
    end else if (state_r == LS_ALIGN && align_issue_r) begin
      if (!i_copy[align_stream]) begin
        align_addr_r <= {align_stream + 1'b1, INST_W'(0)};
      end else if (i_act_gnt) begin
        align_addr_r <= align_addr_r + 1'b1;
      end
    end
    if (o_act_en && i_act_gnt) begin
      align_wr_addr_r <= align_addr_r;
    end
  end

  assign o_act_en   = state_r == LS_ALIGN && align_issue_r && i_copy[align_stream];
  assign o_act_addr = align_addr_r;

  // Shadow record port
  always_comb begin
    o_rec_en    = 1'b0;
    o_rec_we    = 1'b0;
    o_rec_addr  = rec_addr_r;
    o_rec_wdata = start_r;
    if (rec_write_r) begin
      o_rec_en = 1'b1;
      o_rec_we = 1'b1;
    end else if (state_r == LS_WALK_READ) begin
      o_rec_en = 1'b1;
    end else if (align_wr_r) begin
      o_rec_en    = 1'b1;
      o_rec_we    = 1'b1;
      o_rec_addr  = align_wr_addr_r;
      o_rec_wdata = i_act_rdata;
    end
  end

  assign o_busy  = state_r != LS_IDLE;
  assign o_found = found_r;

`ifndef SYNTHESIS
  // Commands arrive only while idle
  a_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_clear || i_search || i_place || i_rollback || i_walk || i_align) |-> state_r == LS_IDLE);

  a_cmd_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_clear, i_search, i_place, i_rollback, i_walk, i_align}
  ));

  // The compiler reads only an idle lane
  a_cmp_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmp_en |-> state_r == LS_IDLE);

  // Place follows a successful search
  a_place_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place |-> found_r);

  // The undo log never overflows
  a_log_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_push |-> log_count_r < LOG_CNT_W'(LOG_DEPTH));

  // A window touches at most three words, counting the short last word
  a_rmw_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == LS_RMW_READ |-> rmw_count_r < 2'(RMW_WORDS));

  // A set never hits an occupied slot and a clear never hits a free one
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LS_RMW_WRITE && rmw_can_write && rmw_set_r)
      |-> (rmw_old & rmw_q_mask_r[rmw_wr_r]) == '0);

  a_clear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == LS_RMW_WRITE && rmw_can_write && !rmw_set_r)
      |-> (rmw_old & rmw_q_mask_r[rmw_wr_r]) == rmw_q_mask_r[rmw_wr_r]);

  // Word 488 has no bits above 17
  a_last_word_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ram_en && ram_we && ram_addr == LAST_WORD) |-> ram_wdata[63:OCC_LAST_BITS] == '0);

  // A found run starts inside the hypercycle
  a_start_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (search_end && res_found) |=> start_r < SLOT_W'(SLOTS));
`endif

endmodule
