// Port executor, new list preparation

module sag_port_exec_switch
  import sag_pkg::*;
  import sag_exec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Scheduled classes of the active and the new list, and whether a list is active
    input logic [7:0] i_sched,
    input logic [7:0] i_new_sched,
    input logic       i_active,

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
    output gcl_entry_t                     o_new_entry0,
    output gcl_entry_t                     o_new_entry1,
    output gcl_entry_t                     o_new_entry2,
    output gcl_entry_t                     o_new_entry3,
    output logic           [GCL_CNT_W-1:0] o_new_count,
    output logic           [      POS_W:0] o_new_entry0_length,
    output window_t                        o_new_window,
    output limits_t                        o_new_limits,
    output close_offsets_t                 o_new_offsets_sched,
    output close_offsets_t                 o_new_offsets_other,
    output logic           [         16:0] o_extend_sched,
    output logic           [         16:0] o_extend_other,

    // Values for the next output cycle while a switch is decided
    output logic [15:0] o_close_sched_swap,
    output logic [15:0] o_close_other_swap,
    output logic [15:0] o_close_sched_cap,
    output logic [15:0] o_close_other_cap,
    output logic        o_new_hold,
    output logic        o_lead_done
);

  // Fetch entries 0 to 3 of the new list
  gcl_entry_t                 new_entry0_r;
  gcl_entry_t                 new_entry1_r;
  gcl_entry_t                 new_entry2_r;
  gcl_entry_t                 new_entry3_r;
  logic       [GCL_CNT_W-1:0] new_count_r;
  logic       [          2:0] fetch_count_r;
  logic       [          1:0] fetch_slot_r;
  logic                       fetch_read_r;
  logic                       fetch_en;

  assign fetch_en = fetch_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_count_r <= '0;
      fetch_read_r  <= 1'b0;
      fetch_slot_r  <= '0;
    end else begin
      if (i_fetch_stop) begin
        fetch_count_r <= '0;
      end else if (i_fetch_new) begin
        fetch_count_r <= 3'd1;
      end else if (fetch_en) begin
        fetch_count_r <= (fetch_count_r == 3'd4) ? 3'd0 : fetch_count_r + 3'd1;
      end
      fetch_read_r <= fetch_en && !i_fetch_stop;
      fetch_slot_r <= fetch_count_r[1:0] - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_new) begin
      new_count_r <= i_shadow_count;
    end
    if (fetch_read_r) begin
      unique case (fetch_slot_r)
        2'd0:    new_entry0_r <= i_new_data;
        2'd1:    new_entry1_r <= i_new_data;
        2'd2:    new_entry2_r <= i_new_data;
        default: new_entry3_r <= i_new_data;
      endcase
    end
  end

  // Walk the new list back over the hold run that reaches its end
  //
  // Only that run leads into entry 0, because the earlier hold requests of the list belong to
  // windows of the hypercycle before the switch, which runs on the old list. The walk reads on
  // every other cycle only, so a read-back of the shadow list still gets a free cycle within
  // its wait limit.
  logic                  walk_busy_r;
  logic                  walk_phase_r;
  logic [GCL_ADDR_W-1:0] walk_index_r;
  logic [       POS_W:0] walk_end_r;
  logic [     POS_W-1:0] lead_r;
  logic                  lead_any_r;
  logic                  walk_finish_r;
  logic                  lead_done_r;
  logic [     POS_W-1:0] lead_pos_r;
  logic                  walk_en;
  logic                  head_hold;
  logic [     POS_W-1:0] walk_from;
  logic                  walk_asks;
  logic                  walk_whole;

  assign walk_en   = walk_busy_r && !walk_phase_r;
  assign head_hold = new_entry0_r.hold || (new_entry0_r.rise && new_entry0_r.rise_ns == '0);

  // Find where the entry read asks for hold, and whether it asks from its start to its end
  always_comb begin
    walk_from = (i_new_data.hold || i_new_data.rise_ns < i_new_data.start_ns) ?
        i_new_data.start_ns : i_new_data.rise_ns;
    walk_asks = (i_new_data.hold || i_new_data.rise) && {1'b0, walk_from} < walk_end_r;
    walk_whole = walk_asks && walk_from == i_new_data.start_ns;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r   <= 1'b0;
      walk_phase_r  <= 1'b0;
      walk_finish_r <= 1'b0;
      lead_any_r    <= 1'b0;
      lead_done_r   <= 1'b0;
    end else if (i_fetch_stop || i_fetch_new) begin
      walk_busy_r   <= 1'b0;
      walk_finish_r <= 1'b0;
      lead_any_r    <= 1'b0;
      lead_done_r   <= 1'b0;
    end else if (fetch_count_r == 3'd4) begin
      // Skip the walk when the new list releases hold at its start
      lead_done_r   <= 1'b0;
      walk_busy_r   <= head_hold;
      walk_finish_r <= !head_hold;
      walk_phase_r  <= 1'b0;
      walk_index_r  <= 8'(new_count_r - GCL_CNT_W'(1));
      walk_end_r    <= EX_CYCLE;
    end else if (walk_finish_r) begin
      walk_finish_r <= 1'b0;
      lead_done_r   <= 1'b1;
    end else if (walk_busy_r) begin
      walk_phase_r <= !walk_phase_r;
      if (walk_phase_r) begin
        if (walk_asks) begin
          lead_r     <= walk_from;
          lead_any_r <= 1'b1;
        end

        // Stop where the run begins, at the threshold or at entry 0
        if (!walk_whole || i_new_data.start_ns <= i_lead_from || walk_index_r == '0) begin
          walk_busy_r   <= 1'b0;
          walk_finish_r <= 1'b1;
        end else begin
          walk_index_r <= walk_index_r - 8'd1;
          walk_end_r   <= {1'b0, i_new_data.start_ns};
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

  assign o_new_en    = fetch_en || walk_en;
  always_comb begin
    unique case (fetch_count_r)
      3'd1: o_new_addr = '0;
      3'd2: o_new_addr = small_mod(2'd1, new_count_r);
      3'd3: o_new_addr = small_mod(2'd2, new_count_r);
      3'd4: o_new_addr = small_mod(2'd3, new_count_r);
      default: o_new_addr = walk_index_r;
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
  window_t                  new_window_r;
  limits_t                  new_limits_r;
  close_offsets_t           new_offsets_sched_r;
  close_offsets_t           new_offsets_other_r;
  logic           [   16:0] extend_sched_r;
  logic           [   16:0] extend_other_r;
  logic           [   16:0] swap_offset_sched_r;
  logic           [   16:0] swap_offset_other_r;
  logic           [POS_W:0] new_entry0_length_r;

  logic           [POS_W:0] entry0_length;
  logic           [   16:0] entry0_time;
  logic           [    3:1] new_first;

  assign entry0_length = (new_count_r == GCL_CNT_W'(1)) ? EX_CYCLE : {1'b0, new_entry1_r.start_ns};
  assign entry0_time   = clamp(EX_D_W'(entry0_length));
  assign new_first[1]  = small_mod(2'd1, new_count_r) == '0;
  assign new_first[2]  = small_mod(2'd2, new_count_r) == '0;
  assign new_first[3]  = small_mod(2'd3, new_count_r) == '0;

  // Let the other classes run past the boundary only where the new list schedules none of them,
  // and never at the first switch after reset. They share one time until close, so a frame of
  // a class that only the new list schedules could otherwise reach its window at slot 0.
  logic other_may_extend;

  assign other_may_extend = i_active && ((i_new_sched & ~i_sched) == '0);

  always_ff @(posedge i_clk) begin
    // Extend each group of the active list by the time that entry 0 keeps it open
    new_entry0_length_r <= entry0_length;
    extend_sched_r <= (same_owner_r && |(new_entry0_r.gate & i_sched)) ? entry0_time : 17'd0;
    extend_other_r <= (other_may_extend && |(new_entry0_r.gate & ~i_sched)) ? entry0_time : 17'd0;

    // Measure the new window with no cap, since it starts at the boundary
    new_window_r <= window_of(
        new_entry0_r,
        new_entry1_r,
        new_entry2_r,
        new_entry3_r,
        new_first[1],
        new_first[2],
        new_first[3],
        i_new_sched
    );
    new_limits_r <= limits_of(new_window_r, 17'd0, 17'd0);
    new_offsets_sched_r <= close_offsets_of(new_limits_r.open_sched, new_limits_r, EX_SAT, EX_SAT);
    new_offsets_other_r <= close_offsets_of(new_limits_r.open_other, new_limits_r, EX_SAT, EX_SAT);

    // Count the offsets at the switch from the boundary rather than from entry 1
    swap_offset_sched_r <= clamp(
        EX_D_W'(new_entry0_length_r) + EX_D_W'(new_offsets_sched_r.close_current)
    );
    swap_offset_other_r <= clamp(
        EX_D_W'(new_entry0_length_r) + EX_D_W'(new_offsets_other_r.close_current)
    );
  end

  assign o_new_entry0        = new_entry0_r;
  assign o_new_entry1        = new_entry1_r;
  assign o_new_entry2        = new_entry2_r;
  assign o_new_entry3        = new_entry3_r;
  assign o_new_count         = new_count_r;
  assign o_new_entry0_length = new_entry0_length_r;
  assign o_new_window        = new_window_r;
  assign o_new_limits        = new_limits_r;
  assign o_new_offsets_sched = new_offsets_sched_r;
  assign o_new_offsets_other = new_offsets_other_r;
  assign o_extend_sched      = extend_sched_r;
  assign o_extend_other      = extend_other_r;

  // Close times at the switch and before it
  always_comb begin
    o_close_sched_swap = new_offsets_sched_r.closed_current ? 16'd0 :
        close16(EX_D_W'(i_next_dist_bnd), swap_offset_sched_r);
    o_close_other_swap = new_offsets_other_r.closed_current ? 16'd0 :
        close16(EX_D_W'(i_next_dist_bnd), swap_offset_other_r);
    o_close_sched_cap = close16(EX_D_W'(i_next_dist_bnd), extend_sched_r);
    o_close_other_cap = close16(EX_D_W'(i_next_dist_bnd), extend_other_r);
  end

`ifndef SYNTHESIS
  // Fetch and walk never read in the same cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch_en && walk_en));

  // Walk reads leave every other cycle free
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_en && !fetch_en |=> !o_new_en);

  // No lead where the new list releases hold at its start
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lead_done_r && !head_hold |-> !lead_any_r);

  // No class runs past the boundary of the first switch after reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_active && $past(
      !i_active
  ) |-> extend_other_r == '0 && extend_sched_r == '0);

  // Walk ends within one read per entry
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not (walk_busy_r [* 2 * GCL_DEPTH + 2]));
`endif

endmodule
