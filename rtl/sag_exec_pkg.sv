// Port executor types

package sag_exec_pkg;

  import sag_pkg::*;

  localparam logic [POS_W:0] EX_CYCLE = 24'd8_000_000;
  localparam logic [16:0] EX_SAT = 17'h10000;
  localparam int unsigned EX_D_W = POS_W + 2;

  // Entry lengths and open flags of the current window
  typedef struct packed {
    logic [POS_W:0]   l1;
    logic [POS_W:0]   l2;
    logic [POS_W-1:0] r1;
    logic [POS_W:0]   bd1;
    logic [POS_W:0]   bd2;
    logic [3:0]       open_s;
    logic [3:0]       open_o;
  } pre_a_t;

  // Lengths clamped to the close range, with the boundary caps
  typedef struct packed {
    logic [16:0] l1;
    logic [16:0] l2;
    logic [16:0] l12;
    logic [16:0] cap1_s;
    logic [16:0] cap2_s;
    logic [16:0] cap1_o;
    logic [16:0] cap2_o;
    logic [3:0]  open_s;
    logic [3:0]  open_o;
  } pre_c_t;

  // Close offsets of one gate group relative to the start of the next entry
  typedef struct packed {
    logic        c_nf;
    logic [16:0] off_nf;
    logic [16:0] off_nf_cap;
    logic        c_f;
    logic [16:0] off_f;
    logic [16:0] off_f_cap;
    logic [16:0] off_f2;
    logic [16:0] off_f2_cap;
  } grp_t;

  function automatic logic [16:0] clamp(input logic [EX_D_W-1:0] x);
    return (x >= EX_D_W'(EX_SAT)) ? EX_SAT : x[16:0];
  endfunction

  function automatic logic [16:0] min17(input logic [16:0] a, input logic [16:0] b);
    return (a < b) ? a : b;
  endfunction

  // Entries are passed whole, and each step reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pre_a_t pre_a(input gcl_entry_t e0, input gcl_entry_t e1, input gcl_entry_t e2,
                                   input gcl_entry_t e3, input logic z1, input logic z2,
                                   input logic z3, input logic [7:0] sched);
    pre_a_t r;
    r.l1 = (z2 ? EX_CYCLE : {1'b0, e2.start_ns}) - {1'b0, e1.start_ns};
    r.l2 = (z3 ? EX_CYCLE : {1'b0, e3.start_ns}) - {1'b0, e2.start_ns};
    r.r1 = e1.rise_ns - e1.start_ns;
    r.bd1 = z1 ? '0 : (EX_CYCLE - {1'b0, e1.start_ns});
    r.bd2 = z2 ? '0 : (EX_CYCLE - {1'b0, e2.start_ns});
    r.open_s = {|(e3.gate & sched), |(e2.gate & sched), |(e1.gate & sched), |(e0.gate & sched)};
    r.open_o = {|(e3.gate & ~sched), |(e2.gate & ~sched), |(e1.gate & ~sched), |(e0.gate & ~sched)};
    return r;
  endfunction

  function automatic pre_c_t pre_c(input pre_a_t a, input logic [16:0] y_s, input logic [16:0] y_o);
    pre_c_t c;
    c.l1     = clamp(EX_D_W'(a.l1));
    c.l2     = clamp(EX_D_W'(a.l2));
    c.l12    = clamp(EX_D_W'(a.l1) + EX_D_W'(a.l2));
    c.cap1_s = clamp(EX_D_W'(a.bd1) + EX_D_W'(y_s));
    c.cap2_s = clamp(EX_D_W'(a.bd2) + EX_D_W'(y_s));
    c.cap1_o = clamp(EX_D_W'(a.bd1) + EX_D_W'(y_o));
    c.cap2_o = clamp(EX_D_W'(a.bd2) + EX_D_W'(y_o));
    c.open_s = a.open_s;
    c.open_o = a.open_o;
    return c;
  endfunction

  function automatic grp_t pre_b(input logic [3:0] open, input pre_c_t c, input logic [16:0] cap1,
                                 input logic [16:0] cap2);
    grp_t g;
    g.c_nf       = !open[0];
    g.off_nf     = !open[1] ? 17'd0 : !open[2] ? c.l1 : !open[3] ? c.l12 : EX_SAT;
    g.c_f        = !open[1];
    g.off_f      = !open[2] ? c.l1 : !open[3] ? c.l12 : EX_SAT;
    g.off_f2     = !open[2] ? 17'd0 : !open[3] ? c.l2 : EX_SAT;
    g.off_nf_cap = min17(g.off_nf, cap1);
    g.off_f_cap  = min17(g.off_f, cap1);
    g.off_f2_cap = min17(g.off_f2, cap2);
    return g;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [15:0] close16(input logic [EX_D_W-1:0] d, input logic [16:0] off);
    logic [17:0] sum;
    if (d[EX_D_W-1]) return 16'd0;
    if (d[EX_D_W-2:16] != '0 || off == EX_SAT) return 16'hFFFF;
    sum = {2'b00, d[15:0]} + {1'b0, off};
    return (sum[17:16] != '0) ? 16'hFFFF : sum[15:0];
  endfunction

  function automatic logic [GCL_ADDR_W-1:0] small_mod(input logic [1:0] i,
                                                      input logic [GCL_CNT_W-1:0] c);
    if (c <= GCL_CNT_W'(1)) return '0;
    if (i == 2'd2) return (c == GCL_CNT_W'(2)) ? 8'd0 : 8'd2;
    if (i == 2'd3) return (c == GCL_CNT_W'(2)) ? 8'd1 : (c == GCL_CNT_W'(3)) ? 8'd0 : 8'd3;
    return 8'(i);
  endfunction

endpackage
