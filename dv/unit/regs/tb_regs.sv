// Registers and commit sequencer testbench

`timescale 1ps / 1ps

module tb_regs;
  import sag_pkg::*;

  localparam int unsigned PERIOD_PS = 1876;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned PORTS = 6;
  localparam int unsigned STREAMS = 256;
  localparam int unsigned IDX_W = $clog2(STREAMS);

  typedef enum int {
    K_NONE,
    K_RW,
    K_RO,
    K_WO,
    K_DESC
  } kind_e;

  // Commit scenario played by the unit models
  typedef struct {
    mode_e       mode;
    int          index;
    int          gen;
    bit          val_fault;
    fault_e      val_code;
    int          val_index;
    logic [31:0] val_classes;
    bit          dup;
    int          dup_index;
    bit          place_fail;
    int          fail_index;
    bit          overflow;
    int          ovf_port;
    int          val_delay;
    int          max_delay;
  } scen_t;

  logic                                     clk;
  logic                                     rst_n;
  int unsigned                              cycles = 0;
  int unsigned                              errors = 0;

  // APB
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic        [       15:0]                paddr;
  logic        [       31:0]                pwdata;
  logic        [        3:0]                pstrb;
  logic                                     pready;
  logic        [       31:0]                prdata;
  logic                                     pslverr;
  logic                                     irq;

  // Registers to sequencer
  cfg_t                                     cfg;
  cfg_t                                     ccfg;
  logic                                     base_setup;
  logic                                     base_written;
  logic                                     commit_start;
  mode_e                                    commit_mode;
  logic        [  IDX_W-1:0]                commit_index;
  logic        [       15:0]                commit_gen;
  logic        [       31:0]                commit_crc;
  ptp_t                                     change_time;
  logic                                     cancel;
  logic        [       15:0]                last_gen;
  logic        [STREAMS-1:0]                open_entries;
  logic        [STREAMS-1:0]                modified;

  // Engine side driven by the testbench
  logic                                     eng_en;
  logic        [  IDX_W-1:0]                eng_idx;
  desc_t                                    eng_data;
  logic                                     decided;
  logic                                     active;
  logic                                     stale;
  logic        [STREAMS-1:0]                unplaced;
  logic        [  PORTS-1:0][GCL_CNT_W-1:0] shadow_count;
  logic        [  PORTS-1:0][GCL_CNT_W-1:0] active_count;
  logic                                     safe;
  logic                                     synced;
  logic                                     holdover;
  logic                                     sweeping;
  logic                                     switched;
  logic                                     late;
  logic                                     step_ev;
  logic                                     safe_enter;
  logic                                     blocked_event;
  logic        [  PORTS-1:0]                overrun;
  logic        [  PORTS-1:0]                unmatched_drop;
  logic                                     unblock_valid;
  logic        [  IDX_W-1:0]                unblock_idx;
  logic                                     rb_req;
  rb_target_e                               rb_target;
  logic        [        2:0]                rb_port;
  logic        [       11:0]                rb_index;
  logic                                     rb_ack;
  logic        [      255:0]                rb_data;

  // Sequencer and unit models
  logic                                     busy;
  logic                                     pending;
  logic                                     result_valid;
  logic                                     result_accept;
  fault_e                                   result_code;
  logic        [        7:0]                result_index;
  logic        [       31:0]                result_classes;
  logic                                     val_start;
  mode_e                                    val_mode;
  logic                                     val_done;
  logic                                     val_fault;
  fault_e                                   val_code;
  logic        [        7:0]                val_index;
  logic        [       31:0]                val_classes;
  logic                                     key_start;
  logic                                     key_done;
  logic                                     sort_clear;
  logic                                     sort_start;
  logic                                     sort_dup_check;
  logic                                     sort_done;
  logic                                     sort_dup;
  logic        [  IDX_W-1:0]                sort_dup_index;
  logic                                     clear_start;
  logic                                     clear_done;
  logic                                     place_start;
  mode_e                                    place_mode;
  logic        [  IDX_W-1:0]                place_index;
  logic                                     place_done;
  logic                                     place_fail;
  logic        [  IDX_W-1:0]                place_fail_index;
  logic                                     accept;
  logic                                     revert;
  logic                                     revert_done;
  logic                                     cmp_start;
  logic                                     cmp_done;
  logic                                     cmp_overflow;
  logic        [        2:0]                cmp_overflow_port;
  logic                                     sw_ready;
  logic                                     sw_cancel;

  sag_regs #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .o_cfg           (cfg),
      .o_ccfg          (ccfg),
      .o_base_setup    (base_setup),
      .o_base_written  (base_written),
      .o_commit_start  (commit_start),
      .o_commit_mode   (commit_mode),
      .o_commit_index  (commit_index),
      .o_commit_gen    (commit_gen),
      .o_commit_crc    (commit_crc),
      .o_change_time   (change_time),
      .o_cancel        (cancel),
      .o_last_gen      (last_gen),
      .o_open          (open_entries),
      .o_modified      (modified),
      .i_eng_desc_en   (eng_en),
      .i_eng_desc_idx  (eng_idx),
      .o_eng_desc_data (eng_data),
      .i_busy          (busy),
      .i_pending       (pending),
      .i_decided       (decided),
      .i_active        (active),
      .i_stale         (stale),
      .i_result_valid  (result_valid),
      .i_result_accept (result_accept),
      .i_result_code   (result_code),
      .i_result_index  (result_index),
      .i_result_classes(result_classes),
      .i_unplaced      (unplaced),
      .i_shadow_count  (shadow_count),
      .i_active_count  (active_count),
      .i_safe          (safe),
      .i_synced        (synced),
      .i_holdover      (holdover),
      .i_sweeping      (sweeping),
      .i_switched      (switched),
      .i_late          (late),
      .i_step          (step_ev),
      .i_safe_enter    (safe_enter),
      .i_blocked_event (blocked_event),
      .i_overrun       (overrun),
      .i_unmatched_drop(unmatched_drop),
      .o_unblock_valid (unblock_valid),
      .o_unblock_idx   (unblock_idx),
      .o_rb_req        (rb_req),
      .o_rb_target     (rb_target),
      .o_rb_port       (rb_port),
      .o_rb_index      (rb_index),
      .i_rb_ack        (rb_ack),
      .i_rb_data       (rb_data)
  );

  sag_commit_seq #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_seq (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_commit_start     (commit_start),
      .i_commit_mode      (commit_mode),
      .i_commit_index     (commit_index),
      .i_ccfg             (ccfg),
      .i_cancel           (cancel),
      .o_busy             (busy),
      .o_pending          (pending),
      .o_result_valid     (result_valid),
      .o_result_accept    (result_accept),
      .o_result_code      (result_code),
      .o_result_index     (result_index),
      .o_result_classes   (result_classes),
      .o_val_start        (val_start),
      .o_val_mode         (val_mode),
      .i_val_done         (val_done),
      .i_val_fault        (val_fault),
      .i_val_code         (val_code),
      .i_val_index        (val_index),
      .i_val_classes      (val_classes),
      .o_key_start        (key_start),
      .i_key_done         (key_done),
      .o_sort_clear       (sort_clear),
      .o_sort_start       (sort_start),
      .o_sort_dup_check   (sort_dup_check),
      .i_sort_done        (sort_done),
      .i_sort_dup         (sort_dup),
      .i_sort_dup_index   (sort_dup_index),
      .o_clear_start      (clear_start),
      .i_clear_done       (clear_done),
      .o_place_start      (place_start),
      .o_place_mode       (place_mode),
      .o_place_index      (place_index),
      .i_place_done       (place_done),
      .i_place_fail       (place_fail),
      .i_place_fail_index (place_fail_index),
      .o_accept           (accept),
      .o_revert           (revert),
      .i_revert_done      (revert_done),
      .o_cmp_start        (cmp_start),
      .i_cmp_done         (cmp_done),
      .i_cmp_overflow     (cmp_overflow),
      .i_cmp_overflow_port(cmp_overflow_port),
      .o_sw_ready         (sw_ready),
      .o_sw_cancel        (sw_cancel),
      .i_sw_decided       (decided),
      .i_sw_swap          (switched)
  );

  initial clk = 1'b0;
  always #(PERIOD_PS / 2) clk = !clk;

  always @(posedge clk) cycles <= cycles + 1;

  // Reference state
  logic        [       31:0] rw_m              [int];
  logic        [      127:0] mem_m             [STREAMS];
  bit                        written_m         [STREAMS];
  logic        [STREAMS-1:0] open_m;
  logic        [STREAMS-1:0] modified_m;
  logic        [       15:0] last_gen_m;
  logic        [        7:0] fault_code_m;
  logic        [        7:0] fault_index_m;
  logic        [        7:0] last_code_m;
  logic        [       31:0] classes_m;
  logic        [        5:0] irq_m;
  logic        [        7:0] apb_err_m;
  logic        [       31:0] commit_cycles_m;
  logic        [       31:0] late_m;
  logic        [       31:0] step_m;
  logic        [       31:0] switch_m;
  logic        [       31:0] overrun_m         [  PORTS];
  logic        [       31:0] unmatched_m       [  PORTS];
  logic        [      255:0] rb_data_m;
  bit                        tb_busy;
  bit                        tb_pending;
  scen_t                     sc;
  string                     events            [      $];
  int unsigned               commit_done_cycle;
  int unsigned               result_cycle;
  int unsigned               n_results = 0;
  int unsigned               n_eng_reads = 0;
  int unsigned               n_rb = 0;
  int unsigned               n_unblock = 0;
  int unsigned               n_base = 0;
  int unsigned               n_sw_cancel = 0;
  int unsigned               rb_max_delay = 30;
  bit                        poll = 1;
  bit                        cancel_in_busy = 0;
  int unsigned               choice;

  task automatic fail(input string msg);
    errors++;
    $error("%s", msg);
  endtask

  task automatic step(input int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // One APB transfer, called just after a clock edge
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = strb;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      if (waits > 200) begin
        fail($sformatf("no pready at 0x%04h", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    if (write && addr == A_COMMIT && !err) commit_done_cycle = cycles;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = 32'hDEAD_BEEF;
    pstrb   = 4'h0;
  endtask

  // Sort an address into the register map
  function automatic kind_e kind_of(input logic [15:0] addr);
    int a = int'(addr & 16'hFFFC);
    if (a >= 'h1000 && a < 'h1000 + 16 * STREAMS) return K_DESC;
    if (a >= 'h88 && a <= 'hA4) return K_RO;
    if (a >= 'hC0 && a <= 'hFC) return K_RW;
    if (a >= 'h100 && a <= 'h15C) return K_RO;
    if (a >= 'h180 && a <= 'h19C) return K_RO;
    case (a)
      'h00, 'h08, 'h20, 'h24, 'h2C, 'h38, 'h78, 'h7C, 'h80: return K_RO;
      'h0C, 'h74: return K_WO;
      'h04, 'h10, 'h14, 'h18, 'h1C, 'h28, 'h30, 'h34, 'h40, 'h48, 'h4C, 'h50, 'h54, 'h58, 'h5C,
      'h60, 'h64, 'h68, 'h6C, 'h70, 'h84:
      return K_RW;
      default: return K_NONE;
    endcase
  endfunction

  // Stored bits of a read-write register
  function automatic logic [31:0] rw_mask(input int a);
    if (a >= 'hC0 && a <= 'hDC) return ((a - 'hC0) / 4 < PORTS) ? 32'hFFFF_FFFF : 32'h0;
    if (a >= 'hE0 && a <= 'hFC) return ((a - 'hE0) / 4 < PORTS) ? 32'h0000_7FFF : 32'h0;
    case (a)
      'h04: return 32'h1;
      'h10, 'h18, 'h64, 'h6C: return 32'hFFFF_FFFF;
      'h14, 'h60: return 32'h3FFF_FFFF;
      'h1C, 'h48, 'h4C, 'h50, 'h58, 'h68: return 32'h0000_FFFF;
      'h34: return 32'h3F;
      'h40, 'h70: return 32'hFF;
      'h54: return 32'h7FF;
      'h5C: return 32'h7F_FFFF;
      'h84: return 32'hF700_0FFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] rw_reset(input int a);
    if (a >= 'hC0 && a <= 'hDC) return ((a - 'hC0) / 4 < PORTS) ? 32'hFF00_00FF : 32'h0;
    if (a >= 'hE0 && a <= 'hFC) return ((a - 'hE0) / 4 < PORTS) ? 32'd31_250 : 32'h0;
    case (a)
      'h40: return 32'hFF;
      'h48, 'h4C: return 32'd500;
      'h50: return 32'd1000;
      'h54: return 32'd64;
      'h58: return 32'd1024;
      'h5C: return 32'd65_536;
      'h64: return 32'h01E0_418A;
      'h68: return 32'h0000_0301;
      'h6C: return 32'd533_000;
      'h70: return 32'd16;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit plain_rw(input int a);
    return kind_of(16'(a)) == K_RW && a != 'h28 && a != 'h30;
  endfunction

  // Expected refusal of a transfer
  function automatic logic [7:0] expect_err(input bit write, input logic [15:0] addr,
                                            input logic [31:0] data, input logic [3:0] strb);
    kind_e k = kind_of(addr);
    int a = int'(addr & 16'hFFFC);
    if (write && strb != 4'hF) return ERR_STRB;
    if (k == K_NONE) return ERR_ADDR;
    if (write && k == K_RO) return ERR_ADDR;
    if (k == K_DESC && tb_busy) return ERR_BUSY;
    if (k == K_DESC && write && tb_pending) return ERR_PENDING;
    if (write && a == 'h0C && data[1:0] != 2'd3 && tb_busy) return ERR_BUSY;
    if (write && a == 'h0C && data[1:0] != 2'd3 && tb_pending) return ERR_PENDING;
    if (write && a == 'h84 && data[31:28] <= 4'd2 && tb_busy) return ERR_BUSY;
    if (write && a == 'h0C && data[1:0] == 2'd3 && !(tb_pending && !decided)) return ERR_CANCEL;
    return ERR_NONE;
  endfunction

  // Expected read value of a register
  function automatic logic [31:0] expect_read(input logic [15:0] addr);
    int a = int'(addr & 16'hFFFC);
    int p;
    if (plain_rw(a)) return rw_m[a];
    if (a >= 'h88 && a <= 'hA4) return rb_data_m[32*((a-'h88)/4)+:32];
    if (a >= 'h100 && a <= 'h11C) begin
      p = (a - 'h100) / 4;
      return p < PORTS ? {7'd0, active_count[p], 7'd0, shadow_count[p]} : 32'h0;
    end
    if (a >= 'h120 && a <= 'h13C) begin
      p = (a - 'h120) / 4;
      return p < PORTS ? overrun_m[p] : 32'h0;
    end
    if (a >= 'h140 && a <= 'h15C) begin
      p = (a - 'h140) / 4;
      return p < PORTS ? unmatched_m[p] : 32'h0;
    end
    if (a >= 'h180 && a <= 'h19C) return unplaced[32*((a-'h180)/4)+:32];
    case (a)
      'h00: return 32'h5341_4701;
      'h08: begin
        return {
          8'd0,
          last_code_m,
          7'd0,
          decided,
          sweeping,
          holdover,
          synced,
          safe,
          stale,
          active,
          tb_pending,
          tb_busy
        };
      end
      'h20: return 32'(last_gen_m);
      'h24: return {8'd0, fault_index_m, 8'd0, fault_code_m};
      'h28: return classes_m;
      'h2C: return commit_cycles_m;
      'h30: return 32'(irq_m);
      'h38: return 32'(apb_err_m);
      'h78: return late_m;
      'h7C: return step_m;
      'h80: return switch_m;
      default: return 32'h0;
    endcase
  endfunction

  // Checked register access with model update
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
    logic  [31:0] rdata;
    logic  [31:0] expected;
    logic  [ 7:0] exp_err;
    bit           err;
    int           waits;
    int           a = int'(addr & 16'hFFFC);
    kind_e        k = kind_of(addr);
    bit           is_cancel;
    is_cancel = write && a == int'(A_COMMIT) && data[1:0] == 2'd3 && strb == 4'hF;
    exp_err  = expect_err(write, addr, data, strb);
    expected = (k == K_DESC) ? desc_word(a) : expect_read(addr);
    if (write && a == 'h84 && exp_err == ERR_NONE) rw_m[a] = data & rw_mask(a);
    apb(write, addr, data, strb, rdata, err, waits);
    if (err != (exp_err != ERR_NONE)) begin
      fail($sformatf(
           "%s 0x%04h: pslverr %0d, wanted reason %0d", write ? "write" : "read", addr, err, exp_err
           ));
    end
    if (k == K_DESC && waits > 8) fail($sformatf("descriptor access took %0d wait states", waits));
    if (k == K_RW && a == 'h84 && write && waits > 40) fail("read-back took over 40 wait states");
    if (is_cancel && waits != 1) fail($sformatf("cancel took %0d wait states, wanted 1", waits));
    if (k != K_DESC && !(a == 'h84 && write) && !is_cancel && waits != 0) begin
      fail($sformatf("register access 0x%04h took %0d wait states", addr, waits));
    end
    if (exp_err != ERR_NONE) begin
      apb_err_m = exp_err;
      return;
    end
    if (!write) begin
      if (k != K_WO && rdata !== expected) begin
        fail($sformatf("read 0x%04h = 0x%08h, wanted 0x%08h", addr, rdata, expected));
      end
      if (k == K_WO && rdata !== 32'h0)
        fail($sformatf("write-only 0x%04h read 0x%08h", addr, rdata));
      return;
    end
    if (k == K_DESC) begin
      desc_write(a, data);
    end else if (plain_rw(a)) begin
      rw_m[a] = data & rw_mask(a);
      if (a == 'h84) begin
        if (data[31:28] > 4'd3) rb_data_m = '0;
      end
    end else if (a == 'h28) begin
      classes_m = classes_m & ~data;
    end else if (a == 'h30) begin
      irq_m = irq_m & ~data[5:0];
    end else if (a == 'h0C && data[1:0] != 2'd3) begin
      tb_busy = 1;
    end else if (a == 'h0C) begin
      tb_pending = 0;
    end
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    access (1'b1, addr, data);
  endtask

  task automatic rd(input logic [15:0] addr);
    access (1'b0, addr, 32'h0);
  endtask

  // Descriptor model
  function automatic logic [31:0] desc_word(input int a);
    int i = (a - 'h1000) / 16;
    int w = (a / 4) % 4;
    return written_m[i] ? mem_m[i][32*w+:32] : 32'h0;
  endfunction

  task automatic desc_write(input int a, input logic [31:0] data);
    int i = (a - 'h1000) / 16;
    int w = (a / 4) % 4;
    if (!written_m[i]) mem_m[i] = '0;
    written_m[i]       = 1;
    mem_m[i][32*w+:32] = data;
    modified_m[i]      = 1'b1;
    open_m[i]          = w != 3;
  endtask

  task automatic check_vectors();
    if (open_entries !== open_m) fail("open vector differs from the model");
    if (modified !== modified_m) fail("modified vector differs from the model");
  endtask

  // Read every register of the map
  task automatic sweep_map();
    for (int a = 0; a < 'h200; a += 4) begin
      if (kind_of(16'(a)) != K_NONE || ($urandom % 4) == 0) rd(16'(a));
    end
  endtask

  // Engine reads against the descriptor model
  task automatic engine_reads(input int n);
    logic [IDX_W-1:0] idx;
    logic [    127:0] want;
    for (int k = 0; k < n; k++) begin
      idx     = IDX_W'($urandom);
      eng_en  = 1'b1;
      eng_idx = idx;
      @(posedge clk);
      #1;
      eng_en  = 1'b0;
      eng_idx = IDX_W'($urandom);
      @(negedge clk);
      want = written_m[idx] ? mem_m[idx] : '0;
      if (eng_data !== desc_t'(want)) begin
        fail($sformatf("engine read of entry %0d gave %h, wanted %h", idx, eng_data, want));
      end
      n_eng_reads++;
      @(posedge clk);
      #1;
    end
  endtask

  // Unit models answering the sequencer
  task automatic unit_delay(input int max);
    repeat ($urandom_range(max, 0)) @(posedge clk);
    #1;
  endtask

  initial begin : unit_models
    val_done          = 1'b0;
    val_fault         = 1'b0;
    val_code          = F_NONE;
    val_index         = '0;
    val_classes       = '0;
    key_done          = 1'b0;
    sort_done         = 1'b0;
    sort_dup          = 1'b0;
    sort_dup_index    = '0;
    clear_done        = 1'b0;
    place_done        = 1'b0;
    place_fail        = 1'b0;
    place_fail_index  = '0;
    revert_done       = 1'b0;
    cmp_done          = 1'b0;
    cmp_overflow      = 1'b0;
    cmp_overflow_port = '0;
    forever begin
      @(negedge clk);
      if (val_start) begin
        if (val_mode != sc.mode) fail("validator started in the wrong mode");
        @(posedge clk);
        #1;
        engine_reads(3);
        repeat (sc.val_delay) @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        val_done    = 1'b1;
        val_fault   = sc.val_fault;
        val_code    = sc.val_fault ? sc.val_code : fault_e'($urandom_range(21, 1));
        val_index   = 8'(sc.val_index);
        val_classes = sc.val_classes;
        @(posedge clk);
        #1;
        val_done  = 1'b0;
        val_fault = 1'b0;
        val_code  = fault_e'($urandom_range(21, 0));
      end else if (sort_start && clear_start) begin
        if (sort_dup_check) fail("priority sort started with the duplicate check");
        fork
          begin
            @(posedge clk);
            #1;
            unit_delay(sc.max_delay);
            sort_done = 1'b1;
            sort_dup  = 1'($urandom);
            @(posedge clk);
            #1;
            sort_done = 1'b0;
          end
          begin
            @(posedge clk);
            #1;
            unit_delay(sc.max_delay);
            clear_done = 1'b1;
            @(posedge clk);
            #1;
            clear_done = 1'b0;
          end
        join
      end else if (sort_start) begin
        if (!sort_dup_check) fail("duplicate sort started without the check");
        @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        sort_done      = 1'b1;
        sort_dup       = sc.dup;
        sort_dup_index = IDX_W'(sc.dup_index);
        @(posedge clk);
        #1;
        sort_done = 1'b0;
        sort_dup  = 1'b0;
      end else if (key_start) begin
        @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        key_done = 1'b1;
        @(posedge clk);
        #1;
        key_done = 1'b0;
      end else if (place_start) begin
        if (place_mode != sc.mode) fail("allocator started in the wrong mode");
        if (sc.mode != MODE_FULL && place_index != IDX_W'(sc.index)) fail("wrong place index");
        @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        place_done       = 1'b1;
        place_fail       = sc.place_fail;
        place_fail_index = IDX_W'(sc.fail_index);
        @(posedge clk);
        #1;
        place_done = 1'b0;
        place_fail = 1'b0;
      end else if (cmp_start) begin
        @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        cmp_done          = 1'b1;
        cmp_overflow      = sc.overflow;
        cmp_overflow_port = 3'(sc.ovf_port);
        @(posedge clk);
        #1;
        cmp_done     = 1'b0;
        cmp_overflow = 1'b0;
      end else if (revert) begin
        @(posedge clk);
        #1;
        unit_delay(sc.max_delay);
        revert_done = 1'b1;
        @(posedge clk);
        #1;
        revert_done = 1'b0;
      end
    end
  end

  // Log phase starts and results
  always @(negedge clk) begin
    string s;
    if (rst_n) begin
      s = "";
      if (val_start) s = {s, "VAL+"};
      if (sort_clear) s = {s, "SCLR+"};
      if (sort_start) s = {s, sort_dup_check ? "SORTD+" : "SORT+"};
      if (clear_start) s = {s, "CLR+"};
      if (key_start) s = {s, "KEY+"};
      if (place_start) s = {s, "PLACE+"};
      if (cmp_start) s = {s, "CMP+"};
      if (revert) s = {s, "REVERT+"};
      if (accept) s = {s, "ACCEPT+"};
      if (sw_ready) s = {s, "READY+"};
      if (result_valid) s = {s, result_accept ? "ACC+" : "REJ+"};
      if (s != "") events.push_back(s.substr(0, s.len() - 2));
      if (result_valid) begin
        result_cycle = cycles;
        n_results++;
      end
      if (sw_cancel) n_sw_cancel++;
      if (unblock_valid) n_unblock++;
      if (base_written) n_base++;
    end
  end

  // Answer read-back requests
  initial begin : rb_model
    rb_ack  = 1'b0;
    rb_data = '0;
    forever begin
      @(negedge clk);
      if (rb_req && rst_n) begin
        if (rb_target != rb_target_e'(rw_m['h84][31:28]) || rb_port != rw_m['h84][26:24]
            || rb_index != rw_m['h84][11:0]) begin
          fail("read-back request fields differ from RB_ADDR");
        end
        @(posedge clk);
        #1;
        repeat ($urandom_range(
            rb_max_delay, 0
        )) begin
          @(negedge clk);
          if (!rb_req) fail("read-back request dropped before its acknowledge");
          @(posedge clk);
          #1;
        end
        rb_ack = 1'b1;
        for (int k = 0; k < 8; k++) rb_data[32*k+:32] = $urandom;
        rb_data_m = rb_data;
        n_rb++;
        @(posedge clk);
        #1;
        rb_ack  = 1'b0;
        rb_data = '0;
      end
    end
  end

  // Count events into the model as the registers do
  always @(negedge clk) begin
    if (rst_n) begin
      late_m   = late_m + 32'(late);
      step_m   = step_m + 32'(step_ev);
      switch_m = switch_m + 32'(switched);
      for (int p = 0; p < PORTS; p++) begin
        overrun_m[p]   = overrun_m[p] + 32'(overrun[p]);
        unmatched_m[p] = unmatched_m[p] + 32'(unmatched_drop[p]);
      end
      irq_m = irq_m | {blocked_event, safe_enter, late, switched, result_valid && !result_accept,
                       result_valid && result_accept};
    end
  end

  // Expected outcome of the scenario
  function automatic void expect_outcome(output bit acc, output logic [7:0] code,
                                         output logic [7:0] index, output logic [31:0] classes);
    bit full = sc.mode == MODE_FULL;
    acc = 0;
    if (sc.val_fault) begin
      code    = 8'(sc.val_code);
      index   = 8'(sc.val_index);
      classes = sc.val_classes;
    end else if (full && sc.dup) begin
      code    = 8'd19;
      index   = 8'(sc.dup_index);
      classes = 32'd1 << 19;
    end else if (sc.place_fail && !(full && rw_m['h04][0])) begin
      code    = 8'd20;
      index   = 8'(full ? sc.fail_index : sc.index);
      classes = 32'd1 << 20;
    end else if (sc.overflow) begin
      code    = 8'd21;
      index   = 8'(sc.ovf_port);
      classes = 32'd1 << 21;
    end else begin
      acc     = 1;
      code    = 8'd0;
      index   = 8'd0;
      classes = 32'd0;
    end
  endfunction

  function automatic string join_events(input string q[$]);
    string s = "";
    foreach (q[i]) s = {s, q[i], " "};
    return s;
  endfunction

  function automatic void expect_events(output string q[$]);
    bit full = sc.mode == MODE_FULL;
    q = {};
    if (full) q.push_back("VAL+SCLR");
    else q.push_back("VAL");
    if (sc.val_fault) begin
      q.push_back("REJ");
      return;
    end
    if (full) begin
      q.push_back("SORTD");
      if (sc.dup) begin
        q.push_back("REJ");
        return;
      end
      q.push_back("SCLR");
      q.push_back("KEY");
      q.push_back("SORT+CLR");
    end
    q.push_back("PLACE");
    if (sc.place_fail && !(full && rw_m['h04][0])) begin
      q.push_back("REJ");
      return;
    end
    q.push_back("CMP");
    if (sc.overflow) begin
      if (!full) q.push_back("REVERT");
      q.push_back("REJ");
      return;
    end
    q.push_back("ACCEPT+READY+ACC");
  endfunction

  // Fresh scenario that is accepted
  function automatic scen_t clean_scen(input mode_e mode, input int index);
    scen_t s;
    s.mode        = mode;
    s.index       = index;
    s.gen         = int'(last_gen_m) + 1;
    s.val_fault   = 0;
    s.val_code    = F_NONE;
    s.val_index   = 0;
    s.val_classes = '0;
    s.dup         = 0;
    s.dup_index   = 0;
    s.place_fail  = 0;
    s.fail_index  = 0;
    s.overflow    = 0;
    s.ovf_port    = 0;
    s.val_delay   = 0;
    s.max_delay   = 12;
    return s;
  endfunction

  // Run the scenario through the COMMIT register and check the outcome
  task automatic run_commit(input scen_t s);
    bit           acc;
    logic  [ 7:0] code;
    logic  [ 7:0] index;
    logic  [31:0] classes;
    string        want       [$];
    cfg_t         cfg_before;
    logic  [31:0] data;
    int           guard = 0;
    sc = s;
    expect_outcome(acc, code, index, classes);
    expect_events(want);
    events = {};
    cfg_before = cfg;
    data = {16'(s.gen), 8'(s.index), 6'd0, 2'(s.mode)};
    wr(A_COMMIT, data);
    @(negedge clk);
    if (!commit_start && !busy) fail("commit did not start");
    if (commit_mode != s.mode || commit_index != IDX_W'(s.index) || commit_gen != 16'(s.gen)) begin
      fail("commit request fields differ from the COMMIT write");
    end
    if (commit_crc != rw_m['h10] || change_time.ns != rw_m['h14][29:0]
        || change_time.sec != {rw_m['h1C][15:0], rw_m['h18]}) begin
      fail("commit CRC or change time differs from the registers");
    end
    if (ccfg != cfg_before) fail("latched configuration differs from the live one");
    @(posedge clk);
    #1;
    while (busy || result_valid) begin
      if (cancel_in_busy && busy) begin
        wr(A_COMMIT, 32'h3);
        rd(A_APB_ERR);
        cancel_in_busy = 0;
      end else if (poll && ($urandom % 3) == 0) rd(A_STATUS);
      else step(1);
      if (++guard > 5000) begin
        fail("commit never finished");
        break;
      end
    end
    tb_busy = 0;
    commit_cycles_m = result_cycle - commit_done_cycle;
    last_code_m = code;
    if (acc) begin
      last_gen_m = 16'(s.gen);
      modified_m = '0;
      tb_pending = 1;
    end else begin
      fault_code_m  = code;
      fault_index_m = index;
      classes_m     = classes_m | classes;
    end
    if (join_events(events) != join_events(want)) begin
      fail($sformatf("phases %s, wanted %s", join_events(events), join_events(want)));
    end
    if (pending != acc) fail("pending does not follow the result");
    if (last_gen != last_gen_m) fail("o_last_gen differs");
    if (commit_mode != s.mode || commit_gen != 16'(s.gen)) fail("commit fields not held");
    rd(A_STATUS);
    rd(A_FAULT);
    rd(A_FAULT_CLASSES);
    rd(A_LAST_GEN);
    rd(A_COMMIT_CYCLES);
    rd(A_IRQ_STATUS);
    check_vectors();
  endtask

  // Let the pending switch happen. Decided and pending read low in the switch cycle.
  task automatic do_switch();
    decided = 1'b1;
    step($urandom_range(6, 1));
    switched   = 1'b1;
    decided    = 1'b0;
    tb_pending = 0;
    step(1);
    switched = 1'b0;
    active   = 1'b1;
    step(1);
  endtask

  task automatic idle_inputs();
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    eng_en         = 1'b0;
    eng_idx        = '0;
    decided        = 1'b0;
    active         = 1'b0;
    stale          = 1'b1;
    unplaced       = '0;
    shadow_count   = '0;
    active_count   = '0;
    safe           = 1'b0;
    synced         = 1'b0;
    holdover       = 1'b0;
    sweeping       = 1'b0;
    switched       = 1'b0;
    late           = 1'b0;
    step_ev        = 1'b0;
    safe_enter     = 1'b0;
    blocked_event  = 1'b0;
    overrun        = '0;
    unmatched_drop = '0;
  endtask

  task automatic reset_model();
    rw_m.delete();
    for (int a = 0; a < 'h100; a += 4) begin
      if (plain_rw(a)) rw_m[a] = rw_reset(a);
    end
    for (int i = 0; i < STREAMS; i++) written_m[i] = 0;
    open_m          = '0;
    modified_m      = '0;
    last_gen_m      = '0;
    fault_code_m    = '0;
    fault_index_m   = '0;
    last_code_m     = '0;
    classes_m       = '0;
    irq_m           = '0;
    apb_err_m       = '0;
    commit_cycles_m = '0;
    late_m          = '0;
    step_m          = '0;
    switch_m        = '0;
    rb_data_m       = '0;
    for (int p = 0; p < PORTS; p++) begin
      overrun_m[p]   = '0;
      unmatched_m[p] = '0;
    end
    tb_busy    = 0;
    tb_pending = 0;
    sc         = clean_scen(MODE_FULL, 0);
  endtask

  // Check the live configuration fields against the model
  task automatic check_cfg();
    if (cfg.partial != rw_m['h04][0]) fail("cfg.partial");
    if (cfg.port_enable != rw_m['h40][7:0]) fail("cfg.port_enable");
    if (cfg.arrival_early != rw_m['h48][15:0]) fail("cfg.arrival_early");
    if (cfg.arrival_late != rw_m['h4C][15:0]) fail("cfg.arrival_late");
    if (cfg.fwd_latency != rw_m['h50][15:0]) fail("cfg.fwd_latency");
    if (cfg.start_guard != rw_m['h54][10:0]) fail("cfg.start_guard");
    if (cfg.hold_advance != rw_m['h58][15:0]) fail("cfg.hold_advance");
    if (cfg.switch_margin != rw_m['h5C][22:0]) fail("cfg.switch_margin");
    if (cfg.base_ns != rw_m['h60][29:0]) fail("cfg.base_ns");
    if (cfg.nominal_inc != rw_m['h64]) fail("cfg.nominal_inc");
    if (cfg.inc_min != rw_m['h68][7:0] || cfg.inc_max != rw_m['h68][15:8]) fail("cfg.inc_range");
    if (cfg.holdover != rw_m['h6C]) fail("cfg.holdover");
    if (cfg.block_threshold != rw_m['h70][7:0]) fail("cfg.block_threshold");
    for (int p = 0; p < PORTS_MAX; p++) begin
      if (32'(cfg.port_cfg[p]) != rw_m['hC0+4*p]) fail($sformatf("cfg.port_cfg[%0d]", p));
      if (32'(cfg.load_ceiling[p]) != rw_m['hE0+4*p]) fail($sformatf("cfg.load_ceiling[%0d]", p));
    end
  endtask

  // Tests
  task automatic test_reset_values();
    $display("reset_values: read the whole map after reset");
    sweep_map();
    check_cfg();
    if (ccfg != cfg) fail("latched configuration differs from reset");
    if (irq) fail("interrupt after reset");
  endtask

  task automatic test_rw_regs();
    $display("rw_regs: random writes and reads of every read-write register");
    for (int n = 0; n < 600; n++) begin
      int a = 4 * $urandom_range('hFC / 4, 1);
      if (plain_rw(a) && a != 'h84) begin
        int bases = n_base;
        wr(16'(a), $urandom);
        if (n_base != bases + 32'(a == 'h60)) fail("base write pulse count");
      end
      if (($urandom % 3) == 0) rd(16'(4 * $urandom_range('hFC / 4, 0)));
    end
    sweep_map();
    check_cfg();
    if (n_base == 0) fail("BASE_NS written without a pulse");
  endtask

  task automatic test_refusals();
    logic [15:0] a;
    $display("refusals: strobes, unmapped and read-only addresses");
    for (int n = 0; n < 400; n++) begin
      choice = $urandom % 4;
      case (choice)
        0: a = 16'(4 * $urandom_range('h200 / 4 - 1, 0));
        1: a = 16'($urandom) | 16'h2000;
        2: a = 16'h1000 + 16'($urandom % (16 * STREAMS));
        default: a = 16'($urandom_range('h1FF, 0));
      endcase
      if ((a & 16'hFFFC) inside {A_COMMIT, A_RB_ADDR, A_UNBLOCK}) continue;
      access (($urandom % 2) == 1, a, $urandom, ($urandom % 3) == 0 ? 4'($urandom) : 4'hF);
      if (($urandom % 8) == 0) rd(A_APB_ERR);
    end
    $display("refusals: descriptor and commit while busy and pending");
    wr(16'h1000, 32'h1234);
    sc = clean_scen(MODE_FULL, 0);
    sc.val_delay = 300;
    poll = 0;
    begin
      scen_t s = sc;
      fork
        run_commit(s);
        begin
          step(4);
          while (tb_busy && busy && sc.val_delay > 0) begin
            access (1'b0, 16'h1000 + 16'($urandom % 64 * 4), 0);
            access (1'b1, 16'h1000 + 16'($urandom % 64 * 4), $urandom);
            access (1'b1, A_COMMIT, {16'(last_gen_m + 1), 16'h0000});
            access (1'b1, A_COMMIT, {16'(last_gen_m + 1), 16'h0003});
            access (1'b1, A_RB_ADDR, {4'($urandom_range(2, 0)), 28'($urandom)});
            rd(A_APB_ERR);
            rd(A_STATUS);
            access (1'b1, A_RB_ADDR, {4'd3, 28'($urandom)});
            rd(A_RB_DATA + 16'(4 * ($urandom % 8)));
            wr(A_ARRIVAL_EARLY, $urandom);
            if (cycles - commit_done_cycle > 150) break;
          end
        end
      join
    end
    poll = 1;
    if (!pending) fail("commit not pending");
    for (int n = 0; n < 10; n++) begin
      access (1'b0, 16'h1000 + 16'($urandom % 64 * 4), 0);
      access (1'b1, 16'h1000 + 16'($urandom % 64 * 4), $urandom);
      access (1'b1, A_COMMIT, {16'(last_gen_m + 1), 14'h0, 2'($urandom_range(2, 0))});
      access (1'b1, A_RB_ADDR, {4'($urandom_range(3, 0)), 28'($urandom)});
      rd(A_APB_ERR);
    end
    do_switch();
    access (1'b1, A_COMMIT, 32'h3);
    rd(A_APB_ERR);
    check_vectors();
  endtask

  task automatic test_desc();
    logic [15:0] a;
    $display("desc: descriptor reads and writes against the model");
    for (int n = 0; n < 3000; n++) begin
      a = 16'h1000 + 16'(4 * ($urandom % (4 * STREAMS)));
      if (($urandom % 4) == 0) a = 16'h1000 + 16'(4 * ($urandom % 32));
      access (($urandom % 2) == 1, a, $urandom);
      if (($urandom % 64) == 0) check_vectors();
    end
    check_vectors();
    sc = clean_scen(MODE_FULL, 0);
    sc.val_delay = 40;
    run_commit(sc);
    if (modified != '0) fail("modified not cleared by an accepted commit");
    do_switch();
    for (int n = 0; n < 200; n++) access (($urandom % 2) == 1, 16'h1000 + 16'(4 * n), $urandom);
    check_vectors();
  endtask

  task automatic test_commit_full();
    $display("commit_full: accepted full commits");
    for (int n = 0; n < 20; n++) begin
      wr(A_COMMIT_CRC, $urandom);
      wr(A_CHANGE_NS, $urandom);
      wr(A_CHANGE_SEC_LO, $urandom);
      wr(A_CHANGE_SEC_HI, $urandom);
      wr(A_PORT_CFG + 16'(4 * ($urandom % 8)), $urandom);
      wr(A_CTRL, $urandom);
      wr(16'h1000 + 16'(4 * ($urandom % 1024)), $urandom);
      run_commit(clean_scen(MODE_FULL, $urandom % 256));
      do_switch();
    end
  endtask

  // Random rejection of one phase
  function automatic scen_t fault_scen(input mode_e mode);
    scen_t s = clean_scen(mode, $urandom % 256);
    choice = $urandom % 5;
    case (choice)
      0: begin
        s.val_fault   = 1;
        s.val_code    = fault_e'($urandom_range(18, 1));
        s.val_index   = $urandom % 256;
        s.val_classes = $urandom | (32'd1 << s.val_code);
      end
      1: begin
        s.dup       = 1;
        s.dup_index = $urandom % 256;
      end
      2: begin
        s.place_fail = 1;
        s.fail_index = $urandom % 256;
      end
      3: begin
        s.overflow = 1;
        s.ovf_port = $urandom % PORTS;
      end
      default: ;
    endcase
    if (($urandom % 4) == 0) s.dup = 1;
    if (($urandom % 4) == 0) s.overflow = 1;
    s.ovf_port = $urandom % PORTS;
    return s;
  endfunction

  task automatic test_commit_reject();
    $display("commit_reject: a fault in every phase, partial policy on and off");
    for (int n = 0; n < 60; n++) begin
      wr(A_CTRL, 32'($urandom % 2));
      run_commit(fault_scen(MODE_FULL));
      if (tb_pending) do_switch();
      if (($urandom % 4) == 0) wr(A_FAULT_CLASSES, $urandom);
    end
  endtask

  task automatic test_commit_incr();
    mode_e m;
    $display("commit_incr: add and remove, with unplaced and overflow reverts");
    for (int n = 0; n < 60; n++) begin
      m = ($urandom % 2) ? MODE_ADD : MODE_REMOVE;
      run_commit(fault_scen(m));
      if (tb_pending) do_switch();
    end
  endtask

  task automatic test_cancel();
    int cancels;
    $display("cancel: before and after the decision, with nothing pending, and while busy");
    wr(A_COMMIT, 32'h3);
    for (int n = 0; n < 12; n++) begin
      cancel_in_busy = 1;
      run_commit(clean_scen(MODE_FULL, 0));
      if (cancel_in_busy) fail("commit ended before the cancel while busy");
      cancels = n_sw_cancel;
      if (n % 3 == 0) begin
        decided = 1'b1;
        step(1);
        wr(A_COMMIT, 32'h3);
        if (!pending) fail("cancel after the decision dropped the pending switch");
        switched   = 1'b1;
        decided    = 1'b0;
        tb_pending = 0;
        step(1);
        switched = 1'b0;
      end else begin
        wr(A_COMMIT, 32'h3);
        @(negedge clk);
        if (pending) fail("cancel left the switch pending");
        if (n_sw_cancel != cancels + 1) fail("no cancel pulse to the switchover");
        step(1);
        wr(A_COMMIT, 32'h3);
      end
      rd(A_APB_ERR);
      rd(A_LAST_GEN);
      rd(A_STATUS);
    end
  endtask

  // Check that no placement starts in the FLT_REC_LAG + 1 cycles after a switch
  int unsigned since_switch = 1000;
  int unsigned place_gap_min = 1000;

  always @(posedge clk) begin
    if (place_start && since_switch < 1000) begin
      if (since_switch + 1 < place_gap_min) place_gap_min = since_switch + 1;
      if (since_switch + 1 <= FLT_REC_LAG + 1) begin
        fail($sformatf("placement started %0d cycles after a switch", since_switch + 1));
      end
    end
    if (switched) since_switch = 0;
    else if (since_switch < 1000) since_switch++;
  end

  // Cancel and commit that meet the output cycle of a switch
  task automatic test_switch_cycle();
    scen_t fast;
    $display("switch_cycle: cancel and commit in the output cycle of a switch");
    for (int n = 0; n < 4; n++) begin
      run_commit(clean_scen(MODE_FULL, 0));
      decided = 1'b1;
      step(2 + n);

      // Start a cancel's access phase in the switch cycle
      fork
        wr(A_COMMIT, 32'h3);
        begin
          step(1);
          switched   = 1'b1;
          decided    = 1'b0;
          tb_pending = 0;
          step(1);
          switched = 1'b0;
          active   = 1'b1;
        end
      join
      if (pending) fail("switch left the commit pending");
      rd(A_APB_ERR);
      rd(A_STATUS);

      // Put the setup phase of a fast incremental commit in the switch cycle
      run_commit(clean_scen(MODE_FULL, 0));
      decided = 1'b1;
      step(2 + n);
      switched   = 1'b1;
      decided    = 1'b0;
      tb_pending = 0;
      fast = clean_scen(MODE_ADD, 3 + n);
      fast.max_delay = 0;
      fork
        run_commit(fast);
        begin
          step(1);
          switched = 1'b0;
        end
      join
      if (!pending) fail("commit written in the switch cycle is not pending");
      rd(A_LAST_GEN);
      rd(A_STATUS);
      do_switch();
    end
    $display("switch_cycle: first placement %0d cycles after a switch", place_gap_min);
    if (place_gap_min == 1000) fail("no placement followed a switch");
  endtask

  task automatic test_readback();
    $display("readback: requests, acknowledge delays and capture");
    for (int n = 0; n < 200; n++) begin
      rb_max_delay = ($urandom % 4 == 0) ? 38 : 5;
      wr(A_RB_ADDR, ($urandom % 8 == 0) ? $urandom : {4'($urandom % 4), 28'($urandom)});
      for (int k = 0; k < 3; k++) rd(A_RB_DATA + 16'(4 * ($urandom % 8)));
      rd(A_RB_ADDR);
    end
    if (n_rb == 0) fail("no read-back request");
    $display("readback: unblock pulses");
    for (int n = 0; n < 50; n++) begin
      int unblocks = n_unblock;
      logic [31:0] d = $urandom;
      wr(A_UNBLOCK, d);
      if (n_unblock != unblocks + 1 || unblock_idx != d[IDX_W-1:0]) fail("unblock pulse");
    end
  endtask

  task automatic test_irq();
    $display("irq: events, enables and clears");
    for (int n = 0; n < 400; n++) begin
      choice = $urandom % 6;
      case (choice)
        0:       wr(A_IRQ_ENABLE, $urandom);
        1:       wr(A_IRQ_STATUS, $urandom);
        2: begin
          // Register writes take effect in the setup cycle, so raise the event there
          logic [31:0] rdata;
          bit          err;
          int          waits;
          fork
            apb(1'b1, A_IRQ_STATUS, 32'h3F, 4'hF, rdata, err, waits);
            begin
              blocked_event = 1'b1;
              step(1);
              blocked_event = 1'b0;
            end
          join
          irq_m = irq_m & ~6'h3F;
          irq_m[5] = 1'b1;
        end
        3: begin
          late = 1'b1;
          step(1);
          late = 1'b0;
        end
        4: begin
          safe_enter = 1'b1;
          step($urandom_range(2, 1));
          safe_enter = 1'b0;
        end
        default: rd(A_IRQ_STATUS);
      endcase
      @(negedge clk);
      if (irq != |(irq_m & rw_m['h34][5:0])) fail("o_irq differs from the model");
      step(1);
    end
    rd(A_IRQ_STATUS);
    rd(A_LATE_COUNT);
  endtask

  task automatic test_counters();
    $display("counters: traffic and time events");
    for (int n = 0; n < 3000; n++) begin
      late           = ($urandom % 5) == 0;
      step_ev        = ($urandom % 5) == 0;
      switched       = 1'b0;
      overrun        = PORTS'($urandom & $urandom);
      unmatched_drop = PORTS'($urandom);
      for (int p = 0; p < PORTS; p++) begin
        shadow_count[p] = 9'($urandom);
        active_count[p] = 9'($urandom);
      end
      for (int w = 0; w < 8; w++) unplaced[32*w+:32] = $urandom;
      safe     = 1'($urandom);
      synced   = 1'($urandom);
      holdover = 1'($urandom);
      sweeping = 1'($urandom);
      stale    = 1'($urandom);
      if (($urandom % 8) == 0) begin
        late           = 1'b0;
        step_ev        = 1'b0;
        overrun        = '0;
        unmatched_drop = '0;
        rd(16'(4 * $urandom_range('h19C / 4, 0)));
      end else begin
        step(1);
      end
    end
    late           = 1'b0;
    step_ev        = 1'b0;
    overrun        = '0;
    unmatched_drop = '0;
    step(1);
    sweep_map();
  endtask

  task automatic test_random();
    $display("random: mixed traffic");
    for (int n = 0; n < 80; n++) begin
      choice = $urandom % 6;
      case (choice)
        0: if (!tb_pending) run_commit(fault_scen(mode_e'($urandom_range(2, 0))));
        1:
        for (int k = 0; k < 20; k++) access (1'b1, 16'h1000 + 16'(4 * ($urandom % 1024)), $urandom);
        2: wr(A_RB_ADDR, {4'($urandom % 4), 28'($urandom)});
        3: begin
          // Commits go through run_commit only, so a random COMMIT access is a read
          logic [15:0] a = 16'(4 * $urandom_range('h1A0 / 4, 0));
          access (($urandom % 2) == 1 && a != A_COMMIT, a, $urandom,
                  ($urandom % 6) == 0 ? 4'($urandom) : 4'hF);
        end
        4: if (tb_pending) do_switch();
        default: if (tb_pending && !decided) wr(A_COMMIT, 32'h3);
      endcase
    end
    check_vectors();
    sweep_map();
  endtask

  // Descriptor write against an accepted result
  // A descriptor write is taken only while the commit sequencer is idle, so it never lands
  // in the cycle that clears the modified vector. Check it on every run.
  a_desc_write_vs_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(u_regs.u_desc.ram_we && u_regs.u_desc.i_clear_modified));

  // The setup flag of a BASE_NS write leads the register file's pulse by one cycle
  a_base_setup_leads :
  assert property (@(posedge clk) disable iff (!rst_n) base_setup |=> base_written);
  a_base_written_led :
  assert property (@(posedge clk) disable iff (!rst_n) base_written |-> $past(base_setup));

  // Watchdog
  initial begin
    #(longint'(PERIOD_PS) * WATCHDOG);
    $display("RESULT FAIL watchdog");
    $finish;
  end

  // Reset checks. The ready flop takes its reset value at the first edge in reset.
  bit rst_seen;
  always @(posedge clk) rst_seen <= !rst_n;
  always @(negedge clk) begin
    if (!rst_n && rst_seen && pready) fail("pready during reset");
  end

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_regs: test %s seed %0d", test, seed);
    idle_inputs();
    reset_model();
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b1;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    rd(A_ID);
    case (test)
      "reset_values":  test_reset_values();
      "rw_regs":       test_rw_regs();
      "refusals":      test_refusals();
      "desc":          test_desc();
      "commit_full":   test_commit_full();
      "commit_reject": test_commit_reject();
      "commit_incr":   test_commit_incr();
      "cancel":        test_cancel();
      "switch_cycle":  test_switch_cycle();
      "readback":      test_readback();
      "irq":           test_irq();
      "counters":      test_counters();
      "random":        test_random();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase
    step(4);
    $display("tb_regs: %0d cycles, %0d results, %0d engine reads, %0d read-backs, %0d cancels",
             cycles, n_results, n_eng_reads, n_rb, n_sw_cancel);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d mismatches", errors);
    $finish;
  end

endmodule
