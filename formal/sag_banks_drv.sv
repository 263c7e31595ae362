// Schedule bank property driver

`timescale 1ps / 1ps

module sag_banks_drv;

  import sag_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned STREAMS = 16;
  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned REC_W = IDX_W + INST_W;
  localparam int unsigned CYCLES = 20000;

  logic                                         clk;
  logic                                         rst_n = 1'b0;
  logic                                         swap;
  logic                                         bank;
  logic        [     PORTS-1:0]                 gcl_we;
  logic        [     PORTS-1:0][GCL_ADDR_W-1:0] gcl_addr;
  gcl_entry_t  [     PORTS-1:0]                 gcl_wdata;
  logic                                         count_valid;
  logic        [     PORTS-1:0][ GCL_CNT_W-1:0] count;
  logic        [     PORTS-1:0][ GCL_CNT_W-1:0] shadow_count;
  logic        [     PORTS-1:0][ GCL_CNT_W-1:0] active_count;
  owner_t      [     PORTS-1:0]                 tail;
  owner_t      [     PORTS-1:0]                 head;
  owner_t      [     PORTS-1:0]                 act_tail;
  owner_t      [     PORTS-1:0]                 new_head;
  logic        [     PORTS-1:0]                 ex_act_en;
  logic        [     PORTS-1:0][GCL_ADDR_W-1:0] ex_act_addr;
  gcl_entry_t  [     PORTS-1:0]                 ex_act_data;
  logic        [     PORTS-1:0]                 ex_new_en;
  logic        [     PORTS-1:0][GCL_ADDR_W-1:0] ex_new_addr;
  gcl_entry_t  [     PORTS-1:0]                 ex_new_data;
  logic        [     PORTS-1:0]                 rec_en;
  logic        [     PORTS-1:0]                 rec_we;
  logic        [     PORTS-1:0][     REC_W-1:0] rec_addr;
  logic        [     PORTS-1:0][    SLOT_W-1:0] rec_wdata;
  logic        [     PORTS-1:0][    SLOT_W-1:0] rec_rdata;
  logic        [     PORTS-1:0]                 flt_rec_en;
  logic                                         flt_rec_bank;
  logic        [     PORTS-1:0][     REC_W-1:0] flt_rec_addr;
  logic        [     PORTS-1:0][    SLOT_W-1:0] flt_rec_rdata;
  logic        [     PORTS-1:0]                 alc_rec_en;
  logic        [     PORTS-1:0][     REC_W-1:0] alc_rec_addr;
  logic        [     PORTS-1:0]                 alc_rec_gnt;
  logic        [     PORTS-1:0][    SLOT_W-1:0] alc_rec_rdata;
  logic                                         ft_we;
  logic        [     IDX_W-1:0]                 ft_addr;
  ft_entry_t                                    ft_wdata;
  logic                                         flt_ft_en;
  logic        [     IDX_W-1:0]                 flt_ft_addr;
  ft_entry_t                                    flt_ft_data;
  logic                                         rb_req;
  rb_target_e                                   rb_target;
  logic        [           2:0]                 rb_port;
  logic        [          11:0]                 rb_index;
  logic                                         rb_ack;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          63:0]                 rb_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         sym_port;
  logic        [GCL_ADDR_W-1:0]                 sym_gcl;
  logic        [     REC_W-1:0]                 sym_rec;
  logic        [     IDX_W-1:0]                 sym_ft;
  int unsigned                                  seed;
  int unsigned                                  swaps;
  int unsigned                                  since_swap;
  string                                        test;

  // Run the clock at 1,876 ps
  initial begin
    clk = 1'b0;
    forever #938 clk = !clk;
  end

  sag_banks #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_swap         (swap),
      .o_bank         (bank),
      .i_gcl_we       (gcl_we),
      .i_gcl_addr     (gcl_addr),
      .i_gcl_wdata    (gcl_wdata),
      .i_count_valid  (count_valid),
      .i_count        (count),
      .o_shadow_count (shadow_count),
      .o_active_count (active_count),
      .i_tail         (tail),
      .i_head         (head),
      .o_act_tail     (act_tail),
      .o_new_head     (new_head),
      .i_ex_act_en    (ex_act_en),
      .i_ex_act_addr  (ex_act_addr),
      .o_ex_act_data  (ex_act_data),
      .i_ex_new_en    (ex_new_en),
      .i_ex_new_addr  (ex_new_addr),
      .o_ex_new_data  (ex_new_data),
      .i_rec_en       (rec_en),
      .i_rec_we       (rec_we),
      .i_rec_addr     (rec_addr),
      .i_rec_wdata    (rec_wdata),
      .o_rec_rdata    (rec_rdata),
      .i_flt_rec_en   (flt_rec_en),
      .i_flt_rec_bank (flt_rec_bank),
      .i_flt_rec_addr (flt_rec_addr),
      .o_flt_rec_rdata(flt_rec_rdata),
      .i_alc_rec_en   (alc_rec_en),
      .i_alc_rec_addr (alc_rec_addr),
      .o_alc_rec_gnt  (alc_rec_gnt),
      .o_alc_rec_rdata(alc_rec_rdata),
      .i_ft_we        (ft_we),
      .i_ft_addr      (ft_addr),
      .i_ft_wdata     (ft_wdata),
      .i_flt_ft_en    (flt_ft_en),
      .i_flt_ft_addr  (flt_ft_addr),
      .o_flt_ft_data  (flt_ft_data),
      .i_rb_req       (rb_req),
      .i_rb_target    (rb_target),
      .i_rb_port      (rb_port),
      .i_rb_index     (rb_index),
      .o_rb_ack       (rb_ack),
      .o_rb_data      (rb_data)
  );

  sag_banks_props #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_swap         (swap),
      .o_bank         (bank),
      .i_gcl_we       (gcl_we),
      .i_gcl_addr     (gcl_addr),
      .i_gcl_wdata    (gcl_wdata),
      .i_count_valid  (count_valid),
      .i_count        (count),
      .o_shadow_count (shadow_count),
      .o_active_count (active_count),
      .i_tail         (tail),
      .i_head         (head),
      .o_act_tail     (act_tail),
      .o_new_head     (new_head),
      .i_ex_act_en    (ex_act_en),
      .i_ex_act_addr  (ex_act_addr),
      .o_ex_act_data  (ex_act_data),
      .i_ex_new_en    (ex_new_en),
      .i_ex_new_addr  (ex_new_addr),
      .o_ex_new_data  (ex_new_data),
      .i_rec_en       (rec_en),
      .i_rec_we       (rec_we),
      .i_rec_addr     (rec_addr),
      .i_rec_wdata    (rec_wdata),
      .o_rec_rdata    (rec_rdata),
      .i_flt_rec_en   (flt_rec_en),
      .i_flt_rec_bank (flt_rec_bank),
      .i_flt_rec_addr (flt_rec_addr),
      .o_flt_rec_rdata(flt_rec_rdata),
      .i_alc_rec_addr (alc_rec_addr),
      .o_alc_rec_gnt  (alc_rec_gnt),
      .o_alc_rec_rdata(alc_rec_rdata),
      .i_ft_we        (ft_we),
      .i_ft_addr      (ft_addr),
      .i_ft_wdata     (ft_wdata),
      .i_flt_ft_en    (flt_ft_en),
      .i_flt_ft_addr  (flt_ft_addr),
      .o_flt_ft_data  (flt_ft_data),
      .i_sym_port     (sym_port),
      .i_sym_gcl      (sym_gcl),
      .i_sym_rec      (sym_rec),
      .i_sym_ft       (sym_ft)
  );

  // Drive writes, reads and swaps on a few addresses so that they meet
  always_ff @(posedge clk) begin
    logic swap_nxt;
    logic new_nxt;
    logic rec_nxt;
    logic flt_bank_nxt;
    if (!rst_n) begin
      swap        <= 1'b0;
      gcl_we      <= '0;
      count_valid <= 1'b0;
      ex_act_en   <= '0;
      ex_new_en   <= '0;
      rec_en      <= '0;
      rec_we      <= '0;
      flt_rec_en  <= '0;
      flt_rec_bank <= 1'b0;
      alc_rec_en  <= '0;
      ft_we       <= 1'b0;
      flt_ft_en   <= 1'b0;
      rb_req      <= 1'b0;
      swaps       <= 0;
      since_swap  <= FLT_REC_LAG;
    end else begin
      // Keep list and table writes off the swap cycle and off new-list reads
      swap_nxt = ($urandom % 32) == 0;
      swap <= swap_nxt;
      flt_bank_nxt = ($urandom % 4) == 0 ? !(bank ^ swap) : bank ^ swap;
      flt_rec_bank <= flt_bank_nxt;
      for (int p = 0; p < PORTS; p++) begin
        new_nxt = ($urandom % 4) == 0;
        ex_new_en[p]   <= new_nxt;
        ex_new_addr[p] <= GCL_ADDR_W'($urandom % 4);
        gcl_we[p]      <= !swap_nxt && !new_nxt && ($urandom % 3) == 0;
        gcl_addr[p]    <= GCL_ADDR_W'($urandom % 4);
        gcl_wdata[p]   <= {$urandom, $urandom};
        ex_act_en[p]   <= ($urandom % 2) == 0;
        ex_act_addr[p] <= GCL_ADDR_W'($urandom % 4);
        // Leave the records alone after a swap while the filter may read the old ones
        rec_nxt = ($urandom % 2) == 0 && !swap && since_swap + 1 >= FLT_REC_LAG;
        rec_en[p]       <= rec_nxt;
        rec_we[p]       <= rec_nxt && ($urandom % 2) == 0;
        rec_addr[p]     <= REC_W'($urandom % 4);
        rec_wdata[p]    <= SLOT_W'($urandom);
        flt_rec_en[p] <= ($urandom % 3) == 0 && (flt_bank_nxt == (bank ^ swap) || !rec_nxt);
        flt_rec_addr[p] <= REC_W'($urandom % 4);
        alc_rec_en[p]   <= ($urandom % 2) == 0;
        alc_rec_addr[p] <= REC_W'($urandom % 4);
        count[p]        <= GCL_CNT_W'($urandom);
        tail[p]         <= owner_t'($urandom);
        head[p]         <= owner_t'($urandom);
      end
      count_valid <= !swap_nxt && ($urandom % 8) == 0;
      ft_we       <= !swap_nxt && ($urandom % 3) == 0;
      ft_addr     <= IDX_W'($urandom % 4);
      ft_wdata    <= {$urandom, $urandom};
      flt_ft_en   <= ($urandom % 2) == 0;
      flt_ft_addr <= IDX_W'($urandom % 4);
      if (!rb_req) begin
        rb_req    <= ($urandom % 8) == 0;
        rb_target <= rb_target_e'($urandom % 3);
        rb_port   <= 3'($urandom % PORTS);
        rb_index  <= 12'($urandom % 4);
      end else if (rb_ack) begin
        rb_req <= 1'b0;
      end
      if (swap) begin
        swaps      <= swaps + 1;
        since_swap <= 0;
      end else if (since_swap < FLT_REC_LAG) begin
        since_swap <= since_swap + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    sym_port = 1'($urandom);
    sym_gcl  = GCL_ADDR_W'($urandom % 4);
    sym_rec  = REC_W'($urandom % 4);
    sym_ft   = IDX_W'($urandom % 4);
    $display("bank driver: test %s seed %0d, port %0d", test, seed, sym_port);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("bank driver: %0d swaps in %0d cycles", swaps, CYCLES);
    if (swaps < 100) begin
      $display("RESULT FAIL too few swaps");
    end else begin
      $display("RESULT PASS");
    end
    $finish;
  end

endmodule
