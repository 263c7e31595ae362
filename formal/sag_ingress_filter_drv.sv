// Ingress filter property driver

`timescale 1ps / 1ps

module sag_ingress_filter_drv;

  import sag_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned STREAMS = 16;
  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned REC_W = IDX_W + INST_W;
  localparam int unsigned CYCLES = 20000;

  logic                                clk;
  logic                                rst_n = 1'b0;
  cfg_t                                cfg;
  logic        [     15:0]             act_early;
  logic        [     15:0]             act_late;
  logic        [PORTS-1:0][       7:0] act_sched;
  logic                                active;
  logic                                decided;
  logic                                swap;
  logic        [     15:0]             new_early;
  logic        [     15:0]             new_late;
  logic                                ft_we;
  logic        [IDX_W-1:0]             ft_waddr;
  ft_entry_t                           ft_wdata;
  logic                                bank;
  logic        [PORTS-1:0]             req_valid;
  logic        [PORTS-1:0]             req_ready;
  flt_req_t    [PORTS-1:0]             req;
  logic        [PORTS-1:0]             rsp_valid;
  flt_rsp_t    [PORTS-1:0]             rsp;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                ft_en;
  logic        [IDX_W-1:0]             ft_addr;
  ft_entry_t                           ft_data;
  logic        [PORTS-1:0]             rec_en;
  logic                                rec_bank;
  logic        [PORTS-1:0][ REC_W-1:0] rec_addr;
  logic        [PORTS-1:0][SLOT_W-1:0] rec_data;
  logic                                unblock_valid;
  logic        [IDX_W-1:0]             unblock_idx;
  logic                                rb_req;
  logic        [IDX_W-1:0]             rb_index;
  logic                                rb_ack;
  logic        [    255:0]             rb_data;
  logic                                blocked_event;
  logic        [PORTS-1:0]             unmatched_drop;
  logic                                sweeping;
  /* verilator lint_on UNUSEDSIGNAL */
  int unsigned                         seed;
  int unsigned                         unblock_gap;
  int unsigned                         switch_gap;
  logic                                decide;
  int unsigned                         requests;
  int unsigned                         responses;
  string                               test;

  // Run the clock at 1,876 ps
  initial begin
    clk = 1'b0;
    forever #938 clk = !clk;
  end

  sag_ingress_filter #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_act_early     (act_early),
      .i_act_late      (act_late),
      .i_act_sched     (act_sched),
      .i_active        (active),
      .i_decided       (decided),
      .i_swap          (swap),
      .i_new_early     (new_early),
      .i_new_late      (new_late),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_bank          (bank),
      .o_ft_en         (ft_en),
      .o_ft_addr       (ft_addr),
      .i_ft_data       (ft_data),
      .o_rec_en        (rec_en),
      .o_rec_bank      (rec_bank),
      .o_rec_addr      (rec_addr),
      .i_rec_data      (rec_data),
      .i_ft_we         (ft_we),
      .i_ft_waddr      (ft_waddr),
      .i_ft_wdata      (ft_wdata),
      .i_unblock_valid (unblock_valid),
      .i_unblock_idx   (unblock_idx),
      .i_rb_req        (rb_req),
      .i_rb_index      (rb_index),
      .o_rb_ack        (rb_ack),
      .o_rb_data       (rb_data),
      .o_blocked_event (blocked_event),
      .o_unmatched_drop(unmatched_drop),
      .o_sweeping      (sweeping)
  );

  sag_ingress_filter_props #(
      .PORTS(PORTS)
  ) u_props (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req      (req),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp)
  );

  // Offer requests at random and hold each until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid     <= '0;
      unblock_valid <= 1'b0;
      unblock_gap   <= 0;
      rb_req        <= 1'b0;
      requests      <= 0;
      active        <= 1'b0;
      bank          <= 1'b0;
      decided       <= 1'b0;
      swap          <= 1'b0;
      ft_we         <= 1'b0;
      switch_gap    <= 0;
      responses     <= 0;
    end else begin
      for (int c = 0; c < PORTS; c++) begin
        if (!req_valid[c] || req_ready[c]) begin
          req_valid[c]  <= ($urandom % 2) == 0;
          req[c].match  <= ($urandom % 2) == 0;
          req[c].handle <= 8'($urandom % (STREAMS + 2));
          req[c].cls    <= 3'($urandom);
          req[c].len    <= BYTES_W'(64 + $urandom % 1500);
          req[c].ts_ns  <= $urandom % NS_PER_SEC;
        end
        if (req_valid[c] && req_ready[c]) begin
          requests <= requests + 1;
        end
      end
      if (rsp_valid != '0) begin
        responses <= responses + 1;
      end
      // Decide a switch now and then, far apart as switches are, and take it some cycles
      // later. The bank follows in the cycle after the switch, and the compiler writes the
      // table only while no switch is decided.
      switch_gap <= switch_gap + 1;
      swap       <= 1'b0;
      decide = !decided && !swap && switch_gap > 100 && ($urandom % 400) == 0;
      if (decide) begin
        decided    <= 1'b1;
        switch_gap <= 0;
      end
      if (decided && switch_gap > 20 && ($urandom % 60) == 0) begin
        decided <= 1'b0;
        swap    <= 1'b1;
      end
      if (swap) begin
        active <= 1'b1;
        bank   <= !bank;
      end
      ft_we    <= !decided && !decide && !swap && ($urandom % 8) == 0;
      ft_waddr <= IDX_W'($urandom);
      ft_wdata <= {$urandom, $urandom};
      // Space unblocks apart, as register writes are, so that none waits behind another
      unblock_gap   <= unblock_gap + 1;
      unblock_valid <= 1'b0;
      if (!sweeping && unblock_gap > 40 && ($urandom % 20) == 0) begin
        unblock_valid <= 1'b1;
        unblock_idx   <= IDX_W'($urandom);
        unblock_gap   <= 0;
      end
      if (!rb_req) begin
        rb_req   <= ($urandom % 40) == 0;
        rb_index <= IDX_W'($urandom);
      end else if (rb_ack) begin
        rb_req <= 1'b0;
      end
    end
    ft_data <= {$urandom, $urandom};
    for (int c = 0; c < PORTS; c++) begin
      rec_data[c] <= SLOT_W'($urandom);
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    for (int w = 0; w < $bits(cfg_t) / 32 + 1; w++) begin
      cfg[w*32+:32] = $urandom;
    end
    act_early = 16'($urandom);
    act_late  = 16'($urandom);
    new_early = 16'($urandom);
    new_late  = 16'($urandom);
    act_sched = '0;
    for (int p = 0; p < PORTS; p++) act_sched[p] = 8'($urandom);
    $display("filter driver: test %s seed %0d", test, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("filter driver: %0d requests, %0d responses", requests, responses);
    if (requests < CYCLES / 8 || responses + 24 < requests) begin
      $display("RESULT FAIL too few requests or responses");
    end else begin
      $display("RESULT PASS");
    end
    $finish;
  end

endmodule
