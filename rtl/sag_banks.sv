// Shadow and active schedule banks

module sag_banks
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank swap in the output cycle of the boundary
    input  logic i_swap,
    output logic o_bank,

    // Shadow GCL write and list length from the compiler
    input  logic       [PORTS-1:0]                 i_gcl_we,
    input  logic       [PORTS-1:0][GCL_ADDR_W-1:0] i_gcl_addr,
    input  gcl_entry_t [PORTS-1:0]                 i_gcl_wdata,
    input  logic                                   i_count_valid,
    input  logic       [PORTS-1:0][ GCL_CNT_W-1:0] i_count,
    output logic       [PORTS-1:0][ GCL_CNT_W-1:0] o_shadow_count,
    output logic       [PORTS-1:0][ GCL_CNT_W-1:0] o_active_count,

    // List end owners from the compiler, beside the list lengths
    input  owner_t [PORTS-1:0] i_tail,
    input  owner_t [PORTS-1:0] i_head,
    output owner_t [PORTS-1:0] o_act_tail,
    output owner_t [PORTS-1:0] o_new_head,

    // Executor reads of the active and of the new list, one cycle latency
    input  logic       [PORTS-1:0]                 i_ex_act_en,
    input  logic       [PORTS-1:0][GCL_ADDR_W-1:0] i_ex_act_addr,
    output gcl_entry_t [PORTS-1:0]                 o_ex_act_data,
    input  logic       [PORTS-1:0]                 i_ex_new_en,
    input  logic       [PORTS-1:0][GCL_ADDR_W-1:0] i_ex_new_addr,
    output gcl_entry_t [PORTS-1:0]                 o_ex_new_data,

    // Shadow placement records of the allocator
    input  logic [PORTS-1:0]             i_rec_en,
    input  logic [PORTS-1:0]             i_rec_we,
    input  logic [PORTS-1:0][ REC_W-1:0] i_rec_addr,
    input  logic [PORTS-1:0][SLOT_W-1:0] i_rec_wdata,
    output logic [PORTS-1:0][SLOT_W-1:0] o_rec_rdata,

    // Placement records of the filter's bank, the filter first and then the allocator
    input  logic [PORTS-1:0]             i_flt_rec_en,
    input  logic                         i_flt_rec_bank,
    input  logic [PORTS-1:0][ REC_W-1:0] i_flt_rec_addr,
    output logic [PORTS-1:0][SLOT_W-1:0] o_flt_rec_rdata,
    input  logic [PORTS-1:0]             i_alc_rec_en,
    input  logic [PORTS-1:0][ REC_W-1:0] i_alc_rec_addr,
    output logic [PORTS-1:0]             o_alc_rec_gnt,
    output logic [PORTS-1:0][SLOT_W-1:0] o_alc_rec_rdata,

    // Filter table
    input  logic                  i_ft_we,
    input  logic      [IDX_W-1:0] i_ft_addr,
    input  ft_entry_t             i_ft_wdata,
    input  logic                  i_flt_ft_en,
    input  logic      [IDX_W-1:0] i_flt_ft_addr,
    output ft_entry_t             o_flt_ft_data,

    // Read-back of the shadow banks, targets 0 to 2
    input  logic              i_rb_req,
    input  rb_target_e        i_rb_target,
    input  logic       [ 2:0] i_rb_port,
    input  logic       [11:0] i_rb_index,
    output logic              o_rb_ack,
    output logic       [63:0] o_rb_data
);

  localparam int unsigned REC_DEPTH = STREAMS * MAX_INST;
  localparam int unsigned PSEL_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  typedef enum logic [1:0] {
    RB_IDLE,
    RB_READ,
    RB_ACK
  } rb_state_e;

  logic                                              bank_r;
  logic                                              bank_q;
  logic                                              flt_bank_q;
  logic       [PORTS-1:0]                            flt_old;
  logic       [PORTS-1:0][GCL_CNT_W-1:0]             shadow_count_r;
  logic       [PORTS-1:0][GCL_CNT_W-1:0]             active_count_r;
  owner_t     [PORTS-1:0]                            shadow_tail_r;
  owner_t     [PORTS-1:0]                            shadow_head_r;
  owner_t     [PORTS-1:0]                            active_tail_r;
  owner_t     [PORTS-1:0]                            active_head_r;

  // Read-back
  rb_state_e                                         rb_state_r;
  rb_target_e                                        rb_target_r;
  logic       [      2:0]                            rb_port_r;
  logic                                              rb_grant;
  logic                                              rb_port_ok;
  logic       [PORTS-1:0]                            rb_gcl_rd;
  logic       [PORTS-1:0]                            rb_rec_rd;
  logic                                              rb_ft_rd;
  logic       [     63:0]                            rb_read_data;
  logic                                              rb_ack_r;
  logic       [     63:0]                            rb_data_r;

  // RAM outputs, per bank
  gcl_entry_t [PORTS-1:0][          1:0]             gcl_rdata;
  logic       [PORTS-1:0][          1:0][SLOT_W-1:0] rec_rdata;
  ft_entry_t  [      1:0]                            ft_rdata;

  // Swap the bank select and the list lengths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r         <= 1'b0;
      bank_q         <= 1'b0;
      flt_bank_q     <= 1'b0;
      shadow_count_r <= '0;
      active_count_r <= '0;
    end else begin
      bank_q     <= bank_r;
      flt_bank_q <= i_flt_rec_bank;
      if (i_swap) begin
        bank_r         <= !bank_r;
        shadow_count_r <= active_count_r;
        active_count_r <= shadow_count_r;
      end else if (i_count_valid) begin
        shadow_count_r <= i_count;
      end
    end
  end

  assign o_bank         = bank_r;
  assign o_shadow_count = shadow_count_r;
  assign o_active_count = active_count_r;

  // Swap the list end owners with the lengths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_tail_r <= '0;
      shadow_head_r <= '0;
      active_tail_r <= '0;
      active_head_r <= '0;
    end else if (i_swap) begin
      shadow_tail_r <= active_tail_r;
      shadow_head_r <= active_head_r;
      active_tail_r <= shadow_tail_r;
      active_head_r <= shadow_head_r;
    end else if (i_count_valid) begin
      shadow_tail_r <= i_tail;
      shadow_head_r <= i_head;
    end
  end

  assign o_act_tail = active_tail_r;
  assign o_new_head = shadow_head_r;

  // Per-port lists and placement records
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic                  shadow;
      logic                  gcl_en;
      logic                  gcl_we;
      logic [GCL_ADDR_W-1:0] gcl_addr;
      logic                  rec_en;
      logic                  rec_we;
      logic [     REC_W-1:0] rec_addr;
      logic                  flt_here;

      assign shadow   = bank_r != 1'(b);
      assign flt_here = i_flt_rec_en[p] && (i_flt_rec_bank == 1'(b));

      // Serve new-list reads, then the compiler, then read-back on the shadow list
      always_comb begin
        if (shadow) begin
          gcl_en = i_ex_new_en[p] || i_gcl_we[p] || rb_gcl_rd[p];
          gcl_we = !i_ex_new_en[p] && i_gcl_we[p];
          if (i_ex_new_en[p]) begin
            gcl_addr = i_ex_new_addr[p];
          end else if (i_gcl_we[p]) begin
            gcl_addr = i_gcl_addr[p];
          end else begin
            gcl_addr = i_rb_index[GCL_ADDR_W-1:0];
          end
        end else begin
          gcl_en   = i_ex_act_en[p];
          gcl_we   = 1'b0;
          gcl_addr = i_ex_act_addr[p];
        end
      end

      sag_ram_sp #(
          .DEPTH(GCL_DEPTH),
          .WIDTH(ITEM_W)
      ) u_gcl (
          .i_clk  (i_clk),
          .i_en   (gcl_en),
          .i_we   (gcl_we),
          .i_addr (gcl_addr),
          .i_wdata(i_gcl_wdata[p]),
          .o_rdata(gcl_rdata[p][b])
      );

      // Serve the allocator, then the filter's reads of the previous schedule, then read-back
      // on shadow records, and the filter before align reads on active records
      always_comb begin
        if (shadow) begin
          rec_en = i_rec_en[p] || flt_here || rb_rec_rd[p];
          rec_we = i_rec_en[p] && i_rec_we[p];
          if (i_rec_en[p]) begin
            rec_addr = i_rec_addr[p];
          end else if (flt_here) begin
            rec_addr = i_flt_rec_addr[p];
          end else begin
            rec_addr = i_rb_index[REC_W-1:0];
          end
        end else begin
          rec_en   = flt_here || (i_alc_rec_en[p] && !i_flt_rec_en[p]);
          rec_we   = 1'b0;
          rec_addr = i_flt_rec_en[p] ? i_flt_rec_addr[p] : i_alc_rec_addr[p];
        end
      end

      sag_ram_sp #(
          .DEPTH(REC_DEPTH),
          .WIDTH(SLOT_W)
      ) u_rec (
          .i_clk  (i_clk),
          .i_en   (rec_en),
          .i_we   (rec_we),
          .i_addr (rec_addr),
          .i_wdata(i_rec_wdata[p]),
          .o_rdata(rec_rdata[p][b])
      );
    end

    assign o_ex_act_data[p]   = gcl_rdata[p][bank_q];
    assign o_ex_new_data[p]   = gcl_rdata[p][!bank_q];
    assign o_rec_rdata[p]     = rec_rdata[p][!bank_q];
    assign o_flt_rec_rdata[p] = rec_rdata[p][flt_bank_q];
    assign flt_old[p]         = i_flt_rec_en[p] && (i_flt_rec_bank != bank_r);
    assign o_alc_rec_rdata[p] = rec_rdata[p][bank_q];
    assign o_alc_rec_gnt[p]   = i_alc_rec_en[p] && !i_flt_rec_en[p];
  end

  // Filter table pair
  for (genvar b = 0; b < 2; b++) begin : g_ft
    logic             shadow;
    logic             ft_en;
    logic             ft_we;
    logic [IDX_W-1:0] ft_addr;

    assign shadow = bank_r != 1'(b);

    // Serve the writer before read-back on the shadow table
    always_comb begin
      if (shadow) begin
        ft_en   = i_ft_we || rb_ft_rd;
        ft_we   = i_ft_we;
        ft_addr = i_ft_we ? i_ft_addr : i_rb_index[IDX_W-1:0];
      end else begin
        ft_en   = i_flt_ft_en;
        ft_we   = 1'b0;
        ft_addr = i_flt_ft_addr;
      end
    end

    sag_ram_sp #(
        .DEPTH(STREAMS),
        .WIDTH(ITEM_W)
    ) u_ft (
        .i_clk  (i_clk),
        .i_en   (ft_en),
        .i_we   (ft_we),
        .i_addr (ft_addr),
        .i_wdata(i_ft_wdata),
        .o_rdata(ft_rdata[b])
    );
  end

  assign o_flt_ft_data = ft_rdata[bank_q];

  // Tie off index bits above the record address at reduced sizes
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_index;
  assign unused_index = ^i_rb_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Wait for a free cycle on the shadow RAM of the read-back
  assign rb_port_ok   = 32'(i_rb_port) < PORTS;

  always_comb begin
    rb_grant  = 1'b0;
    rb_gcl_rd = '0;
    rb_rec_rd = '0;
    rb_ft_rd  = 1'b0;
    if (rb_state_r == RB_IDLE && i_rb_req) begin
      if (!rb_port_ok && i_rb_target != RB_FILTER) begin
        rb_grant = 1'b1;
      end else begin
        unique case (i_rb_target)
          RB_GCL: begin
            rb_grant = !i_ex_new_en[i_rb_port[PSEL_W-1:0]] && !i_gcl_we[i_rb_port[PSEL_W-1:0]];
            rb_gcl_rd[i_rb_port[PSEL_W-1:0]] = rb_grant;
          end
          RB_FILTER: begin
            rb_grant = !i_ft_we;
            rb_ft_rd = rb_grant;
          end
          RB_RECORD: begin
            rb_grant = !i_rec_en[i_rb_port[PSEL_W-1:0]] && !flt_old[i_rb_port[PSEL_W-1:0]];
            rb_rec_rd[i_rb_port[PSEL_W-1:0]] = rb_grant;
          end
          default: rb_grant = 1'b1;
        endcase
      end
    end
  end

  // Select the word read last cycle
  always_comb begin
    rb_read_data = '0;
    if (32'(rb_port_r) < PORTS || rb_target_r == RB_FILTER) begin
      unique case (rb_target_r)
        RB_GCL:    rb_read_data = gcl_rdata[rb_port_r[PSEL_W-1:0]][!bank_q];
        RB_FILTER: rb_read_data = ft_rdata[!bank_q];
        RB_RECORD: rb_read_data = 64'(rec_rdata[rb_port_r[PSEL_W-1:0]][!bank_q]);
        default:   rb_read_data = '0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_state_r <= RB_IDLE;
      rb_ack_r   <= 1'b0;
    end else begin
      rb_ack_r <= 1'b0;
      unique case (rb_state_r)
        RB_IDLE: begin
          if (rb_grant) begin
            rb_state_r <= RB_READ;
          end
        end
        RB_READ: begin
          rb_ack_r   <= 1'b1;
          rb_state_r <= RB_ACK;
        end
        RB_ACK: begin
          rb_state_r <= RB_IDLE;
        end
        default: rb_state_r <= RB_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rb_grant) begin
      rb_target_r <= i_rb_target;
      rb_port_r   <= i_rb_port;
    end
    if (rb_state_r == RB_READ) begin
      rb_data_r <= rb_read_data;
    end
  end

  assign o_rb_ack  = rb_ack_r;
  assign o_rb_data = rb_data_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_assert
    a_gcl_one_user :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_gcl_we[p] && i_ex_new_en[p]));
    a_rec_write_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_we[p] |-> i_rec_en[p]);
    a_rb_gcl_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_gcl_rd[p] |-> !i_gcl_we[p] && !i_ex_new_en[p]);
    a_rb_rec_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rb_rec_rd[p] |-> !i_rec_en[p] && !flt_old[p]);
    a_flt_old_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) flt_old[p] |-> !i_rec_en[p]);
  end

  // Keep the previous schedule's records unwritten while the filter may still read them
  logic [4:0] old_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_hold_r <= '0;
    end else if (i_swap) begin
      old_hold_r <= 5'(FLT_REC_LAG);
    end else if (old_hold_r != '0) begin
      old_hold_r <= old_hold_r - 5'd1;
    end
  end

  a_old_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) old_hold_r != '0 |-> i_rec_en == '0);

  a_rb_ft_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rb_ft_rd |-> !i_ft_we);
  a_swap_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> !(|i_gcl_we) && !i_ft_we);
  a_swap_no_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> !i_count_valid);
  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_ack |-> i_rb_req);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rb_req && !o_rb_ack |=> i_rb_req);
  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_ack |=> !o_rb_ack);
`endif

endmodule
