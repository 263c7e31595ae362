// Port executor, new list preparation

module sag_port_exec_switch
  import sag_pkg::*;
  import sag_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Scheduled classes of the active and the new list
    input logic [7:0] i_sched,
    input logic [7:0] i_new_sched,

    // Cycle timer, values for the next output cycle
    input logic [POS_W:0] i_next_pos_end,
    input logic [   16:0] i_next_dist_bnd,

    // Switchover
    input logic             i_fetch_new,
    input logic             i_fetch_stop,
    input logic [POS_W-1:0] i_lead_from,

    // New list reads, one cycle latency
    output logic                        o_new_en,
    output logic       [GCL_ADDR_W-1:0] o_new_addr,
    input  gcl_entry_t                  i_new_data,
    input  logic       [ GCL_CNT_W-1:0] i_shadow_count,

    // Owners of the active list's last slot and the new list's first slot
    input owner_t i_act_tail,
    input owner_t i_new_head,

    // First entries and window of the new list as it stands right after the switch
    output gcl_entry_t                 o_ne0,
    output gcl_entry_t                 o_ne1,
    output gcl_entry_t                 o_ne2,
    output gcl_entry_t                 o_ne3,
    output logic       [GCL_CNT_W-1:0] o_ncount,
    output logic       [      POS_W:0] o_ne1_eff,
    output pre_a_t                     o_new_a,
    output pre_c_t                     o_new_c,
    output grp_t                       o_new_bs,
    output grp_t                       o_new_bo,
    output logic       [         16:0] o_y_s,
    output logic       [         16:0] o_y_o,

    // Values for the next output cycle while a switch is decided
    output logic [15:0] o_cs_sw,
    output logic [15:0] o_co_sw,
    output logic [15:0] o_cs_pre,
    output logic [15:0] o_co_pre,
    output logic        o_new_hold,
    output logic        o_lead_done
);

  // Fetch entries 0 to 3 of the new list
  gcl_entry_t                 ne0_r;
  gcl_entry_t                 ne1_r;
  gcl_entry_t                 ne2_r;
  gcl_entry_t                 ne3_r;
  logic       [GCL_CNT_W-1:0] ncount_r;
  logic       [          2:0] nf_cnt_r;
  logic       [          1:0] nf_dst_r;
  logic                       nf_rd_r;
  logic                       nf_en;

  assign nf_en = nf_cnt_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nf_cnt_r <= '0;
      nf_rd_r  <= 1'b0;
      nf_dst_r <= '0;
    end else begin
      if (i_fetch_stop) begin
        nf_cnt_r <= '0;
      end else if (i_fetch_new) begin
        nf_cnt_r <= 3'd1;
      end else if (nf_en) begin
        nf_cnt_r <= (nf_cnt_r == 3'd4) ? 3'd0 : nf_cnt_r + 3'd1;
      end
      nf_rd_r  <= nf_en && !i_fetch_stop;
      nf_dst_r <= nf_cnt_r[1:0] - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_new) begin
      ncount_r <= i_shadow_count;
    end
    if (nf_rd_r) begin
      unique case (nf_dst_r)
        2'd0:    ne0_r <= i_new_data;
        2'd1:    ne1_r <= i_new_data;
        2'd2:    ne2_r <= i_new_data;
        default: ne3_r <= i_new_data;
      endcase
    end
  end

  // Walk the new list back over the hold run that reaches its end
  //
  // Only that run leads into entry 0, because the earlier hold requests of the list belong to
  // windows of the hypercycle before the switch, which runs on the old list. The walk reads on
  // every other cycle only, so a read-back of the shadow list still gets a free cycle within
  // its wait limit.
  logic                  wk_busy_r;
  logic                  wk_phase_r;
  logic [GCL_ADDR_W-1:0] wk_idx_r;
  logic [       POS_W:0] wk_end_r;
  logic [     POS_W-1:0] lead_r;
  logic                  lead_any_r;
  logic                  wk_fin_r;
  logic                  lead_done_r;
  logic [     POS_W-1:0] lead_pos_r;
  logic                  wk_en;
  logic                  head_hold;
  logic [     POS_W-1:0] wk_from;
  logic                  wk_asks;
  logic                  wk_whole;

  assign wk_en     = wk_busy_r && !wk_phase_r;
  assign head_hold = ne0_r.hold || (ne0_r.rise && ne0_r.rise_ns == '0);

  // Find where the entry read asks for hold, and whether it asks from its start to its end
  always_comb begin
    wk_from  = (i_new_data.hold || i_new_data.rise_ns < i_new_data.start_ns) ?
        i_new_data.start_ns : i_new_data.rise_ns;
    wk_asks = (i_new_data.hold || i_new_data.rise) && {1'b0, wk_from} < wk_end_r;
    wk_whole = wk_asks && wk_from == i_new_data.start_ns;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wk_busy_r   <= 1'b0;
      wk_phase_r  <= 1'b0;
      wk_fin_r    <= 1'b0;
      lead_any_r  <= 1'b0;
      lead_done_r <= 1'b0;
    end else if (i_fetch_stop || i_fetch_new) begin
      wk_busy_r   <= 1'b0;
      wk_fin_r    <= 1'b0;
      lead_any_r  <= 1'b0;
      lead_done_r <= 1'b0;
    end else if (nf_cnt_r == 3'd4) begin
      // Skip the walk when the new list releases hold at its start
      lead_done_r <= 1'b0;
      wk_busy_r   <= head_hold;
      wk_fin_r    <= !head_hold;
      wk_phase_r  <= 1'b0;
      wk_idx_r    <= 8'(ncount_r - GCL_CNT_W'(1));
      wk_end_r    <= EX_CYCLE;
    end else if (wk_fin_r) begin
      wk_fin_r    <= 1'b0;
      lead_done_r <= 1'b1;
    end else if (wk_busy_r) begin
      wk_phase_r <= !wk_phase_r;
      if (wk_phase_r) begin
        if (wk_asks) begin
          lead_r     <= wk_from;
          lead_any_r <= 1'b1;
        end

        // Stop where the run begins, at the threshold or at entry 0
        if (!wk_whole || i_new_data.start_ns <= i_lead_from || wk_idx_r == '0) begin
          wk_busy_r <= 1'b0;
          wk_fin_r  <= 1'b1;
        end else begin
          wk_idx_r <= wk_idx_r - 8'd1;
          wk_end_r <= {1'b0, i_new_data.start_ns};
        end
      end
    end
  end

  // Raise hold no earlier than the threshold, known the cycle after the walk ends
  always_ff @(posedge i_clk) begin
    lead_pos_r <= (lead_r < i_lead_from) ? i_lead_from : lead_r;
  end

  assign o_new_hold  = lead_any_r && lead_done_r && ({1'b0, lead_pos_r} < i_next_pos_end);
  assign o_lead_done = lead_done_r;

  assign o_new_en    = nf_en || wk_en;
  always_comb begin
    unique case (nf_cnt_r)
      3'd1: o_new_addr = '0;
      3'd2: o_new_addr = small_mod(2'd1, ncount_r);
      3'd3: o_new_addr = small_mod(2'd2, ncount_r);
      3'd4: o_new_addr = small_mod(2'd3, ncount_r);
      default: o_new_addr = wk_idx_r;
    endcase
  end

  // Compare the owners of the two list ends
  //
  // The scheduled group may stay open past the boundary only where the window that holds the
  // last slot of the active list and the one that holds slot 0 of the new list belong to the
  // same stream. Otherwise a frame of the old list would run into another stream's window.
  logic same_owner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_owner_r <= 1'b0;
    end else begin
      same_owner_r <= i_act_tail.valid && (i_act_tail == i_new_head);
    end
  end

  // Precompute the window of the new list as it stands right after the switch
  pre_a_t           new_a_r;
  pre_c_t           new_c_r;
  grp_t             new_bs_r;
  grp_t             new_bo_r;
  logic   [   16:0] y_s_r;
  logic   [   16:0] y_o_r;
  logic   [   16:0] sw_off_s_r;
  logic   [   16:0] sw_off_o_r;
  logic   [POS_W:0] ne1_eff_r;

  always_ff @(posedge i_clk) begin
    logic [POS_W:0] e0_len;
    e0_len = (ncount_r == GCL_CNT_W'(1)) ? EX_CYCLE : {1'b0, ne1_r.start_ns};
    ne1_eff_r <= e0_len;
    y_s_r <= (same_owner_r && |(ne0_r.gate & i_sched)) ? clamp(EX_D_W'(e0_len)) : 17'd0;
    y_o_r <= |(ne0_r.gate & ~i_sched) ? clamp(EX_D_W'(e0_len)) : 17'd0;
    new_a_r <= pre_a(
        ne0_r,
        ne1_r,
        ne2_r,
        ne3_r,
        small_mod(
            2'd1, ncount_r
        ) == '0,
        small_mod(
            2'd2, ncount_r
        ) == '0,
        small_mod(
            2'd3, ncount_r
        ) == '0,
        i_new_sched
    );
    new_c_r <= pre_c(new_a_r, 17'd0, 17'd0);
    new_bs_r <= pre_b(new_c_r.open_s, new_c_r, EX_SAT, EX_SAT);
    new_bo_r <= pre_b(new_c_r.open_o, new_c_r, EX_SAT, EX_SAT);
    sw_off_s_r <= clamp(EX_D_W'(ne1_eff_r) + EX_D_W'(new_bs_r.off_nf));
    sw_off_o_r <= clamp(EX_D_W'(ne1_eff_r) + EX_D_W'(new_bo_r.off_nf));
  end

  assign o_ne0     = ne0_r;
  assign o_ne1     = ne1_r;
  assign o_ne2     = ne2_r;
  assign o_ne3     = ne3_r;
  assign o_ncount  = ncount_r;
  assign o_ne1_eff = ne1_eff_r;
  assign o_new_a   = new_a_r;
  assign o_new_c   = new_c_r;
  assign o_new_bs  = new_bs_r;
  assign o_new_bo  = new_bo_r;
  assign o_y_s     = y_s_r;
  assign o_y_o     = y_o_r;

  // Close times at the switch and before it
  always_comb begin
    o_cs_sw  = new_bs_r.c_nf ? 16'd0 : close16(EX_D_W'(i_next_dist_bnd), sw_off_s_r);
    o_co_sw  = new_bo_r.c_nf ? 16'd0 : close16(EX_D_W'(i_next_dist_bnd), sw_off_o_r);
    o_cs_pre = close16(EX_D_W'(i_next_dist_bnd), y_s_r);
    o_co_pre = close16(EX_D_W'(i_next_dist_bnd), y_o_r);
  end

`ifndef SYNTHESIS
  // Fetch and walk never read in the same cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(nf_en && wk_en));

  // Walk reads leave every other cycle free
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_en && !nf_en |=> !o_new_en);

  // No lead where the new list releases hold at its start
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead_done_r && !head_hold |-> !lead_any_r);

  // Walk ends within one read per entry
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not (wk_busy_r [* 2 * GCL_DEPTH + 2]));
`endif

endmodule
