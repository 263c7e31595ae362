// Commit sequencer

module sag_commit_seq
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request from the registers
    input logic              i_commit_start,
    input mode_e             i_commit_mode,
    input logic  [IDX_W-1:0] i_commit_index,
    // verilator lint_off UNUSEDSIGNAL
    // Only the partial policy bit is needed here
    input cfg_t              i_ccfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic              i_cancel,

    // Status and result to the registers
    output logic          o_busy,
    output logic          o_pending,
    output logic          o_result_valid,
    output logic          o_result_accept,
    output fault_e        o_result_code,
    output logic   [ 7:0] o_result_index,
    output logic   [31:0] o_result_classes,

    // Validator
    output logic          o_val_start,
    output mode_e         o_val_mode,
    input  logic          i_val_done,
    input  logic          i_val_fault,
    input  fault_e        i_val_code,
    input  logic   [ 7:0] i_val_index,
    input  logic   [31:0] i_val_classes,
    output logic          o_key_start,
    input  logic          i_key_done,

    // Sorter
    output logic             o_sort_clear,
    output logic             o_sort_start,
    output logic             o_sort_dup_check,
    input  logic             i_sort_done,
    input  logic             i_sort_dup,
    input  logic [IDX_W-1:0] i_sort_dup_index,

    // Allocator
    output logic              o_clear_start,
    input  logic              i_clear_done,
    output logic              o_place_start,
    output mode_e             o_place_mode,
    output logic  [IDX_W-1:0] o_place_index,
    input  logic              i_place_done,
    input  logic              i_place_fail,
    input  logic  [IDX_W-1:0] i_place_fail_index,
    output logic              o_accept,
    output logic              o_revert,
    input  logic              i_revert_done,

    // GCL compiler and filter table writer
    output logic       o_cmp_start,
    input  logic       i_cmp_done,
    input  logic       i_cmp_overflow,
    input  logic [2:0] i_cmp_overflow_port,

    // Switchover
    output logic o_sw_ready,
    output logic o_sw_cancel,
    input  logic i_sw_decided,
    input  logic i_sw_swap
);


  typedef enum logic [3:0] {
    S_IDLE,
    S_VAL,
    S_DUP,
    S_KEY_CLEAR,
    S_KEY,
    S_PRIO,
    S_PLACE,
    S_CMP,
    S_REVERT,
    S_RESULT,
    S_SETTLE
  } seq_state_e;

  localparam int unsigned SETTLE = FLT_REC_LAG + 1;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  logic [SETTLE_W-1:0] settle_r;
  logic                settled;

  // Class vector bit of one fault code
  function automatic logic [31:0] class_bit(input fault_e code);
    return 32'd1 << code;
  endfunction

  seq_state_e             state_r;
  seq_state_e             state_nxt;
  mode_e                  mode_r;
  mode_e                  mode_nxt;
  logic       [IDX_W-1:0] index_r;
  logic       [IDX_W-1:0] index_nxt;
  logic       [      2:0] port_r;
  logic       [      2:0] port_nxt;
  logic                   sort_seen_r;
  logic                   sort_seen_nxt;
  logic                   clear_seen_r;
  logic                   clear_seen_nxt;
  logic                   pending_r;
  logic                   full;

  logic                   val_start_nxt;
  logic                   key_start_nxt;
  logic                   sort_clear_nxt;
  logic                   sort_start_nxt;
  logic                   dup_check_nxt;
  logic                   clear_start_nxt;
  logic                   place_start_nxt;
  logic                   cmp_start_nxt;
  logic                   revert_nxt;
  logic                   accept_nxt;
  logic                   result_valid_nxt;
  logic                   result_accept_nxt;
  fault_e                 result_code_nxt;
  logic       [      7:0] result_index_nxt;
  logic       [     31:0] result_classes_nxt;

  logic                   val_start_r;
  logic                   key_start_r;
  logic                   sort_clear_r;
  logic                   sort_start_r;
  logic                   dup_check_r;
  logic                   clear_start_r;
  logic                   place_start_r;
  logic                   cmp_start_r;
  logic                   revert_r;
  logic                   accept_r;
  logic                   result_valid_r;
  logic                   result_accept_r;
  fault_e                 result_code_r;
  logic       [      7:0] result_index_r;
  logic       [     31:0] result_classes_r;

  assign full = mode_r == MODE_FULL;

  // Step through the phases
  always_comb begin
    state_nxt          = state_r;
    mode_nxt           = mode_r;
    index_nxt          = index_r;
    port_nxt           = port_r;
    sort_seen_nxt      = sort_seen_r;
    clear_seen_nxt     = clear_seen_r;
    val_start_nxt      = 1'b0;
    key_start_nxt      = 1'b0;
    sort_clear_nxt     = 1'b0;
    sort_start_nxt     = 1'b0;
    dup_check_nxt      = dup_check_r;
    clear_start_nxt    = 1'b0;
    place_start_nxt    = 1'b0;
    cmp_start_nxt      = 1'b0;
    revert_nxt         = 1'b0;
    accept_nxt         = 1'b0;
    result_valid_nxt   = 1'b0;
    result_accept_nxt  = 1'b0;
    result_code_nxt    = result_code_r;
    result_index_nxt   = result_index_r;
    result_classes_nxt = result_classes_r;

    unique case (state_r)
      S_IDLE: begin
        if (i_commit_start) begin
          mode_nxt       = i_commit_mode;
          index_nxt      = i_commit_index;
          val_start_nxt  = 1'b1;
          sort_clear_nxt = i_commit_mode == MODE_FULL;
          state_nxt      = S_VAL;
        end
      end
      S_VAL: begin
        if (i_val_done) begin
          if (i_val_fault) begin
            result_valid_nxt   = 1'b1;
            result_code_nxt    = i_val_code;
            result_index_nxt   = i_val_index;
            result_classes_nxt = i_val_classes;
            state_nxt          = S_RESULT;
          end else if (full) begin
            sort_start_nxt = 1'b1;
            dup_check_nxt  = 1'b1;
            state_nxt      = S_DUP;
          end else begin
            place_start_nxt = settled;
            state_nxt       = settled ? S_PLACE : S_SETTLE;
          end
        end
      end
      S_DUP: begin
        if (i_sort_done) begin
          if (i_sort_dup) begin
            result_valid_nxt   = 1'b1;
            result_code_nxt    = F_DUP_ID;
            result_index_nxt   = 8'(i_sort_dup_index);
            result_classes_nxt = class_bit(F_DUP_ID);
            state_nxt          = S_RESULT;
          end else begin
            sort_clear_nxt = 1'b1;
            state_nxt      = S_KEY_CLEAR;
          end
        end
      end
      S_KEY_CLEAR: begin
        key_start_nxt = 1'b1;
        state_nxt     = S_KEY;
      end
      S_KEY: begin
        if (i_key_done) begin
          sort_start_nxt  = 1'b1;
          dup_check_nxt   = 1'b0;
          clear_start_nxt = 1'b1;
          sort_seen_nxt   = 1'b0;
          clear_seen_nxt  = 1'b0;
          state_nxt       = S_PRIO;
        end
      end
      S_PRIO: begin
        sort_seen_nxt  = sort_seen_r || i_sort_done;
        clear_seen_nxt = clear_seen_r || i_clear_done;
        if (sort_seen_nxt && clear_seen_nxt) begin
          place_start_nxt = settled;
          state_nxt       = settled ? S_PLACE : S_SETTLE;
        end
      end
      S_SETTLE: begin
        if (settled) begin
          place_start_nxt = 1'b1;
          state_nxt       = S_PLACE;
        end
      end
      S_PLACE: begin
        if (i_place_done) begin
          if (i_place_fail && !(full && i_ccfg.partial)) begin
            result_valid_nxt   = 1'b1;
            result_code_nxt    = F_UNPLACED;
            result_index_nxt   = 8'(full ? i_place_fail_index : index_r);
            result_classes_nxt = class_bit(F_UNPLACED);
            state_nxt          = S_RESULT;
          end else begin
            cmp_start_nxt = 1'b1;
            state_nxt     = S_CMP;
          end
        end
      end
      S_CMP: begin
        if (i_cmp_done) begin
          if (i_cmp_overflow) begin
            port_nxt = i_cmp_overflow_port;
            if (full) begin
              result_valid_nxt   = 1'b1;
              result_code_nxt    = F_OVERFLOW;
              result_index_nxt   = 8'(i_cmp_overflow_port);
              result_classes_nxt = class_bit(F_OVERFLOW);
              state_nxt          = S_RESULT;
            end else begin
              revert_nxt = 1'b1;
              state_nxt  = S_REVERT;
            end
          end else begin
            accept_nxt         = 1'b1;
            result_valid_nxt   = 1'b1;
            result_accept_nxt  = 1'b1;
            result_code_nxt    = F_NONE;
            result_index_nxt   = '0;
            result_classes_nxt = '0;
            state_nxt          = S_RESULT;
          end
        end
      end
      S_REVERT: begin
        if (i_revert_done) begin
          result_valid_nxt   = 1'b1;
          result_code_nxt    = F_OVERFLOW;
          result_index_nxt   = 8'(port_r);
          result_classes_nxt = class_bit(F_OVERFLOW);
          state_nxt          = S_RESULT;
        end
      end
      S_RESULT: state_nxt = S_IDLE;
      default:  state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= S_IDLE;
      mode_r           <= MODE_FULL;
      index_r          <= '0;
      port_r           <= '0;
      sort_seen_r      <= 1'b0;
      clear_seen_r     <= 1'b0;
      val_start_r      <= 1'b0;
      key_start_r      <= 1'b0;
      sort_clear_r     <= 1'b0;
      sort_start_r     <= 1'b0;
      dup_check_r      <= 1'b0;
      clear_start_r    <= 1'b0;
      place_start_r    <= 1'b0;
      cmp_start_r      <= 1'b0;
      revert_r         <= 1'b0;
      accept_r         <= 1'b0;
      result_valid_r   <= 1'b0;
      result_accept_r  <= 1'b0;
      result_code_r    <= F_NONE;
      result_index_r   <= '0;
      result_classes_r <= '0;
    end else begin
      state_r          <= state_nxt;
      mode_r           <= mode_nxt;
      index_r          <= index_nxt;
      port_r           <= port_nxt;
      sort_seen_r      <= sort_seen_nxt;
      clear_seen_r     <= clear_seen_nxt;
      val_start_r      <= val_start_nxt;
      key_start_r      <= key_start_nxt;
      sort_clear_r     <= sort_clear_nxt;
      sort_start_r     <= sort_start_nxt;
      dup_check_r      <= dup_check_nxt;
      clear_start_r    <= clear_start_nxt;
      place_start_r    <= place_start_nxt;
      cmp_start_r      <= cmp_start_nxt;
      revert_r         <= revert_nxt;
      accept_r         <= accept_nxt;
      result_valid_r   <= result_valid_nxt;
      result_accept_r  <= result_accept_nxt;
      result_code_r    <= result_code_nxt;
      result_index_r   <= result_index_nxt;
      result_classes_r <= result_classes_nxt;
    end
  end

  // Hold back placement after a swap. The filter reads the previous schedule's records in
  // the shadow bank for FLT_REC_LAG cycles after it, and placement writes that bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (i_sw_swap) begin
      settle_r <= SETTLE_W'(SETTLE);
    end else if (settle_r != '0) begin
      settle_r <= settle_r - 1'b1;
    end
  end

  assign settled = settle_r == '0;

  // Hold the pending switch from acceptance to the swap or a cancel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_sw_swap || i_cancel) begin
      pending_r <= 1'b0;
    end else if (state_r == S_RESULT && result_accept_r) begin
      pending_r <= 1'b1;
    end
  end

  // Keep busy through the result cycle, so pending rises only after busy falls. Pending
  // reads low in the swap cycle, so a cancel there is refused.
  assign o_busy           = state_r != S_IDLE;
  assign o_pending        = pending_r && !i_sw_swap;
  assign o_result_valid   = result_valid_r;
  assign o_result_accept  = result_accept_r;
  assign o_result_code    = result_code_r;
  assign o_result_index   = result_index_r;
  assign o_result_classes = result_classes_r;
  assign o_val_start      = val_start_r;
  assign o_val_mode       = mode_r;
  assign o_key_start      = key_start_r;
  assign o_sort_clear     = sort_clear_r;
  assign o_sort_start     = sort_start_r;
  assign o_sort_dup_check = dup_check_r;
  assign o_clear_start    = clear_start_r;
  assign o_place_start    = place_start_r;
  assign o_place_mode     = mode_r;
  assign o_place_index    = index_r;
  assign o_cmp_start      = cmp_start_r;
  assign o_revert         = revert_r;
  assign o_accept         = accept_r;
  assign o_sw_ready       = accept_r;

  // Pass a cancel through in its own cycle so that a decision taken in that cycle loses to it
  assign o_sw_cancel      = i_cancel && pending_r;

`ifndef SYNTHESIS
  // Status
  a_busy_pending_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_busy && o_pending));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_start |-> !o_busy && !o_pending);
  a_start_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_start |-> i_commit_mode != MODE_CANCEL);
  a_cancel_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cancel |-> o_pending && !i_sw_decided);
  a_swap_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_swap |-> pending_r);
  a_decided_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_decided |-> o_pending);
  a_swap_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_swap |-> !o_pending);

  // No placement, and so no shadow record write, within SETTLE cycles after a swap
  a_place_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sw_swap |-> !o_place_start [* SETTLE + 1]);

  // Unit starts
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_val_start, o_key_start, o_sort_start, o_place_start, o_cmp_start, o_revert}
  ));
  a_clear_with_sort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clear_start |-> o_sort_start && !o_sort_dup_check);
  a_sort_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sort_clear |-> !o_sort_start && !o_key_start);
  a_key_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_key_start |-> $past(o_sort_clear));
  a_sort_clear_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sort_clear |-> o_val_mode == MODE_FULL);

  // Unit results only while awaited
  a_val_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_val_done |-> state_r == S_VAL && !o_val_start);
  a_key_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_key_done |-> state_r == S_KEY && !o_key_start);
  a_sort_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sort_done |-> (state_r == S_DUP || (state_r == S_PRIO && !sort_seen_r)) && !o_sort_start);
  a_clear_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_done |-> state_r == S_PRIO && !clear_seen_r && !o_clear_start);
  a_place_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_place_done |-> state_r == S_PLACE && !o_place_start);
  a_cmp_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_done |-> state_r == S_CMP && !o_cmp_start);
  a_revert_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_revert_done |-> state_r == S_REVERT && !o_revert);
  a_overflow_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmp_done && i_cmp_overflow |-> 32'(i_cmp_overflow_port) < PORTS);
  a_revert_incremental :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_revert |-> o_place_mode != MODE_FULL);

  // Results
  a_result_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |=> !o_result_valid);
  a_result_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> o_busy);
  a_accept_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_accept |-> o_result_valid && o_result_accept && o_result_code == F_NONE);
  a_reject_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !o_result_accept |-> o_result_code != F_NONE);
  a_val_fault_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_val_done && i_val_fault |-> i_val_code != F_NONE);
`endif

endmodule
