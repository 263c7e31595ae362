// GCL compiler lane

module sag_gcl_lane
  import sag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_start,
    input  logic [          7:0] i_sched,
    input  logic [         15:0] i_hold_advance,
    output logic                 o_busy,
    output logic                 o_overflow,
    output logic [GCL_CNT_W-1:0] o_count,

    output logic                  o_occ_en,
    output logic [OCC_ADDR_W-1:0] o_occ_addr,
    input  logic [          63:0] i_occ_data,

    output logic                        o_gcl_we,
    output logic       [GCL_ADDR_W-1:0] o_gcl_addr,
    output gcl_entry_t                  o_gcl_wdata
);

  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned FIFO_SLOTS = 4;
  localparam int unsigned USLOT_W = SLOT_W + 1;
  localparam int unsigned UNS_W = USLOT_W + 8;
  localparam logic [OCC_ADDR_W-1:0] LAST_WORD = OCC_ADDR_W'(OCC_WORDS - 1);
  localparam logic [OCC_ADDR_W:0] END_WORD = (OCC_ADDR_W + 1)'(OCC_WORDS);
  localparam logic [USLOT_W-1:0] END_SLOT = USLOT_W'(SLOTS);
  localparam logic [UNS_W-1:0] CYCLE = UNS_W'(CYCLE_NS);
  localparam logic [GCL_CNT_W-1:0] MAX_EVENTS = GCL_CNT_W'(GCL_DEPTH);

  typedef enum logic [1:0] {
    K_OCC,
    K_FREE,
    K_EMPTY
  } kind_e;

  typedef enum logic [1:0] {
    B_IDLE,
    B_SCAN,
    B_WRAP,
    B_DRAIN
  } build_e;

  // Configuration latched at start
  logic       [           7:0] sched_r;
  logic       [          15:0] hold_adv_r;

  // Occupancy reads
  logic       [  OCC_ADDR_W:0] rd_word_r;
  logic                        rd_pend_r;
  logic                        rd_issue;
  logic       [           1:0] fifo_cnt_r;
  logic       [           1:0] fifo_wr_r;
  logic       [           1:0] fifo_rd_r;
  logic       [          63:0] fifo_r       [FIFO_SLOTS];
  logic                        fifo_pop;
  logic       [          63:0] fifo_head;

  // Scanner
  logic                        scan_run_r;
  logic       [  OCC_ADDR_W:0] load_word_r;
  logic                        word_valid_r;
  logic       [OCC_ADDR_W-1:0] word_idx_r;
  logic       [          63:0] word_r;
  logic       [          63:0] change_r;
  logic                        prev_bit_r;
  logic       [          63:0] low_onehot;
  logic       [          63:0] change_rest;
  logic                        change_more;
  logic       [           5:0] low_idx;
  logic                        low_level;
  logic                        advance;
  logic                        emit;
  logic                        scan_end;
  logic       [          63:0] load_change;
  logic       [ GCL_CNT_W-1:0] event_cnt_r;
  logic                        overflow_r;

  // Events to the builder
  logic                        ev_valid_r;
  logic                        ev_final_r;
  logic       [    SLOT_W-1:0] ev_slot_r;
  logic                        ev_level_r;

  // Segment builder
  build_e                      build_r;
  logic       [    SLOT_W-1:0] seg_start_r;
  logic                        seg_occ_r;
  logic       [ GCL_CNT_W-1:0] seg_idx_r;
  logic                        seg0_free_r;
  logic       [    SLOT_W-1:0] y1_r;
  logic       [   USLOT_W-1:0] x_last_r;
  logic       [ GCL_CNT_W-1:0] count_r;

  // Entry pipeline, stage 1
  logic                        p1_valid_r;
  kind_e                       p1_kind_r;
  logic       [GCL_ADDR_W-1:0] p1_idx_r;
  logic       [    SLOT_W-1:0] p1_start_r;
  logic       [   USLOT_W-1:0] p1_su_r;
  logic       [   USLOT_W-1:0] p1_eu_r;
  logic       [   USLOT_W-1:0] p1_x_r;
  logic       [   USLOT_W-1:0] p1_y_r;

  // Entry pipeline, stage 2
  logic                        p2_valid_r;
  kind_e                       p2_kind_r;
  logic       [GCL_ADDR_W-1:0] p2_idx_r;
  logic       [    SLOT_W-1:0] p2_start_r;
  logic       [   USLOT_W-1:0] p2_su_r;
  logic       [   USLOT_W-1:0] p2_eu_r;
  logic       [   USLOT_W-1:0] p2_eu_m1_r;
  logic       [   USLOT_W-1:0] p2_gap_r;
  logic       [     UNS_W-1:0] p2_rise_r;

  // Entry pipeline, stage 3
  logic                        p3_valid_r;
  kind_e                       p3_kind_r;
  logic       [GCL_ADDR_W-1:0] p3_idx_r;
  logic       [    SLOT_W-1:0] p3_start_r;
  logic       [   USLOT_W-1:0] p3_su_r;
  logic                        p3_short_r;
  logic                        p3_before_r;
  logic                        p3_after_r;
  logic       [     UNS_W-1:0] p3_rise_r;
  logic       [     UNS_W-1:0] last_rise;
  logic                        early;

  // Write port
  logic                        we_r;
  logic       [GCL_ADDR_W-1:0] waddr_r;
  gcl_entry_t                  wdata_r;

  logic                        busy_r;

  // Latch the lane configuration
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sched_r    <= i_sched;
      hold_adv_r <= i_hold_advance;
    end
  end

  // Issue reads while the word FIFO has room for the reply
  assign rd_issue   = busy_r && !overflow_r && (rd_word_r != END_WORD)
                    && ({1'b0, fifo_cnt_r} + {2'b00, rd_pend_r} < 3'(FIFO_DEPTH));
  assign o_occ_en = rd_issue;
  assign o_occ_addr = rd_word_r[OCC_ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_word_r <= '0;
      rd_pend_r <= 1'b0;
    end else if (i_start) begin
      rd_word_r <= '0;
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= rd_issue;
      if (rd_issue) begin
        rd_word_r <= rd_word_r + 1'b1;
      end
    end
  end

  // Queue the read words
  assign fifo_head = fifo_r[fifo_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_cnt_r <= '0;
      fifo_wr_r  <= '0;
      fifo_rd_r  <= '0;
    end else if (i_start) begin
      fifo_cnt_r <= '0;
      fifo_wr_r  <= '0;
      fifo_rd_r  <= '0;
    end else begin
      fifo_cnt_r <= fifo_cnt_r + {1'b0, rd_pend_r} - {1'b0, fifo_pop};
      if (rd_pend_r) begin
        fifo_wr_r <= fifo_wr_r + 2'd1;
      end
      if (fifo_pop) begin
        fifo_rd_r <= fifo_rd_r + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pend_r) begin
      fifo_r[fifo_wr_r] <= i_occ_data;
    end
  end

  // Find the lowest pending change of the word
  always_comb begin
    logic [63:0] prefix;
    prefix = change_r;
    for (int s = 1; s < 64; s = s * 2) begin
      prefix = prefix | (prefix << s);
    end
    low_onehot  = change_r & ~(prefix << 1);
    change_rest = change_r & ~low_onehot;
    change_more = |change_rest;
    low_level   = |(word_r & low_onehot);
    for (int b = 0; b < 6; b++) begin
      logic [63:0] sel;
      for (int i = 0; i < 64; i++) begin
        sel[i] = ((i >> b) & 1) == 1;
      end
      low_idx[b] = |(low_onehot & sel);
    end
  end

  // Mark the changes of the next word, slot 0 always starts a segment
  always_comb begin
    load_change = fifo_head ^ {fifo_head[62:0], prev_bit_r};
    if (load_word_r == '0) begin
      load_change[0] = 1'b1;
    end
    if (load_word_r[OCC_ADDR_W-1:0] == LAST_WORD) begin
      load_change[63:OCC_LAST_BITS] = '0;
    end
  end

  assign emit     = scan_run_r && word_valid_r && (|change_r) && !overflow_r
                  && (event_cnt_r != MAX_EVENTS);
  assign advance = !word_valid_r || !change_more;
  assign fifo_pop = scan_run_r && !overflow_r && advance && (fifo_cnt_r != '0)
                  && (load_word_r != END_WORD);
  assign scan_end = scan_run_r && !overflow_r && !word_valid_r && (load_word_r == END_WORD);

  // Scan one change per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_run_r   <= 1'b0;
      word_valid_r <= 1'b0;
      load_word_r  <= '0;
      event_cnt_r  <= '0;
      overflow_r   <= 1'b0;
    end else if (i_start) begin
      scan_run_r   <= 1'b1;
      word_valid_r <= 1'b0;
      load_word_r  <= '0;
      event_cnt_r  <= '0;
      overflow_r   <= 1'b0;
    end else begin
      if (emit) begin
        event_cnt_r <= event_cnt_r + 1'b1;
      end
      if (scan_run_r && word_valid_r && (|change_r) && (event_cnt_r == MAX_EVENTS)) begin
        overflow_r <= 1'b1;
        scan_run_r <= 1'b0;
      end else if (scan_end) begin
        scan_run_r <= 1'b0;
      end
      if (fifo_pop) begin
        word_valid_r <= 1'b1;
        load_word_r  <= load_word_r + 1'b1;
      end else if (advance) begin
        word_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      word_r     <= fifo_head;
      change_r   <= load_change;
      word_idx_r <= load_word_r[OCC_ADDR_W-1:0];
      prev_bit_r <= fifo_head[63];
    end else if (!advance) begin
      change_r <= change_rest;
    end
    if (i_start) begin
      prev_bit_r <= 1'b0;
    end
  end

  // Register the segment start event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
      ev_final_r <= 1'b0;
    end else begin
      ev_valid_r <= emit;
      ev_final_r <= scan_end;
    end
  end

  always_ff @(posedge i_clk) begin
    ev_slot_r  <= {word_idx_r, low_idx};
    ev_level_r <= low_level;
  end

  // Close segments and push their entries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_r    <= B_IDLE;
      p1_valid_r <= 1'b0;
      count_r    <= '0;
    end else begin
      p1_valid_r <= 1'b0;
      unique case (build_r)
        B_IDLE: begin
          if (i_start) begin
            build_r <= B_SCAN;
          end
        end
        B_SCAN: begin
          if (overflow_r) begin
            build_r <= B_DRAIN;
            count_r <= MAX_EVENTS + 1'b1;
          end else if (ev_valid_r) begin
            if (ev_slot_r == '0) begin
              seg_start_r <= '0;
              seg_occ_r   <= ev_level_r;
              seg_idx_r   <= '0;
              seg0_free_r <= !ev_level_r;
              y1_r        <= '0;
            end else begin
              if (seg_occ_r) begin
                p1_valid_r <= 1'b1;
                p1_kind_r  <= K_OCC;
              end else if (seg_idx_r != '0) begin
                p1_valid_r <= 1'b1;
                p1_kind_r  <= K_FREE;
              end else begin
                y1_r <= ev_slot_r;
              end
              p1_idx_r    <= seg_idx_r[GCL_ADDR_W-1:0];
              p1_start_r  <= seg_start_r;
              p1_su_r     <= {1'b0, seg_start_r};
              p1_eu_r     <= {1'b0, ev_slot_r};
              p1_x_r      <= {1'b0, seg_start_r};
              p1_y_r      <= {1'b0, ev_slot_r};
              seg_start_r <= ev_slot_r;
              seg_occ_r   <= ev_level_r;
              seg_idx_r   <= seg_idx_r + 1'b1;
            end
          end else if (ev_final_r) begin
            p1_valid_r <= 1'b1;
            p1_idx_r   <= seg_idx_r[GCL_ADDR_W-1:0];
            p1_start_r <= seg_start_r;
            p1_su_r    <= {1'b0, seg_start_r};
            p1_eu_r    <= END_SLOT;
            p1_x_r     <= {1'b0, seg_start_r};
            p1_y_r     <= END_SLOT + (seg0_free_r ? {1'b0, y1_r} : '0);
            count_r    <= seg_idx_r + 1'b1;
            if (seg_occ_r) begin
              p1_kind_r <= K_OCC;
              x_last_r  <= END_SLOT;
            end else if (seg_idx_r == '0) begin
              p1_kind_r <= K_EMPTY;
            end else begin
              p1_kind_r <= K_FREE;
              x_last_r  <= {1'b0, seg_start_r};
            end
            build_r <= (seg0_free_r && (seg_idx_r != '0)) ? B_WRAP : B_DRAIN;
          end
        end
        B_WRAP: begin
          // Write a free entry 0 last, since its gap runs on from the end of the list
          p1_valid_r <= 1'b1;
          p1_kind_r  <= K_FREE;
          p1_idx_r   <= '0;
          p1_start_r <= '0;
          p1_su_r    <= END_SLOT;
          p1_eu_r    <= END_SLOT + {1'b0, y1_r};
          p1_x_r     <= x_last_r;
          p1_y_r     <= END_SLOT + {1'b0, y1_r};
          build_r    <= B_DRAIN;
        end
        B_DRAIN: begin
          if (!p1_valid_r && !p2_valid_r && !p3_valid_r && !ev_valid_r && !rd_pend_r) begin
            build_r <= B_IDLE;
          end
        end
        default: build_r <= B_IDLE;
      endcase
    end
  end

  // Compute the gap length, the rise instant and the entry end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_kind_r  <= p1_kind_r;
    p2_idx_r   <= p1_idx_r;
    p2_start_r <= p1_start_r;
    p2_su_r    <= p1_su_r;
    p2_eu_r    <= p1_eu_r;
    p2_eu_m1_r <= p1_eu_r - 1'b1;
    p2_gap_r   <= p1_y_r - p1_x_r;
    p2_rise_r  <= {p1_y_r, 8'd0} - {8'd0, hold_adv_r};
  end

  // Place the rise in the gap and keep it 64 ns from the entry end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  assign last_rise = {p2_eu_m1_r, 8'd192};

  always_ff @(posedge i_clk) begin
    p3_kind_r   <= p2_kind_r;
    p3_idx_r    <= p2_idx_r;
    p3_start_r  <= p2_start_r;
    p3_su_r     <= p2_su_r;
    p3_short_r  <= (p2_gap_r <= {8'd0, hold_adv_r[15:8]});
    p3_before_r <= (p2_rise_r >= {p2_eu_r, 8'd0});
    p3_after_r  <= (p2_rise_r < {p2_su_r, 8'd0});
    p3_rise_r   <= (p2_rise_r > last_rise) ? last_rise : p2_rise_r;
  end

  // Form the entry, where a rise too close to the start becomes hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r <= 1'b0;
    end else begin
      we_r <= p3_valid_r;
    end
  end

  assign early = p3_rise_r < {p3_su_r, 8'd64};

  always_ff @(posedge i_clk) begin
    waddr_r          <= p3_idx_r;
    wdata_r          <= '0;
    wdata_r.start_ns <= {p3_start_r, 8'd0};
    unique case (p3_kind_r)
      K_OCC: begin
        wdata_r.gate <= sched_r;
        wdata_r.hold <= 1'b1;
      end
      K_EMPTY: begin
        wdata_r.gate <= ~sched_r;
      end
      default: begin
        wdata_r.gate <= ~sched_r;
        if (p3_short_r || p3_after_r || (!p3_before_r && early)) begin
          wdata_r.hold <= 1'b1;
        end else if (!p3_before_r) begin
          wdata_r.rise    <= 1'b1;
          wdata_r.rise_ns <= (p3_rise_r >= CYCLE) ? POS_W'(p3_rise_r - CYCLE)
                                                  : POS_W'(p3_rise_r);
        end
      end
    endcase
  end

  assign o_gcl_we    = we_r;
  assign o_gcl_addr  = waddr_r;
  assign o_gcl_wdata = wdata_r;

  // Stay busy from the start to the last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (build_r == B_IDLE && !we_r) begin
      busy_r <= 1'b0;
    end
  end

  assign o_busy     = busy_r || i_start;
  assign o_overflow = count_r > MAX_EVENTS;
  assign o_count    = count_r;

`ifndef SYNTHESIS
  a_fifo_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    {1'b0, fifo_cnt_r} + {2'b00, rd_pend_r} <= 3'(FIFO_DEPTH));
  a_pop_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_pop |-> fifo_cnt_r != '0);
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_event_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_valid_r |-> ev_slot_r < SLOT_W'(SLOTS));
  a_event_or_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ev_valid_r && ev_final_r));
  a_write_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> (build_r != B_IDLE));
  a_rise_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (we_r && wdata_r.rise) |-> (wdata_r.rise_ns > wdata_r.start_ns) && !wdata_r.hold);
  a_reads_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_occ_en |-> busy_r);
`endif

endmodule
