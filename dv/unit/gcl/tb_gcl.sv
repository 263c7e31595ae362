// GCL compiler and schedule banks testbench

`timescale 1ps/1ps

module tb_gcl;
  import sag_pkg::*;
  import gcl_model_pkg::*;

  localparam int PORTS = 8;
  localparam int STREAMS = 256;
  localparam int IDX_W = $clog2(STREAMS);
  localparam int REC_W = IDX_W + INST_W;
  localparam int BUDGET = 800;
  localparam int RB_LIMIT = 40;
  localparam longint WATCHDOG = 2_000_000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #938 i_clk = !i_clk;

  // Compiler
  cfg_t                             ccfg;
  logic                             cmp_start;
  logic                             cmp_done;
  logic                             cmp_overflow;
  logic [2:0]                       cmp_overflow_port;
  logic [PORTS-1:0][GCL_CNT_W-1:0]  cmp_count;
  logic [PORTS-1:0]                 occ_en;
  logic [PORTS-1:0][OCC_ADDR_W-1:0] occ_addr;
  logic [PORTS-1:0][63:0]           occ_data;
  logic [PORTS-1:0]                 cmp_gcl_we;
  logic [PORTS-1:0][GCL_ADDR_W-1:0] cmp_gcl_addr;
  gcl_entry_t [PORTS-1:0]           cmp_gcl_wdata;
  logic                             desc_en;
  logic [IDX_W-1:0]                 desc_idx;
  desc_t                            desc_data;
  logic [STREAMS-1:0]               placed;
  logic                             cmp_ft_we;
  logic [IDX_W-1:0]                 cmp_ft_addr;
  ft_entry_t                        cmp_ft_wdata;
  logic [PORTS-1:0]                 cmp_rec_en;
  logic [PORTS-1:0][REC_W-1:0]      cmp_rec_addr;
  logic [PORTS-1:0][SLOT_W-1:0]     cmp_rec_rdata;
  owner_t [PORTS-1:0]               cmp_tail;
  owner_t [PORTS-1:0]               cmp_head;

  // Banks, driven by the compiler or by the test
  logic                             swap;
  logic                             bank;
  logic [PORTS-1:0]                 tb_gcl_we;
  logic [PORTS-1:0][GCL_ADDR_W-1:0] tb_gcl_addr;
  gcl_entry_t [PORTS-1:0]           tb_gcl_wdata;
  logic [PORTS-1:0]                 gcl_we;
  logic [PORTS-1:0][GCL_ADDR_W-1:0] gcl_addr;
  gcl_entry_t [PORTS-1:0]           gcl_wdata;
  logic                             tb_count_valid;
  logic [PORTS-1:0][GCL_CNT_W-1:0]  tb_count;
  logic [PORTS-1:0][GCL_CNT_W-1:0]  shadow_count;
  logic [PORTS-1:0][GCL_CNT_W-1:0]  active_count;
  logic [PORTS-1:0]                 ex_act_en;
  logic [PORTS-1:0][GCL_ADDR_W-1:0] ex_act_addr;
  gcl_entry_t [PORTS-1:0]           ex_act_data;
  logic [PORTS-1:0]                 ex_new_en;
  logic [PORTS-1:0][GCL_ADDR_W-1:0] ex_new_addr;
  gcl_entry_t [PORTS-1:0]           ex_new_data;
  logic [PORTS-1:0]                 rec_en;
  logic [PORTS-1:0]                 rec_we;
  logic [PORTS-1:0][REC_W-1:0]      rec_addr;
  logic [PORTS-1:0][SLOT_W-1:0]     rec_wdata;
  logic [PORTS-1:0][SLOT_W-1:0]     rec_rdata;
  logic [PORTS-1:0]                 flt_rec_en;
  logic [PORTS-1:0][REC_W-1:0]      flt_rec_addr;
  logic [PORTS-1:0][SLOT_W-1:0]     flt_rec_rdata;
  logic [PORTS-1:0]                 alc_rec_en;
  logic [PORTS-1:0][REC_W-1:0]      alc_rec_addr;
  logic [PORTS-1:0]                 alc_rec_gnt;
  logic [PORTS-1:0][SLOT_W-1:0]     alc_rec_rdata;
  logic                             tb_ft_we;
  logic [IDX_W-1:0]                 tb_ft_addr;
  ft_entry_t                        tb_ft_wdata;
  logic                             flt_ft_en;
  logic [IDX_W-1:0]                 flt_ft_addr;
  ft_entry_t                        flt_ft_data;
  logic                             rb_req;
  rb_target_e                       rb_target;
  logic [2:0]                       rb_port;
  logic [11:0]                      rb_index;
  logic                             rb_ack;
  logic [63:0]                      rb_data;
  owner_t [PORTS-1:0]               tb_tail;
  owner_t [PORTS-1:0]               tb_head;
  owner_t [PORTS-1:0]               act_tail;
  owner_t [PORTS-1:0]               new_head;

  sag_gcl_compiler #(
    .PORTS   (PORTS),
    .STREAMS (STREAMS)
  ) u_cmp (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_ccfg          (ccfg),
    .i_start         (cmp_start),
    .o_done          (cmp_done),
    .o_overflow      (cmp_overflow),
    .o_overflow_port (cmp_overflow_port),
    .o_entry_count   (cmp_count),
    .o_occ_en        (occ_en),
    .o_occ_addr      (occ_addr),
    .i_occ_data      (occ_data),
    .o_gcl_we        (cmp_gcl_we),
    .o_gcl_addr      (cmp_gcl_addr),
    .o_gcl_wdata     (cmp_gcl_wdata),
    .o_desc_en       (desc_en),
    .o_desc_idx      (desc_idx),
    .i_desc_data     (desc_data),
    .i_placed        (placed),
    .o_ft_we         (cmp_ft_we),
    .o_ft_addr       (cmp_ft_addr),
    .o_ft_wdata      (cmp_ft_wdata),
    .o_rec_en        (cmp_rec_en),
    .o_rec_addr      (cmp_rec_addr),
    .i_rec_rdata     (cmp_rec_rdata),
    .o_tail          (cmp_tail),
    .o_head          (cmp_head)
  );

  assign gcl_we    = cmp_gcl_we | tb_gcl_we;
  for (genvar p = 0; p < PORTS; p++) begin : g_mux
    assign gcl_addr[p]  = cmp_gcl_we[p] ? cmp_gcl_addr[p] : tb_gcl_addr[p];
    assign gcl_wdata[p] = cmp_gcl_we[p] ? cmp_gcl_wdata[p] : tb_gcl_wdata[p];
  end

  sag_banks #(
    .PORTS   (PORTS),
    .STREAMS (STREAMS)
  ) u_banks (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_swap          (swap),
    .o_bank          (bank),
    .i_gcl_we        (gcl_we),
    .i_gcl_addr      (gcl_addr),
    .i_gcl_wdata     (gcl_wdata),
    .i_count_valid   (cmp_done | tb_count_valid),
    .i_count         (cmp_done ? cmp_count : tb_count),
    .o_shadow_count  (shadow_count),
    .o_active_count  (active_count),
    .i_tail          (cmp_done ? cmp_tail : tb_tail),
    .i_head          (cmp_done ? cmp_head : tb_head),
    .o_act_tail      (act_tail),
    .o_new_head      (new_head),
    .i_ex_act_en     (ex_act_en),
    .i_ex_act_addr   (ex_act_addr),
    .o_ex_act_data   (ex_act_data),
    .i_ex_new_en     (ex_new_en),
    .i_ex_new_addr   (ex_new_addr),
    .o_ex_new_data   (ex_new_data),
    .i_rec_en        (rec_en),
    .i_rec_we        (rec_we),
    .i_rec_addr      (rec_addr),
    .i_rec_wdata     (rec_wdata),
    .o_rec_rdata     (rec_rdata),
    .i_flt_rec_en    (flt_rec_en),
    .i_flt_rec_bank  (bank),
    .i_flt_rec_addr  (flt_rec_addr),
    .o_flt_rec_rdata (flt_rec_rdata),
    .i_alc_rec_en    (alc_rec_en),
    .i_alc_rec_addr  (alc_rec_addr),
    .o_alc_rec_gnt   (alc_rec_gnt),
    .o_alc_rec_rdata (alc_rec_rdata),
    .i_ft_we         (cmp_ft_we | tb_ft_we),
    .i_ft_addr       (cmp_ft_we ? cmp_ft_addr : tb_ft_addr),
    .i_ft_wdata      (cmp_ft_we ? cmp_ft_wdata : tb_ft_wdata),
    .i_flt_ft_en     (flt_ft_en),
    .i_flt_ft_addr   (flt_ft_addr),
    .o_flt_ft_data   (flt_ft_data),
    .i_rb_req        (rb_req),
    .i_rb_target     (rb_target),
    .i_rb_port       (rb_port),
    .i_rb_index      (rb_index),
    .o_rb_ack        (rb_ack),
    .o_rb_data       (rb_data)
  );

  // Occupancy, descriptors and placement
  slot_map_t          occ_map [PORTS];
  logic [63:0]        occ_words [PORTS][OCC_WORDS];
  logic [31:0]        desc_words [STREAMS][4];
  int                 errors = 0;
  string              first_error = "";
  longint             cycle = 0;

  // Answer occupancy reads a cycle later, with noise when idle
  for (genvar p = 0; p < PORTS; p++) begin : g_occ
    always @(posedge i_clk) begin
      if (occ_en[p]) begin
        if (occ_addr[p] >= OCC_ADDR_W'(OCC_WORDS)) begin
          fail($sformatf("port %0d read occupancy word %0d", p, occ_addr[p]));
          occ_data[p] <= '0;
        end else begin
          occ_data[p] <= occ_words[p][occ_addr[p]];
        end
      end else begin
        occ_data[p] <= {$urandom, $urandom};
      end
    end
  end

  // Answer the compiler's record reads a cycle later, with noise when idle. Every slot that is
  // not set by a test lies clear of both list ends.
  logic [SLOT_W-1:0] own_rec [PORTS][STREAMS*MAX_INST];
  int                own_rd_n [PORTS][STREAMS];

  for (genvar p = 0; p < PORTS; p++) begin : g_rec
    always @(posedge i_clk) begin
      if (i_rst_n && cmp_rec_en[p]) begin
        cmp_rec_rdata[p] <= own_rec[p][cmp_rec_addr[p]];
        check_rec_read(p, int'(cmp_rec_addr[p]));
      end else begin
        cmp_rec_rdata[p] <= SLOT_W'($urandom);
      end
    end
  end

  always @(posedge i_clk) begin
    if (desc_en) begin
      desc_data <= {desc_words[desc_idx][3], desc_words[desc_idx][2],
                    desc_words[desc_idx][1], desc_words[desc_idx][0]};
    end else begin
      desc_data <= {$urandom, $urandom, $urandom, $urandom};
    end
  end

  // Record every compiler write
  longint unsigned got_gcl [PORTS][GCL_DEPTH];
  int              got_gcl_n [PORTS][GCL_DEPTH];
  longint unsigned got_ft [STREAMS];
  int              got_ft_n [STREAMS];

  always @(posedge i_clk) begin
    cycle = cycle + 1;
    for (int p = 0; p < PORTS; p++) begin
      if (cmp_gcl_we[p]) begin
        got_gcl[p][cmp_gcl_addr[p]] = cmp_gcl_wdata[p];
        got_gcl_n[p][cmp_gcl_addr[p]]++;
      end
    end
    if (cmp_ft_we) begin
      got_ft[cmp_ft_addr] = cmp_ft_wdata;
      got_ft_n[cmp_ft_addr]++;
    end
  end

  // Watchdog
  always @(posedge i_clk) begin
    if (cycle > WATCHDOG) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // A record read must be of the last instance of a placed stream on one of its ports
  function automatic void check_rec_read(int p, int addr);
    int i;
    int inst;
    i = addr / MAX_INST;
    inst = addr % MAX_INST;
    own_rd_n[p][i]++;
    if (!(desc_words[i][3][31] && placed[i] && desc_words[i][0][16 + p])) begin
      fail($sformatf("port %0d read the record of stream %0d, not placed there", p, i));
    end else if (inst != last_instance(desc_words[i][1])) begin
      fail($sformatf("port %0d read instance %0d of stream %0d, expected %0d", p, inst, i,
                     last_instance(desc_words[i][1])));
    end
  endfunction

  // Records clear of the list ends
  function automatic void clear_records();
    for (int p = 0; p < PORTS; p++) begin
      for (int j = 0; j < STREAMS * MAX_INST; j++) begin
        own_rec[p][j] = SLOT_W'($urandom_range(1, NSLOTS - 100));
      end
    end
  endfunction

  // Give each port at most one stream that reaches the end, wraps or starts at slot 0
  function automatic void random_owners();
    clear_records();
    ccfg.start_guard = 11'($urandom_range(16, 2047));
    for (int p = 0; p < PORTS; p++) begin
      int i;
      int len;
      if ($urandom_range(0, 3) == 0) continue;
      i = -1;
      for (int t = 0; t < 64 && i < 0; t++) begin
        int c;
        c = $urandom_range(0, STREAMS - 1);
        if (desc_words[c][3][31] && placed[c] && desc_words[c][0][16 + p]) i = c;
      end
      if (i < 0) continue;
      desc_words[i][1][26:16] = 11'($urandom_range(64, 1522));
      len = (8 * (int'(desc_words[i][1][26:16]) + 20) + int'(ccfg.start_guard) + 255) / 256;
      case ($urandom_range(0, 3))
        0: own_rec[p][i * MAX_INST + last_instance(desc_words[i][1])] = SLOT_W'(NSLOTS - len);
        1: own_rec[p][i * MAX_INST + last_instance(desc_words[i][1])] = 0;
        default:
        own_rec[p][i * MAX_INST + last_instance(desc_words[i][1])] =
            SLOT_W'(NSLOTS - len + $urandom_range(1, len - 1));
      endcase
    end
  endfunction

  // Expected owners of one port from the records of the placed streams
  function automatic void expected_owners(int p, output logic [11:0] tail,
                                          output logic [11:0] head);
    tail = '0;
    head = '0;
    for (int i = 0; i < STREAMS; i++) begin
      bit t;
      bit h;
      if (!(desc_words[i][3][31] && placed[i] && desc_words[i][0][16 + p])) continue;
      end_hits(desc_words[i][1], int'(ccfg.start_guard),
               int'(own_rec[p][i * MAX_INST + last_instance(desc_words[i][1])]), t, h);
      if (t) tail = {1'b1, desc_words[i][0][30:28], 8'(i)};
      if (h) head = {1'b1, desc_words[i][0][30:28], 8'(i)};
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $display("ERROR %0t: %s", $time, msg);
  endfunction

  // Occupancy helpers
  function automatic void clear_map(int p);
    for (int s = 0; s < NSLOTS; s++) occ_map[p][s] = 1'b0;
  endfunction

  function automatic void set_run(int p, int start, int len);
    for (int k = 0; k < len; k++) occ_map[p][(start + k) % NSLOTS] = 1'b1;
  endfunction

  // Words from the slot map, with noise in the slots past the end
  function automatic void build_words();
    for (int p = 0; p < PORTS; p++) begin
      for (int w = 0; w < OCC_WORDS; w++) begin
        logic [63:0] word;
        word = {$urandom, $urandom};
        for (int b = 0; b < 64; b++) begin
          if (w * 64 + b < NSLOTS) word[b] = occ_map[p][w * 64 + b];
        end
        occ_words[p][w] = word;
      end
    end
  endfunction

  function automatic void default_cfg();
    ccfg = '0;
    ccfg.hold_advance = 16'd1024;
    for (int p = 0; p < PORTS; p++) begin
      ccfg.port_cfg[p].sched = 8'(8'hC0 >> (p % 3)) | 8'(p);
    end
  endfunction

  // Random descriptors, placed vector and filter table model
  function automatic void random_descs(int valid_pct);
    int periods[5] = '{500, 1000, 2000, 4000, 8000};
    for (int i = 0; i < STREAMS; i++) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 10) begin
        for (int w = 0; w < 4; w++) desc_words[i][w] = '0;
      end else begin
        for (int w = 0; w < 4; w++) desc_words[i][w] = $urandom;
        desc_words[i][1][13:0] = 14'(periods[$urandom_range(0, 4)]);
        desc_words[i][3][31] = ($urandom_range(0, 99) < valid_pct);
      end
      placed[i] = $urandom_range(0, 3) != 0;
    end
  endfunction

  // Expected lists of the compile in progress
  longint unsigned exp_list [PORTS][$];
  int exp_n [PORTS];

  // Build the words and the expected lists, clear the write record
  function automatic void prepare_compile(string name);
    $display("compile %s: start", name);
    build_words();
    for (int p = 0; p < PORTS; p++) begin
      exp_n[p] = compile_list(occ_map[p], int'(ccfg.hold_advance), ccfg.port_cfg[p].sched,
                              exp_list[p]);
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int j = 0; j < GCL_DEPTH; j++) got_gcl_n[p][j] = 0;
      if ($test$plusargs("SHOW") && exp_n[p] <= 8) begin
        for (int j = 0; j < exp_n[p]; j++) begin
          $display("  port %0d entry %0d: start %0d hold %0b rise %0b at %0d gate %02h", p, j,
                   exp_list[p][j][22:0], exp_list[p][j][24], exp_list[p][j][25],
                   exp_list[p][j][54:32], exp_list[p][j][63:56]);
        end
      end
    end
    for (int i = 0; i < STREAMS; i++) got_ft_n[i] = 0;
    for (int p = 0; p < PORTS; p++) for (int i = 0; i < STREAMS; i++) own_rd_n[p][i] = 0;
  endfunction

  // Compare counts, overflow, every written entry and the filter table
  function automatic void check_compile(string name);
    bit exp_ovf;
    int exp_port;
    exp_ovf = 0;
    exp_port = 0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (exp_n[p] > DEPTH) begin
        exp_ovf = 1;
        exp_port = p;
      end
    end
    if (cmp_overflow !== exp_ovf) fail($sformatf("%s: overflow %0b, expected %0b", name,
                                                 cmp_overflow, exp_ovf));
    if (exp_ovf && cmp_overflow_port != 3'(exp_port)) begin
      fail($sformatf("%s: overflow port %0d, expected %0d", name, cmp_overflow_port, exp_port));
    end

    for (int p = 0; p < PORTS; p++) begin
      int errs_port;
      errs_port = 0;
      $display("compile %s: port %0d, %0d entries expected, %0d reported", name, p, exp_n[p],
               cmp_count[p]);
      if (exp_n[p] > DEPTH) begin
        if (cmp_count[p] <= GCL_CNT_W'(DEPTH)) begin
          fail($sformatf("%s: port %0d count %0d, expected an overflow", name, p, cmp_count[p]));
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (got_gcl_n[p][j] > 1) fail($sformatf("%s: port %0d entry %0d written %0d times",
                                                  name, p, j, got_gcl_n[p][j]));
        end
        continue;
      end
      if (int'(cmp_count[p]) != exp_n[p]) begin
        fail($sformatf("%s: port %0d count %0d, expected %0d", name, p, cmp_count[p], exp_n[p]));
      end
      for (int j = 0; j < DEPTH; j++) begin
        if (j < exp_n[p]) begin
          if (got_gcl_n[p][j] != 1) begin
            fail($sformatf("%s: port %0d entry %0d written %0d times", name, p, j,
                           got_gcl_n[p][j]));
          end else if (got_gcl[p][j] != exp_list[p][j]) begin
            if (errs_port++ < 4) begin
              fail($sformatf("%s: port %0d entry %0d is %016h, expected %016h", name, p, j,
                             got_gcl[p][j], exp_list[p][j]));
            end else begin
              errors++;
            end
          end
        end else if (got_gcl_n[p][j] != 0) begin
          fail($sformatf("%s: port %0d entry %0d written past the list", name, p, j));
        end
      end
    end

    for (int p = 0; p < PORTS; p++) begin
      logic [11:0] exp_tail;
      logic [11:0] exp_head;
      expected_owners(p, exp_tail, exp_head);
      if (cmp_tail[p] !== exp_tail || cmp_head[p] !== exp_head) begin
        fail($sformatf("%s: port %0d owners %03h/%03h, expected %03h/%03h", name, p, cmp_tail[p],
                       cmp_head[p], exp_tail, exp_head));
      end
      if (exp_tail != 0 || exp_head != 0) begin
        $display("compile %s: port %0d tail owner %03h, head owner %03h", name, p, exp_tail,
                 exp_head);
      end
      for (int i = 0; i < STREAMS; i++) begin
        bit needed;
        needed = desc_words[i][3][31] && placed[i] && desc_words[i][0][16 + p];
        if (own_rd_n[p][i] != int'(needed)) begin
          fail($sformatf("%s: port %0d read the records of stream %0d %0d times", name, p, i,
                         own_rd_n[p][i]));
        end
      end
    end

    for (int i = 0; i < STREAMS; i++) begin
      longint unsigned e;
      e = ft_entry(desc_words[i][0], desc_words[i][1], desc_words[i][2], desc_words[i][3],
                   placed[i]);
      if (got_ft_n[i] != 1) begin
        fail($sformatf("%s: filter entry %0d written %0d times", name, i, got_ft_n[i]));
      end else if (got_ft[i] != e) begin
        fail($sformatf("%s: filter entry %0d is %016h, expected %016h", name, i, got_ft[i], e));
      end
    end
  endfunction

  // Compile and compare every port and the filter table
  task automatic do_compile(string name);
    int cycles;
    prepare_compile(name);
    @(negedge i_clk);
    cmp_start = 1'b1;
    @(negedge i_clk);
    cmp_start = 1'b0;
    cycles = 1;
    while (!cmp_done) begin
      @(negedge i_clk);
      cycles++;
      if (cycles > 5000) break;
    end
    if (!cmp_done) begin
      fail($sformatf("%s: no done", name));
      return;
    end
    $display("compile %s: done after %0d cycles", name, cycles);
    if (cycles > BUDGET) fail($sformatf("%s: %0d cycles, over the budget", name, cycles));

    check_compile(name);
  endtask

  // Serve every compile from one process, which keeps the simulation model small
  string compile_name;
  event  compile_go;
  event  compile_end;

  task automatic run_compile(string name);
    compile_name = name;
    ->compile_go;
    @(compile_end);
  endtask

  initial begin : compile_server
    forever begin
      @(compile_go);
      do_compile(compile_name);
      ->compile_end;
    end
  end

  // Read-back through the banks, checked against a value
  task automatic read_back(rb_target_e target, int port, int index, output logic [63:0] data);
    int waited;
    rb_req = 1'b1;
    rb_target = target;
    rb_port = 3'(port);
    rb_index = 12'(index);
    waited = 0;
    do begin
      @(negedge i_clk);
      waited++;
    end while (!rb_ack && waited < 200);
    data = rb_data;
    if (!rb_ack) fail($sformatf("read-back target %0d port %0d index %0d not acknowledged",
                                target, port, index));
    else if (waited > RB_LIMIT) fail($sformatf("read-back took %0d cycles", waited));
    @(negedge i_clk);
    rb_req = 1'b0;
  endtask

  task automatic check_rb(rb_target_e target, int port, int index, logic [63:0] exp, string what);
    logic [63:0] data;
    read_back(target, port, index, data);
    if (data !== exp) fail($sformatf("%s: read-back %0d/%0d/%0d gave %016h, expected %016h",
                                     what, target, port, index, data, exp));
  endtask

  // Directed occupancy scenarios
  task automatic test_empty();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    set_run(1, 0, NSLOTS);
    set_run(2, 100, 10);
    run_compile("empty");
  endtask

  task automatic test_slot0();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    set_run(0, 0, 5);
    set_run(1, 0, 5);
    set_run(1, 1000, 7);
    set_run(2, 0, 1);
    set_run(2, NSLOTS - 3, 1);
    set_run(3, 0, 57);
    set_run(3, NSLOTS - 4, 4);
    set_run(4, 0, 3);
    set_run(4, 7, 3);
    ccfg.hold_advance = 16'd2000;
    run_compile("slot0");
  endtask

  task automatic test_end();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    set_run(0, NSLOTS - 10, 10);
    set_run(1, NSLOTS - 1, 1);
    set_run(1, 3, 2);
    set_run(2, NSLOTS - 18, 18);
    set_run(3, NSLOTS - 19, 19);
    set_run(4, NSLOTS - 64 - 18, 64);
    set_run(5, NSLOTS - 5, 5);
    set_run(5, 2, 1);
    run_compile("end");
  endtask

  task automatic test_wrap();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    set_run(0, NSLOTS - 10, 20);
    set_run(1, NSLOTS - 1, 2);
    set_run(2, NSLOTS - 30, 57);
    set_run(2, 5000, 10);
    set_run(3, NSLOTS - 2, 3);
    set_run(3, 4, 2);
    set_run(3, NSLOTS - 6, 2);
    set_run(4, NSLOTS - 18, 36);
    set_run(5, 2, 1);
    set_run(5, NSLOTS - 5, 2);
    set_run(6, 1, 1);
    set_run(6, NSLOTS - 2, 1);
    set_run(7, 10, 1);
    set_run(7, NSLOTS - 10, 5);
    run_compile("wrap");
    ccfg.hold_advance = 16'd3000;
    run_compile("wrap ha 3000");
  endtask

  // Gaps around the hold advance, 1,024 ns is four slots
  task automatic test_gaps();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    for (int p = 0; p < PORTS; p++) begin
      int gap;
      gap = p + 1;
      for (int k = 0; k < 20; k++) set_run(p, 500 + k * (gap + 3), 3);
    end
    ccfg.hold_advance = 16'd1024;
    run_compile("gaps ha 1024");
    ccfg.hold_advance = 16'd1000;
    run_compile("gaps ha 1000");
    ccfg.hold_advance = 16'd1090;
    run_compile("gaps ha 1090");
    ccfg.hold_advance = 16'd64;
    run_compile("gaps ha 64");
    ccfg.hold_advance = 16'd65535;
    run_compile("gaps ha 65535");
  endtask

  // Rises that land within 64 ns of an entry edge
  int edges_ha[] = '{64, 100, 200, 250, 256, 300, 320, 400, 450, 500, 512, 540, 560, 600, 700,
                     768, 800, 1280, 1300, 1330, 1400, 1536, 2304, 2560};

  task automatic test_edges();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    set_run(0, 0, 1);
    set_run(0, 10, 1);
    set_run(1, 1, 2);
    set_run(1, 9000, 2);
    set_run(2, 2, 1);
    set_run(2, 20, 1);
    set_run(3, NSLOTS - 1, 1);
    set_run(3, 5, 2);
    set_run(4, 1, 1);
    set_run(5, 0, 1);
    set_run(6, 100, 1);
    set_run(6, 106, 1);
    set_run(7, 3, 1);
    set_run(7, NSLOTS - 2, 1);
    foreach (edges_ha[i]) begin
      ccfg.hold_advance = 16'(edges_ha[i]);
      run_compile($sformatf("edges ha %0d", edges_ha[i]));
    end
  endtask

  // 256 entries, 257 entries and 127 isolated windows
  task automatic test_limits();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    for (int k = 0; k < 127; k++) set_run(0, 100 + k * 200, 1 + k % 57);
    set_run(1, 0, 3);
    for (int k = 0; k < 127; k++) set_run(1, 100 + k * 200, 2);
    for (int k = 0; k < 128; k++) set_run(2, 100 + k * 200, 2);
    for (int k = 0; k < 127; k++) set_run(3, 20 + k * 3, 1);
    for (int k = 0; k < 128; k++) set_run(4, 20 + k * 240, 3);
    set_run(5, NSLOTS - 40, 60);
    for (int k = 0; k < 127; k++) set_run(5, 100 + k * 200, 2);
    for (int k = 0; k < 2000; k++) set_run(6, 3 + k * 7, 2);
    for (int k = 0; k < 127; k++) set_run(7, 64 * 100 + 2 * k, 1);
    run_compile("limits");

    // Move the only overflow to the last port, then to the first
    for (int p = 2; p < 7; p++) clear_map(p);
    set_run(7, 5, 1);
    run_compile("limits last port");
    for (int k = 0; k < 200; k++) set_run(0, 30_000 - 4 * k, 2);
    run_compile("limits first port");
  endtask

  // Dense changes on every port inside a few words
  task automatic test_dense();
    default_cfg();
    for (int p = 0; p < PORTS; p++) begin
      clear_map(p);
      for (int s = 0; s < 256; s += 2) set_run(p, 64 * (3 + p * 50) + s + p % 2, 1);
    end
    for (int p = 4; p < PORTS; p++) begin
      clear_map(p);
      for (int s = 0; s < 255; s += 2) set_run(p, 64 * (480 - p) + s, 1);
    end
    run_compile("dense");
    for (int p = 0; p < PORTS; p++) begin
      clear_map(p);
      for (int s = 0; s < NSLOTS; s += 2) set_run(p, s + p % 2, 1);
    end
    run_compile("alternating");
  endtask

  // Random maps from windows of 1 to 57 slots
  task automatic test_random(int rounds);
    for (int r = 0; r < rounds; r++) begin
      default_cfg();
      ccfg.hold_advance = 16'($urandom_range(64, 5000));
      if ($urandom_range(0, 3) == 0) ccfg.hold_advance = 16'($urandom_range(64, 65535));
      for (int p = 0; p < PORTS; p++) begin
        int windows;
        ccfg.port_cfg[p].sched = 8'($urandom);
        clear_map(p);
        windows = $urandom_range(0, 140);
        if ($urandom_range(0, 7) == 0) windows = $urandom_range(0, 3);
        for (int k = 0; k < windows; k++) begin
          set_run(p, $urandom_range(0, NSLOTS - 1), $urandom_range(1, 57));
        end
        if ($urandom_range(0, 5) == 0) set_run(p, 0, $urandom_range(1, 20));
        if ($urandom_range(0, 5) == 0) set_run(p, NSLOTS - 20, $urandom_range(1, 40));
      end
      random_descs(70);
      random_owners();
      run_compile($sformatf("random %0d", r));
    end
  endtask

  // Filter table writer on random descriptors
  task automatic test_filter();
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    for (int r = 0; r < 3; r++) begin
      random_descs(r == 0 ? 100 : 60);
      random_owners();
      run_compile($sformatf("filter %0d", r));
    end
    for (int i = 0; i < STREAMS; i++) placed[i] = 1'b1;
    random_owners();
    run_compile("filter all placed");
  endtask

  // Compile then read the shadow list back and swap it in
  task automatic test_compile_banks();
    logic [63:0] data;
    longint unsigned exp_list[$];
    int n;
    test_random(1);
    @(negedge i_clk);
    for (int p = 0; p < PORTS; p++) begin
      n = compile_list(occ_map[p], int'(ccfg.hold_advance), ccfg.port_cfg[p].sched, exp_list);
      if (n > DEPTH) continue;
      if (int'(shadow_count[p]) != n) fail($sformatf("shadow count %0d of port %0d, expected %0d",
                                                     shadow_count[p], p, n));
      if (new_head[p] !== cmp_head[p]) begin
        fail($sformatf("shadow head owner %03h of port %0d, expected %03h", new_head[p], p,
                       cmp_head[p]));
      end
      for (int k = 0; k < 6; k++) begin
        int j;
        j = (k == 0) ? 0 : (k == 1) ? n - 1 : $urandom_range(0, n - 1);
        check_rb(RB_GCL, p, j, exp_list[j], "compiled list");
      end
    end
    for (int k = 0; k < 8; k++) begin
      int i;
      i = $urandom_range(0, STREAMS - 1);
      check_rb(RB_FILTER, 0, i, ft_entry(desc_words[i][0], desc_words[i][1], desc_words[i][2],
                                         desc_words[i][3], placed[i]), "compiled filter table");
    end
  endtask

  // Bank model: contents by physical bank, and the active bank
  logic [63:0] m_gcl [2][PORTS][GCL_DEPTH];
  logic [SLOT_W-1:0] m_rec [2][PORTS][STREAMS*MAX_INST];
  logic [63:0] m_ft [2][STREAMS];
  bit m_gcl_v [2][PORTS][GCL_DEPTH];
  bit m_rec_v [2][PORTS][STREAMS*MAX_INST];
  bit m_ft_v [2][STREAMS];

  function automatic logic [REC_W-1:0] rec_addr_of(int j);
    return REC_W'((j * 37) % (STREAMS * MAX_INST));
  endfunction
  bit m_bank;
  int m_shadow_count [PORTS];
  int m_active_count [PORTS];
  logic [11:0] m_tail [2][PORTS];
  logic [11:0] m_head [2][PORTS];

  function automatic void idle_banks();
    tb_gcl_we = '0;
    tb_ft_we = 1'b0;
    tb_count_valid = 1'b0;
    swap = 1'b0;
    ex_act_en = '0;
    ex_new_en = '0;
    rec_en = '0;
    rec_we = '0;
    flt_rec_en = '0;
    alc_rec_en = '0;
    flt_ft_en = 1'b0;
    rb_req = 1'b0;
  endfunction

  // Fill the shadow banks through the writer ports
  task automatic fill_shadow(int entries);
    for (int j = 0; j < entries; j++) begin
      @(negedge i_clk);
      idle_banks();
      for (int p = 0; p < PORTS; p++) begin
        tb_gcl_we[p] = 1'b1;
        tb_gcl_addr[p] = 8'(j);
        tb_gcl_wdata[p] = {$urandom, $urandom};
        m_gcl[!m_bank][p][j] = tb_gcl_wdata[p];
        m_gcl_v[!m_bank][p][j] = 1'b1;
        rec_en[p] = 1'b1;
        rec_we[p] = 1'b1;
        rec_addr[p] = rec_addr_of(j);
        rec_wdata[p] = SLOT_W'($urandom);
        m_rec[!m_bank][p][rec_addr[p]] = rec_wdata[p];
        m_rec_v[!m_bank][p][rec_addr[p]] = 1'b1;
      end
      tb_ft_we = 1'b1;
      tb_ft_addr = IDX_W'(j);
      tb_ft_wdata = {$urandom, $urandom};
      m_ft[!m_bank][j] = tb_ft_wdata;
      m_ft_v[!m_bank][j] = 1'b1;
    end
    @(negedge i_clk);
    idle_banks();
    for (int p = 0; p < PORTS; p++) begin
      tb_count[p] = GCL_CNT_W'($urandom_range(1, 256));
      m_shadow_count[p] = tb_count[p];
      tb_tail[p] = {$urandom_range(0, 1) == 1, 11'($urandom)};
      tb_head[p] = {$urandom_range(0, 1) == 1, 11'($urandom)};
      m_tail[1][p] = tb_tail[p];
      m_head[1][p] = tb_head[p];
    end
    tb_count_valid = 1'b1;
    @(negedge i_clk);
    idle_banks();
  endtask

  task automatic do_swap();
    int t;
    @(negedge i_clk);
    swap = 1'b1;
    @(negedge i_clk);
    swap = 1'b0;
    m_bank = !m_bank;

    // Leave the previous records alone while the filter may still read them
    repeat (FLT_REC_LAG) @(negedge i_clk);
    t = m_shadow_count[0];
    for (int p = 0; p < PORTS; p++) begin
      t = m_shadow_count[p];
      m_shadow_count[p] = m_active_count[p];
      m_active_count[p] = t;
      {m_tail[0][p], m_tail[1][p]} = {m_tail[1][p], m_tail[0][p]};
      {m_head[0][p], m_head[1][p]} = {m_head[1][p], m_head[0][p]};
    end
  endtask

  function automatic void check_counts(string what);
    if (bank !== m_bank) fail($sformatf("%s: bank %0b, expected %0b", what, bank, m_bank));
    for (int p = 0; p < PORTS; p++) begin
      if (int'(shadow_count[p]) != m_shadow_count[p] || int'(active_count[p]) != m_active_count[p])
        fail($sformatf("%s: port %0d counts %0d/%0d, expected %0d/%0d", what, p, shadow_count[p],
                       active_count[p], m_shadow_count[p], m_active_count[p]));
      if (act_tail[p] !== m_tail[0][p] || new_head[p] !== m_head[1][p])
        fail($sformatf("%s: port %0d owners %03h/%03h, expected %03h/%03h", what, p, act_tail[p],
                       new_head[p], m_tail[0][p], m_head[1][p]));
    end
  endfunction

  // Read the active banks through the executor and filter ports
  task automatic check_active(int entries, string what);
    logic [SLOT_W-1:0] exp_rec [PORTS];
    bit exp_rec_v [PORTS];
    for (int j = 0; j < entries; j++) begin
      @(negedge i_clk);
      for (int p = 0; p < PORTS; p++) begin
        ex_act_en[p] = 1'b1;
        ex_act_addr[p] = 8'(j);
        ex_new_en[p] = 1'b1;
        ex_new_addr[p] = 8'(entries - 1 - j);
        flt_rec_en[p] = 1'b1;
        flt_rec_addr[p] = rec_addr_of($urandom_range(0, entries - 1));
        exp_rec[p] = m_rec[m_bank][p][flt_rec_addr[p]];
        exp_rec_v[p] = m_rec_v[m_bank][p][flt_rec_addr[p]];
      end
      flt_ft_en = 1'b1;
      flt_ft_addr = IDX_W'(j);
      @(negedge i_clk);
      for (int p = 0; p < PORTS; p++) begin
        if (ex_act_data[p] !== m_gcl[m_bank][p][j])
          fail($sformatf("%s: active entry %0d of port %0d", what, j, p));
        if (m_gcl_v[!m_bank][p][entries - 1 - j]
            && ex_new_data[p] !== m_gcl[!m_bank][p][entries - 1 - j])
          fail($sformatf("%s: new entry %0d of port %0d", what, entries - 1 - j, p));
        if (!exp_rec_v[p]) fail($sformatf("%s: record %0d never written", what, flt_rec_addr[p]));
        else if (flt_rec_rdata[p] !== exp_rec[p])
          fail($sformatf("%s: active record of port %0d", what, p));
      end
      if (flt_ft_data !== m_ft[m_bank][j]) fail($sformatf("%s: active filter entry %0d", what, j));
      idle_banks();
    end
  endtask

  task automatic test_banks_swap();
    idle_banks();
    m_bank = 0;
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int j = 0; j < GCL_DEPTH; j++) m_gcl_v[b][p][j] = 1'b0;
        for (int j = 0; j < STREAMS * MAX_INST; j++) m_rec_v[b][p][j] = 1'b0;
      end
      for (int j = 0; j < STREAMS; j++) m_ft_v[b][j] = 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      m_shadow_count[p] = 0;
      m_active_count[p] = 0;
      for (int b = 0; b < 2; b++) begin
        m_tail[b][p] = '0;
        m_head[b][p] = '0;
      end
    end
    @(negedge i_clk);
    check_counts("after reset");
    fill_shadow(40);
    check_counts("first list");
    do_swap();
    check_counts("first swap");
    fill_shadow(40);
    check_counts("second list");
    check_active(40, "after first swap");
    do_swap();
    check_counts("second swap");
    check_active(40, "after second swap");
    fill_shadow(60);
    do_swap();
    check_counts("third swap");
    check_active(60, "after third swap");
  endtask

  // Read-back waits for the executor, align reads wait for the filter
  task automatic test_banks_priority();
    logic [63:0] data;
    int waited;
    test_banks_swap();
    fill_shadow(20);

    // New-list reads hold off a GCL read-back of the same port
    @(negedge i_clk);
    rb_req = 1'b1;
    rb_target = RB_GCL;
    rb_port = 3'd5;
    rb_index = 12'd7;
    ex_new_en[5] = 1'b1;
    ex_new_addr[5] = 8'd3;
    waited = 0;
    repeat (10) begin
      @(negedge i_clk);
      if (rb_ack) fail("GCL read-back served during new-list reads");
      if (ex_new_data[5] !== m_gcl[!m_bank][5][3]) fail("new-list read during read-back");
    end
    ex_new_en[5] = 1'b0;
    while (!rb_ack && waited < 50) begin
      @(negedge i_clk);
      waited++;
      if (rb_ack) begin
        if (rb_data !== m_gcl[!m_bank][5][7]) fail("GCL read-back data after the wait");
      end
    end
    if (!rb_ack) fail("GCL read-back never served");
    @(negedge i_clk);
    rb_req = 1'b0;
    @(negedge i_clk);
    if (rb_ack) fail("second acknowledge");

    // Record writes hold off a record read-back
    rec_en[2] = 1'b1;
    rec_we[2] = 1'b1;
    rec_addr[2] = REC_W'(33);
    rec_wdata[2] = 15'h1234;
    m_rec[!m_bank][2][33] = 15'h1234;
    m_rec_v[!m_bank][2][33] = 1'b1;
    rb_req = 1'b1;
    rb_target = RB_RECORD;
    rb_port = 3'd2;
    rb_index = 12'd33;
    repeat (5) begin
      @(negedge i_clk);
      if (rb_ack) fail("record read-back served during allocator access");
    end
    rec_en[2] = 1'b0;
    rec_we[2] = 1'b0;
    waited = 0;
    while (!rb_ack && waited < 50) begin
      @(negedge i_clk);
      waited++;
    end
    if (!rb_ack || rb_data !== 64'h1234) fail("record read-back after the allocator");
    @(negedge i_clk);
    rb_req = 1'b0;

    // Filter reads win the active records, align reads get the free cycles
    for (int k = 0; k < 200; k++) begin
      logic [PORTS-1:0] fl;
      logic [PORTS-1:0] al;
      logic [SLOT_W-1:0] exp_rec [PORTS];
      logic [PORTS-1:0] exp_gnt;
      bit exp_rec_v [PORTS];
      @(negedge i_clk);
      idle_banks();
      fl = PORTS'($urandom);
      al = PORTS'($urandom);
      for (int p = 0; p < PORTS; p++) begin
        flt_rec_en[p] = fl[p];
        flt_rec_addr[p] = rec_addr_of($urandom_range(0, 59));
        alc_rec_en[p] = al[p];
        alc_rec_addr[p] = rec_addr_of($urandom_range(0, 59));
        exp_rec[p] = fl[p] ? m_rec[m_bank][p][flt_rec_addr[p]] : m_rec[m_bank][p][alc_rec_addr[p]];
        exp_rec_v[p] = fl[p] ? m_rec_v[m_bank][p][flt_rec_addr[p]]
                             : m_rec_v[m_bank][p][alc_rec_addr[p]];
      end
      exp_gnt = al & ~fl;
      #1;
      if (alc_rec_gnt !== exp_gnt) fail($sformatf("align grant %b, expected %b", alc_rec_gnt,
                                                   exp_gnt));
      @(negedge i_clk);
      for (int p = 0; p < PORTS; p++) begin
        if (!exp_rec_v[p]) fail("record read of an unwritten address");
        if (fl[p] && flt_rec_rdata[p] !== exp_rec[p]) fail("filter record read");
        if (!fl[p] && al[p] && alc_rec_rdata[p] !== exp_rec[p]) fail("align record read");
      end
    end
    idle_banks();

    // Writer cycles hold off a filter table read-back
    tb_ft_we = 1'b1;
    tb_ft_addr = IDX_W'(9);
    tb_ft_wdata = 64'h0123_4567_89AB_CDEF;
    m_ft[!m_bank][9] = tb_ft_wdata;
    m_ft_v[!m_bank][9] = 1'b1;
    rb_req = 1'b1;
    rb_target = RB_FILTER;
    rb_port = 3'd0;
    rb_index = 12'd9;
    repeat (3) begin
      @(negedge i_clk);
      if (rb_ack) fail("filter read-back served during writes");
    end
    tb_ft_we = 1'b0;
    waited = 0;
    while (!rb_ack && waited < 50) begin
      @(negedge i_clk);
      waited++;
    end
    if (!rb_ack || rb_data !== 64'h0123_4567_89AB_CDEF) fail("filter read-back after the writer");
    @(negedge i_clk);
    rb_req = 1'b0;
    @(negedge i_clk);
  endtask

  // Random read-back of all three targets
  task automatic test_banks_readback();
    test_banks_swap();
    fill_shadow(256);
    for (int k = 0; k < 300; k++) begin
      int p;
      int j;
      p = $urandom_range(0, PORTS - 1);
      case ($urandom_range(0, 2))
        0: begin
          j = $urandom_range(0, 255);
          check_rb(RB_GCL, p, j, m_gcl[!m_bank][p][j], "random read-back");
        end
        1: begin
          j = $urandom_range(0, STREAMS - 1);
          check_rb(RB_FILTER, p, j, m_ft[!m_bank][j], "random read-back");
        end
        default: begin
          j = int'(rec_addr_of($urandom_range(0, 255)));
          if (!m_rec_v[!m_bank][p][j]) fail("record model not written");
          check_rb(RB_RECORD, p, j, {49'd0, m_rec[!m_bank][p][j]}, "random read-back");
        end
      endcase
    end
  endtask

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gcl_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_gcl: test %s, seed %0d", test_name, seed);
    cmp_start = 1'b0;
    idle_banks();
    tb_gcl_addr = '0;
    tb_gcl_wdata = '0;
    tb_ft_addr = '0;
    tb_ft_wdata = '0;
    tb_count = '0;
    tb_tail = '0;
    tb_head = '0;
    clear_records();
    ex_act_addr = '0;
    ex_new_addr = '0;
    rec_addr = '0;
    rec_wdata = '0;
    flt_rec_addr = '0;
    alc_rec_addr = '0;
    flt_ft_addr = '0;
    rb_target = RB_GCL;
    rb_port = '0;
    rb_index = '0;
    placed = '0;
    for (int i = 0; i < STREAMS; i++) for (int w = 0; w < 4; w++) desc_words[i][w] = '0;
    default_cfg();
    for (int p = 0; p < PORTS; p++) clear_map(p);
    repeat (5) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (2) @(negedge i_clk);

    case (test_name)
      "gcl_empty":       test_empty();
      "gcl_slot0":       test_slot0();
      "gcl_end":         test_end();
      "gcl_wrap":        test_wrap();
      "gcl_gaps":        test_gaps();
      "gcl_edges":       test_edges();
      "gcl_limits":      test_limits();
      "gcl_dense":       test_dense();
      "gcl_random":      test_random(12);
      "ft_random":       test_filter();
      "compile_banks":   test_compile_banks();
      "banks_swap":      test_banks_swap();
      "banks_priority":  test_banks_priority();
      "banks_readback":  test_banks_readback();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (5) @(negedge i_clk);
    if (errors == 0) $display("RESULT PASS");
    else $display("RESULT FAIL %0d errors, first: %s", errors, first_error);
    $finish;
  end

endmodule
