// Grandmaster time model

`timescale 1ps / 1ps

module tb_ptp_grandmaster;

  // Time is an anchor in whole seconds and nanoseconds plus a rate from the anchor instant on
  longint anchor_ps;
  longint anchor_sec;
  real    anchor_ns;
  real    rate_ppm;
  int unsigned jumps;

  initial begin
    anchor_ps = 0;
    anchor_sec = 0;
    anchor_ns = 0.0;
    rate_ppm = 0.0;
    jumps = 0;
  end

  // Master time at simulation time t_ps as seconds and nanoseconds below 10^9
  function automatic void time_at(longint t_ps, output longint sec, output real ns);
    real elapsed_ns;
    longint whole;
    elapsed_ns = real'(t_ps - anchor_ps) * (1.0 + rate_ppm * 1.0e-6) / 1000.0;
    ns = anchor_ns + elapsed_ns;
    sec = anchor_sec;
    whole = longint'($floor(ns / 1.0e9));
    sec += whole;
    ns -= real'(whole) * 1.0e9;
  endfunction

  // Start the master at a time and rate
  function automatic void start(longint t_ps, longint sec, real ns, real ppm);
    anchor_ps = t_ps;
    anchor_sec = sec;
    anchor_ns = ns;
    rate_ppm = ppm;
  endfunction

  // Move the anchor to now, so that later rate changes and jumps keep the time continuous
  function automatic void rebase(longint t_ps);
    longint sec;
    real ns;
    time_at(t_ps, sec, ns);
    anchor_ps = t_ps;
    anchor_sec = sec;
    anchor_ns = ns;
  endfunction

  function automatic void set_rate(longint t_ps, real ppm);
    rebase(t_ps);
    rate_ppm = ppm;
  endfunction

  // Jump the master time by delta_ns at t_ps
  function automatic void jump(longint t_ps, real delta_ns);
    rebase(t_ps);
    anchor_ns += delta_ns;
    jumps++;
  endfunction

  // Difference a - b of two times in nanoseconds
  function automatic real difference_ns(longint sec_a, real ns_a, longint sec_b, real ns_b);
    return real'(sec_a - sec_b) * 1.0e9 + (ns_a - ns_b);
  endfunction

endmodule
