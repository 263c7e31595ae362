// Allocator free-run search pipeline

module sag_alloc_search
  import sag_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Word under test, in the cycle its occupancy data arrives
    input logic                  i_valid,
    input logic [          63:0] i_word,
    input logic [OCC_ADDR_W-1:0] i_addr,
    input logic                  i_first,
    input logic                  i_last,
    input logic [           6:0] i_lo,
    input logic [           5:0] i_hi,

    // Run length as the largest power of two below it plus the rest
    input logic [2:0] i_pow,
    input logic [4:0] i_rest,

    // Earliest run end in the word, three cycles later
    output logic                  o_valid,
    output logic                  o_found,
    output logic                  o_last,
    output logic [OCC_ADDR_W-1:0] o_addr,
    output logic [           5:0] o_pos
);

  localparam int unsigned SPAN_LO = 33;
  localparam int unsigned SPAN_W = 128 - SPAN_LO;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = 16;
  localparam logic [OCC_ADDR_W-1:0] LAST_WORD = OCC_ADDR_W'(OCC_WORDS - 1);

  // Lowest set bit of a group
  function automatic logic [3:0] first_one(input logic [GROUP_W-1:0] bits);
    logic [3:0] index;
    index = '0;
    for (int i = GROUP_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = 4'(i);
      end
    end
    return index;
  endfunction

  // Stage 0: free runs of a power-of-two length
  logic [          63:0]      free;
  logic [          63:0]      history;
  logic [         127:0]      runs_1;
  logic [         127:0]      runs_2;
  logic [         127:0]      runs_4;
  logic [         127:0]      runs_8;
  logic [         127:0]      runs_16;
  logic [         127:0]      runs_32;
  /* verilator lint_off UNUSEDSIGNAL */
  // Run ends below bit 33 are never needed
  logic [         127:0]      runs_pow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          63:0]      range;
  logic [          63:0]      history_r;
  logic [    SPAN_W-1:0]      runs_r;
  logic [          63:0]      range_r;
  logic                       s0_valid_r;
  logic                       s0_last_r;
  logic [OCC_ADDR_W-1:0]      s0_addr_r;

  // Stage 1: runs of the full length, first hit per group
  logic [    SPAN_W-1:0]      runs_shift;
  logic [          63:0]      hit;
  logic [    GROUPS-1:0]      group_any;
  logic [    GROUPS-1:0][3:0] group_first;
  logic [    GROUPS-1:0]      group_any_r;
  logic [    GROUPS-1:0][3:0] group_first_r;
  logic                       s1_valid_r;
  logic                       s1_last_r;
  logic [OCC_ADDR_W-1:0]      s1_addr_r;

  // Stage 2: first group
  logic                       found;
  logic [           5:0]      pos;
  logic                       s2_valid_r;
  logic                       s2_found_r;
  logic                       s2_last_r;
  logic [OCC_ADDR_W-1:0]      s2_addr_r;
  logic [           5:0]      s2_pos_r;

  // Mask the slots of the last word that do not exist
  always_comb begin
    free = ~i_word;
    if (i_addr == LAST_WORD) begin
      free[63:OCC_LAST_BITS] = '0;
    end
  end

  // Start a search with no run carried in
  assign history = i_first ? 64'd0 : history_r;

  // Double the run length five times
  assign runs_1  = {free, history};
  assign runs_2  = runs_1 & (runs_1 << 1);
  assign runs_4  = runs_2 & (runs_2 << 2);
  assign runs_8  = runs_4 & (runs_4 << 4);
  assign runs_16 = runs_8 & (runs_8 << 8);
  assign runs_32 = runs_16 & (runs_16 << 16);

  always_comb begin
    unique case (i_pow)
      3'd0:    runs_pow = runs_1;
      3'd1:    runs_pow = runs_2;
      3'd2:    runs_pow = runs_4;
      3'd3:    runs_pow = runs_8;
      3'd4:    runs_pow = runs_16;
      default: runs_pow = runs_32;
    endcase
  end

  // Limit the run ends to the legal starts
  always_comb begin
    for (int j = 0; j < 64; j++) begin
      range[j] = (7'(j) >= i_lo) && (6'(j) <= i_hi);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      if (i_addr == LAST_WORD) begin
        history_r <= {free[OCC_LAST_BITS-1:0], history[63:OCC_LAST_BITS]};
      end else begin
        history_r <= free;
      end
      runs_r    <= runs_pow[127:SPAN_LO];
      range_r   <= range;
      s0_last_r <= i_last;
      s0_addr_r <= i_addr;
    end
  end

  // Two overlapping power-of-two runs make one run of the full length
  assign runs_shift = runs_r << i_rest;

  always_comb begin
    for (int j = 0; j < 64; j++) begin
      hit[j] = runs_r[31+j] && runs_shift[31+j] && range_r[j];
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g]   = |hit[g*GROUP_W+:GROUP_W];
      group_first[g] = first_one(hit[g*GROUP_W+:GROUP_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r) begin
      group_any_r   <= group_any;
      group_first_r <= group_first;
      s1_last_r     <= s0_last_r;
      s1_addr_r     <= s0_addr_r;
    end
  end

  // Pick the first group with a hit
  always_comb begin
    found = |group_any_r;
    pos   = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) begin
        pos = {2'(g), group_first_r[g]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_found_r <= found;
      s2_last_r  <= s1_last_r;
      s2_addr_r  <= s1_addr_r;
      s2_pos_r   <= pos;
    end
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_valid;
      s1_valid_r <= s0_valid_r;
      s2_valid_r <= s1_valid_r;
    end
  end

  assign o_valid = s2_valid_r;
  assign o_found = s2_found_r;
  assign o_last  = s2_last_r;
  assign o_addr  = s2_addr_r;
  assign o_pos   = s2_pos_r;

`ifndef SYNTHESIS
  // Range bounds stay inside one word
  a_range_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_lo <= 7'd64);

  a_found_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_found && o_addr == LAST_WORD) |-> o_pos < 6'(OCC_LAST_BITS));
`endif

endmodule
