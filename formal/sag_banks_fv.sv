// Schedule bank proof wrapper

module sag_banks_fv
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 2,
    parameter int unsigned STREAMS = 16,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic                                        i_clk,
    input logic                                        i_swap,
    input logic       [     PORTS-1:0]                 i_gcl_we,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_gcl_addr,
    input gcl_entry_t [     PORTS-1:0]                 i_gcl_wdata,
    input logic                                        i_count_valid,
    input logic       [     PORTS-1:0][ GCL_CNT_W-1:0] i_count,
    input owner_t     [     PORTS-1:0]                 i_tail,
    input owner_t     [     PORTS-1:0]                 i_head,
    input logic       [     PORTS-1:0]                 i_ex_act_en,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_ex_act_addr,
    input logic       [     PORTS-1:0]                 i_ex_new_en,
    input logic       [     PORTS-1:0][GCL_ADDR_W-1:0] i_ex_new_addr,
    input logic       [     PORTS-1:0]                 i_rec_en,
    input logic       [     PORTS-1:0]                 i_rec_we,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_rec_addr,
    input logic       [     PORTS-1:0][    SLOT_W-1:0] i_rec_wdata,
    input logic       [     PORTS-1:0]                 i_flt_rec_en,
    input logic                                        i_flt_rec_bank,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_flt_rec_addr,
    input logic       [     PORTS-1:0]                 i_alc_rec_en,
    input logic       [     PORTS-1:0][     REC_W-1:0] i_alc_rec_addr,
    input logic                                        i_ft_we,
    input logic       [     IDX_W-1:0]                 i_ft_addr,
    input ft_entry_t                                   i_ft_wdata,
    input logic                                        i_flt_ft_en,
    input logic       [     IDX_W-1:0]                 i_flt_ft_addr,
    input logic                                        i_rb_req,
    input rb_target_e                                  i_rb_target,
    input logic       [           2:0]                 i_rb_port,
    input logic       [          11:0]                 i_rb_index,
    input logic                                        i_sym_port,
    input logic       [GCL_ADDR_W-1:0]                 i_sym_gcl,
    input logic       [     REC_W-1:0]                 i_sym_rec,
    input logic       [     IDX_W-1:0]                 i_sym_ft
);

  logic rst_n;
  // Start in reset, the only initial value the proof relies on
  /* verilator lint_off PROCASSINIT */
  logic init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Hold reset in the first cycle only
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  logic                                  bank;
  logic       [PORTS-1:0][GCL_CNT_W-1:0] shadow_count;
  logic       [PORTS-1:0][GCL_CNT_W-1:0] active_count;
  owner_t     [PORTS-1:0]                act_tail;
  owner_t     [PORTS-1:0]                new_head;
  gcl_entry_t [PORTS-1:0]                ex_act_data;
  gcl_entry_t [PORTS-1:0]                ex_new_data;
  logic       [PORTS-1:0][   SLOT_W-1:0] rec_rdata;
  logic       [PORTS-1:0][   SLOT_W-1:0] flt_rec_rdata;
  logic       [PORTS-1:0]                alc_rec_gnt;
  logic       [PORTS-1:0][   SLOT_W-1:0] alc_rec_rdata;
  ft_entry_t                             flt_ft_data;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  rb_ack;
  logic       [     63:0]                rb_data;
  /* verilator lint_on UNUSEDSIGNAL */

  sag_banks #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_swap         (i_swap),
      .o_bank         (bank),
      .i_gcl_we       (i_gcl_we),
      .i_gcl_addr     (i_gcl_addr),
      .i_gcl_wdata    (i_gcl_wdata),
      .i_count_valid  (i_count_valid),
      .i_count        (i_count),
      .o_shadow_count (shadow_count),
      .o_active_count (active_count),
      .i_tail         (i_tail),
      .i_head         (i_head),
      .o_act_tail     (act_tail),
      .o_new_head     (new_head),
      .i_ex_act_en    (i_ex_act_en),
      .i_ex_act_addr  (i_ex_act_addr),
      .o_ex_act_data  (ex_act_data),
      .i_ex_new_en    (i_ex_new_en),
      .i_ex_new_addr  (i_ex_new_addr),
      .o_ex_new_data  (ex_new_data),
      .i_rec_en       (i_rec_en),
      .i_rec_we       (i_rec_we),
      .i_rec_addr     (i_rec_addr),
      .i_rec_wdata    (i_rec_wdata),
      .o_rec_rdata    (rec_rdata),
      .i_flt_rec_en   (i_flt_rec_en),
      .i_flt_rec_bank (i_flt_rec_bank),
      .i_flt_rec_addr (i_flt_rec_addr),
      .o_flt_rec_rdata(flt_rec_rdata),
      .i_alc_rec_en   (i_alc_rec_en),
      .i_alc_rec_addr (i_alc_rec_addr),
      .o_alc_rec_gnt  (alc_rec_gnt),
      .o_alc_rec_rdata(alc_rec_rdata),
      .i_ft_we        (i_ft_we),
      .i_ft_addr      (i_ft_addr),
      .i_ft_wdata     (i_ft_wdata),
      .i_flt_ft_en    (i_flt_ft_en),
      .i_flt_ft_addr  (i_flt_ft_addr),
      .o_flt_ft_data  (flt_ft_data),
      .i_rb_req       (i_rb_req),
      .i_rb_target    (i_rb_target),
      .i_rb_port      (i_rb_port),
      .i_rb_index     (i_rb_index),
      .o_rb_ack       (rb_ack),
      .o_rb_data      (rb_data)
  );

  // Fix the symbolic port and addresses in the reset cycle
  logic                  port_r;
  logic [GCL_ADDR_W-1:0] gcl_a_r;
  logic [     REC_W-1:0] rec_a_r;
  logic [     IDX_W-1:0] ft_a_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      port_r  <= i_sym_port;
      gcl_a_r <= i_sym_gcl;
      rec_a_r <= i_sym_rec;
      ft_a_r  <= i_sym_ft;
    end
  end

  // Previous bank, swap and counts
  logic                            past_r;
  logic                            bank_q;
  logic                            swap_q;
  logic                            count_valid_q;
  logic [PORTS-1:0][GCL_CNT_W-1:0] count_q;
  logic [PORTS-1:0][GCL_CNT_W-1:0] shadow_count_q;
  logic [PORTS-1:0][GCL_CNT_W-1:0] active_count_q;

  always_ff @(posedge i_clk) begin
    past_r         <= rst_n;
    bank_q         <= bank;
    swap_q         <= i_swap && rst_n;
    count_valid_q  <= i_count_valid && rst_n;
    count_q        <= i_count;
    shadow_count_q <= shadow_count;
    active_count_q <= active_count;
  end

  // Model the list end owners, which swap and load with the counts
  owner_t [PORTS-1:0] sh_tail_m;
  owner_t [PORTS-1:0] sh_head_m;
  owner_t [PORTS-1:0] ac_tail_m;
  owner_t [PORTS-1:0] ac_head_m;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sh_tail_m <= '0;
      sh_head_m <= '0;
      ac_tail_m <= '0;
      ac_head_m <= '0;
    end else if (i_swap) begin
      sh_tail_m <= ac_tail_m;
      sh_head_m <= ac_head_m;
      ac_tail_m <= sh_tail_m;
      ac_head_m <= sh_head_m;
    end else if (i_count_valid) begin
      sh_tail_m <= i_tail;
      sh_head_m <= i_head;
    end
  end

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

  assign gcl_we = i_gcl_we[port_r] && !i_ex_new_en[port_r] && i_gcl_addr[port_r] == gcl_a_r;
  assign rec_we = i_rec_en[port_r] && i_rec_we[port_r] && i_rec_addr[port_r] == rec_a_r;
  assign ft_we  = i_ft_we && i_ft_addr == ft_a_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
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
      gcl_ac_r       <= gcl_we ? i_gcl_wdata[port_r] : gcl_sh_r;
      rec_sh_known_r <= rec_ac_known_r;
      rec_ac_known_r <= rec_sh_known_r || rec_we;
      rec_sh_r       <= rec_ac_r;
      rec_ac_r       <= rec_we ? i_rec_wdata[port_r] : rec_sh_r;
      ft_sh_known_r  <= ft_ac_known_r;
      ft_ac_known_r  <= ft_sh_known_r || ft_we;
      ft_sh_r        <= ft_ac_r;
      ft_ac_r        <= ft_we ? i_ft_wdata : ft_sh_r;
    end else begin
      if (gcl_we) begin
        gcl_sh_known_r <= 1'b1;
        gcl_sh_r       <= i_gcl_wdata[port_r];
      end
      if (rec_we) begin
        rec_sh_known_r <= 1'b1;
        rec_sh_r       <= i_rec_wdata[port_r];
      end
      if (ft_we) begin
        ft_sh_known_r <= 1'b1;
        ft_sh_r       <= i_ft_wdata;
      end
    end
  end

  // Capture the expected word of each read at the symbolic address
  logic                    chk_act_r;
  logic                    chk_new_r;
  logic                    chk_rec_r;
  logic                    chk_flt_rec_r;
  logic                    chk_alc_rec_r;
  logic                    chk_ft_r;
  gcl_entry_t              exp_act_r;
  gcl_entry_t              exp_new_r;
  logic       [SLOT_W-1:0] exp_rec_r;
  logic       [SLOT_W-1:0] exp_rec_ac_r;
  logic       [SLOT_W-1:0] exp_flt_rec_r;
  ft_entry_t               exp_ft_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      chk_act_r     <= 1'b0;
      chk_new_r     <= 1'b0;
      chk_rec_r     <= 1'b0;
      chk_flt_rec_r <= 1'b0;
      chk_alc_rec_r <= 1'b0;
      chk_ft_r      <= 1'b0;
    end else begin
      chk_act_r <= i_ex_act_en[port_r] && i_ex_act_addr[port_r] == gcl_a_r && gcl_ac_known_r;
      chk_new_r <= i_ex_new_en[port_r] && i_ex_new_addr[port_r] == gcl_a_r && gcl_sh_known_r;
      chk_rec_r <= i_rec_en[port_r] && !i_rec_we[port_r] && i_rec_addr[port_r] == rec_a_r
          && rec_sh_known_r;
      chk_flt_rec_r <= i_flt_rec_en[port_r] && i_flt_rec_addr[port_r] == rec_a_r
          && ((i_flt_rec_bank == bank) ? rec_ac_known_r : rec_sh_known_r);
      chk_alc_rec_r <= alc_rec_gnt[port_r] && i_alc_rec_addr[port_r] == rec_a_r && rec_ac_known_r;
      chk_ft_r <= i_flt_ft_en && i_flt_ft_addr == ft_a_r && ft_ac_known_r;
    end
    exp_act_r    <= gcl_ac_r;
    exp_new_r    <= gcl_sh_r;
    exp_rec_r    <= rec_sh_r;
    exp_rec_ac_r <= rec_ac_r;
    exp_flt_rec_r <= (i_flt_rec_bank == bank) ? rec_ac_r : rec_sh_r;
    exp_ft_r     <= ft_ac_r;
  end

`ifdef INVARIANT
  // Look into the RAMs at the symbolic address
  ft_entry_t  [1:0]                  ft_ram;
  gcl_entry_t [1:0][1:0]             gcl_ram;
  logic       [1:0][1:0][SLOT_W-1:0] rec_ram;

  assign ft_ram[0] = u_dut.g_ft[0].u_ft.g_flops.mem_r[ft_a_r];
  assign ft_ram[1] = u_dut.g_ft[1].u_ft.g_flops.mem_r[ft_a_r];
  for (genvar p = 0; p < 2; p++) begin : g_peek
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign gcl_ram[p][b] = u_dut.g_port[p].g_bank[b].u_gcl.g_256x64.u_macro.mem_r[gcl_a_r];
      assign rec_ram[p][b] = u_dut.g_port[p].g_bank[b].u_rec.g_flops.mem_r[rec_a_r];
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      // Never write a list or the filter table in the swap cycle, as the compiler guarantees
      assume (!(i_swap && (i_gcl_we != '0 || i_ft_we || i_count_valid)));

      // Never write a list in a cycle of a new-list read, as the executor and compiler share it
      assume ((i_gcl_we & i_ex_new_en) == '0);

      // Write records only with the enable, as the allocator does
      assume ((i_rec_we & ~i_rec_en) == '0);

      // Read the previous schedule's records only while the allocator leaves them alone
      if (i_flt_rec_bank != bank) begin
        assume ((i_flt_rec_en & i_rec_en) == '0);
      end

      // Toggle the bank exactly in the cycle after a swap
      if (past_r) begin
        a_bank_swap : assert ((bank != bank_q) == swap_q);
      end

      // Exchange the counts at a swap and load the shadow count otherwise
      if (!past_r) begin
      end else if (swap_q) begin
        a_count_swap : assert (shadow_count == active_count_q && active_count == shadow_count_q);
      end else if (count_valid_q) begin
        a_count_load : assert (shadow_count == count_q && active_count == active_count_q);
      end else begin
        a_count_hold : assert (shadow_count == shadow_count_q && active_count == active_count_q);
      end

      // Give the active list's tail owner and the new list's head owner
      a_owners : assert (act_tail == ac_tail_m && new_head == sh_head_m);

      // Return the word last written while that copy was the shadow
      if (chk_act_r) begin
        a_act_data : assert (ex_act_data[port_r] == exp_act_r);
      end
      if (chk_new_r) begin
        a_new_data : assert (ex_new_data[port_r] == exp_new_r);
      end
      if (chk_rec_r) begin
        a_rec_data : assert (rec_rdata[port_r] == exp_rec_r);
      end
      if (chk_flt_rec_r) begin
        a_flt_rec_data : assert (flt_rec_rdata[port_r] == exp_flt_rec_r);
      end
      if (chk_alc_rec_r) begin
        a_alc_rec_data : assert (alc_rec_rdata[port_r] == exp_rec_ac_r);
      end
      if (chk_ft_r) begin
        a_ft_data : assert (flt_ft_data == exp_ft_r);
      end

`ifdef INVARIANT
      // Strengthen induction with the stored words themselves
      if (ft_ac_known_r) begin
        assert (ft_ram[bank] == ft_ac_r);
      end
      if (ft_sh_known_r) begin
        assert (ft_ram[!bank] == ft_sh_r);
      end
      if (gcl_ac_known_r) begin
        assert (gcl_ram[port_r][bank] == gcl_ac_r);
      end
      if (gcl_sh_known_r) begin
        assert (gcl_ram[port_r][!bank] == gcl_sh_r);
      end
      if (rec_ac_known_r) begin
        assert (rec_ram[port_r][bank] == rec_ac_r);
      end
      if (rec_sh_known_r) begin
        assert (rec_ram[port_r][!bank] == rec_sh_r);
      end
      assert (u_dut.shadow_tail_r == sh_tail_m && u_dut.active_head_r == ac_head_m);
`endif
    end
  end

endmodule
