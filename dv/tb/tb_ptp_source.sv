// PTP time source model

`timescale 1ps/1ps

module tb_ptp_source #(
  parameter int unsigned LEAD = 8
) (
  input  logic        i_clk,
  output logic [47:0] o_sec,
  output logic [31:0] o_ns,
  output logic        o_valid
);

  // Time is kept in zeptoseconds, so a drift of 1 ppb is exact
  localparam logic [127:0] ZS_PER_NS = 128'd1_000_000_000_000;
  localparam logic [127:0] ZS_PER_SEC = 128'd1_000_000_000_000_000_000_000;
  localparam longint NOMINAL_ZS = 64'd1_876_000_000_000;

  typedef struct {
    longint       k0;
    logic [127:0] t0;
    longint       inc;
    bit           valid;
  } segment_t;

  segment_t    segments[$];
  longint      cycle;
  longint      step_cycles[$];
  longint      drift_ppb;

  initial begin
    segment_t s;
    s.k0 = 0;
    s.t0 = 128'd1000 * ZS_PER_SEC;
    s.inc = NOMINAL_ZS;
    s.valid = 1;
    segments.push_back(s);
    cycle = 0;
    drift_ppb = 0;
    o_sec = '0;
    o_ns = '0;
    o_valid = 0;
  end

  // Present the time of output cycle cycle + LEAD
  always @(negedge i_clk) begin
    logic [127:0] t;
    cycle <= cycle + 1;
    t = time_at(cycle + 1 + LEAD);
    o_sec <= 48'(t / ZS_PER_SEC);
    o_ns <= 32'((t / ZS_PER_NS) % 128'd1_000_000_000);
    o_valid <= valid_at(cycle + 1 + LEAD);
  end

  function automatic int segment_of(longint k);
    for (int i = segments.size() - 1; i > 0; i--) if (segments[i].k0 <= k) return i;
    return 0;
  endfunction

  // Time that holds at output cycle k
  function automatic logic [127:0] time_at(longint k);
    segment_t s = segments[segment_of(k)];
    longint d = k - s.k0;
    if (d < 0) return s.t0 - 128'(-d) * 128'(s.inc);
    return s.t0 + 128'(d) * 128'(s.inc);
  endfunction

  function automatic bit valid_at(longint k);
    return segments[segment_of(k)].valid;
  endfunction

  // Whole ns of a time, and its second and ns fields
  function automatic logic [127:0] whole_ns(logic [127:0] t);
    return t / ZS_PER_NS;
  endfunction

  function automatic longint ns_field(logic [127:0] t);
    return longint'((t / ZS_PER_NS) % 128'd1_000_000_000);
  endfunction

  function automatic longint sec_field(logic [127:0] t);
    return longint'(t / ZS_PER_SEC);
  endfunction

  // First output cycle that new input changes can reach
  function automatic longint next_free();
    return cycle + 1 + LEAD;
  endfunction

  function automatic void add_segment(longint k, logic [127:0] t, bit valid);
    segment_t s;
    s.k0 = k;
    s.t0 = t;
    s.inc = NOMINAL_ZS + 1876 * drift_ppb;
    s.valid = valid;
    while (segments.size() > 1 && segments[$].k0 >= k) void'(segments.pop_back());
    segments.push_back(s);
  endfunction

  // Restart the time at a second and ns value
  function automatic void set_time(longint sec, longint ns);
    add_segment(next_free(), 128'(sec) * ZS_PER_SEC + 128'(ns) * ZS_PER_NS, 1);
  endfunction

  function automatic void set_drift(longint ppb);
    longint k = next_free();
    logic [127:0] t = time_at(k);
    drift_ppb = ppb;
    add_segment(k, t, valid_at(k));
  endfunction

  // Step by delta ns, return the first output cycle holding the new time
  function automatic longint step(longint delta_ns);
    longint k = next_free();
    logic [127:0] t = time_at(k);
    if (delta_ns < 0) t = t - 128'(-delta_ns) * ZS_PER_NS;
    else t = t + 128'(delta_ns) * ZS_PER_NS;
    add_segment(k, t, valid_at(k));
    step_cycles.push_back(k);
    return k;
  endfunction

  function automatic longint set_valid(bit valid);
    longint k = next_free();
    add_segment(k, time_at(k), valid);
    return k;
  endfunction

endmodule
