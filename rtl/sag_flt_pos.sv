// Timestamp to hypercycle number and position

module sag_flt_pos
  import sag_pkg::*;
  import sag_flt_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    // A valid timestamp is below one second and fits 30 bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       31:0] i_ts_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [       29:0] i_base_ns,
    output logic [HYPER_W-1:0] o_hyper,
    output logic [  POS_W-1:0] o_pos
);

  localparam int unsigned STEPS = HYPER_W;
  localparam logic [29:0] NS_SEC = 30'(NS_PER_SEC);

  logic [       29:0] base_r;
  logic [       29:0] base_comp_r;
  logic [       30:0] diff;
  logic [       29:0] wrap;
  logic [       29:0] rem_r       [STEPS+1];
  logic [HYPER_W-1:0] hyper_r     [STEPS+1];

  // Register the base and its complement to one second
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r      <= '0;
      base_comp_r <= NS_SEC;
    end else begin
      base_r      <= i_base_ns;
      base_comp_r <= NS_SEC - i_base_ns;
    end
  end

  // Reduce the difference modulo one second, selecting a stage later for timing
  logic [30:0] diff_r;
  logic [29:0] wrap_r;

  assign diff = {1'b0, i_ts_ns[29:0]} - {1'b0, base_r};
  assign wrap = i_ts_ns[29:0] + base_comp_r;

  always_ff @(posedge i_clk) begin
    diff_r     <= diff;
    wrap_r     <= wrap;
    rem_r[0]   <= diff_r[30] ? wrap_r : diff_r[29:0];
    hyper_r[0] <= '0;
  end

  // Subtract 8 ms times 64, 32, 16, 8, 4, 2 and 1, one step a stage
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    localparam int unsigned BIT = STEPS - 1 - s;
    localparam logic [29:0] SUB = 30'(CYCLE_NS) << BIT;

    logic ge;

    assign ge = rem_r[s] >= SUB;

    always_ff @(posedge i_clk) begin
      rem_r[s+1]        <= ge ? rem_r[s] - SUB : rem_r[s];
      hyper_r[s+1]      <= hyper_r[s];
      hyper_r[s+1][BIT] <= ge;
    end
  end

  assign o_hyper = hyper_r[STEPS];
  assign o_pos   = rem_r[STEPS][POS_W-1:0];

endmodule
