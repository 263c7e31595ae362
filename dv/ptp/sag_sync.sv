// Synchronizer model with per-bit skew

`timescale 1ps / 1ps

module sag_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);
  import tb_ptp_bench_pkg::*;

  logic   [WIDTH-1:0] old_value;
  logic   [WIDTH-1:0] new_value;
  longint             change_ps;
  logic   [WIDTH-1:0] changed;
  logic   [WIDTH-1:0] stage     [STAGES];

  initial begin
    old_value = '0;
    new_value = '0;
    change_ps = -1;
    changed = '0;
  end

  // Note every change of the input with its time
  always @(i_d) begin
    old_value = seen_at($time);
    changed = old_value ^ i_d;
    new_value = i_d;
    change_ps = $time;
  end

  // Value that a flop at time t samples: a bit takes its new value strictly after its skew,
  // which a lone change draws as bit 0 and a change of several bits draws per bit
  function automatic logic [WIDTH-1:0] seen_at(longint t);
    logic [WIDTH-1:0] value;
    bit multiple;
    multiple = $countones(changed) > 1;
    value = new_value;
    for (int b = 0; b < WIDTH; b++) begin
      if (changed[b] && t <= change_ps + longint'(bit_skew(change_ps, multiple ? b + 1 : 0)))
        value[b] = old_value[b];
    end
    return value;
  endfunction

  // Run the flop chain
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) stage[s] <= '0;
    end else begin
      stage[0] <= seen_at($time);
      for (int s = 1; s < STAGES; s++) stage[s] <= stage[s-1];
    end
  end

  assign o_q = stage[STAGES-1];

endmodule
