// Port executor types

package sag_exec_pkg;

  import sag_pkg::*;

  localparam logic [POS_W:0] EX_CYCLE = 24'd8_000_000;
  localparam logic [16:0] EX_SAT = 17'h10000;
  localparam int unsigned EX_D_W = POS_W + 2;

  // Lengths and open groups of the window after the current entry
  typedef struct packed {
    logic [POS_W:0]   next_length;
    logic [POS_W:0]   second_length;
    logic [POS_W-1:0] next_rise;
    logic [POS_W:0]   next_to_boundary;
    logic [POS_W:0]   second_to_boundary;
    logic [3:0]       open_sched;
    logic [3:0]       open_other;
  } window_t;

  // Window lengths clamped to the close range, with the caps at the boundary
  typedef struct packed {
    logic [16:0] next_length;
    logic [16:0] second_length;
    logic [16:0] next_two_length;
    logic [16:0] next_cap_sched;
    logic [16:0] second_cap_sched;
    logic [16:0] next_cap_other;
    logic [16:0] second_cap_other;
    logic [3:0]  open_sched;
    logic [3:0]  open_other;
  } limits_t;

  // Close offsets of one gate group, from the start of the next entry
  //
  // The current set applies while the current entry runs on, the next set in the cycle in which
  // the next entry starts, and the second set, counted from the start of the entry after that,
  // becomes the current set once the window has shifted.
  typedef struct packed {
    logic        closed_current;
    logic [16:0] close_current;
    logic [16:0] close_current_capped;
    logic        closed_next;
    logic [16:0] close_next;
    logic [16:0] close_next_capped;
    logic [16:0] close_second;
    logic [16:0] close_second_capped;
  } close_offsets_t;

  function automatic logic [16:0] clamp(input logic [EX_D_W-1:0] x);
    return (x >= EX_D_W'(EX_SAT)) ? EX_SAT : x[16:0];
  endfunction

  function automatic logic [16:0] min17(input logic [16:0] a, input logic [16:0] b);
    return (a < b) ? a : b;
  endfunction

  // Time from an entry start to the start that follows, or to the end of the hypercycle
  function automatic logic [POS_W:0] entry_length(input logic [POS_W-1:0] start,
                                                  input logic [POS_W-1:0] following,
                                                  input logic following_wraps);
    return (following_wraps ? EX_CYCLE : {1'b0, following}) - {1'b0, start};
  endfunction

  // Time from an entry start to the boundary, zero for entry 0
  function automatic logic [POS_W:0] to_boundary(input logic [POS_W-1:0] start,
                                                 input logic is_first);
    return is_first ? '0 : (EX_CYCLE - {1'b0, start});
  endfunction

  // First of three entry starts at which the group is closed, as an offset from the first
  function automatic logic [16:0] first_closed(input logic [2:0] open, input logic [16:0] second,
                                               input logic [16:0] third);
    return !open[0] ? 17'd0 : !open[1] ? second : !open[2] ? third : EX_SAT;
  endfunction

  // Entries are passed whole, and each step reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic window_t window_of(input gcl_entry_t current, input gcl_entry_t next,
                                        input gcl_entry_t second, input gcl_entry_t third,
                                        input logic next_first, input logic second_first,
                                        input logic third_first, input logic [7:0] sched);
    window_t window;

    // Measure the next two entries and their distance to the boundary
    window.next_length        = entry_length(next.start_ns, second.start_ns, second_first);
    window.second_length      = entry_length(second.start_ns, third.start_ns, third_first);
    window.next_rise          = next.rise_ns - next.start_ns;
    window.next_to_boundary   = to_boundary(next.start_ns, next_first);
    window.second_to_boundary = to_boundary(second.start_ns, second_first);

    // Mark the entries that open each group
    window.open_sched[0]      = |(current.gate & sched);
    window.open_sched[1]      = |(next.gate & sched);
    window.open_sched[2]      = |(second.gate & sched);
    window.open_sched[3]      = |(third.gate & sched);
    window.open_other[0]      = |(current.gate & ~sched);
    window.open_other[1]      = |(next.gate & ~sched);
    window.open_other[2]      = |(second.gate & ~sched);
    window.open_other[3]      = |(third.gate & ~sched);
    return window;
  endfunction

  function automatic limits_t limits_of(input window_t window, input logic [16:0] extend_sched,
                                        input logic [16:0] extend_other);
    limits_t limits;

    // Clamp the lengths
    limits.next_length      = clamp(EX_D_W'(window.next_length));
    limits.second_length    = clamp(EX_D_W'(window.second_length));
    limits.next_two_length  = clamp(EX_D_W'(window.next_length) + EX_D_W'(window.second_length));

    // Cap each group at the boundary plus its extension
    limits.next_cap_sched   = clamp(EX_D_W'(window.next_to_boundary) + EX_D_W'(extend_sched));
    limits.second_cap_sched = clamp(EX_D_W'(window.second_to_boundary) + EX_D_W'(extend_sched));
    limits.next_cap_other   = clamp(EX_D_W'(window.next_to_boundary) + EX_D_W'(extend_other));
    limits.second_cap_other = clamp(EX_D_W'(window.second_to_boundary) + EX_D_W'(extend_other));

    limits.open_sched       = window.open_sched;
    limits.open_other       = window.open_other;
    return limits;
  endfunction

  function automatic close_offsets_t close_offsets_of(input logic [3:0] open, input limits_t limits,
                                                      input logic [16:0] next_cap,
                                                      input logic [16:0] second_cap);
    close_offsets_t offsets;

    // Close while the current entry runs, at the next entry start or later
    offsets.closed_current = !open[0];
    offsets.close_current = first_closed(open[3:1], limits.next_length, limits.next_two_length);

    // Close once the next entry has started, at the entry start after it or later
    offsets.closed_next = !open[1];
    offsets.close_next =
        first_closed({open[3:2], 1'b1}, limits.next_length, limits.next_two_length);

    // Close from the start of the second entry, for after the shift, with no third start known
    offsets.close_second = first_closed({1'b1, open[3:2]}, limits.second_length, EX_SAT);

    // Cap each offset at the boundary
    offsets.close_current_capped = min17(offsets.close_current, next_cap);
    offsets.close_next_capped = min17(offsets.close_next, next_cap);
    offsets.close_second_capped = min17(offsets.close_second, second_cap);
    return offsets;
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
