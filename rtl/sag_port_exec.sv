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
  gcl_entry_t                 cur_r;
  gcl_entry_t                 n1_r;
  gcl_entry_t                 n2_r;
  gcl_entry_t                 n3_r;
  logic       [          7:0] idx1_r;
  logic       [          7:0] idx2_r;
  logic       [          7:0] idx3_r;
  logic                       v1_r;
  logic                       v2_r;
  logic                       v3_r;

  function automatic logic [7:0] next_idx(input logic [7:0] i, input logic [GCL_CNT_W-1:0] c);
    return ({1'b0, i} == c - GCL_CNT_W'(1)) ? 8'd0 : i + 8'd1;
  endfunction

  // New list preparation
  gcl_entry_t                 ne0_r;
  gcl_entry_t                 ne1_r;
  gcl_entry_t                 ne2_r;
  gcl_entry_t                 ne3_r;
  logic       [GCL_CNT_W-1:0] ncount_r;
  logic       [      POS_W:0] ne1_eff_r;
  pre_a_t                     new_a_r;
  pre_c_t                     new_c_r;
  grp_t                       new_bs_r;
  grp_t                       new_bo_r;
  logic       [         16:0] y_s_r;
  logic       [         16:0] y_o_r;
  logic       [         15:0] cs_sw;
  logic       [         15:0] co_sw;
  logic       [         15:0] cs_pre;
  logic       [         15:0] co_pre;
  logic                       new_hold;
  logic                       lead_done;

  sag_port_exec_switch u_switch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sched        (i_sched),
      .i_new_sched    (i_new_sched),
      .i_next_pos_end (i_next_pos_end),
      .i_next_dist_bnd(i_next_dist_bnd),
      .i_fetch_new    (i_fetch_new),
      .i_fetch_stop   (i_fetch_stop),
      .i_lead_from    (i_lead_from),
      .o_new_en       (o_new_en),
      .o_new_addr     (o_new_addr),
      .i_new_data     (i_new_data),
      .i_shadow_count (i_shadow_count),
      .i_act_tail     (i_act_tail),
      .i_new_head     (i_new_head),
      .o_ne0          (ne0_r),
      .o_ne1          (ne1_r),
      .o_ne2          (ne2_r),
      .o_ne3          (ne3_r),
      .o_ncount       (ncount_r),
      .o_ne1_eff      (ne1_eff_r),
      .o_new_a        (new_a_r),
      .o_new_c        (new_c_r),
      .o_new_bs       (new_bs_r),
      .o_new_bo       (new_bo_r),
      .o_y_s          (y_s_r),
      .o_y_o          (y_o_r),
      .o_cs_sw        (cs_sw),
      .o_co_sw        (co_sw),
      .o_cs_pre       (cs_pre),
      .o_co_pre       (co_pre),
      .o_new_hold     (new_hold),
      .o_lead_done    (lead_done)
  );

  // Live window precompute
  pre_a_t                  pa_r;
  pre_c_t                  pc_r;
  grp_t                    bs_r;
  grp_t                    bo_r;
  logic                    a_val_r;
  logic                    c_val_r;
  logic                    b_val_r;

  // Countdowns and state
  logic signed [  D_W-1:0] ds1_r;
  logic signed [  D_W-1:0] dr1_r;
  logic                    rise_pend_r;
  logic        [      7:0] st_gate_r;
  logic                    st_hold_r;

  // Lookup
  logic        [POS_W-1:0] q_r;
  logic        [      7:0] j_r;
  logic        [      2:0] bit_r;
  logic                    phase_r;
  logic        [      2:0] fcnt_r;
  logic        [      7:0] fidx_r;
  logic                    frd_r;
  logic        [      2:0] fdst_r;
  logic                    run_rd_r;
  logic                    run_req_r;
  logic signed [  D_W-1:0] ds0_r;
  logic signed [  D_W-1:0] dr0_r;

  logic        [      7:0] cand;
  assign cand = j_r | (8'd1 << bit_r);

  // Count down to the next event of the next output cycle
  logic signed [D_W-1:0] a_s;
  logic signed [D_W-1:0] a_r;
  logic signed [D_W-1:0] a_s_l1;
  logic signed [D_W-1:0] a_s_r1;
  logic                  fire_s;
  logic                  fire_r;
  logic                  stepping;
  logic                  chg;
  logic signed [D_W-1:0] ds1_nxt;
  logic signed [D_W-1:0] dr1_nxt;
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

  logic [D_W-1:0] s_l1_sum;
  logic [D_W-1:0] s_r1_sum;

  assign s_l1_sum = ds1_r + D_W'(pa_r.l1);
  assign s_r1_sum = ds1_r + D_W'(pa_r.r1);

  always_comb begin
    a_s           = less_inc(ds1_r, i_next_inc);
    a_r           = less_inc(dr1_r, i_next_inc);
    a_s_l1        = less_inc(s_l1_sum, i_next_inc);
    a_s_r1        = less_inc(s_r1_sum, i_next_inc);
    fire_s        = stepping && a_s[D_W-1] && a_val_r;
    fire_r        = stepping && rise_pend_r && a_r[D_W-1] && !fire_s;

    ds1_nxt       = a_s;
    dr1_nxt       = a_r;
    rise_pend_nxt = rise_pend_r;
    st_gate_nxt   = st_gate_r;
    st_hold_nxt   = st_hold_r;
    if (fire_s) begin
      ds1_nxt       = a_s_l1;
      dr1_nxt       = a_s_r1;
      rise_pend_nxt = n1_r.rise;
      st_gate_nxt   = n1_r.gate;
      st_hold_nxt   = n1_r.hold;
    end else if (fire_r) begin
      rise_pend_nxt = 1'b0;
      st_hold_nxt   = 1'b1;
    end

  end

  // Entry registers change at the end of this cycle
  assign chg = fire_s || swap_now || frd_r || run_rd_r || init_r;

  assign seek_start = i_seek && (act_r || i_next_swap);
  assign seek_done = !ds1_nxt[D_W-1] && !(rise_pend_nxt && dr1_nxt[D_W-1]) && b_val_r && !fire_s;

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
      mode_r    <= EX_IDLE;
      act_r     <= 1'b0;
      count_r   <= '0;
      v1_r      <= 1'b0;
      v2_r      <= 1'b0;
      v3_r      <= 1'b0;
      phase_r   <= 1'b0;
      bit_r     <= '0;
      fcnt_r    <= '0;
      frd_r     <= 1'b0;
      run_rd_r  <= 1'b0;
      run_req_r <= 1'b0;
    end else begin
      frd_r    <= 1'b0;
      run_rd_r <= 1'b0;
      if (i_next_swap) begin
        act_r   <= 1'b1;
        count_r <= ncount_r;
      end

      // Load fetched entries into the window
      if (frd_r) begin
        unique case (fdst_r)
          3'd0: cur_r <= i_act_data;
          3'd1: begin
            n1_r <= i_act_data;
            v1_r <= 1'b1;
          end
          3'd2: begin
            n2_r <= i_act_data;
            v2_r <= 1'b1;
          end
          default: begin
            n3_r <= i_act_data;
            v3_r <= 1'b1;
          end
        endcase
      end
      if (run_rd_r) begin
        n3_r <= i_act_data;
        v3_r <= 1'b1;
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
                v1_r   <= 1'b0;
                v2_r   <= 1'b0;
                v3_r   <= 1'b0;
              end else begin
                bit_r <= bit_r - 3'd1;
              end
            end
          end
          EX_FETCH: begin
            if (fcnt_r == '0) begin
              fidx_r <= next_idx(j_r, count_r);
              idx1_r <= next_idx(j_r, count_r);
            end else begin
              fidx_r <= next_idx(fidx_r, count_r);
            end
            if (fcnt_r == 3'd2) idx2_r <= fidx_r;
            if (fcnt_r == 3'd3) idx3_r <= fidx_r;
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
        if (fire_s) begin
          cur_r     <= n1_r;
          n1_r      <= n2_r;
          n2_r      <= n3_r;
          v1_r      <= v2_r;
          v2_r      <= v3_r;
          v3_r      <= 1'b0;
          idx1_r    <= idx2_r;
          idx2_r    <= idx3_r;
          idx3_r    <= next_idx(idx3_r, count_r);
          run_req_r <= 1'b1;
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
          mode_r    <= EX_RUN;
          cur_r     <= ne0_r;
          n1_r      <= ne1_r;
          n2_r      <= ne2_r;
          n3_r      <= ne3_r;
          v1_r      <= 1'b1;
          v2_r      <= 1'b1;
          v3_r      <= 1'b1;
          idx1_r    <= small_mod(2'd1, ncount_r);
          idx2_r    <= small_mod(2'd2, ncount_r);
          idx3_r    <= small_mod(2'd3, ncount_r);
          run_req_r <= 1'b0;
          run_rd_r  <= 1'b0;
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
      o_act_addr = idx3_r;
    end
  end

  // Precompute lengths, caps and close offsets in three stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_val_r <= 1'b0;
      c_val_r <= 1'b0;
      b_val_r <= 1'b0;
    end else begin
      a_val_r <= v1_r && v2_r && v3_r && !chg && (mode_r != EX_FETCH);
      c_val_r <= a_val_r && !chg;
      if (swap_now) begin
        a_val_r <= 1'b1;
        c_val_r <= 1'b1;
        b_val_r <= 1'b1;
      end else if (fire_s || (c_val_r && !chg)) begin
        b_val_r <= 1'b1;
      end else if (mode_r == EX_FETCH || mode_r == EX_PROBE) begin
        b_val_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (swap_now) begin
      pa_r <= new_a_r;
      pc_r <= new_c_r;
      bs_r <= new_bs_r;
      bo_r <= new_bo_r;
    end else begin
      pa_r <= pre_a(cur_r, n1_r, n2_r, n3_r, idx1_r == '0, idx2_r == '0, idx3_r == '0, i_sched);
      pc_r <= pre_c(pa_r, y_s_r, y_o_r);
      if (fire_s) begin
        bs_r.c_nf       <= bs_r.c_f;
        bs_r.off_nf     <= bs_r.off_f2;
        bs_r.off_nf_cap <= bs_r.off_f2_cap;
        bo_r.c_nf       <= bo_r.c_f;
        bo_r.off_nf     <= bo_r.off_f2;
        bo_r.off_nf_cap <= bo_r.off_f2_cap;
      end else if (c_val_r && !chg) begin
        bs_r <= pre_b(pc_r.open_s, pc_r, pc_r.cap1_s, pc_r.cap2_s);
        bo_r <= pre_b(pc_r.open_o, pc_r, pc_r.cap1_o, pc_r.cap2_o);
      end
    end
  end

  // Update the countdowns, the state and the lookup result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rise_pend_r <= 1'b0;
      st_gate_r   <= '0;
      st_hold_r   <= 1'b0;
      ds1_r       <= '0;
      dr1_r       <= '0;
    end else if (swap_now) begin
      st_gate_r   <= ne0_r.gate;
      st_hold_r   <= ne0_r.hold || (ne0_r.rise && ne0_r.rise_ns < i_next_pos1);
      rise_pend_r <= ne0_r.rise && ne0_r.rise_ns >= i_next_pos1;
      ds1_r       <= D_W'(ne1_eff_r) - D_W'(i_next_pos1);
      dr1_r       <= D_W'(ne0_r.rise_ns) - D_W'(i_next_pos1);
    end else if (init_r) begin
      st_gate_r   <= cur_r.gate;
      st_hold_r   <= cur_r.hold || (cur_r.rise && cur_r.rise_ns <= q_r);
      rise_pend_r <= cur_r.rise && cur_r.rise_ns > q_r;
      ds0_r       <= D_W'(idx1_r == '0 ? CYCLE : {1'b0, n1_r.start_ns}) - D_W'(q_r);
      dr0_r       <= D_W'(cur_r.rise_ns) - D_W'(q_r);
    end else if (init2_r) begin
      ds1_r <= ds0_r - D_W'(i_trav);
      dr1_r <= dr0_r - D_W'(i_trav);
    end else if (stepping) begin
      ds1_r       <= ds1_nxt;
      dr1_r       <= dr1_nxt;
      rise_pend_r <= rise_pend_nxt;
      st_gate_r   <= st_gate_nxt;
      st_hold_r   <= st_hold_nxt;
    end
  end

  // Form the close times of the next cycle
  logic [15:0] cs_run;
  logic [15:0] co_run;

  always_comb begin
    logic [15:0] cs_f;
    logic [15:0] cs_nf;
    logic [15:0] co_f;
    logic [15:0] co_nf;
    logic [15:0] cs_fc;
    logic [15:0] cs_nfc;
    logic [15:0] co_fc;
    logic [15:0] co_nfc;
    cs_f   = bs_r.c_f ? 16'd0 : close16(ds1_r, bs_r.off_f);
    cs_fc  = bs_r.c_f ? 16'd0 : close16(ds1_r, bs_r.off_f_cap);
    cs_nf  = bs_r.c_nf ? 16'd0 : close16(ds1_r, bs_r.off_nf);
    cs_nfc = bs_r.c_nf ? 16'd0 : close16(ds1_r, bs_r.off_nf_cap);
    co_f   = bo_r.c_f ? 16'd0 : close16(ds1_r, bo_r.off_f);
    co_fc  = bo_r.c_f ? 16'd0 : close16(ds1_r, bo_r.off_f_cap);
    co_nf  = bo_r.c_nf ? 16'd0 : close16(ds1_r, bo_r.off_nf);
    co_nfc = bo_r.c_nf ? 16'd0 : close16(ds1_r, bo_r.off_nf_cap);
    if (fire_s) begin
      cs_run = i_next_decided ? cs_fc : cs_f;
      co_run = i_next_decided ? co_fc : co_f;
    end else begin
      cs_run = i_next_decided ? cs_nfc : cs_nf;
      co_run = i_next_decided ? co_nfc : co_nf;
    end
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
    end else if (swap_now) begin
      o_gate        <= ne0_r.gate;
      o_hold        <= ne0_r.hold || (ne0_r.rise && ne0_r.rise_ns < i_next_pos1);
      o_close_sched <= cs_sw;
      o_close_other <= co_sw;
    end else if (quiet_now) begin
      // Keep the gates and hold through a swap inside a resynchronization, which the lookup
      // places on the new list
      o_close_sched <= '0;
      o_close_other <= '0;
    end else if (!act_r) begin
      o_gate        <= i_dflt;
      o_hold        <= i_next_decided && new_hold;
      o_close_sched <= i_next_decided ? cs_pre : 16'hFFFF;
      o_close_other <= i_next_decided ? co_pre : 16'hFFFF;
    end else if (!run_r) begin
      // Hold the gates while seeking and report closed groups, so no frame starts on a stale
      // countdown
      o_close_sched <= '0;
      o_close_other <= '0;
    end else begin
      o_gate        <= st_gate_nxt;
      o_hold        <= st_hold_nxt || (i_next_decided && new_hold);
      o_close_sched <= cs_run;
      o_close_other <= co_run;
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
      (mode_r == EX_RUN && !i_seek && !swap_now) |-> !(a_s[D_W-1] && !a_val_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mode_r == EX_RUN) |-> !ds1_r[D_W-1]);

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

  // One event per cycle while running
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mode_r == EX_RUN && fire_s) |-> !ds1_nxt[D_W-1]);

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
