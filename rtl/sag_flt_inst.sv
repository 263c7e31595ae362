// Stream instance and gate at the arrival position

module sag_flt_inst
  import sag_pkg::*;
  import sag_flt_pkg::*;
(
    input  logic               i_clk,
    input  logic [HYPER_W-1:0] i_hyper,
    input  logic [  POS_W-1:0] i_pos,
    input  logic [  POS_W-1:0] i_offset,
    input  logic [PCODE_W-1:0] i_pcode,
    input  logic [       15:0] i_early,
    input  logic [       15:0] i_late,
    output logic [HYPER_W-1:0] o_hyper,
    output logic [ INST_W-1:0] o_inst,
    output logic               o_open,
    output logic [  POS_W-1:0] o_release,
    output logic               o_ahead,
    output logic               o_behind
);

  localparam int unsigned V_W = POS_W + 2;
  localparam int unsigned STEPS = INST_W;
  localparam logic [HYPER_W-1:0] LAST_HYPER = HYPER_W'(HYPER_PER_SEC - 1);
  localparam logic [V_W-1:0] CYCLE_V = V_W'(CYCLE_NS);

  // Shift the arrival position by the early margin
  logic signed [    V_W-1:0] v_r;
  logic        [HYPER_W-1:0] v_hyper_r;
  logic        [PCODE_W-1:0] v_pcode_r;
  logic        [       15:0] v_early_r;
  logic        [       15:0] v_late_r;
  logic        [  POS_W-1:0] v_offset_r;

  always_ff @(posedge i_clk) begin
    v_r        <= $signed({2'b00, i_pos}) + $signed(V_W'(i_early)) - $signed({2'b00, i_offset});
    v_hyper_r  <= i_hyper;
    v_pcode_r  <= i_pcode;
    v_early_r  <= i_early;
    v_late_r   <= i_late;
    v_offset_r <= i_offset;
  end

  // Fold into one hypercycle and move the hypercycle number
  logic [  POS_W-1:0] rem_r    [STEPS+1];
  logic [HYPER_W-1:0] hyper_r  [STEPS+1];
  logic [PCODE_W-1:0] pcode_r  [STEPS+1];
  logic [       16:0] window_r [STEPS+1];
  logic [  STEPS-1:0] quot_r   [STEPS+1];
  logic [  POS_W-1:0] release_r[STEPS+1];
  logic [    STEPS:0] ahead_r;
  logic [    STEPS:0] behind_r;
  logic [  POS_W-1:0] v_up;
  logic [  POS_W-1:0] v_down;

  // Both results fit the position width, so the sums are taken modulo 2^23
  assign v_up   = v_r[POS_W-1:0] + POS_W'(CYCLE_NS);
  assign v_down = v_r[POS_W-1:0] - POS_W'(CYCLE_NS);

  always_ff @(posedge i_clk) begin
    if (v_r < 0) begin
      rem_r[0]   <= v_up;
      hyper_r[0] <= (v_hyper_r == '0) ? LAST_HYPER : v_hyper_r - 1'b1;
    end else if (v_r >= $signed(CYCLE_V)) begin
      rem_r[0]   <= v_down;
      hyper_r[0] <= (v_hyper_r == LAST_HYPER) ? '0 : v_hyper_r + 1'b1;
    end else begin
      rem_r[0]   <= v_r[POS_W-1:0];
      hyper_r[0] <= v_hyper_r;
    end
    pcode_r[0]   <= v_pcode_r;
    window_r[0]  <= {1'b0, v_early_r} + {1'b0, v_late_r};
    quot_r[0]    <= '0;
    release_r[0] <= v_offset_r;
    ahead_r[0]   <= v_r >= $signed(CYCLE_V);
    behind_r[0]  <= v_r < 0;
  end

  // Subtract 4, 2, 1 and 0.5 ms where the period allows, and add them to the release
  for (genvar s = 0; s < STEPS; s++) begin : g_step
    localparam int unsigned BIT = STEPS - 1 - s;
    localparam logic [POS_W-1:0] SUB = POS_W'(CYCLE_NS / 16) << BIT;
    localparam logic [PCODE_W-1:0] MAX_CODE = PCODE_W'(BIT);

    logic take;

    assign take = (pcode_r[s] <= MAX_CODE) && (rem_r[s] >= SUB);

    always_ff @(posedge i_clk) begin
      rem_r[s+1]       <= take ? rem_r[s] - SUB : rem_r[s];
      hyper_r[s+1]     <= hyper_r[s];
      pcode_r[s+1]     <= pcode_r[s];
      window_r[s+1]    <= window_r[s];
      quot_r[s+1]      <= quot_r[s];
      quot_r[s+1][BIT] <= take;
      release_r[s+1]   <= take ? release_r[s] + SUB : release_r[s];
      ahead_r[s+1]     <= ahead_r[s];
      behind_r[s+1]    <= behind_r[s];
    end
  end

  // Compare the offset into the period with the arrival window
  always_ff @(posedge i_clk) begin
    o_hyper <= hyper_r[STEPS];
    o_inst  <= quot_r[STEPS] >> pcode_r[STEPS];
    o_open    <= {1'b0, rem_r[STEPS]} <= {7'd0, window_r[STEPS]};
    o_release <= release_r[STEPS];
    o_ahead   <= ahead_r[STEPS];
    o_behind  <= behind_r[STEPS];
  end

endmodule
