// Schedule bank concurrent properties

module sag_banks_props
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 2,
    parameter int unsigned STREAMS = 16,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_swap,
    input logic                                        o_bank,
    input logic       [     PORTS-1:0]                 i_gcl_we,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_gcl_addr,
    input gcl_entry_t [     PORTS-1:0]                 i_gcl_wdata,
    input logic                                        i_count_valid,
    input logic       [     PORTS-1:0][ GCL_CNT_W-1:0] i_count,
    input logic       [     PORTS-1:0][ GCL_CNT_W-1:0] o_shadow_count,
    input logic       [     PORTS-1:0][ GCL_CNT_W-1:0] o_active_count,
    input owner_t     [     PORTS-1:0]                 i_tail,
    input owner_t     [     PORTS-1:0]                 i_head,
    input owner_t     [     PORTS-1:0]                 o_act_tail,
    input owner_t     [     PORTS-1:0]                 o_new_head,
    input logic       [     PORTS-1:0]                 i_ex_act_en,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_ex_act_addr,
    input gcl_entry_t [     PORTS-1:0]                 o_ex_act_data,
    input logic       [     PORTS-1:0]                 i_ex_new_en,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_ex_new_addr,
    input gcl_entry_t [     PORTS-1:0]                 o_ex_new_data,
    input logic       [     PORTS-1:0]                 i_rec_en,
    input logic       [     PORTS-1:0]                 i_rec_we,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_rec_addr,
    input logic       [     PORTS-1:0][    SLOT_W-1:0] i_rec_wdata,
    input logic       [     PORTS-1:0][    SLOT_W-1:0] o_rec_rdata,
    input logic       [     PORTS-1:0]                 i_flt_rec_en,
    input logic                                        i_flt_rec_bank,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_flt_rec_addr,
    input logic       [     PORTS-1:0][    SLOT_W-1:0] o_flt_rec_rdata,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_alc_rec_addr,
    input logic       [     PORTS-1:0]                 o_alc_rec_gnt,
    input logic       [     PORTS-1:0][    SLOT_W-1:0] o_alc_rec_rdata,
    input logic                                        i_ft_we,
    input logic       [     IDX_W-1:0]                 i_ft_addr,
    input ft_entry_t                                   i_ft_wdata,
    input logic                                        i_flt_ft_en,
    input logic       [     IDX_W-1:0]                 i_flt_ft_addr,
    input ft_entry_t                                   o_flt_ft_data,
    input logic                                        i_sym_port,
    input logic       [GCL_ADDR_W-1:0]                 i_sym_gcl,
    input logic       [     REC_W-1:0]                 i_sym_rec,
    input logic       [     IDX_W-1:0]                 i_sym_ft
);

  // Model the word at the symbolic address in the shadow and the active copy
  logic                    gcl_we;
  logic                    gcl_sh_known_r;
  logic                    gcl_ac_known_r;
  gcl_entry_t              gcl_sh_r;
  gcl_entry_t              gcl_ac_r;
  logic                    rec_we;
  logic                    rec_sh_known_r;
  logic                    rec_ac_known_r;
  logic       [SLOT_W-1:0] rec_sh_r;
  logic       [SLOT_W-1:0] rec_ac_r;
  logic                    ft_we;
  logic                    ft_sh_known_r;
  logic                    ft_ac_known_r;
  ft_entry_t               ft_sh_r;
  ft_entry_t               ft_ac_r;

  assign gcl_we = i_gcl_we[i_sym_port] && !i_ex_new_en[i_sym_port]
      && i_gcl_addr[i_sym_port] == i_sym_gcl;
  assign rec_we = i_rec_en[i_sym_port] && i_rec_we[i_sym_port]
      && i_rec_addr[i_sym_port] == i_sym_rec;
  assign ft_we = i_ft_we && i_ft_addr == i_sym_ft;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gcl_sh_known_r <= 1'b0;
      gcl_ac_known_r <= 1'b0;
      rec_sh_known_r <= 1'b0;
      rec_ac_known_r <= 1'b0;
      ft_sh_known_r  <= 1'b0;
      ft_ac_known_r  <= 1'b0;
    end else if (i_swap) begin
      gcl_sh_known_r <= gcl_ac_known_r;
      gcl_ac_known_r <= gcl_sh_known_r || gcl_we;
      gcl_sh_r       <= gcl_ac_r;
      gcl_ac_r       <= gcl_we ? i_gcl_wdata[i_sym_port] : gcl_sh_r;
      rec_sh_known_r <= rec_ac_known_r;
      rec_ac_known_r <= rec_sh_known_r || rec_we;
      rec_sh_r       <= rec_ac_r;
      rec_ac_r       <= rec_we ? i_rec_wdata[i_sym_port] : rec_sh_r;
      ft_sh_known_r  <= ft_ac_known_r;
      ft_ac_known_r  <= ft_sh_known_r || ft_we;
      ft_sh_r        <= ft_ac_r;
      ft_ac_r        <= ft_we ? i_ft_wdata : ft_sh_r;
    end else begin
      if (gcl_we) begin
        gcl_sh_known_r <= 1'b1;
        gcl_sh_r       <= i_gcl_wdata[i_sym_port];
      end
      if (rec_we) begin
        rec_sh_known_r <= 1'b1;
        rec_sh_r       <= i_rec_wdata[i_sym_port];
      end
      if (ft_we) begin
        ft_sh_known_r <= 1'b1;
        ft_sh_r       <= i_ft_wdata;
      end
    end
  end

  // Environment of the compiler, the allocator and the executors
  m_swap_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> i_gcl_we == '0 && !i_ft_we && !i_count_valid);
  m_gcl_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_gcl_we & i_ex_new_en) == '0);
  m_rec_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rec_we & ~i_rec_en) == '0);
  m_flt_old_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flt_rec_bank != o_bank |-> (i_flt_rec_en & i_rec_en) == '0);

  // Toggle the bank exactly in the cycle after a swap
  p_bank_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (o_bank != $past(
      o_bank
  )) == $past(
      i_swap
  ));

  // Exchange the counts at a swap and load the shadow count otherwise
  p_count_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |=> o_shadow_count == $past(
      o_active_count
  ) && o_active_count == $past(
      o_shadow_count
  ));
  p_count_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_swap && i_count_valid |=> o_shadow_count == $past(
      i_count
  ) && o_active_count == $past(
      o_active_count
  ));
  p_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_swap && !i_count_valid |=> $stable(
      o_shadow_count
  ) && $stable(
      o_active_count
  ));

  // Keep the tail owner of the new list, which shows only once it is active
  owner_t [PORTS-1:0] sh_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sh_tail_r <= '0;
    end else if (i_swap) begin
      sh_tail_r <= o_act_tail;
    end else if (i_count_valid) begin
      sh_tail_r <= i_tail;
    end
  end

  // Load the owners with the counts and exchange them at a swap
  p_owner_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_swap && i_count_valid |=> o_new_head == $past(
      i_head
  ) && $stable(
      o_act_tail
  ));
  p_owner_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |=> o_act_tail == $past(
      sh_tail_r
  ));
  p_owner_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_swap && !i_count_valid |=> $stable(
      o_new_head
  ) && $stable(
      o_act_tail
  ));

  // Return the word last written while that copy was the shadow
  p_act_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ex_act_en[i_sym_port] && i_ex_act_addr[i_sym_port] == i_sym_gcl && gcl_ac_known_r
      |=> o_ex_act_data[i_sym_port] == $past(
      gcl_ac_r
  ));
  p_new_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ex_new_en[i_sym_port] && i_ex_new_addr[i_sym_port] == i_sym_gcl && gcl_sh_known_r
      |=> o_ex_new_data[i_sym_port] == $past(
      gcl_sh_r
  ));
  p_rec_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rec_en[i_sym_port] && !i_rec_we[i_sym_port] && i_rec_addr[i_sym_port] == i_sym_rec
      && rec_sh_known_r |=> o_rec_rdata[i_sym_port] == $past(
      rec_sh_r
  ));
  p_flt_rec_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flt_rec_en[i_sym_port] && i_flt_rec_addr[i_sym_port] == i_sym_rec
      && i_flt_rec_bank == o_bank && rec_ac_known_r
      |=> o_flt_rec_rdata[i_sym_port] == $past(
      rec_ac_r
  ));
  p_flt_old_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flt_rec_en[i_sym_port] && i_flt_rec_addr[i_sym_port] == i_sym_rec
      && i_flt_rec_bank != o_bank && rec_sh_known_r
      |=> o_flt_rec_rdata[i_sym_port] == $past(
      rec_sh_r
  ));
  p_alc_rec_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alc_rec_gnt[i_sym_port] && i_alc_rec_addr[i_sym_port] == i_sym_rec && rec_ac_known_r
      |=> o_alc_rec_rdata[i_sym_port] == $past(
      rec_ac_r
  ));
  p_ft_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flt_ft_en && i_flt_ft_addr == i_sym_ft && ft_ac_known_r |=> o_flt_ft_data == $past(
      ft_ac_r
  ));

endmodule
