// Sorter harness with its own reference sort

`timescale 1ps / 1ps

module tb_sort_harness
  import sag_pkg::*;
#(
    parameter int unsigned STREAMS = 256
) (
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned IDX_W = $clog2(STREAMS);
  localparam int unsigned BUDGET = 2400 * STREAMS / 256;

  logic              clear;
  logic              load_en;
  logic [ITEM_W-1:0] load_item;
  logic              start;
  logic              dup_check;
  logic              done;
  logic              dup;
  logic [ IDX_W-1:0] dup_index;
  logic [   IDX_W:0] count;
  logic              rd_en;
  logic [ IDX_W-1:0] rd_pos;
  logic [ITEM_W-1:0] rd_item;

  int                errors;
  int                last_cycles;
  int                max_cycles;

  sag_sorter #(
      .STREAMS(STREAMS)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (clear),
      .i_load_en  (load_en),
      .i_load_item(load_item),
      .i_start    (start),
      .i_dup_check(dup_check),
      .o_done     (done),
      .o_dup      (dup),
      .o_dup_index(dup_index),
      .o_count    (count),
      .i_rd_en    (rd_en),
      .i_rd_pos   (rd_pos),
      .o_rd_item  (rd_item)
  );

  initial begin
    clear       = 1'b0;
    load_en     = 1'b0;
    load_item   = '0;
    start       = 1'b0;
    dup_check   = 1'b0;
    rd_en       = 1'b0;
    rd_pos      = '0;
    errors      = 0;
    last_cycles = 0;
    max_cycles  = 0;
  end

  // Insertion sort, ascending over the whole item
  function automatic void model_sort(ref logic [ITEM_W-1:0] q[$]);
    logic [ITEM_W-1:0] x;
    int                j;
    for (int i = 1; i < q.size(); i++) begin
      x = q[i];
      j = i - 1;
      while (j >= 0 && q[j] > x) begin
        q[j+1] = q[j];
        j--;
      end
      q[j+1] = x;
    end
  endfunction

  // First neighbour pair with equal bits 63:8
  function automatic void model_dup(input logic [ITEM_W-1:0] q[$], output bit found,
                                    output int unsigned index);
    found = 0;
    index = 0;
    for (int i = 1; i < q.size(); i++) begin
      if (q[i][ITEM_W-1:8] == q[i-1][ITEM_W-1:8]) begin
        found = 1;
        index = int'(q[i][IDX_W-1:0]);
        return;
      end
    end
  endfunction

  task automatic fail(input string what);
    errors++;
    $display("ERROR: sorter(%0d): %s", STREAMS, what);
  endtask

  // Clear, load with random gaps, sort and check everything
  task automatic run_list(input logic [ITEM_W-1:0] items[$], input bit check_dups, input bit gaps,
                          input string name);
    logic        [ITEM_W-1:0] expect_q  [$];
    bit                       exp_dup;
    int unsigned              exp_index;
    int                       cycles;

    expect_q = items;
    model_sort(expect_q);
    model_dup(expect_q, exp_dup, exp_index);
    if (!check_dups) begin
      exp_dup = 0;
    end

    @(posedge i_clk);
    clear <= 1'b1;
    @(posedge i_clk);
    clear <= 1'b0;
    foreach (items[i]) begin
      if (gaps && ($urandom_range(3) == 0)) begin
        load_en <= 1'b0;
        @(posedge i_clk);
      end
      load_en   <= 1'b1;
      load_item <= items[i];
      @(posedge i_clk);
    end
    load_en <= 1'b0;
    @(posedge i_clk);
    if (count != (IDX_W + 1)'(items.size())) begin
      fail($sformatf("%s: count %0d, expected %0d", name, count, items.size()));
    end

    start     <= 1'b1;
    dup_check <= check_dups;
    @(posedge i_clk);
    start     <= 1'b0;
    dup_check <= 1'b0;
    cycles = 1;
    while (!done) begin
      @(posedge i_clk);
      cycles++;
      if (cycles > 4 * BUDGET) begin
        fail($sformatf("%s: no done after %0d cycles", name, cycles));
        return;
      end
    end
    last_cycles = cycles;
    if (cycles > max_cycles) begin
      max_cycles = cycles;
    end
    if (items.size() == STREAMS && cycles > BUDGET) begin
      fail($sformatf("%s: %0d cycles, budget %0d", name, cycles, BUDGET));
    end
    if (dup !== exp_dup || (exp_dup && dup_index !== IDX_W'(exp_index))) begin
      fail($sformatf(
           "%s: dup %0b index %0d, expected %0b index %0d", name, dup, dup_index, exp_dup, exp_index
           ));
    end

    // Read back the sorted list
    for (int i = 0; i < expect_q.size(); i++) begin
      @(posedge i_clk);
      if (done) begin
        fail($sformatf("%s: done longer than one cycle", name));
      end
      rd_en  <= 1'b1;
      rd_pos <= IDX_W'(i);
      @(posedge i_clk);
      rd_en <= 1'b0;
      @(negedge i_clk);
      if (rd_item !== expect_q[i]) begin
        fail($sformatf("%s: position %0d holds %h, expected %h", name, i, rd_item, expect_q[i]));
      end
    end

    // Results hold until the next start
    if (dup !== exp_dup || count != (IDX_W + 1)'(items.size())) begin
      fail($sformatf("%s: results not held", name));
    end
    $display("sorter(%0d): %s, %0d items, %0d cycles, dup %0b", STREAMS, name, items.size(),
             cycles, dup);
  endtask

  function automatic logic [ITEM_W-1:0] random_item();
    return {$urandom(), $urandom()};
  endfunction

endmodule
