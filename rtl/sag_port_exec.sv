// Port gate executor

module sag_port_exec
  import sag_pkg::*;
  import sag_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Port configuration
    input logic [7:0] i_dflt,
    input logic [7:0] i_safe_gates,
    input logic [7:0] i_sched,
    input logic [7:0] i_new_sched,

    // Cycle timer, values for the next output cycle
    input logic [      7:0] i_next_inc,
    input logic [  POS_W:0] i_next_pos_end,
    input logic [POS_W-1:0] i_next_pos1,
    input logic [     16:0] i_next_dist_bnd,
    input logic             i_next_safe,

    // Resynchronization
    input  logic             i_seek,
    input  logic [POS_W-1:0] i_seek_pos,
    input  logic [     15:0] i_trav,
    input  logic             i_freeze,
    output logic             o_ready,

    // Switchover
    input logic             i_fetch_new,
    input logic             i_fetch_stop,
    input logic [POS_W-1:0] i_lead_from,
    input logic             i_next_decided,
    input logic             i_next_swap,
    input logic             i_next_quiet,

    // List reads, one cycle latency
    output logic                        o_act_en,
    output logic       [GCL_ADDR_W-1:0] o_act_addr,
    input  gcl_entry_t                  i_act_data,
    output logic                        o_new_en,
    output logic       [GCL_ADDR_W-1:0] o_new_addr,
    input  gcl_entry_t                  i_new_data,
    input  logic       [ GCL_CNT_W-1:0] i_shadow_count,
    input  logic       [ GCL_CNT_W-1:0] i_active_count,

    // Owners of the active list's last slot and the new list's first slot
    input owner_t i_act_tail,
    input owner_t i_new_head,

    // Outputs of the current cycle
    output logic [ 7:0] o_gate,
    output logic        o_hold,
    output logic [15:0] o_close_sched,
    output logic [15:0] o_close_other
);

  localparam logic [POS_W:0] CYCLE = EX_CYCLE;
  localparam int unsigned D_W = EX_D_W;

  typedef enum logic [3:0] {
    EX_IDLE,
    EX_WAIT,
    EX_PROBE,
    EX_FETCH,
    EX_INIT,
    EX_INIT2,
    EX_SEEK,
    EX_RUN,
    EX_HOLD
  } ex_mode_e;

  // Mode and list window
  ex_mode_e                   mode_r;
  logic                       act_r;
  logic       [GCL_CNT_W-1:0] count_r;
  gcl_entry_t                 current_r;
  gcl_entry_t                 next_r;
  gcl_entry_t                 second_r;
  gcl_entry_t                 third_r;
  logic       [          7:0] next_index_r;
  logic       [          7:0] second_index_r;
  logic       [          7:0] third_index_r;
  logic                       next_valid_r;
  logic                       second_valid_r;
  logic                       third_valid_r;

  function automatic logic [7:0] next_idx(input logic [7:0] i, input logic [GCL_CNT_W-1:0] c);
    return ({1'b0, i} == c - GCL_CNT_W'(1)) ? 8'd0 : i + 8'd1;
  endfunction

  // New list preparation
  gcl_entry_t                     new_entry0_r;
  gcl_entry_t                     new_entry1_r;
  gcl_entry_t                     new_entry2_r;
  gcl_entry_t                     new_entry3_r;
  logic           [GCL_CNT_W-1:0] new_count_r;
  logic           [      POS_W:0] new_entry0_length_r;
  window_t                        new_window_r;
  limits_t                        new_limits_r;
  close_offsets_t                 new_offsets_sched_r;
  close_offsets_t                 new_offsets_other_r;
  logic           [         16:0] extend_sched_r;
  logic           [         16:0] extend_other_r;
  logic           [         15:0] close_sched_swap;
  logic           [         15:0] close_other_swap;
  logic           [         15:0] close_sched_cap;
  logic           [         15:0] close_other_cap;
  logic                           new_hold;
  logic                           lead_done;

  sag_port_exec_switch u_switch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sched            (i_sched),
      .i_new_sched        (i_new_sched),
      .i_active           (act_r),
      .i_next_pos_end     (i_next_pos_end),
      .i_next_dist_bnd    (i_next_dist_bnd),
      .i_fetch_new        (i_fetch_new),
      .i_fetch_stop       (i_fetch_stop),
      .i_lead_from        (i_lead_from),
      .o_new_en           (o_new_en),
      .o_new_addr         (o_new_addr),
      .i_new_data         (i_new_data),
      .i_shadow_count     (i_shadow_count),
      .i_act_tail         (i_act_tail),
      .i_new_head         (i_new_head),
      .o_new_entry0       (new_entry0_r),
      .o_new_entry1       (new_entry1_r),
      .o_new_entry2       (new_entry2_r),
      .o_new_entry3       (new_entry3_r),
      .o_new_count        (new_count_r),
      .o_new_entry0_length(new_entry0_length_r),
      .o_new_window       (new_window_r),
      .o_new_limits       (new_limits_r),
      .o_new_offsets_sched(new_offsets_sched_r),
      .o_new_offsets_other(new_offsets_other_r),
      .o_extend_sched     (extend_sched_r),
      .o_extend_other     (extend_other_r),
      .o_close_sched_swap (close_sched_swap),
      .o_close_other_swap (close_other_swap),
      .o_close_sched_cap  (close_sched_cap),
      .o_close_other_cap  (close_other_cap),
      .o_new_hold         (new_hold),
      .o_lead_done        (lead_done)
  );

  // Live window precompute
  window_t                    window_r;
  limits_t                    limits_r;
  close_offsets_t             offsets_sched_r;
  close_offsets_t             offsets_other_r;
  logic                       window_valid_r;
  logic                       limits_valid_r;
  logic                       offsets_valid_r;

  // Countdowns and state
  logic signed    [  D_W-1:0] to_start_r;
  logic signed    [  D_W-1:0] to_rise_r;
  logic                       rise_pend_r;
  logic           [      7:0] st_gate_r;
  logic                       st_hold_r;

  // Lookup
  logic           [POS_W-1:0] q_r;
  logic           [      7:0] j_r;
  logic           [      2:0] bit_r;
  logic                       phase_r;
  logic           [      2:0] fcnt_r;
  logic           [      7:0] fidx_r;
  logic                       frd_r;
  logic           [      2:0] fdst_r;
  logic                       run_rd_r;
  logic                       run_req_r;
  logic signed    [  D_W-1:0] seek_to_start_r;
  logic signed    [  D_W-1:0] seek_to_rise_r;

  logic           [      7:0] cand;
  assign cand = j_r | (8'd1 << bit_r);

  // Count down to the next event of the next output cycle
  logic signed [D_W-1:0] start_ahead;
  logic signed [D_W-1:0] rise_ahead;
  logic signed [D_W-1:0] next_start_ahead;
  logic signed [D_W-1:0] next_rise_ahead;
  logic                  entry_starts;
  logic                  hold_rises;
  logic                  stepping;
  logic                  window_changes;
  logic signed [D_W-1:0] to_start_nxt;
  logic signed [D_W-1:0] to_rise_nxt;
  logic                  rise_pend_nxt;
  logic        [    7:0] st_gate_nxt;
  logic                  st_hold_nxt;
  logic                  swap_now;
  logic                  quiet_now;

  // Mode decodes
  //
  // Keep the decodes in registers of their own beside mode_r, because they select the countdown
  // updates, which leave no time for a compare of the mode.
  logic                  stepping_r;
  logic                  ready_r;
  logic                  run_r;
  logic                  init_r;
  logic                  init2_r;
  logic                  seek_start;
  logic                  seek_done;

  assign stepping  = stepping_r;
  assign swap_now  = i_next_swap && !i_next_quiet && ready_r;
  assign quiet_now = i_next_swap && i_next_quiet;

  // Subtract the increment from the low byte alone, and let its borrow select the upper part
  // or the upper part less one. The increment arrives late from the cycle timer, so this
  // keeps it off the long carry chain.
  function automatic logic [D_W-1:0] less_inc(input logic [D_W-1:0] x, input logic [7:0] inc);
    logic [8:0] low;
    logic [D_W-9:0] high_less;
    low       = {1'b0, x[7:0]} - {1'b0, inc};
    high_less = x[D_W-1:8] - (D_W - 8)'(1);
    return {low[8] ? high_less : x[D_W-1:8], low[7:0]};
  endfunction

  logic [D_W-1:0] next_start_sum;
  logic [D_W-1:0] next_rise_sum;

  assign next_start_sum = to_start_r + D_W'(window_r.next_length);
  assign next_rise_sum  = to_start_r + D_W'(window_r.next_rise);

  always_comb begin
    start_ahead      = less_inc(to_start_r, i_next_inc);
    rise_ahead       = less_inc(to_rise_r, i_next_inc);
    next_start_ahead = less_inc(next_start_sum, i_next_inc);
    next_rise_ahead  = less_inc(next_rise_sum, i_next_inc);

    // Let an entry start in the seek wait for the close offsets of the new window, which it
    // shifts
    entry_starts     = stepping && start_ahead[D_W-1] && window_valid_r && offsets_valid_r;
    hold_rises       = stepping && rise_pend_r && rise_ahead[D_W-1] && !entry_starts;

    to_start_nxt     = start_ahead;
    to_rise_nxt      = rise_ahead;
    rise_pend_nxt    = rise_pend_r;
    st_gate_nxt      = st_gate_r;
    st_hold_nxt      = st_hold_r;
    if (entry_starts) begin
      to_start_nxt  = next_start_ahead;
      to_rise_nxt   = next_rise_ahead;
      rise_pend_nxt = next_r.rise;
      st_gate_nxt   = next_r.gate;
      st_hold_nxt   = next_r.hold;
    end else if (hold_rises) begin
      rise_pend_nxt = 1'b0;
      st_hold_nxt   = 1'b1;
    end

  end

  // Entry registers change at the end of this cycle
  assign window_changes = entry_starts || swap_now || frd_r || run_rd_r || init_r;

  assign seek_start = i_seek && (act_r || i_next_swap);
  assign seek_done = !to_start_nxt[D_W-1] && !(rise_pend_nxt && to_rise_nxt[D_W-1])
      && offsets_valid_r && !entry_starts;

  // Keep the outputs from a freeze until the seek, where the lookup takes over
  logic freeze_r;
  logic frozen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r <= 1'b0;
    end else begin
      freeze_r <= i_freeze || (freeze_r && !i_seek);
    end
  end

  assign frozen = i_freeze || freeze_r;

  // Follow the mode transitions that the decodes tell apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stepping_r <= 1'b0;
      ready_r    <= 1'b1;
      run_r      <= 1'b0;
      init_r     <= 1'b0;
      init2_r    <= 1'b0;
    end else if (seek_start) begin
      stepping_r <= 1'b0;
      ready_r    <= 1'b0;
      run_r      <= 1'b0;
      init_r     <= 1'b0;
      init2_r    <= 1'b0;
    end else if (swap_now) begin
      stepping_r <= 1'b1;
      ready_r    <= 1'b1;
      run_r      <= 1'b1;
      init_r     <= 1'b0;
      init2_r    <= 1'b0;
    end else if (quiet_now) begin
      stepping_r <= 1'b0;
      ready_r    <= 1'b0;
      run_r      <= 1'b0;
      init_r     <= 1'b0;
      init2_r    <= 1'b0;
    end else begin
      init_r  <= (mode_r == EX_FETCH) && (fcnt_r == 3'd4);
      init2_r <= init_r;
      if (init2_r) begin
        stepping_r <= 1'b1;
      end
      if ((mode_r == EX_SEEK) && seek_done) begin
        ready_r <= 1'b1;
        run_r   <= 1'b1;
      end
    end
  end

  // Sequence the modes, the lookup and the entry fetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= EX_IDLE;
      act_r          <= 1'b0;
      count_r        <= '0;
      next_valid_r   <= 1'b0;
      second_valid_r <= 1'b0;
      third_valid_r  <= 1'b0;
      phase_r        <= 1'b0;
      bit_r          <= '0;
      fcnt_r         <= '0;
      frd_r          <= 1'b0;
      run_rd_r       <= 1'b0;
      run_req_r      <= 1'b0;
    end else begin
      frd_r    <= 1'b0;
      run_rd_r <= 1'b0;
      if (i_next_swap) begin
        act_r   <= 1'b1;
        count_r <= new_count_r;
      end

      // Load fetched entries into the window
      if (frd_r) begin
        unique case (fdst_r)
          3'd0: current_r <= i_act_data;
          3'd1: begin
            next_r <= i_act_data;
            next_valid_r <= 1'b1;
          end
          3'd2: begin
            second_r <= i_act_data;
            second_valid_r <= 1'b1;
          end
          default: begin
            third_r <= i_act_data;
            third_valid_r <= 1'b1;
          end
        endcase
      end
      if (run_rd_r) begin
        third_r <= i_act_data;
        third_valid_r <= 1'b1;
      end
      run_req_r <= 1'b0;

      if (seek_start) begin
        mode_r    <= EX_WAIT;
        bit_r     <= 3'd2;
        run_req_r <= 1'b0;
      end else begin
        unique case (mode_r)
          EX_IDLE: begin
            if (swap_now) begin
              mode_r <= EX_RUN;
            end
          end
          EX_WAIT: begin
            if (bit_r == '0) begin
              mode_r  <= EX_PROBE;
              bit_r   <= 3'd7;
              phase_r <= 1'b0;
              j_r     <= '0;
              q_r     <= i_seek_pos;
            end else begin
              bit_r <= bit_r - 3'd1;
            end
          end
          EX_PROBE: begin
            phase_r <= !phase_r;
            if (phase_r) begin
              if ({1'b0, cand} < count_r && i_act_data.start_ns <= q_r) begin
                j_r <= cand;
              end
              if (bit_r == '0) begin
                mode_r <= EX_FETCH;
                fcnt_r <= '0;
                next_valid_r <= 1'b0;
                second_valid_r <= 1'b0;
                third_valid_r <= 1'b0;
              end else begin
                bit_r <= bit_r - 3'd1;
              end
            end
          end
          EX_FETCH: begin
            if (fcnt_r == '0) begin
              fidx_r <= next_idx(j_r, count_r);
              next_index_r <= next_idx(j_r, count_r);
            end else begin
              fidx_r <= next_idx(fidx_r, count_r);
            end
            if (fcnt_r == 3'd2) second_index_r <= fidx_r;
            if (fcnt_r == 3'd3) third_index_r <= fidx_r;
            frd_r  <= fcnt_r <= 3'd3;
            fdst_r <= fcnt_r;
            fcnt_r <= fcnt_r + 3'd1;
            if (fcnt_r == 3'd4) begin
              mode_r <= EX_INIT;
            end
          end
          EX_INIT:  mode_r <= EX_INIT2;
          EX_INIT2: mode_r <= EX_SEEK;
          EX_SEEK: begin
            if (seek_done) begin
              mode_r <= EX_RUN;
            end
          end
          default:  ;
        endcase

        // Shift the window at an entry start and fetch the entry after it
        if (entry_starts) begin
          current_r      <= next_r;
          next_r         <= second_r;
          second_r       <= third_r;
          next_valid_r   <= second_valid_r;
          second_valid_r <= third_valid_r;
          third_valid_r  <= 1'b0;
          next_index_r   <= second_index_r;
          second_index_r <= third_index_r;
          third_index_r  <= next_idx(third_index_r, count_r);
          run_req_r      <= 1'b1;
        end
        if (run_req_r) begin
          run_rd_r <= 1'b1;
        end

        // Stop on the old list until the seek of the resynchronization
        if (quiet_now) begin
          mode_r    <= EX_HOLD;
          run_req_r <= 1'b0;
          run_rd_r  <= 1'b0;
        end

        // Switch to entry 0 of the new list
        if (swap_now) begin
          mode_r         <= EX_RUN;
          current_r      <= new_entry0_r;
          next_r         <= new_entry1_r;
          second_r       <= new_entry2_r;
          third_r        <= new_entry3_r;
          next_valid_r   <= 1'b1;
          second_valid_r <= 1'b1;
          third_valid_r  <= 1'b1;
          next_index_r   <= small_mod(2'd1, new_count_r);
          second_index_r <= small_mod(2'd2, new_count_r);
          third_index_r  <= small_mod(2'd3, new_count_r);
          run_req_r      <= 1'b0;
          run_rd_r       <= 1'b0;
        end
      end
    end
  end

  // Read the active list for probes and fetches
  always_comb begin
    o_act_en   = 1'b0;
    o_act_addr = '0;
    if (mode_r == EX_PROBE && !phase_r) begin
      o_act_en   = 1'b1;
      o_act_addr = ({1'b0, cand} < count_r) ? cand : 8'd0;
    end else if (mode_r == EX_FETCH && fcnt_r <= 3'd3) begin
      o_act_en   = 1'b1;
      o_act_addr = (fcnt_r == '0) ? j_r : fidx_r;
    end else if (run_req_r) begin
      o_act_en   = 1'b1;
      o_act_addr = third_index_r;
    end
  end

  // Precompute lengths, caps and close offsets in three stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r  <= 1'b0;
      limits_valid_r  <= 1'b0;
      offsets_valid_r <= 1'b0;
    end else begin
      window_valid_r <= next_valid_r && second_valid_r && third_valid_r && !window_changes
          && (mode_r != EX_FETCH);
      limits_valid_r <= window_valid_r && !window_changes;
      if (swap_now) begin
        window_valid_r  <= 1'b1;
        limits_valid_r  <= 1'b1;
        offsets_valid_r <= 1'b1;
      end else if (entry_starts || (limits_valid_r && !window_changes)) begin
        offsets_valid_r <= 1'b1;
      end else if (mode_r == EX_FETCH || mode_r == EX_PROBE) begin
        offsets_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap_now) begin
      window_r <= new_window_r;
      limits_r <= new_limits_r;
      offsets_sched_r <= new_offsets_sched_r;
      offsets_other_r <= new_offsets_other_r;
    end else begin
      // Measure the window, then clamp and cap it
      window_r <= window_of(
          current_r,
          next_r,
          second_r,
          third_r,
          next_index_r == '0,
          second_index_r == '0,
          third_index_r == '0,
          i_sched
      );
      limits_r <= limits_of(window_r, extend_sched_r, extend_other_r);

      // Shift the offsets at an entry start, or take them from the settled window
      if (entry_starts) begin
        offsets_sched_r.closed_current       <= offsets_sched_r.closed_next;
        offsets_sched_r.close_current        <= offsets_sched_r.close_second;
        offsets_sched_r.close_current_capped <= offsets_sched_r.close_second_capped;
        offsets_other_r.closed_current       <= offsets_other_r.closed_next;
        offsets_other_r.close_current        <= offsets_other_r.close_second;
        offsets_other_r.close_current_capped <= offsets_other_r.close_second_capped;
      end else if (limits_valid_r && !window_changes) begin
        offsets_sched_r <= close_offsets_of(
            limits_r.open_sched, limits_r, limits_r.next_cap_sched, limits_r.second_cap_sched
        );
        offsets_other_r <= close_offsets_of(
            limits_r.open_other, limits_r, limits_r.next_cap_other, limits_r.second_cap_other
        );
      end
    end
  end

  // Update the countdowns, the state and the lookup result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_pend_r <= 1'b0;
      st_gate_r   <= '0;
      st_hold_r   <= 1'b0;
      to_start_r  <= '0;
      to_rise_r   <= '0;
    end else if (swap_now) begin
      st_gate_r   <= new_entry0_r.gate;
      st_hold_r   <= new_entry0_r.hold || (new_entry0_r.rise && new_entry0_r.rise_ns < i_next_pos1);
      rise_pend_r <= new_entry0_r.rise && new_entry0_r.rise_ns >= i_next_pos1;
      to_start_r  <= D_W'(new_entry0_length_r) - D_W'(i_next_pos1);
      to_rise_r   <= D_W'(new_entry0_r.rise_ns) - D_W'(i_next_pos1);
    end else if (init_r) begin
      st_gate_r       <= current_r.gate;
      st_hold_r       <= current_r.hold || (current_r.rise && current_r.rise_ns <= q_r);
      rise_pend_r     <= current_r.rise && current_r.rise_ns > q_r;
      seek_to_start_r <= D_W'(next_index_r == '0 ? CYCLE : {1'b0, next_r.start_ns}) - D_W'(q_r);
      seek_to_rise_r  <= D_W'(current_r.rise_ns) - D_W'(q_r);
    end else if (init2_r) begin
      to_start_r <= seek_to_start_r - D_W'(i_trav);
      to_rise_r  <= seek_to_rise_r - D_W'(i_trav);
    end else if (stepping) begin
      to_start_r  <= to_start_nxt;
      to_rise_r   <= to_rise_nxt;
      rise_pend_r <= rise_pend_nxt;
      st_gate_r   <= st_gate_nxt;
      st_hold_r   <= st_hold_nxt;
    end
  end

  // Form the close times of the next cycle
  function automatic logic [15:0] pick(input logic select, input logic [15:0] when_set,
                                       input logic [15:0] when_clear);
    return ({16{select}} & when_set) | ({16{!select}} & when_clear);
  endfunction

  logic [15:0] close_sched_run;
  logic [15:0] close_other_run;

  always_comb begin
    logic [15:0] sched_next;
    logic [15:0] sched_current;
    logic [15:0] other_next;
    logic [15:0] other_current;
    logic [15:0] sched_next_capped;
    logic [15:0] sched_current_capped;
    logic [15:0] other_next_capped;
    logic [15:0] other_current_capped;
    logic [15:0] sched_starting;
    logic [15:0] sched_running;
    logic [15:0] other_starting;
    logic [15:0] other_running;

    // Count each offset set from the next entry start, zero where the group is closed
    sched_next = offsets_sched_r.closed_next ? 16'd0 :
        close16(to_start_r, offsets_sched_r.close_next);
    sched_next_capped = offsets_sched_r.closed_next ? 16'd0 :
        close16(to_start_r, offsets_sched_r.close_next_capped);
    sched_current = offsets_sched_r.closed_current ? 16'd0 :
        close16(to_start_r, offsets_sched_r.close_current);
    sched_current_capped = offsets_sched_r.closed_current ? 16'd0 :
        close16(to_start_r, offsets_sched_r.close_current_capped);
    other_next = offsets_other_r.closed_next ? 16'd0 :
        close16(to_start_r, offsets_other_r.close_next);
    other_next_capped = offsets_other_r.closed_next ? 16'd0 :
        close16(to_start_r, offsets_other_r.close_next_capped);
    other_current = offsets_other_r.closed_current ? 16'd0 :
        close16(to_start_r, offsets_other_r.close_current);
    other_current_capped = offsets_other_r.closed_current ? 16'd0 :
        close16(to_start_r, offsets_other_r.close_current_capped);

    // Take the set of the entry that runs in the next cycle, capped once a switch is decided
    //
    // Select with AND and OR rather than a multiplexer, because synthesis otherwise moves the
    // late entry start and decision ahead of the adders to share them, which left this path
    // 330 ps short with ideal clocks.
    sched_starting = pick(i_next_decided, sched_next_capped, sched_next);
    sched_running = pick(i_next_decided, sched_current_capped, sched_current);
    other_starting = pick(i_next_decided, other_next_capped, other_next);
    other_running = pick(i_next_decided, other_current_capped, other_current);
    close_sched_run = pick(entry_starts, sched_starting, sched_running);
    close_other_run = pick(entry_starts, other_starting, other_running);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gate        <= '0;
      o_hold        <= 1'b0;
      o_close_sched <= 16'hFFFF;
      o_close_other <= 16'hFFFF;
    end else if (i_next_safe) begin
      o_gate        <= i_safe_gates;
      o_hold        <= 1'b0;
      o_close_sched <= 16'hFFFF;
      o_close_other <= 16'hFFFF;
    end else if (frozen) begin
      // Keep the gates and hold also through a swap, which the lookup places on the new list
      o_close_sched <= '0;
      o_close_other <= '0;
    end else if (swap_now) begin
      o_gate <= new_entry0_r.gate;
      o_hold <= new_entry0_r.hold || (new_entry0_r.rise && new_entry0_r.rise_ns < i_next_pos1);
      o_close_sched <= close_sched_swap;
      o_close_other <= close_other_swap;
    end else if (quiet_now) begin
      // Keep the gates and hold through a swap inside a resynchronization, which the lookup
      // places on the new list
      o_close_sched <= '0;
      o_close_other <= '0;
    end else if (!act_r) begin
      o_gate        <= i_dflt;
      o_hold        <= i_next_decided && new_hold;
      o_close_sched <= i_next_decided ? close_sched_cap : 16'hFFFF;
      o_close_other <= i_next_decided ? close_other_cap : 16'hFFFF;
    end else if (!run_r) begin
      // Hold the gates while seeking and report closed groups, so no frame starts on a stale
      // countdown
      o_close_sched <= '0;
      o_close_other <= '0;
    end else begin
      o_gate        <= st_gate_nxt;
      o_hold        <= st_hold_nxt || (i_next_decided && new_hold);
      o_close_sched <= close_sched_run;
      o_close_other <= close_other_run;
    end
  end

  assign o_ready = ready_r;

`ifndef SYNTHESIS
  // Registered decodes match the mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stepping_r == ((mode_r == EX_RUN) || (mode_r == EX_SEEK)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r == ((mode_r == EX_RUN) || (mode_r == EX_IDLE)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r == (mode_r == EX_RUN));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_r == (mode_r == EX_INIT));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init2_r == (mode_r == EX_INIT2));

  // Countdown never passes an event while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_r == EX_RUN && !i_seek && !swap_now) |-> !(start_ahead[D_W-1] && !window_valid_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_r == EX_RUN) |-> !to_start_r[D_W-1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mode_r == EX_RUN) |-> offsets_valid_r);

  // Lookup and seek finish within their bound of the last seek start
  //
  // A second step during a lookup starts it again, so the count begins anew there.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      not ((mode_r != EX_RUN && mode_r != EX_IDLE && mode_r != EX_HOLD && !seek_start) [*56]));

  // Outputs stay put from a swap inside a resynchronization until its seek
  logic hold_still;
  assign hold_still = (quiet_now || mode_r == EX_HOLD) && !i_next_safe;
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_still |=> $stable(o_gate));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_still |=> $stable(o_hold));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == EX_HOLD && !i_seek |=> mode_r == EX_HOLD);

  // Outputs stay put with both times until close at zero while frozen
  logic freeze_still;
  assign freeze_still = frozen && !i_next_safe;
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freeze_still |=> $stable(o_gate));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freeze_still |=> $stable(o_hold));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      freeze_still |=> o_close_sched == '0 && o_close_other == '0);

  // One event per cycle while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_r == EX_RUN && entry_starts) |-> !to_start_nxt[D_W-1]);

  // New list lead known before the decision
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_next_decided |-> lead_done);

  // Active count follows the switch
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (act_r && $past(
      act_r, 2
  ) && !$past(
      i_next_swap
  ) && !$past(
      i_next_swap, 2
  )) |-> count_r == i_active_count);
`endif

endmodule
