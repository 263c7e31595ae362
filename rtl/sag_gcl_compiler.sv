// GCL compiler and filter table writer

module sag_gcl_compiler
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

    input  logic                            i_start,
    output logic                            o_done,
    output logic                            o_overflow,
    output logic [      2:0]                o_overflow_port,
    output logic [PORTS-1:0][GCL_CNT_W-1:0] o_entry_count,

    // Occupancy read port, one cycle latency
    output logic [PORTS-1:0]                 o_occ_en,
    output logic [PORTS-1:0][OCC_ADDR_W-1:0] o_occ_addr,
    input  logic [PORTS-1:0][          63:0] i_occ_data,

    // Shadow GCL write port
    output logic       [PORTS-1:0]                 o_gcl_we,
    output logic       [PORTS-1:0][GCL_ADDR_W-1:0] o_gcl_addr,
    output gcl_entry_t [PORTS-1:0]                 o_gcl_wdata,

    // Filter table writer
    output logic                    o_desc_en,
    output logic      [  IDX_W-1:0] o_desc_idx,
    input  desc_t                   i_desc_data,
    input  logic      [STREAMS-1:0] i_placed,
    output logic                    o_ft_we,
    output logic      [  IDX_W-1:0] o_ft_addr,
    output ft_entry_t               o_ft_wdata,

    // Shadow placement record reads, one cycle latency
    output logic [PORTS-1:0]             o_rec_en,
    output logic [PORTS-1:0][ REC_W-1:0] o_rec_addr,
    input  logic [PORTS-1:0][SLOT_W-1:0] i_rec_rdata,

    // Streams whose windows hold the last and the first slot of each list
    output owner_t [PORTS-1:0] o_tail,
    output owner_t [PORTS-1:0] o_head
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_RUN,
    C_DONE
  } comp_e;

  comp_e                                  state_r;
  logic      [  PORTS-1:0]                lane_busy;
  logic      [  PORTS-1:0]                lane_overflow;
  logic      [  PORTS-1:0][GCL_CNT_W-1:0] lane_count;
  logic                                   done_r;
  logic                                   overflow_r;
  logic      [        2:0]                overflow_port_r;
  logic      [  PORTS-1:0][GCL_CNT_W-1:0] count_r;
  logic      [        2:0]                first_overflow;

  // Filter table writer
  logic                                   ft_run_r;
  logic      [  IDX_W-1:0]                ft_idx_r;
  logic                                   ft_rd_r;
  logic      [  IDX_W-1:0]                ft_rd_idx_r;
  logic                                   ft_we_r;
  logic      [  IDX_W-1:0]                ft_addr_r;
  ft_entry_t                              ft_wdata_r;
  logic                                   ft_busy;

  // List end owners
  logic      [  PORTS-1:0]                own1_mask_r;
  logic      [  IDX_W-1:0]                own1_idx_r;
  logic      [CLASS_W-1:0]                own1_cls_r;
  logic      [ INST_W-1:0]                own1_inst_r;
  logic      [    L_W-1:0]                own1_len_r;
  logic                                   own2_live_r;
  logic      [  PORTS-1:0]                own2_mask_r;
  logic      [  IDX_W-1:0]                own2_idx_r;
  logic      [CLASS_W-1:0]                own2_cls_r;
  logic      [ SLOT_W-1:0]                own2_from_r;
  logic                                   own3_live_r;
  logic      [  PORTS-1:0]                own3_mask_r;
  logic      [  IDX_W-1:0]                own3_idx_r;
  logic      [CLASS_W-1:0]                own3_cls_r;
  logic      [ SLOT_W-1:0]                own3_from_r;
  logic      [  PORTS-1:0][   SLOT_W-1:0] own3_slot_r;
  logic      [  PORTS-1:0]                tail_hit;
  logic      [  PORTS-1:0]                head_hit;
  owner_t    [  PORTS-1:0]                tail_r;
  owner_t    [  PORTS-1:0]                head_r;
  owner_t                                 own3;

  // Tie off the configuration and descriptor fields that are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   unused_inputs;
  assign unused_inputs = ^{i_ccfg, i_desc_data};
  /* verilator lint_on UNUSEDSIGNAL */

  // Compile every port in its own lane
  for (genvar p = 0; p < PORTS; p++) begin : g_lane
    sag_gcl_lane u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_start       (i_start),
        .i_sched       (i_ccfg.port_cfg[p].sched),
        .i_hold_advance(i_ccfg.hold_advance),
        .o_busy        (lane_busy[p]),
        .o_overflow    (lane_overflow[p]),
        .o_count       (lane_count[p]),
        .o_occ_en      (o_occ_en[p]),
        .o_occ_addr    (o_occ_addr[p]),
        .i_occ_data    (i_occ_data[p]),
        .o_gcl_we      (o_gcl_we[p]),
        .o_gcl_addr    (o_gcl_addr[p]),
        .o_gcl_wdata   (o_gcl_wdata[p])
    );
  end

  // Walk the descriptors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ft_run_r <= 1'b0;
      ft_idx_r <= '0;
      ft_rd_r  <= 1'b0;
      ft_we_r  <= 1'b0;
    end else begin
      ft_rd_r <= ft_run_r;
      ft_we_r <= ft_rd_r;
      if (i_start) begin
        ft_run_r <= 1'b1;
        ft_idx_r <= '0;
      end else if (ft_run_r) begin
        ft_idx_r <= ft_idx_r + 1'b1;
        if (ft_idx_r == IDX_W'(STREAMS - 1)) begin
          ft_run_r <= 1'b0;
        end
      end
    end
  end

  assign o_desc_en  = ft_run_r;
  assign o_desc_idx = ft_idx_r;

  // Form the filter entry of the descriptor read last cycle
  always_ff @(posedge i_clk) begin
    ft_rd_idx_r <= ft_idx_r;
    ft_addr_r   <= ft_rd_idx_r;
    ft_wdata_r  <= '0;
    if (i_desc_data.valid && i_placed[ft_rd_idx_r]) begin
      ft_wdata_r.active    <= 1'b1;
      ft_wdata_r.ingress   <= i_desc_data.ingress;
      ft_wdata_r.egress    <= i_desc_data.egress;
      ft_wdata_r.cls       <= i_desc_data.cls;
      ft_wdata_r.bytes     <= i_desc_data.bytes;
      ft_wdata_r.offset_ns <= i_desc_data.offset_ns;
      ft_wdata_r.pcode     <= period_code(i_desc_data.period_us);
    end
  end

  assign o_ft_we    = ft_we_r;
  assign o_ft_addr  = ft_addr_r;
  assign o_ft_wdata = ft_wdata_r;
  assign ft_busy    = ft_run_r || ft_rd_r || ft_we_r || own2_live_r || own3_live_r;

  // Find the streams whose windows hold the last and the first slot of each list
  //
  // Only the last instance of a stream can reach the end of the hypercycle, because the offset
  // is below the period and the bound at most the period. One record read per stream and egress
  // port is therefore enough. A window holds the last slot when it starts at SLOTS - L or later,
  // and the first slot when it starts later than that or at slot 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own1_mask_r <= '0;
    end else if (ft_rd_r && i_desc_data.valid && i_placed[ft_rd_idx_r]) begin
      own1_mask_r <= i_desc_data.egress[PORTS-1:0];
    end else begin
      own1_mask_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    own1_idx_r  <= ft_rd_idx_r;
    own1_cls_r  <= i_desc_data.cls;
    own1_inst_r <= INST_W'(4'hF >> period_code(i_desc_data.period_us));
    own1_len_r  <= window_slots(i_desc_data.bytes, i_ccfg.start_guard);
  end

  // Read the record of the last instance
  assign o_rec_en = own1_mask_r;

  for (genvar p = 0; p < PORTS; p++) begin : g_rec_addr
    assign o_rec_addr[p] = {own1_idx_r, own1_inst_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own2_live_r <= 1'b0;
      own3_live_r <= 1'b0;
    end else begin
      own2_live_r <= |own1_mask_r;
      own3_live_r <= own2_live_r;
    end
  end

  always_ff @(posedge i_clk) begin
    own2_mask_r <= own1_mask_r;
    own2_idx_r  <= own1_idx_r;
    own2_cls_r  <= own1_cls_r;
    own2_from_r <= SLOT_W'(SLOTS) - SLOT_W'(own1_len_r);
    own3_mask_r <= own2_mask_r;
    own3_idx_r  <= own2_idx_r;
    own3_cls_r  <= own2_cls_r;
    own3_from_r <= own2_from_r;
    own3_slot_r <= i_rec_rdata;
  end

  // Keep the owner of each end, at most one stream per port
  always_comb begin
    own3       = '0;
    own3.valid = 1'b1;
    own3.cls   = own3_cls_r;
    own3.idx   = 8'(own3_idx_r);
    for (int p = 0; p < PORTS; p++) begin
      tail_hit[p] = own3_live_r && own3_mask_r[p] && (own3_slot_r[p] >= own3_from_r);
      head_hit[p] = own3_live_r && own3_mask_r[p]
                 && ((own3_slot_r[p] > own3_from_r) || (own3_slot_r[p] == '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
      head_r <= '0;
    end else if (i_start) begin
      tail_r <= '0;
      head_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (tail_hit[p]) begin
          tail_r[p] <= own3;
        end
        if (head_hit[p]) begin
          head_r[p] <= own3;
        end
      end
    end
  end

  assign o_tail = tail_r;
  assign o_head = head_r;

  // Pick the lowest overflowing port
  always_comb begin
    first_overflow = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (lane_overflow[p]) begin
        first_overflow = 3'(p);
      end
    end
  end

  // Run until every lane and the writer are idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= C_IDLE;
      done_r          <= 1'b0;
      overflow_r      <= 1'b0;
      overflow_port_r <= '0;
      count_r         <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        C_IDLE: begin
          if (i_start) begin
            state_r <= C_RUN;
          end
        end
        C_RUN: begin
          if (!(|lane_busy) && !ft_busy) begin
            state_r <= C_DONE;
          end
        end
        C_DONE: begin
          done_r          <= 1'b1;
          overflow_r      <= |lane_overflow;
          overflow_port_r <= first_overflow;
          count_r         <= lane_count;
          state_r         <= C_IDLE;
        end
        default: state_r <= C_IDLE;
      endcase
    end
  end

  assign o_done          = done_r;
  assign o_overflow      = overflow_r;
  assign o_overflow_port = overflow_port_r;
  assign o_entry_count   = count_r;

`ifndef SYNTHESIS
  localparam int unsigned BUDGET = 800;

  // Count the cycles of a compile
  logic [10:0] run_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      run_cycles_r <= '0;
    end else if (state_r != C_IDLE && run_cycles_r != '1) begin
      run_cycles_r <= run_cycles_r + 1'b1;
    end
  end

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> run_cycles_r <= 11'(BUDGET));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> state_r == C_IDLE && !ft_busy);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_desc_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_en |-> state_r == C_RUN);
  a_ft_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ft_we |-> state_r == C_RUN);
  a_gcl_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_gcl_we) |-> state_r == C_RUN);
  for (genvar p = 0; p < PORTS; p++) begin : g_owner_assert
    a_one_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_hit[p] |-> !tail_r[p].valid);
    a_one_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_hit[p] |-> !head_r[p].valid);
  end
  a_rec_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_rec_en) |-> state_r == C_RUN);
  a_overflow_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done && o_overflow |-> 32'(o_overflow_port) < PORTS);
`endif

endmodule
