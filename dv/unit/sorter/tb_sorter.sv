// Sorter unit testbench

`timescale 1ps / 1ps

module tb_sorter;
  import sag_pkg::*;

  localparam int unsigned CLK_PS = 1876;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic  clk;
  logic  rst_n;
  string test;
  int    seed;
  int    cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = !clk;
  end

  tb_sort_harness #(
      .STREAMS(256)
  ) u_full (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  tb_sort_harness #(
      .STREAMS(16)
  ) u_small (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("RESULT FAIL watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Items {40'd0, id, index} as the ID pass loads them
  function automatic logic [ITEM_W-1:0] id_item(input int unsigned id, input int unsigned index);
    return {40'd0, 16'(id), 8'(index)};
  endfunction

  function automatic logic [ITEM_W-1:0] rand_item();
    return {$urandom(), $urandom()};
  endfunction

  task automatic random_list(output logic [ITEM_W-1:0] q[$], input int n, input int kind);
    q = {};
    for (int i = 0; i < n; i++) begin
      unique case (kind)
        0: q.push_back(rand_item());
        1: q.push_back(id_item($urandom_range(20), i));
        2: q.push_back({32'($urandom_range(3)), 24'($urandom_range(3)), 8'(i)});
        default: q.push_back({$urandom_range(1) ? 32'hFFFF_FFFF : 32'h0, $urandom()});
      endcase
    end
  endtask

  task automatic t_sizes();
    int sizes[] = '{0, 1, 2, 3, 4, 5, 7, 8, 9, 31, 33, 64, 100, 127, 128, 129, 200, 254, 255, 256};
    logic [ITEM_W-1:0] q[$];
    foreach (sizes[k]) begin
      random_list(q, sizes[k], 0);
      u_full.run_list(q, 1'b1, 1'b0, $sformatf("random %0d", sizes[k]));
    end
    $display("sorter: longest sort of 256 items took %0d cycles", u_full.max_cycles);
  endtask

  task automatic t_random();
    logic [ITEM_W-1:0] q [$];
    int                n;
    for (int r = 0; r < 24; r++) begin
      n = ($urandom_range(3) == 0) ? 256 : $urandom_range(256);
      random_list(q, n, $urandom_range(3));
      u_full.run_list(q, 1'($urandom_range(1)), 1'b1, $sformatf("round %0d", r));
    end
  endtask

  task automatic t_equal();
    logic [ITEM_W-1:0] q    [                         $];
    int                sizes[] = '{2, 3, 17, 255, 256};
    foreach (sizes[k]) begin
      q = {};
      for (int i = 0; i < sizes[k]; i++) begin
        q.push_back(64'h0123_4567_89AB_CDEF);
      end
      u_full.run_list(q, 1'b1, 1'b0, $sformatf("all equal items %0d", sizes[k]));
      q = {};
      for (int i = 0; i < sizes[k]; i++) begin
        q.push_back(id_item(16'h5A5A, sizes[k] - 1 - i));
      end
      u_full.run_list(q, 1'b1, 1'b0, $sformatf("all equal keys %0d", sizes[k]));
      q = {};
      for (int i = 0; i < sizes[k]; i++) begin
        q.push_back({32'hDEAD_BEEF, $urandom()});
      end
      u_full.run_list(q, 1'b1, 1'b0, $sformatf("equal high halves %0d", sizes[k]));
    end
  endtask

  task automatic t_dup();
    logic [ITEM_W-1:0] q  [$];
    int                ids[$];
    int                id;
    for (int r = 0; r < 12; r++) begin
      int n;
      n   = (r < 4) ? 256 : $urandom_range(2, 256);
      ids = {};
      for (int i = 0; i < n; i++) begin
        ids.push_back(i * 7 + 3);
      end
      ids.shuffle();
      // Copy a few IDs onto other entries
      for (int d = 0; d < 1 + r % 3; d++) begin
        id = ids[$urandom_range(n-1)];
        ids[$urandom_range(n-1)] = id;
      end
      q = {};
      foreach (ids[i]) begin
        q.push_back(id_item(ids[i], i));
      end
      u_full.run_list(q, 1'b1, 1'b1, $sformatf("duplicate round %0d", r));
    end

    // Unique IDs, no duplicate
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back(id_item(65535 - i, i));
    end
    u_full.run_list(q, 1'b1, 1'b0, "unique IDs");

    // First and last positions
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back(id_item(i + 10, i));
    end
    q[200] = id_item(10, 200);
    u_full.run_list(q, 1'b1, 1'b0, "duplicate of the smallest ID");
    q[200] = id_item(200 + 10, 200);
    q[3]   = id_item(255 + 10, 3);
    u_full.run_list(q, 1'b1, 1'b0, "duplicate of the largest ID");
  endtask

  task automatic t_patterns();
    logic [ITEM_W-1:0] q[$];
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back(64'(i) << 20);
    end
    u_full.run_list(q, 1'b1, 1'b0, "already sorted");
    q.reverse();
    u_full.run_list(q, 1'b1, 1'b0, "reversed");
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back((i % 2) ? 64'(i) : 64'(1000 - i));
    end
    u_full.run_list(q, 1'b1, 1'b0, "interleaved");
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back({32'(i % 5), 32'(255 - i)});
    end
    u_full.run_list(q, 1'b1, 1'b0, "high half ties");
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back({32'(255 - i), 32'hFFFF_FFFF});
    end
    u_full.run_list(q, 1'b1, 1'b0, "low half all ones");
    q = {};
    for (int i = 0; i < 256; i++) begin
      q.push_back({1'b1, 63'(i)} ^ ((i % 3 == 0) ? 64'h8000_0000_0000_0000 : 64'h0));
    end
    u_full.run_list(q, 1'b1, 1'b0, "top bit split");
  endtask

  task automatic t_small();
    logic [ITEM_W-1:0] q[$];
    for (int n = 0; n <= 16; n++) begin
      random_list(q, n, n % 4);
      u_small.run_list(q, 1'b1, 1'b1, $sformatf("size %0d", n));
    end
    for (int r = 0; r < 10; r++) begin
      random_list(q, $urandom_range(16), 1);
      u_small.run_list(q, 1'b1, 1'b0, $sformatf("ID round %0d", r));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "sort_sizes";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_sorter: test %s, seed %0d", test, seed);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "sort_sizes":    t_sizes();
      "sort_random":   t_random();
      "sort_equal":    t_equal();
      "sort_dup":      t_dup();
      "sort_patterns": t_patterns();
      "sort_small":    t_small();
      default: begin
        $display("RESULT FAIL unknown test %s", test);
        $finish;
      end
    endcase

    repeat (4) @(posedge clk);
    if (u_full.errors + u_small.errors == 0) begin
      $display("RESULT PASS");
    end else begin
      $display("RESULT FAIL %0d mismatches", u_full.errors + u_small.errors);
    end
    $finish;
  end

endmodule
