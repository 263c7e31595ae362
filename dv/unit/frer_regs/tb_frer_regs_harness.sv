// FRER registers and sweep harness

module tb_frer_regs_harness
  import sag_frer_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256
) (
    input logic i_clk
);

  localparam int unsigned HANDLE_BITS = $clog2(STREAMS);
  localparam int unsigned LAG = 7;
  localparam int unsigned MAX_REPORTS = 30;

  // Register map as the interface specification gives it
  localparam logic [31:0] ID_RESET = 32'h4652_0100;
  localparam logic [31:0] TICK_RESET = 32'd533_333;
  localparam logic [31:0] TICK_MIN = 32'd4096;
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_STATUS = 12'h008;
  localparam logic [11:0] A_TICK = 12'h00C;
  localparam logic [11:0] A_CMD = 12'h010;
  localparam logic [11:0] A_APB_ERR = 12'h014;
  localparam logic [11:0] A_IRQ_STATUS = 12'h018;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] A_UNCONF = 12'h020;
  localparam logic [11:0] A_LATENT = 12'h024;
  localparam logic [11:0] A_SIZES = 12'h028;
  localparam logic [11:0] A_CFG0 = 12'h040;
  localparam logic [11:0] A_RB0 = 12'h080;
  localparam logic [3:0] E_NONE = 4'd0;
  localparam logic [3:0] E_BUSY = 4'd1;
  localparam logic [3:0] E_OPCODE = 4'd2;
  localparam logic [3:0] E_RANGE = 4'd3;
  localparam logic [3:0] E_STRB = 4'd4;
  localparam logic [3:0] E_ADDR = 4'd5;
  localparam logic [7:0] PORT_MASK = 8'((16'd1 << PORTS) - 16'd1);
  localparam logic [31:0] SIZES = {8'd32, 16'(STREAMS), 8'(PORTS)};

  typedef enum int {
    K_NONE,
    K_RO,
    K_RW,
    K_W1C
  } kind_e;

  // DUT ports
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic           [        11:0] paddr;
  logic           [        31:0] pwdata;
  logic           [         3:0] pstrb;
  logic           [         2:0] pprot;
  logic           [        31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic           [        31:0] tick_cycles;
  logic                          tick_en;
  logic                          tick_restart;
  logic                          init_done;
  logic                          cmd_valid;
  frer_cmd_e                     cmd_op;
  logic           [HANDLE_W-1:0] cmd_handle;
  frer_cfg_t                     cmd_cfg;
  logic                          cmd_grant;
  logic                          cmd_done;
  frer_cfg_t                     rb_cfg;
  frer_state_t                   rb_state;
  frer_counters_t                rb_counters;
  logic                          unconf;
  logic                          latent_fail;
  logic           [HANDLE_W-1:0] latent_handle;
  logic                          regs_overrun;
  logic                          tb_overrun;
  logic           [        31:0] sw_tick_cycles;
  logic                          sw_tick_en;
  logic                          sw_restart;
  logic                          visit_valid;
  logic           [HANDLE_W-1:0] visit_handle;
  logic                          visit_grant;
  logic                          visit_done;
  logic                          sweep_busy;
  logic                          overrun;

  // Testbench controls
  bit                            direct;
  logic           [        31:0] tb_tick_cycles;
  logic                          tb_tick_en;
  logic                          tb_restart;
  bit                            cmd_auto;
  int                            cmd_gap;
  bit                            visit_auto;
  int                            visit_gap;
  int                            visit_stall;
  logic           [     LAG-1:0] cmd_pipe;
  logic           [     LAG-1:0] visit_pipe;

  int unsigned                   cycle;
  int unsigned                   errors;
  bit                            model_on;
  string                         name;

  sag_frer_regs #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .o_irq          (irq),
      .o_tick_cycles  (tick_cycles),
      .o_tick_en      (tick_en),
      .o_tick_restart (tick_restart),
      .i_init_done    (init_done),
      .o_cmd_valid    (cmd_valid),
      .o_cmd_op       (cmd_op),
      .o_cmd_handle   (cmd_handle),
      .o_cmd_cfg      (cmd_cfg),
      .i_cmd_grant    (cmd_grant),
      .i_cmd_done     (cmd_done),
      .i_rb_cfg       (rb_cfg),
      .i_rb_state     (rb_state),
      .i_rb_counters  (rb_counters),
      .i_unconf       (unconf),
      .i_latent_fail  (latent_fail),
      .i_latent_handle(latent_handle),
      .i_overrun      (regs_overrun),
      .i_sweep_busy   (sweep_busy)
  );

  sag_frer_sweep #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_sweep (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_tick_cycles (sw_tick_cycles),
      .i_tick_en     (sw_tick_en),
      .i_tick_restart(sw_restart),
      .i_init_done   (init_done),
      .o_visit_valid (visit_valid),
      .o_visit_handle(visit_handle),
      .i_visit_grant (visit_grant),
      .i_visit_done  (visit_done),
      .o_sweep_busy  (sweep_busy),
      .o_overrun     (overrun)
  );

  // Tick source of the sweep: the registers, or the testbench for periods below the legal range
  assign sw_tick_cycles = direct ? tb_tick_cycles : tick_cycles;
  assign sw_tick_en     = direct ? tb_tick_en : tick_en;
  assign sw_restart     = direct ? tb_restart : tick_restart;
  assign regs_overrun   = overrun || tb_overrun;

  // Write-back pulses, OP_WRITE_LAG cycles after the issue
  assign cmd_done       = cmd_pipe[LAG-1];
  assign visit_done     = visit_pipe[LAG-1];

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      cmd_pipe   <= '0;
      visit_pipe <= '0;
    end else begin
      cmd_pipe   <= {cmd_pipe[LAG-2:0], cmd_grant};
      visit_pipe <= {visit_pipe[LAG-2:0], visit_grant};
    end
  end

  task automatic fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %s cycle %0d: %s", name, cycle, msg);
  endtask

  task automatic step(input int n);
    repeat (n) @(posedge i_clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Specification helpers

  function automatic kind_e kind_of(input logic [11:0] addr);
    int w = int'(addr[11:2]);
    if (w >= 'h10 && w <= 'h13) return K_RW;
    if (w >= 'h20 && w <= 'h30) return K_RO;
    case (w)
      'h0, 'h2, 'h5, 'h8, 'h9, 'hA: return K_RO;
      'h1, 'h3, 'h4, 'h7: return K_RW;
      'h6: return K_W1C;
      default: return K_NONE;
    endcase
  endfunction

  // Stored bits of a staging word
  function automatic logic [31:0] cfg_mask(input int k);
    case (k)
      0: return 32'h000F_3F1F;
      1: return {16'hFFFF, PORT_MASK, PORT_MASK};
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Reserved state bits, and history bits at and above the HISTORY of the same read, read as zero
  function automatic logic [31:0] st_mask(input int k, input int history);
    logic [31:0] below = '0;
    for (int i = 0; i < 32; i++) below[i] = i < history;
    if (k == 0) return 32'h3F03_FFFF;
    if (k == 1) return below;
    return 32'hFFFF_FFFF;
  endfunction

  // State word as read, with FILL no larger than the HISTORY of the same read
  function automatic logic [31:0] st_view(input int k, input logic [31:0] word, input int history);
    logic [31:0] view;
    view = word & st_mask(k, history);
    if (k == 0 && int'(view[29:24]) > history) view[29:24] = 6'(history);
    return view;
  endfunction

  function automatic bit cfg_legal(input logic [3:0][31:0] c);
    logic [1:0] mode = c[0][1:0];
    int history = int'(c[0][13:8]);
    int paths = int'(c[0][19:16]);
    bit latent_en = c[0][4];
    if (mode == 2'd3) return 0;
    if (mode != 2'd2) return 1;
    if (history < 2 || history > 32) return 0;
    if (paths < 2 || paths > int'(PORTS)) return 0;
    if (c[1][31:16] == 16'd0) return 0;
    if (latent_en && (c[2][15:0] == 16'd0 || c[2][31:16] == 16'd0)) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register model, advanced once a cycle from what the ports show

  logic        [31:0]       ctrl_m;
  logic        [31:0]       tick_m;
  logic        [31:0]       cmd_word_m;
  logic        [ 3:0]       apb_err_m;
  logic        [ 2:0]       irq_m;
  logic        [ 2:0]       irq_en_m;
  logic        [31:0]       unconf_m;
  logic        [ 7:0]       latent_m;
  bit                       overrun_seen_m;
  logic        [ 3:0][31:0] cfg_m;
  logic        [16:0][31:0] rb_m;
  bit                       cmd_valid_m;
  bit                       cmd_busy_m;
  logic        [ 3:0][31:0] cmd_cfg_m;
  bit                       in_reset;
  bit                       exp_pready;
  bit                       exp_pslverr;
  logic        [31:0]       exp_prdata;
  bit                       exp_irq;
  bit                       exp_restart;
  logic        [ 3:0]       last_code;
  logic        [31:0]       last_rdata;
  int unsigned              last_setup;
  int unsigned              last_done_cycle;
  int unsigned              last_grant_cycle;
  logic        [16:0][31:0] rb_seen;

  function automatic logic [31:0] model_read(input logic [11:0] addr);
    int w = int'(addr[11:2]);
    if (w >= 'h10 && w <= 'h13) return cfg_m[w-'h10];
    if (w >= 'h20 && w <= 'h30) return rb_m[w-'h20];
    case (w)
      'h0: return ID_RESET;
      'h1: return ctrl_m;
      'h2: return {28'd0, overrun_seen_m, sweep_busy, cmd_busy_m, init_done};
      'h3: return tick_m;
      'h4: return cmd_word_m;
      'h5: return 32'(apb_err_m);
      'h6: return 32'(irq_m);
      'h7: return 32'(irq_en_m);
      'h8: return unconf_m;
      'h9: return 32'(latent_m);
      'hA: return SIZES;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [3:0] model_code(input bit write, input logic [11:0] addr,
                                            input logic [31:0] data, input logic [3:0] strb);
    kind_e k = kind_of(addr);
    int    w = int'(addr[11:2]);
    int    op = int'(data[2:0]);
    if (write && strb != 4'hf) return E_STRB;
    if (k == K_NONE || (write && k == K_RO)) return E_ADDR;
    if (write && w == 'h4) begin
      if (cmd_busy_m || !init_done) return E_BUSY;
      if (op == 0 || op > 5 || int'(data[15:8]) >= int'(STREAMS)) return E_OPCODE;
      if (op == 1 && !cfg_legal(cfg_m)) return E_RANGE;
    end
    if (write && w == 'h3 && data < TICK_MIN) return E_RANGE;
    return E_NONE;
  endfunction

  task automatic model_reset();
    ctrl_m         = 32'h1;
    tick_m         = TICK_RESET;
    cmd_word_m     = '0;
    apb_err_m      = '0;
    irq_m          = '0;
    irq_en_m       = '0;
    unconf_m       = '0;
    latent_m       = '0;
    overrun_seen_m = 0;
    cfg_m          = '0;
    rb_m           = '0;
    cmd_valid_m    = 0;
    cmd_busy_m     = 0;
    cmd_cfg_m      = '0;
    exp_pready     = 0;
    exp_pslverr    = 0;
    exp_prdata     = '0;
    exp_irq        = 0;
    exp_restart    = 0;
  endtask

  always @(posedge i_clk) begin : register_model
    logic [3:0] code;
    logic [2:0] clear;
    int w;
    if (!rst_n) begin
      if (in_reset && pready !== 1'b0) fail("pready high in reset");
      in_reset = 1;
      model_reset();
      model_on = 1;
    end else if (model_on) begin
      in_reset = 0;
      // Check the cycle that ends here
      if (pready !== exp_pready) fail($sformatf("pready %b, wanted %b", pready, exp_pready));
      if (exp_pready && pslverr !== exp_pslverr) begin
        fail($sformatf("pslverr %b, wanted %b at 0x%03h", pslverr, exp_pslverr, paddr));
      end
      if (exp_pready && prdata !== exp_prdata) begin
        fail($sformatf("prdata 0x%08h, wanted 0x%08h at 0x%03h", prdata, exp_prdata, paddr));
      end
      if (irq !== exp_irq) fail($sformatf("irq %b, wanted %b", irq, exp_irq));
      if (tick_cycles !== tick_m)
        fail($sformatf("tick_cycles %0d, wanted %0d", tick_cycles, tick_m));
      if (tick_en !== ctrl_m[0]) fail($sformatf("tick_en %b, wanted %b", tick_en, ctrl_m[0]));
      if (tick_restart !== exp_restart) fail($sformatf("tick_restart %b", tick_restart));
      if (cmd_valid !== cmd_valid_m)
        fail($sformatf("cmd_valid %b, wanted %b", cmd_valid, cmd_valid_m));
      if (cmd_busy_m) begin
        if (cmd_op !== frer_cmd_e'(cmd_word_m[2:0]) || cmd_handle !== cmd_word_m[15:8]) begin
          fail($sformatf("command %0d/%0d, wanted 0x%04h", cmd_op, cmd_handle, cmd_word_m));
        end
        if (cmd_cfg !== frer_cfg_t'(cmd_cfg_m)) begin
          fail($sformatf("command configuration %h, wanted %h", cmd_cfg, cmd_cfg_m));
        end
      end

      // Next cycle's expectations
      exp_irq     = |(irq_m & irq_en_m);
      exp_restart = 0;
      exp_pready  = 0;
      clear       = '0;
      if (psel && !penable) begin
        code        = model_code(pwrite, paddr, pwdata, pstrb);
        w           = int'(paddr[11:2]);
        exp_pready  = 1;
        exp_pslverr = code != E_NONE;
        exp_prdata  = (pwrite || code != E_NONE) ? 32'h0 : model_read(paddr);
        last_code   = code;
        last_rdata  = exp_prdata;
        last_setup  = cycle;
        if (code != E_NONE) begin
          apb_err_m = code;
        end else if (pwrite) begin
          case (w)
            'h1: begin
              ctrl_m      = pwdata & 32'h1;
              exp_restart = 1;
            end
            'h3: begin
              tick_m      = pwdata;
              exp_restart = 1;
            end
            'h4: begin
              cmd_word_m  = pwdata & 32'h0000_FF07;
              cmd_valid_m = 1;
              cmd_busy_m  = 1;
              cmd_cfg_m   = cfg_m;
            end
            'h6: clear = pwdata[2:0];
            'h7: irq_en_m = pwdata[2:0];
            'h10, 'h11, 'h12, 'h13: cfg_m[w-'h10] = pwdata & cfg_mask(w - 'h10);
            default: ;
          endcase
        end
      end

      // Events win over a clear
      irq_m = irq_m & ~clear;
      if (cmd_grant) cmd_valid_m = 0;
      if (cmd_done) begin
        cmd_busy_m      = 0;
        irq_m[0]        = 1'b1;
        last_done_cycle = cycle;
        rb_seen         = {rb_counters, rb_state, rb_cfg};
        if (cmd_word_m[2:0] == 3'd5) begin
          for (int k = 0; k < 4; k++) rb_m[k] = rb_seen[k] & cfg_mask(k);
          for (int k = 0; k < 5; k++)
            rb_m[4+k] = st_view(k, rb_seen[4+k], int'(rb_seen[0][13:8]));
          for (int k = 9; k < 17; k++) rb_m[k] = rb_seen[k];
        end
      end
      if (cmd_grant) last_grant_cycle = cycle;
      if (latent_fail) begin
        irq_m[1] = 1'b1;
        latent_m = latent_handle;
      end
      if (regs_overrun) begin
        irq_m[2]       = 1'b1;
        overrun_seen_m = 1;
      end
      if (unconf) unconf_m = unconf_m + 1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sweep model: a tick TICK_CYCLES cycles after the count starts, then every TICK_CYCLES cycles

  bit          sw_valid_m;
  int unsigned sw_handle_m;
  bit          sw_busy_m;
  int unsigned sw_dones_m;
  bit          sw_overrun_m;
  bit          counting_m;
  longint      next_tick_m;
  bit          busy_prev;
  bit          valid_prev;
  int unsigned starts        [$];
  int unsigned busy_rises    [$];
  int unsigned overrun_cycles[$];
  int unsigned visits        [$];
  int unsigned done_cycles   [$];
  int unsigned busy_falls    [$];

  always @(posedge i_clk) begin : sweep_model
    bit counting;
    bit tick;
    bit last_done;
    bit running;
    if (!rst_n) begin
      sw_valid_m   = 0;
      sw_handle_m  = 0;
      sw_busy_m    = 0;
      sw_dones_m   = 0;
      sw_overrun_m = 0;
      counting_m   = 0;
      busy_prev    = 0;
      valid_prev   = 0;
    end else if (model_on) begin
      if (visit_valid !== sw_valid_m)
        fail($sformatf("visit_valid %b, wanted %b", visit_valid, sw_valid_m));
      if (sw_valid_m && int'(visit_handle) != sw_handle_m) begin
        fail($sformatf("visit handle %0d, wanted %0d", visit_handle, sw_handle_m));
      end
      if (sweep_busy !== sw_busy_m)
        fail($sformatf("sweep_busy %b, wanted %b", sweep_busy, sw_busy_m));
      if (overrun !== sw_overrun_m) fail($sformatf("overrun %b, wanted %b", overrun, sw_overrun_m));

      // Logs for the tests
      if (visit_valid && !valid_prev) starts.push_back(cycle);
      if (sweep_busy && !busy_prev) busy_rises.push_back(cycle);
      if (!sweep_busy && busy_prev) busy_falls.push_back(cycle);
      if (overrun) overrun_cycles.push_back(cycle);
      if (visit_grant) visits.push_back(int'(visit_handle));
      if (visit_done) done_cycles.push_back(cycle);
      busy_prev  = sweep_busy;
      valid_prev = visit_valid;

      // Prescaler
      counting   = sw_tick_en && init_done;
      tick       = 0;
      if (counting) begin
        if (sw_restart || !counting_m) next_tick_m = longint'(cycle) + longint'(sw_tick_cycles);
        if (longint'(cycle) + 1 == next_tick_m) begin
          tick        = 1;
          next_tick_m = longint'(cycle) + 1 + longint'(sw_tick_cycles);
        end
      end
      counting_m   = counting;

      // Walker
      last_done    = visit_done && sw_dones_m == STREAMS - 1;
      running      = sw_busy_m && !last_done;
      sw_overrun_m = 0;
      if (visit_grant) begin
        if (sw_handle_m == STREAMS - 1) sw_valid_m = 0;
        sw_handle_m++;
      end
      if (visit_done) begin
        sw_dones_m++;
        if (last_done) sw_busy_m = 0;
      end
      if (tick && running) begin
        sw_overrun_m = 1;
      end else if (tick) begin
        sw_valid_m  = 1;
        sw_handle_m = 0;
        sw_busy_m   = 1;
        sw_dones_m  = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pipeline stand-ins

  // Issue the command after a random wait
  initial begin : command_issue
    int wait_cycles;
    wait_cycles = 0;
    cmd_grant   = 1'b0;
    forever begin
      @(posedge i_clk);
      #1;
      if (cmd_auto && cmd_grant) begin
        cmd_grant = 1'b0;
      end else if (rst_n && cmd_auto && cmd_valid) begin
        if (wait_cycles > 0) begin
          wait_cycles--;
        end else begin
          cmd_grant   = 1'b1;
          wait_cycles = $urandom_range(cmd_gap, 0);
        end
      end
    end
  end

  // Issue visits at most every second cycle, with random gaps and rare stalls
  initial begin : visit_issue
    int wait_cycles;
    wait_cycles = 0;
    visit_grant = 1'b0;
    forever begin
      @(posedge i_clk);
      #1;
      if (visit_grant) begin
        visit_grant = 1'b0;
      end else if (rst_n && visit_auto && visit_valid) begin
        if (wait_cycles > 0) begin
          wait_cycles--;
        end else begin
          visit_grant = 1'b1;
          wait_cycles = $urandom_range(visit_gap, 0);
          if (visit_stall > 0 && ($urandom % 64) == 0) wait_cycles += visit_stall;
        end
      end
    end
  end

  // Fresh read-back data every cycle, so a capture in the wrong cycle shows
  initial begin : readback_data
    forever begin
      @(posedge i_clk);
      #1;
      for (int k = 0; k < 4; k++) rb_cfg[32*k+:32] = $urandom;
      for (int k = 0; k < 5; k++) rb_state[32*k+:32] = $urandom;
      for (int k = 0; k < 8; k++) rb_counters[k] = $urandom;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus-functional model

  // One transfer, started just after a clock edge. The setup phase is the current cycle.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'($urandom);
    @(posedge i_clk);
    #1;
    penable = 1'b1;
    @(negedge i_clk);
    if (pready !== 1'b1) fail($sformatf("no pready in the first access cycle at 0x%03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge i_clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
  endtask

  // A transfer with the refusal code and read value the test expects
  task automatic expect_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strb, input logic [3:0] code,
                               input logic [31:0] want = 32'h0, input bit check_data = 0);
    logic [31:0] rdata;
    bit          err;
    apb(write, addr, data, strb, rdata, err);
    if (err != (code != E_NONE)) begin
      fail($sformatf(
           "%s 0x%03h data 0x%08h strb %h: pslverr %0d, wanted code %0d",
           write ? "write" : "read",
           addr,
           data,
           strb,
           err,
           code
           ));
    end
    if (code != E_NONE && rdata !== 32'h0)
      fail($sformatf("refused 0x%03h read 0x%08h", addr, rdata));
    if (!write && check_data && code == E_NONE && rdata !== want) begin
      fail($sformatf("read 0x%03h = 0x%08h, wanted 0x%08h", addr, rdata, want));
    end
    if (code != E_NONE) begin
      apb(1'b0, A_APB_ERR, 32'h0, 4'h0, rdata, err);
      if (err || rdata !== 32'(code)) begin
        fail($sformatf("APB_ERR 0x%08h after 0x%03h, wanted %0d", rdata, addr, code));
      end
    end
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] code = E_NONE);
    expect_access(1'b1, addr, data, 4'hf, code);
  endtask

  task automatic rd(input logic [11:0] addr, input logic [31:0] want);
    expect_access(1'b0, addr, 32'h0, 4'h0, E_NONE, want, 1'b1);
  endtask

  // Read without an expected value of the test's own, the model checks it
  task automatic peek(input logic [11:0] addr);
    logic [31:0] rdata;
    bit          err;
    apb(1'b0, addr, 32'h0, 4'($urandom), rdata, err);
  endtask

  task automatic pulse_unconf(input int n);
    for (int k = 0; k < n; k++) begin
      unconf = 1'b1;
      step(1);
      unconf = 1'b0;
      if ($urandom_range(1, 0) == 1) step(1);
    end
  endtask

  task automatic pulse_latent(input int handle);
    latent_fail   = 1'b1;
    latent_handle = HANDLE_W'(handle);
    step(1);
    latent_fail   = 1'b0;
    latent_handle = HANDLE_W'($urandom % STREAMS);
  endtask

  task automatic pulse_overrun();
    tb_overrun = 1'b1;
    step(1);
    tb_overrun = 1'b0;
  endtask

  // Grant the waiting command after a given wait and return the grant cycle
  task automatic grant_cmd(input int delay, output int unsigned grant_cycle);
    int guard = 0;
    while (!cmd_valid) begin
      step(1);
      if (++guard > 1000) begin
        fail("no command to grant");
        return;
      end
    end
    step(delay);
    cmd_grant   = 1'b1;
    grant_cycle = cycle;
    step(1);
    cmd_grant = 1'b0;
  endtask

  task automatic wait_cmd_idle();
    int guard = 0;
    while (cmd_valid || cmd_busy_m) begin
      step(1);
      if (++guard > 2000) begin
        fail("command never finished");
        return;
      end
    end
  endtask

  task automatic stage(input logic [3:0][31:0] c);
    for (int k = 0; k < 4; k++) wr(A_CFG0 + 12'(4 * k), c[k]);
  endtask

  function automatic logic [3:0][31:0] legal_recover();
    logic [3:0][31:0] c;
    c[0] = {
      12'd0,
      4'($urandom_range(PORTS, 2)),
      2'd0,
      6'($urandom_range(32, 2)),
      3'd0,
      1'($urandom),
      1'($urandom),
      1'($urandom),
      2'd2
    };
    c[1] = {16'($urandom_range(65535, 1)), 16'($urandom)};
    c[2] = {16'($urandom_range(65535, 1)), 16'($urandom_range(65535, 1))};
    c[3] = $urandom;
    return c;
  endfunction

  // Run one command through grant and write-back and check its status on the way
  task automatic run_cmd(input int op, input int handle, input logic [3:0] code = E_NONE);
    int unsigned g;
    logic [31:0] word = {16'($urandom), 8'(handle), 5'($urandom), 3'(op)};
    wr(A_CMD, word, code);
    if (code != E_NONE) return;
    peek(A_STATUS);
    if (!cmd_auto) grant_cmd($urandom_range(6, 0), g);
    else if (last_rdata[1] !== 1'b1) fail("CMD_BUSY clear after an accepted command");
    wait_cmd_idle();
    rd(A_CMD, {16'd0, 8'(handle), 5'd0, 3'(op)});
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset

  task automatic idle_inputs();
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    init_done      = 1'b0;
    unconf         = 1'b0;
    latent_fail    = 1'b0;
    latent_handle  = '0;
    tb_overrun     = 1'b0;
    direct         = 0;
    tb_tick_cycles = 32'd4096;
    tb_tick_en     = 1'b0;
    tb_restart     = 1'b0;
    cmd_auto       = 0;
    cmd_grant      = 1'b0;
    cmd_gap        = 4;
    visit_auto     = 1;
    visit_gap      = 2;
    visit_stall    = 0;
  endtask

  // Hold reset with a transfer on the bus, which must not be answered
  task automatic do_reset();
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    step(4);
    rst_n = 1'b1;
    idle_inputs();
    starts.delete();
    busy_rises.delete();
    busy_falls.delete();
    overrun_cycles.delete();
    visits.delete();
    done_cycles.delete();
  endtask

  task automatic start_walk_done();
    step($urandom_range(5, 1));
    init_done = 1'b1;
    step(1);
  endtask

  // Check that the visits are whole sweeps in handle order
  task automatic check_visit_order(input int sweeps);
    int n = visits.size();
    if (n < sweeps * int'(STREAMS))
      fail($sformatf("only %0d visits, wanted %0d sweeps", n, sweeps));
    for (int k = 0; k < n; k++) begin
      if (visits[k] != k % STREAMS) begin
        fail($sformatf("visit %0d went to handle %0d, wanted %0d", k, visits[k], k % STREAMS));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests

  // Every register after reset, before and after the walk, and again after a reset in traffic
  task automatic check_reset_map(input bit walk_done);
    rd(A_ID, ID_RESET);
    rd(A_CTRL, 32'h1);
    rd(A_STATUS, {31'd0, walk_done});
    rd(A_TICK, TICK_RESET);
    rd(A_CMD, 32'h0);
    rd(A_APB_ERR, 32'h0);
    rd(A_IRQ_STATUS, 32'h0);
    rd(A_IRQ_ENABLE, 32'h0);
    rd(A_UNCONF, 32'h0);
    rd(A_LATENT, 32'h0);
    rd(A_SIZES, SIZES);
    for (int k = 0; k < 4; k++) rd(A_CFG0 + 12'(4 * k), 32'h0);
    for (int k = 0; k < 17; k++) rd(A_RB0 + 12'(4 * k), 32'h0);
    if (tick_cycles !== TICK_RESET || tick_en !== 1'b1) fail("tick outputs not at reset values");
    if (cmd_valid !== 1'b0 || irq !== 1'b0) fail("command or interrupt output set after reset");
  endtask

  task automatic t_reset_values();
    check_reset_map(0);
    wr(A_CMD, 32'h0000_0005, E_BUSY);
    wr(A_TICK, 32'd5000);
    rd(A_TICK, 32'd5000);
    init_done = 1'b1;
    step(1);
    rd(A_STATUS, 32'h1);

    // Dirty every register, then reset with a command in flight
    cmd_auto = 1;
    stage(legal_recover());
    wr(A_CTRL, 32'h0);
    wr(A_IRQ_ENABLE, 32'h7);
    pulse_unconf(3);
    pulse_latent(STREAMS - 1);
    pulse_overrun();
    run_cmd(5, 1);
    wr(A_CMD, 32'h0000_0001 | 32'((STREAMS - 1) << 8));
    step(2);
    if (!irq) fail("no interrupt before the reset");
    do_reset();
    check_reset_map(0);
    start_walk_done();
    check_reset_map(1);
  endtask

  task automatic t_access();
    logic [31:0] data;
    logic [ 3:0] strb;
    int          unmapped [                                                        $];
    logic [11:0] read_only[    ] = '{A_ID, A_STATUS, A_APB_ERR, A_UNCONF, A_LATENT, A_SIZES};
    logic [11:0] writable [] = '{A_CTRL, A_TICK, A_CMD, A_IRQ_STATUS, A_IRQ_ENABLE};
    start_walk_done();

    // Read-write registers keep their stored bits
    for (int n = 0; n < 8; n++) begin
      data = $urandom;
      wr(A_CTRL, data);
      rd(A_CTRL, data & 32'h1);
      data = $urandom | 32'h0000_1000;
      wr(A_TICK, data);
      rd(A_TICK, data);
      data = $urandom;
      wr(A_IRQ_ENABLE, data);
      rd(A_IRQ_ENABLE, data & 32'h7);
      for (int k = 0; k < 4; k++) begin
        data = $urandom;
        wr(A_CFG0 + 12'(4 * k), data);
        rd(A_CFG0 + 12'(4 * k), data & cfg_mask(k));
      end
    end
    wr(A_IRQ_ENABLE, 32'h0);

    // Address bits 1:0 are ignored
    data = $urandom;
    wr(A_CFG0 + 12'h3, data);
    rd(A_CFG0 + 12'h1, data & cfg_mask(0));
    rd(A_ID + 12'h2, ID_RESET);

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) wr(read_only[i], $urandom, E_ADDR);
    for (int k = 0; k < 17; k++) wr(A_RB0 + 12'(4 * k), $urandom, E_ADDR);
    rd(A_ID, ID_RESET);
    rd(A_UNCONF, 32'h0);

    // Check that SIZES refuses every write, by strobe or by address, and keeps its value
    for (int n = 0; n < 8; n++) begin
      do strb = 4'($urandom); while (strb == 4'hf);
      expect_access(1'b1, A_SIZES, $urandom, strb, E_STRB);
      expect_access(1'b1, A_SIZES, $urandom, 4'hf, E_ADDR);
      rd(A_SIZES, SIZES);
    end
    rd(A_APB_ERR, 32'(E_ADDR));

    // Unmapped addresses refuse reads and writes and read zero
    for (int w = 'hB; w < 'h10; w++) unmapped.push_back(w);
    for (int w = 'h14; w < 'h20; w++) unmapped.push_back(w);
    unmapped.push_back('h31);
    unmapped.push_back('h3FF);
    for (int n = 0; n < 20; n++) unmapped.push_back($urandom_range('h3FF, 'h31));
    foreach (unmapped[i]) begin
      expect_access(1'b0, 12'(4 * unmapped[i]), 32'h0, 4'h0, E_ADDR);
      expect_access(1'b1, 12'(4 * unmapped[i]), $urandom, 4'hf, E_ADDR);
    end

    // Writes without all four strobes change nothing, on any address
    for (int n = 0; n < 40; n++) begin
      logic [11:0] a = (n < 20) ? writable[n%5] : 12'(4 * $urandom_range('h40, 0));
      do strb = 4'($urandom); while (strb == 4'hf);
      expect_access(1'b1, a, $urandom, strb, E_STRB);
    end
    rd(A_TICK, tick_m);
    rd(A_CTRL, ctrl_m);
    rd(A_CMD, 32'h0);
    if (cmd_valid) fail("a refused command write started a command");

    // A read ignores its strobes, and an accepted access leaves APB_ERR alone
    expect_access(1'b0, A_ID, 32'h0, 4'hf, E_NONE, ID_RESET, 1'b1);
    rd(A_APB_ERR, 32'(E_STRB));
  endtask

  task automatic t_irq();
    int unsigned g;
    start_walk_done();
    wr(A_IRQ_ENABLE, 32'h7);

    // Each source sets its own bit, and the interrupt follows one cycle after the status
    pulse_latent(3);
    if (irq) fail("irq rose in the cycle the status bit was set");
    step(1);
    if (!irq) fail("irq did not follow the latent status");
    rd(A_IRQ_STATUS, 32'h2);
    rd(A_LATENT, 32'd3);
    wr(A_IRQ_STATUS, 32'h0);
    rd(A_IRQ_STATUS, 32'h2);
    wr(A_IRQ_STATUS, 32'hFFFF_FFF9);
    rd(A_IRQ_STATUS, 32'h2);
    wr(A_IRQ_STATUS, 32'h2);
    rd(A_IRQ_STATUS, 32'h0);
    if (irq) fail("irq still high after the clear");

    pulse_overrun();
    step(1);
    rd(A_IRQ_STATUS, 32'h4);
    rd(A_STATUS, 32'h9);

    // A masked bit sets the status and leaves the interrupt low
    wr(A_IRQ_ENABLE, 32'h3);
    step(2);
    if (irq) fail("irq high from a disabled bit");
    wr(A_IRQ_STATUS, 32'h4);
    rd(A_STATUS, 32'h9);
    wr(A_IRQ_ENABLE, 32'h7);

    // An event in the cycle of a clear of its bit leaves it set
    fork
      wr(A_IRQ_STATUS, 32'h2);
      pulse_latent(STREAMS / 2);
    join
    rd(A_IRQ_STATUS, 32'h2);
    fork
      wr(A_IRQ_STATUS, 32'h6);
      pulse_overrun();
    join
    rd(A_IRQ_STATUS, 32'h4);
    wr(A_IRQ_STATUS, 32'h7);

    // Command done reads 1 from the cycle after the write-back, also against a clear
    wr(A_CMD, 32'h0000_0205);
    grant_cmd(1, g);
    while (cycle < g + LAG) step(1);
    peek(A_IRQ_STATUS);
    if (last_rdata[0] !== 1'b0 || last_setup != g + LAG) fail("command done set too early");
    wr(A_CMD, 32'h0000_0105);
    grant_cmd(0, g);
    while (cycle < g + LAG + 1) step(1);
    peek(A_IRQ_STATUS);
    if (last_rdata[0] !== 1'b1 || last_setup != g + LAG + 1) fail("command done not set");
    wr(A_IRQ_STATUS, 32'h1);
    wr(A_CMD, 32'h0000_0305);
    grant_cmd(0, g);
    while (cycle < g + LAG) step(1);
    wr(A_IRQ_STATUS, 32'h1);
    if (last_setup != g + LAG) fail("clear missed the write-back cycle");
    rd(A_IRQ_STATUS, 32'h1);
  endtask

  task automatic t_commands();
    int unsigned        g;
    int                 handle;
    int                 op;
    logic        [31:0] word;
    logic        [31:0] rdata;
    bit                 err;
    int                 bad_ops[] = '{0, 6, 7};

    // Refused while the walk runs
    wr(A_CMD, 32'h0000_0005, E_BUSY);
    rd(A_STATUS, 32'h0);
    start_walk_done();

    // Each opcode, with handles across the range
    for (int n = 0; n < 20; n++) begin
      op     = 1 + n % 5;
      handle = (n == 0) ? 0 : (n == 1) ? STREAMS - 1 : $urandom_range(STREAMS - 1, 0);
      if (op == 1) stage(legal_recover());
      word = {16'($urandom), 8'(handle), 5'($urandom), 3'(op)};
      wr(A_CMD, word);
      if (!cmd_valid || cmd_op != frer_cmd_e'(op) || int'(cmd_handle) != handle) begin
        fail($sformatf("command %0d/%0d not presented", op, handle));
      end
      rd(A_STATUS, 32'h3);
      rd(A_CMD, word & 32'h0000_FF07);

      // Busy while waiting for issue, and while in flight
      wr(A_CMD, 32'h0000_0005, E_BUSY);
      wr(A_CMD, 32'h0000_0000, E_BUSY);
      for (int k = 0; k < 4; k++) wr(A_CFG0 + 12'(4 * k), $urandom);
      grant_cmd($urandom_range(5, 0), g);
      if (cmd_valid) fail("cmd_valid still high after the grant cycle");
      wr(A_CMD, 32'h0000_0004, E_BUSY);
      rd(A_CMD, word & 32'h0000_FF07);

      wait_cmd_idle();
      rd(A_STATUS, 32'h1);
    end

    // A write in the write-back cycle is refused, one in the cycle after is taken
    wr(A_CMD, 32'h0000_0105);
    grant_cmd(0, g);
    while (cycle < g + LAG) step(1);
    apb(1'b1, A_CMD, 32'h0000_0205, 4'hf, rdata, err);
    if (!err || last_setup != g + LAG) fail("a command write in the write-back cycle was taken");
    wr(A_CMD, 32'h0000_0105);
    grant_cmd(0, g);
    while (cycle < g + LAG + 1) step(1);
    word = 32'h0000_0205;
    apb(1'b1, A_CMD, word, 4'hf, rdata, err);
    if (err || last_setup != g + LAG + 1) fail("a command write after the write-back was refused");
    grant_cmd(0, g);
    wait_cmd_idle();

    // Opcodes 0, 6 and 7 and handles outside the table
    foreach (bad_ops[i])
      wr(A_CMD, {16'($urandom), 8'($urandom % STREAMS), 5'd0, 3'(bad_ops[i])}, E_OPCODE);
    if (STREAMS < 256) begin
      wr(A_CMD, {16'd0, 8'(STREAMS), 8'd5}, E_OPCODE);
      wr(A_CMD, {16'd0, 8'd255, 8'd2}, E_OPCODE);
    end
    rd(A_CMD, word & 32'h0000_FF07);
    if (cmd_valid) fail("a refused command started");

    // Busy comes before a bad opcode, a bad strobe before everything
    wr(A_CMD, 32'h0000_0103);
    wr(A_CMD, 32'h0000_0000, E_BUSY);
    expect_access(1'b1, A_CMD, 32'h0000_0005, 4'h7, E_STRB);
    cmd_auto = 1;
    wait_cmd_idle();
  endtask

  task automatic t_range();
    logic [3:0][31:0] c;
    int               bad_history [] = '{0, 1, 33, 63};
    int               good_history[] = '{2, 32};
    int               bad_paths   [] = '{0, 1, PORTS + 1, 15};
    int               good_paths  [] = '{2, PORTS};
    cmd_auto = 1;
    start_walk_done();

    // MODE 3 always
    c         = legal_recover();
    c[0][1:0] = 2'd3;
    stage(c);
    run_cmd(1, 0, E_RANGE);
    c         = '0;
    c[0][1:0] = 2'd3;
    stage(c);
    run_cmd(1, 0, E_RANGE);

    // Recover mode limits
    foreach (bad_history[i]) begin
      c          = legal_recover();
      c[0][13:8] = 6'(bad_history[i]);
      stage(c);
      run_cmd(1, 1, E_RANGE);
    end
    foreach (good_history[i]) begin
      c          = legal_recover();
      c[0][13:8] = 6'(good_history[i]);
      stage(c);
      run_cmd(1, 1);
    end
    foreach (bad_paths[i]) begin
      c           = legal_recover();
      c[0][19:16] = 4'(bad_paths[i]);
      stage(c);
      run_cmd(1, 2, E_RANGE);
    end
    foreach (good_paths[i]) begin
      c           = legal_recover();
      c[0][19:16] = 4'(good_paths[i]);
      stage(c);
      run_cmd(1, 2);
    end
    c           = legal_recover();
    c[1][31:16] = 16'd0;
    stage(c);
    run_cmd(1, 3, E_RANGE);
    c[1][31:16] = 16'd1;
    stage(c);
    run_cmd(1, 3);

    // Latent periods only count with LATENT_EN
    c          = legal_recover();
    c[0][4]    = 1'b1;
    c[2][15:0] = 16'd0;
    stage(c);
    run_cmd(1, 4, E_RANGE);
    c[2][15:0]  = 16'd1;
    c[2][31:16] = 16'd0;
    stage(c);
    run_cmd(1, 4, E_RANGE);
    c[0][4] = 1'b0;
    stage(c);
    run_cmd(1, 4);
    c[0][4]     = 1'b1;
    c[2][31:16] = 16'hFFFF;
    stage(c);
    run_cmd(1, 4);

    // Off and generate modes store the other fields unchecked
    for (int mode = 0; mode < 2; mode++) begin
      c           = '0;
      c[0]        = 32'h0000_0010 | 32'(mode);
      c[0][19:16] = 4'd15;
      stage(c);
      run_cmd(1, 5);
    end

    // Other commands ignore the staged configuration
    c         = legal_recover();
    c[0][1:0] = 2'd3;
    stage(c);
    for (int op = 2; op <= 5; op++) run_cmd(op, 6);

    // The tick period
    wr(A_TICK, 32'd4095, E_RANGE);
    wr(A_TICK, 32'd0, E_RANGE);
    rd(A_TICK, TICK_RESET);
    wr(A_TICK, 32'd4096);
    rd(A_TICK, 32'd4096);
    wr(A_TICK, 32'hFFFF_FFFF);
    rd(A_TICK, 32'hFFFF_FFFF);
  endtask

  task automatic t_readback();
    logic [16:0][31:0] want;
    int                handle;
    cmd_auto = 1;
    start_walk_done();
    for (int n = 0; n < 8; n++) begin
      handle = $urandom_range(STREAMS - 1, 0);
      run_cmd(5, handle);
      for (int k = 0; k < 4; k++) want[k] = rb_seen[k] & cfg_mask(k);
      for (int k = 0; k < 5; k++) want[4+k] = st_view(k, rb_seen[4+k], int'(rb_seen[0][13:8]));
      for (int k = 9; k < 17; k++) want[k] = rb_seen[k];

      // Other commands leave the words alone
      stage(legal_recover());
      for (int op = 1; op <= 4; op++) run_cmd(op, handle);
      for (int k = 0; k < 17; k++) rd(A_RB0 + 12'(4 * k), want[k]);
    end
  endtask

  task automatic t_events();
    int n;
    start_walk_done();
    n = $urandom_range(40, 10);
    pulse_unconf(n);
    rd(A_UNCONF, 32'(n));
    fork
      pulse_unconf(5);
      begin
        peek(A_UNCONF);
        peek(A_UNCONF);
        peek(A_UNCONF);
      end
    join
    rd(A_UNCONF, 32'(n + 5));
    for (int k = 0; k < 6; k++) begin
      n = $urandom_range(STREAMS - 1, 0);
      pulse_latent(n);
      rd(A_LATENT, 32'(n));
    end
    rd(A_IRQ_STATUS, 32'h2);

    // OVERRUN in STATUS stays after the interrupt bit is cleared
    rd(A_STATUS, 32'h1);
    pulse_overrun();
    wr(A_IRQ_STATUS, 32'h7);
    rd(A_IRQ_STATUS, 32'h0);
    rd(A_STATUS, 32'h9);
    step(20);
    rd(A_STATUS, 32'h9);
  endtask

  // Check the distance between sweep starts, from a given first start
  task automatic check_ticks(input int unsigned first, input int unsigned period, input int count);
    int at = -1;
    foreach (starts[i]) if (starts[i] == first) at = i;
    if (at < 0) begin
      fail($sformatf("no sweep started at cycle %0d (period %0d)", first, period));
      return;
    end
    if (starts.size() < at + count) begin
      fail($sformatf("%0d sweeps after cycle %0d, wanted %0d", starts.size() - at, first, count));
      return;
    end
    for (int k = 1; k < count; k++) begin
      if (starts[at+k] - starts[at+k-1] != period) begin
        fail($sformatf(
             "sweep %0d started %0d cycles after the last, wanted %0d",
             k,
             starts[at+k] - starts[at+k-1],
             period
             ));
      end
    end
  endtask

  task automatic t_tick_period();
    int unsigned start;
    int unsigned period;
    int          seen;

    // The count starts with the end of the walk
    wr(A_TICK, 32'd4096);
    step(3);
    init_done = 1'b1;
    start     = cycle;
    step(4 * 4096 + 10);
    check_ticks(start + 4096, 4096, 4);

    // A write of TICK_CYCLES restarts the count in its access cycle
    step($urandom_range(3000, 100));
    period = 4096 + $urandom_range(2000, 1);
    wr(A_TICK, period);
    start = last_setup + 1;
    step(3 * period + 10);
    check_ticks(start + period, period, 3);

    // So does any write of CTRL
    step($urandom_range(3000, 100));
    wr(A_CTRL, 32'h1);
    start = last_setup + 1;
    step(2 * period + 10);
    check_ticks(start + period, period, 2);

    // No tick while TICK_EN is clear
    wr(A_CTRL, 32'h0);
    seen = starts.size();
    step(2 * period + 10);
    if (starts.size() != seen) fail("a sweep started with TICK_EN clear");
    wr(A_CTRL, 32'h1);
    start = last_setup + 1;
    step(period + 10);
    check_ticks(start + period, period, 1);
    if (overrun_cycles.size() != 0) fail("overrun at a legal period");
    check_visit_order(starts.size() - 1);
  endtask

  task automatic t_sweep_order();
    visit_gap   = 10;
    visit_stall = 40;
    wr(A_TICK, 32'd4096);
    start_walk_done();
    step(5 * 4096 + 100);
    if (starts.size() < 5) fail($sformatf("%0d sweeps in five periods", starts.size()));
    check_visit_order(starts.size() - 1);

    // Busy ends in the cycle after the last write-back of each sweep
    foreach (busy_falls[i]) begin
      if (done_cycles.size() < (i + 1) * STREAMS) break;
      if (busy_falls[i] != done_cycles[(i+1)*STREAMS-1] + 1) begin
        fail($sformatf(
             "sweep %0d ended at %0d, last write-back at %0d",
             i,
             busy_falls[i],
             done_cycles[(i+1)*STREAMS-1]
             ));
      end
    end
    if (overrun_cycles.size() != 0) fail("overrun at a legal period");
  endtask

  // Periods below the legal range, driven straight into the sweep
  task automatic t_overrun();
    int unsigned length = 2 * STREAMS + 6;
    int unsigned start;
    direct    = 1;
    visit_gap = 0;
    start_walk_done();

    // Visits every second cycle end a sweep with its last write-back in the cycle before the
    // next tick, which is still taken
    tb_tick_cycles = length;
    tb_tick_en     = 1'b1;
    tb_restart     = 1'b1;
    start          = cycle;
    step(1);
    tb_restart = 1'b0;
    step(4 * length + 10);
    check_ticks(start + length, length, 4);
    if (overrun_cycles.size() != 0) fail("overrun with the sweep done in time");
    if (busy_falls.size() != 0) fail("busy fell between back-to-back sweeps");

    // One cycle shorter, every second tick comes while the sweep runs
    tb_tick_en = 1'b0;
    step(2 * length);
    starts.delete();
    visits.delete();
    tb_tick_cycles = length - 1;
    tb_tick_en     = 1'b1;
    start          = cycle;
    step(6 * (length - 1) + 10);
    check_ticks(start + length - 1, 2 * (length - 1), 3);
    if (overrun_cycles.size() != 3) begin
      fail($sformatf("%0d overruns, wanted 3", overrun_cycles.size()));
    end
    foreach (overrun_cycles[i]) begin
      if (overrun_cycles[i] != start + (2 * i + 2) * (length - 1)) begin
        fail($sformatf(
             "overrun at cycle %0d, wanted %0d",
             overrun_cycles[i],
             start + (2 * i + 2) * (length - 1)
             ));
      end
    end
    check_visit_order(3);
    rd(A_STATUS, {28'd0, 1'b1, sweep_busy, 2'b01});
    rd(A_IRQ_STATUS, 32'h4);

    // A third of the sweep length overruns at most ticks
    tb_tick_cycles = length / 3;
    tb_restart     = 1'b1;
    step(1);
    tb_restart = 1'b0;
    step(8 * length);
    if (overrun_cycles.size() < 10) fail("too few overruns at a third of the sweep length");
    check_visit_order(3);
  endtask

  task automatic t_random();
    int          choice;
    logic [11:0] a;
    cmd_auto    = 1;
    cmd_gap     = 12;
    visit_gap   = 6;
    visit_stall = 30;
    wr(A_TICK, 32'd4096 + $urandom_range(200, 0));
    step($urandom_range(50, 0));
    init_done = 1'b1;
    for (int n = 0; n < 600; n++) begin
      choice = $urandom % 10;
      case (choice)
        0: peek(12'(4 * $urandom_range('h40, 0)));
        1: peek(12'($urandom));
        2: begin
          a = 12'(4 * $urandom_range('h32, 0));
          apb_any(1'b1, a, $urandom, ($urandom % 5 == 0) ? 4'($urandom) : 4'hf);
        end
        3: begin
          if ($urandom_range(1, 0) == 1) stage(legal_recover());
          else wr(A_CFG0 + 12'(4 * ($urandom % 4)), $urandom);
        end
        4: begin
          logic [31:0] w = {
            16'($urandom), 8'($urandom % (STREAMS + 4)), 5'($urandom), 3'($urandom)
          };
          peek(A_CMD);
          apb_any(1'b1, A_CMD, w, 4'hf);
        end
        5: apb_any(1'b1, A_IRQ_STATUS, $urandom, 4'hf);
        6: apb_any(1'b1, A_IRQ_ENABLE, $urandom, 4'hf);
        7: begin
          fork
            pulse_unconf($urandom_range(3, 1));
            if ($urandom_range(1, 0) == 1) pulse_latent($urandom % STREAMS);
            if ($urandom % 8 == 0) pulse_overrun();
            peek(12'(4 * $urandom_range('h9, 0)));
          join
        end
        8: begin
          a = ($urandom_range(1, 0) == 1) ? A_CTRL : A_TICK;
          apb_any(1'b1, a, ($urandom % 4 == 0) ? $urandom : 32'h1000 + $urandom_range(1000, 0),
                  4'hf);
        end
        default: step($urandom_range(20, 1));
      endcase
    end
    cmd_auto = 1;
    wait_cmd_idle();
    for (int k = 0; k < 'h31; k++) peek(12'(4 * k));
  endtask

  // A transfer whose result only the model checks
  task automatic apb_any(input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb);
    logic [31:0] rdata;
    bit          err;
    apb(write, addr, data, strb, rdata, err);
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    rst_n    = 1'b0;
    model_on = 0;
    cycle    = 0;
    errors   = 0;
    idle_inputs();
  end

  task automatic run_test(input string test);
    name = $sformatf("%s P%0d S%0d", test, PORTS, STREAMS);
    $display("tb_frer_regs: %s", name);
    do_reset();
    case (test)
      "reset_values": t_reset_values();
      "access":       t_access();
      "irq":          t_irq();
      "commands":     t_commands();
      "range":        t_range();
      "readback":     t_readback();
      "events":       t_events();
      "tick_period":  t_tick_period();
      "sweep_order":  t_sweep_order();
      "overrun":      t_overrun();
      "random":       t_random();
      default:        fail($sformatf("unknown test %s", test));
    endcase
    step(LAG + 4);
    $display("tb_frer_regs: %s done at cycle %0d, %0d sweeps, %0d visits, %0d overruns, %0d errors",
             name, cycle, starts.size(), visits.size(), overrun_cycles.size(), errors);
  endtask

endmodule
