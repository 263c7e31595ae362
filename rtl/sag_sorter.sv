// Merge sorter of (key, index) items

module sag_sorter
  import sag_pkg::*;
#(
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load
    input logic              i_clear,
    input logic              i_load_en,
    input logic [ITEM_W-1:0] i_load_item,

    // Sort
    input  logic             i_start,
    input  logic             i_dup_check,
    output logic             o_done,
    output logic             o_dup,
    output logic [IDX_W-1:0] o_dup_index,
    output logic [  IDX_W:0] o_count,

    // Sorted read port, one cycle latency
    input  logic              i_rd_en,
    input  logic [ IDX_W-1:0] i_rd_pos,
    output logic [ITEM_W-1:0] o_rd_item
);

  localparam int unsigned CNT_W = IDX_W + 1;
  localparam int unsigned PTR_W = IDX_W + 2;
  localparam int unsigned HALF_W = ITEM_W / 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FPTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FCNT_W = FPTR_W + 1;
  localparam int unsigned KEY_LSB = 8;
  localparam int unsigned KEY_MID = 36;
  localparam int unsigned SIDE_A = 0;
  localparam int unsigned SIDE_B = 1;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SETUP,
    S_MERGE,
    S_FLUSH,
    S_FINISH
  } state_e;

  // Partial compare of two items, split at bit 32
  typedef struct packed {
    logic hi_lt;
    logic hi_eq;
    logic lo_le;
    logic ok;
  } cmp_t;

  function automatic cmp_t half_compare(input logic [ITEM_W-1:0] x, input logic [ITEM_W-1:0] y,
                                        input logic ok);
    cmp_t c;
    c.hi_lt = x[ITEM_W-1:HALF_W] < y[ITEM_W-1:HALF_W];
    c.hi_eq = x[ITEM_W-1:HALF_W] == y[ITEM_W-1:HALF_W];
    c.lo_le = x[HALF_W-1:0] <= y[HALF_W-1:0];
    c.ok    = ok;
    return c;
  endfunction

  // Runs of the next group, A then B, and what is left after it
  function automatic logic [3*CNT_W-1:0] group_split(input logic [CNT_W-1:0] left,
                                                     input logic [CNT_W-1:0] width);
    logic [CNT_W-1:0] len_a;
    logic [CNT_W-1:0] len_b;
    logic [CNT_W-1:0] rest;
    logic [  CNT_W:0] pair;
    pair  = {width, 1'b0};
    len_a = (left >= width) ? width : left;
    len_b = (left >= CNT_W'(pair)) ? width : ((left > width) ? left - width : '0);
    rest  = ({1'b0, left} > pair) ? left - CNT_W'(pair) : '0;
    return {len_a, len_b, rest};
  endfunction

  state_e                    state_r;
  state_e                    state_nxt;
  logic   [       CNT_W-1:0] count_r;
  logic                      data_bank_r;
  logic   [       CNT_W-1:0] width_r;
  logic                      dup_check_r;
  logic                      done_r;

  // Run readers
  logic   [       PTR_W-1:0] side_ptr_r      [2];
  logic   [       PTR_W-1:0] side_ptr_nxt    [2];
  logic   [             1:0] more;
  logic   [      FCNT_W-1:0] credit          [2];
  logic   [             1:0] can_read;
  logic                      rd_issue;
  logic                      rd_side;
  logic                      inflight_r;
  logic                      inflight_side_r;

  // Head FIFOs
  logic   [      ITEM_W-1:0] fifo_r          [2] [FIFO_DEPTH];
  logic   [      FPTR_W-1:0] fifo_rd_r       [2];
  logic   [      FPTR_W-1:0] fifo_wr_r       [2];
  logic   [      FCNT_W-1:0] fifo_cnt_r      [2];
  logic   [      ITEM_W-1:0] head0           [2];
  logic   [      ITEM_W-1:0] head1           [2];
  logic   [             1:0] has1;
  logic   [             1:0] has2;
  logic   [             1:0] push;

  // Merge decision
  cmp_t                      cmp00_r;
  cmp_t                      cmp10_r;
  cmp_t                      cmp01_r;
  logic   [             1:0] pop_r;
  cmp_t                      cmp_cur;
  logic                      a_le_b;
  logic   [       CNT_W-1:0] rem_r           [2];
  logic   [       CNT_W-1:0] left_r;
  logic   [             1:0] run_end;
  logic   [             1:0] take;
  logic                      group_last;
  logic   [     3*CNT_W-1:0] next_split;
  logic                      pass_over;
  logic                      last_pass;

  // Output writer
  logic                      wr_en_r;
  logic   [       IDX_W-1:0] wr_pos_r;
  logic   [      ITEM_W-1:0] wr_item_r;
  logic   [       CNT_W-1:0] out_cnt_r;

  // Duplicate check
  logic   [ITEM_W-1:KEY_LSB] prev_key_r;
  logic                      dup_v_r;
  logic                      dup_hi_eq_r;
  logic                      dup_lo_eq_r;
  logic   [       IDX_W-1:0] dup_idx_r;
  logic                      dup_r;
  logic   [       IDX_W-1:0] dup_index_r;

  // Bank ports
  logic   [             1:0] bank_en;
  logic   [             1:0] bank_we;
  logic   [       IDX_W-1:0] bank_addr       [2];
  logic   [      ITEM_W-1:0] bank_wdata      [2];
  logic   [      ITEM_W-1:0] bank_rdata      [2];
  logic                      rd_bank_r;
  logic                      merging;
  logic                      idle;

  assign merging = (state_r == S_MERGE);
  assign idle = (state_r == S_IDLE);

  // Sequence the passes
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt = (count_r < CNT_W'(2)) ? S_FINISH : S_SETUP;
        end
      end
      S_SETUP:  state_nxt = S_MERGE;
      S_MERGE: begin
        if (pass_over) begin
          state_nxt = S_FLUSH;
        end
      end
      S_FLUSH:  state_nxt = last_pass ? S_FINISH : S_SETUP;
      S_FINISH: state_nxt = S_IDLE;
      default:  state_nxt = S_IDLE;
    endcase
  end

  assign last_pass = ({1'b0, width_r, 1'b0} >= {1'b0, 1'b0, count_r});
  assign pass_over = (rem_r[SIDE_A] == '0) && (rem_r[SIDE_B] == '0) && (left_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= S_IDLE;
      count_r     <= '0;
      data_bank_r <= 1'b0;
      width_r     <= CNT_W'(1);
      dup_check_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= (state_r == S_FINISH);

      // Count the loaded items
      if (idle && i_clear) begin
        count_r <= '0;
      end else if (idle && i_load_en) begin
        count_r <= count_r + CNT_W'(1);
      end

      if (idle && i_start) begin
        width_r     <= CNT_W'(1);
        dup_check_r <= i_dup_check;
      end

      // Swap the banks after each pass
      if (state_r == S_FLUSH) begin
        data_bank_r <= !data_bank_r;
        width_r     <= {width_r[CNT_W-2:0], 1'b0};
      end
    end
  end

  // Pick the side to read, fewer credits first
  for (genvar s = 0; s < 2; s++) begin : g_reader
    logic [PTR_W-1:0] step;
    logic             crossed;

    assign more[s] = side_ptr_r[s] < PTR_W'(count_r);
    assign credit[s] = fifo_cnt_r[s] + FCNT_W'(inflight_r && (inflight_side_r == 1'(s)));
    assign can_read[s] = merging && more[s] && (credit[s] < FCNT_W'(FIFO_DEPTH));

    // Skip the other side's run at the end of each run
    assign step = side_ptr_r[s] + PTR_W'(1);
    assign crossed = ((step & PTR_W'(width_r)) != '0) != (s == SIDE_B);
    assign side_ptr_nxt[s] = crossed ? step + PTR_W'(width_r) : step;
  end

  assign rd_issue = can_read[SIDE_A] || can_read[SIDE_B];
  assign rd_side  = can_read[SIDE_B] && (!can_read[SIDE_A] || (credit[SIDE_B] < credit[SIDE_A]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_ptr_r[SIDE_A] <= '0;
      side_ptr_r[SIDE_B] <= '0;
      inflight_r         <= 1'b0;
      inflight_side_r    <= 1'b0;
    end else begin
      inflight_r      <= rd_issue;
      inflight_side_r <= rd_side;
      if (state_r == S_SETUP) begin
        side_ptr_r[SIDE_A] <= '0;
        side_ptr_r[SIDE_B] <= PTR_W'(width_r);
      end else if (rd_issue) begin
        side_ptr_r[rd_side] <= side_ptr_nxt[rd_side];
      end
    end
  end

  // Hold the run heads
  for (genvar s = 0; s < 2; s++) begin : g_fifo
    assign head0[s] = fifo_r[s][fifo_rd_r[s]];
    assign head1[s] = fifo_r[s][fifo_rd_r[s]+FPTR_W'(1)];
    assign has1[s]  = (fifo_cnt_r[s] != '0);
    assign has2[s]  = (fifo_cnt_r[s] > FCNT_W'(1));
    assign push[s]  = inflight_r && (inflight_side_r == 1'(s));

    always_ff @(posedge i_clk) begin
      if (push[s]) begin
        fifo_r[s][fifo_wr_r[s]] <= bank_rdata[data_bank_r];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fifo_rd_r[s]  <= '0;
        fifo_wr_r[s]  <= '0;
        fifo_cnt_r[s] <= '0;
      end else if (state_r == S_SETUP) begin
        fifo_rd_r[s]  <= '0;
        fifo_wr_r[s]  <= '0;
        fifo_cnt_r[s] <= '0;
      end else begin
        if (push[s]) begin
          fifo_wr_r[s] <= fifo_wr_r[s] + FPTR_W'(1);
        end
        if (take[s]) begin
          fifo_rd_r[s] <= fifo_rd_r[s] + FPTR_W'(1);
        end
        fifo_cnt_r[s] <= fifo_cnt_r[s] + FCNT_W'(push[s]) - FCNT_W'(take[s]);
      end
    end
  end

  // Compare the current heads and the two possible next pairs.
  // The halves are compared one cycle ahead of the decision, so every pair that can follow a
  // pop is compared before it is known which head goes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp00_r <= '0;
      cmp10_r <= '0;
      cmp01_r <= '0;
      pop_r   <= '0;
    end else begin
      cmp00_r <= half_compare(head0[SIDE_A], head0[SIDE_B], has1[SIDE_A] && has1[SIDE_B]);
      cmp10_r <= half_compare(head1[SIDE_A], head0[SIDE_B], has2[SIDE_A] && has1[SIDE_B]);
      cmp01_r <= half_compare(head0[SIDE_A], head1[SIDE_B], has1[SIDE_A] && has2[SIDE_B]);
      pop_r   <= take;
    end
  end

  // Pick the flags of the pair that is now at the heads
  always_comb begin
    unique case (pop_r)
      2'b01:   cmp_cur = cmp10_r;
      2'b10:   cmp_cur = cmp01_r;
      default: cmp_cur = cmp00_r;
    endcase
  end

  assign a_le_b = cmp_cur.hi_lt || (cmp_cur.hi_eq && cmp_cur.lo_le);
  assign run_end[SIDE_A] = (rem_r[SIDE_A] == '0);
  assign run_end[SIDE_B] = (rem_r[SIDE_B] == '0);

  // Take the smaller head, or the only run left in the group
  assign take[SIDE_A] = merging && !run_end[SIDE_A] && has1[SIDE_A]
                     && (run_end[SIDE_B] || (has1[SIDE_B] && cmp_cur.ok && a_le_b));
  assign take[SIDE_B] = merging && !run_end[SIDE_B] && has1[SIDE_B]
                     && (run_end[SIDE_A] || (has1[SIDE_A] && cmp_cur.ok && !a_le_b));

  assign group_last = (take[SIDE_A] && (rem_r[SIDE_A] == CNT_W'(1)) && run_end[SIDE_B])
                   || (take[SIDE_B] && (rem_r[SIDE_B] == CNT_W'(1)) && run_end[SIDE_A]);
  assign next_split = group_split((state_r == S_SETUP) ? count_r : left_r, width_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r[SIDE_A] <= '0;
      rem_r[SIDE_B] <= '0;
      left_r        <= '0;
    end else if (state_r == S_SETUP || group_last) begin
      rem_r[SIDE_A] <= next_split[3*CNT_W-1:2*CNT_W];
      rem_r[SIDE_B] <= next_split[2*CNT_W-1:CNT_W];
      left_r        <= next_split[CNT_W-1:0];
    end else begin
      if (take[SIDE_A]) begin
        rem_r[SIDE_A] <= rem_r[SIDE_A] - CNT_W'(1);
      end
      if (take[SIDE_B]) begin
        rem_r[SIDE_B] <= rem_r[SIDE_B] - CNT_W'(1);
      end
    end
  end

  // Count the written items
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r   <= 1'b0;
      out_cnt_r <= '0;
    end else begin
      wr_en_r <= take[SIDE_A] || take[SIDE_B];
      if (state_r == S_SETUP) begin
        out_cnt_r <= '0;
      end else if (take[SIDE_A] || take[SIDE_B]) begin
        out_cnt_r <= out_cnt_r + CNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take[SIDE_A] || take[SIDE_B]) begin
      wr_item_r <= take[SIDE_A] ? head0[SIDE_A] : head0[SIDE_B];
      wr_pos_r  <= out_cnt_r[IDX_W-1:0];
    end
  end

  // Compare each written item with the one before it in the last pass
  always_ff @(posedge i_clk) begin
    if (wr_en_r) begin
      prev_key_r <= wr_item_r[ITEM_W-1:KEY_LSB];
    end
    dup_hi_eq_r <= (wr_item_r[ITEM_W-1:KEY_MID] == prev_key_r[ITEM_W-1:KEY_MID]);
    dup_lo_eq_r <= (wr_item_r[KEY_MID-1:KEY_LSB] == prev_key_r[KEY_MID-1:KEY_LSB]);
    dup_idx_r   <= wr_item_r[IDX_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dup_v_r     <= 1'b0;
      dup_r       <= 1'b0;
      dup_index_r <= '0;
    end else begin
      dup_v_r <= wr_en_r && last_pass && dup_check_r && (wr_pos_r != '0);
      if (idle && i_start) begin
        dup_r       <= 1'b0;
        dup_index_r <= '0;
      end else if (dup_v_r && dup_hi_eq_r && dup_lo_eq_r && !dup_r) begin
        dup_r       <= 1'b1;
        dup_index_r <= dup_idx_r;
      end
    end
  end

  // Share each bank between load, pass read, pass write and the read port
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic own;
    logic load_here;
    logic user_rd_here;
    logic pass_rd_here;
    logic pass_wr_here;

    assign own          = (data_bank_r == 1'(b));
    assign load_here    = idle && i_load_en && !i_clear && own;
    assign user_rd_here = idle && i_rd_en && own;
    assign pass_rd_here = rd_issue && own;
    assign pass_wr_here = wr_en_r && !own;

    assign bank_en[b]   = load_here || user_rd_here || pass_rd_here || pass_wr_here;
    assign bank_we[b]   = load_here || pass_wr_here;

    always_comb begin
      if (load_here) begin
        bank_addr[b] = count_r[IDX_W-1:0];
      end else if (pass_wr_here) begin
        bank_addr[b] = wr_pos_r;
      end else if (pass_rd_here) begin
        bank_addr[b] = side_ptr_r[rd_side][IDX_W-1:0];
      end else begin
        bank_addr[b] = i_rd_pos;
      end
    end

    assign bank_wdata[b] = load_here ? i_load_item : wr_item_r;

    sag_ram_sp #(
        .DEPTH(STREAMS),
        .WIDTH(ITEM_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );

`ifndef SYNTHESIS
    // One access per bank and cycle
    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {load_here, user_rd_here, pass_rd_here, pass_wr_here}
    ));
`endif
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_bank_r <= 1'b0;
    end else if (idle && i_rd_en) begin
      rd_bank_r <= data_bank_r;
    end
  end

  assign o_rd_item   = bank_rdata[rd_bank_r];
  assign o_done      = done_r;
  assign o_dup       = dup_r;
  assign o_dup_index = dup_index_r;
  assign o_count     = count_r;

`ifndef SYNTHESIS
  // Load, clear and read only while idle
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load_en || i_clear || i_rd_en) |-> idle);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> idle && !i_load_en && !i_clear);
  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_en && !i_clear |-> count_r < CNT_W'(STREAMS));

  // Heads never overfill and a pop needs a head
  for (genvar s = 0; s < 2; s++) begin : g_fifo_checks
    a_fifo_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_cnt_r[s] <= FCNT_W'(FIFO_DEPTH));
    a_pop_has :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[s] |-> has1[s]);
    a_pass_drained :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_FLUSH) |-> (fifo_cnt_r[s] == '0) && !more[s] && !inflight_r);
  end

  // One pop per cycle, every item written once per pass
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take[SIDE_A] && take[SIDE_B]));
  a_pass_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_FLUSH) |-> out_cnt_r == count_r);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
`endif

endmodule
