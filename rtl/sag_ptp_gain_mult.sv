// gPTP servo gain product

module sag_ptp_gain_mult
  import sag_ptp_pkg::*;
#(
    parameter int unsigned SAT_W = 31
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic signed [OFFSET_Q16_W-1:0] i_offset,
    input  logic        [ GAIN_MANT_W-1:0] i_mant,
    input  logic        [GAIN_SHIFT_W-1:0] i_shift,
    output logic signed [       SAT_W-1:0] o_term
);

  localparam int unsigned HIGH_W = OFFSET_Q16_W - 32;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + GAIN_MANT_W + 1;
  localparam int unsigned UPPER_W = PRODUCT_W - 32;
  localparam int unsigned HIGH_PART_W = HIGH_W + 9;
  localparam logic signed [SAT_W-1:0] SAT_MAX = {1'b0, {(SAT_W - 1) {1'b1}}};
  localparam logic signed [SAT_W-1:0] SAT_MIN = {1'b1, {(SAT_W - 1) {1'b0}}};

  logic        [              32:0] middle_sum;
  logic signed [HIGH_PRODUCT_W-1:0] upper_sum;
  logic signed [     PRODUCT_W-1:0] shifted;
  logic                             fits;

  logic        [              31:0] low_product_r;
  logic        [              31:0] middle_product_r;
  logic signed [HIGH_PRODUCT_W-1:0] high_product_r;
  logic        [              15:0] low_bits_r;
  logic        [              32:0] middle_sum_r;
  logic signed [HIGH_PRODUCT_W-1:0] high_product_d_r;
  logic signed [     PRODUCT_W-1:0] product_r;
  logic signed [     PRODUCT_W-1:0] shifted_r;
  logic signed [  OFFSET_Q16_W-1:0] offset_r;
  logic        [   GAIN_MANT_W-1:0] mant_r;
  logic        [  GAIN_SHIFT_W-1:0] shift_d_r        [5];
  logic        [              23:0] low_part_r       [2];
  logic        [              23:0] middle_part_r    [2];
  logic signed [   HIGH_PART_W-1:0] high_part_r      [2];
  logic signed [         SAT_W-1:0] term_r;
  logic        [               3:0] valid_r;

  // Track valid data for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  // Take the operands into local flops, which drive only the multipliers
  always_ff @(posedge i_clk) begin
    offset_r <= i_offset;
    mant_r <= i_mant;
    shift_d_r[0] <= i_shift;
  end

  // Multiply the three pieces of the offset by each byte of the gain
  always_ff @(posedge i_clk) begin
    low_part_r[0]    <= offset_r[15:0] * mant_r[7:0];
    low_part_r[1]    <= offset_r[15:0] * mant_r[15:8];
    middle_part_r[0] <= offset_r[31:16] * mant_r[7:0];
    middle_part_r[1] <= offset_r[31:16] * mant_r[15:8];
    high_part_r[0]   <= $signed(offset_r[OFFSET_Q16_W-1:32]) * $signed({1'b0, mant_r[7:0]});
    high_part_r[1]   <= $signed(offset_r[OFFSET_Q16_W-1:32]) * $signed({1'b0, mant_r[15:8]});
    shift_d_r[1]     <= shift_d_r[0];
  end

  // Join the byte products of each piece
  always_ff @(posedge i_clk) begin
    low_product_r    <= 32'(low_part_r[0]) + {low_part_r[1], 8'd0};
    middle_product_r <= 32'(middle_part_r[0]) + {middle_part_r[1], 8'd0};
    high_product_r   <= HIGH_PRODUCT_W'(high_part_r[0]) + {high_part_r[1], 8'd0};
    shift_d_r[2]     <= shift_d_r[1];
  end

  // Add the middle piece and the carry of the low one
  assign middle_sum = {1'b0, middle_product_r} + {17'd0, low_product_r[31:16]};

  always_ff @(posedge i_clk) begin
    low_bits_r       <= low_product_r[15:0];
    middle_sum_r     <= middle_sum;
    high_product_d_r <= high_product_r;
    shift_d_r[3]     <= shift_d_r[2];
  end

  // Add the high piece
  assign upper_sum = high_product_d_r + HIGH_PRODUCT_W'($signed({1'b0, middle_sum_r[32:16]}));

  always_ff @(posedge i_clk) begin
    product_r    <= {upper_sum[UPPER_W-1:0], middle_sum_r[15:0], low_bits_r};
    shift_d_r[4] <= shift_d_r[3];
  end

  // Shift toward minus infinity
  assign shifted = product_r >>> shift_d_r[4];

  always_ff @(posedge i_clk) begin
    shifted_r <= shifted;
  end

  // Saturate to the term width
  assign fits = (shifted_r[PRODUCT_W-1:SAT_W-1] == '0) || (shifted_r[PRODUCT_W-1:SAT_W-1] == '1);

  always_ff @(posedge i_clk) begin
    if (fits) begin
      term_r <= shifted_r[SAT_W-1:0];
    end else begin
      term_r <= shifted_r[PRODUCT_W-1] ? SAT_MIN : SAT_MAX;
    end
  end

  assign o_term = term_r;

  // The high piece never overflows the product
  a_upper_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> $signed(
      upper_sum[HIGH_PRODUCT_W-1:UPPER_W-1]
  ) == 0 || $signed(
      upper_sum[HIGH_PRODUCT_W-1:UPPER_W-1]
  ) == -1);

endmodule
