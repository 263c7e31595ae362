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
  logic        [  GAIN_SHIFT_W-1:0] shift_d_r        [3];
  logic signed [         SAT_W-1:0] term_r;
  logic        [               1:0] valid_r;

  // Track valid data for the checks only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // Multiply the three 16-bit pieces of the offset
  always_ff @(posedge i_clk) begin
    low_product_r    <= i_offset[15:0] * i_mant;
    middle_product_r <= i_offset[31:16] * i_mant;
    high_product_r   <= $signed(i_offset[OFFSET_Q16_W-1:32]) * $signed({1'b0, i_mant});
    shift_d_r[0]     <= i_shift;
  end

  // Add the middle piece and the carry of the low one
  assign middle_sum = {1'b0, middle_product_r} + {17'd0, low_product_r[31:16]};

  always_ff @(posedge i_clk) begin
    low_bits_r       <= low_product_r[15:0];
    middle_sum_r     <= middle_sum;
    high_product_d_r <= high_product_r;
    shift_d_r[1]     <= shift_d_r[0];
  end

  // Add the high piece
  assign upper_sum = high_product_d_r + HIGH_PRODUCT_W'($signed({1'b0, middle_sum_r[32:16]}));

  always_ff @(posedge i_clk) begin
    product_r    <= {upper_sum[UPPER_W-1:0], middle_sum_r[15:0], low_bits_r};
    shift_d_r[2] <= shift_d_r[1];
  end

  // Shift toward minus infinity
  assign shifted = product_r >>> shift_d_r[2];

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $signed(
      upper_sum[HIGH_PRODUCT_W-1:UPPER_W-1]
  ) == 0 || $signed(
      upper_sum[HIGH_PRODUCT_W-1:UPPER_W-1]
  ) == -1);

endmodule
