// gPTP testbench shared state

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

package tb_ptp_bench_pkg;

  localparam int SOURCES_MAX = 16;

  // Core clock, 1,875 ps, with its first rising edge at 938 ps
  localparam longint CORE_PERIOD_PS = 1875;
  localparam longint CORE_FIRST_EDGE_PS = 938;

  // Largest delay of one bit ahead of the first synchronizer flop, in ps
  int unsigned skew_max_ps = 1700;
  int unsigned skew_seed = 1;

  typedef struct {
    bit          is_event;
    logic [3:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq_id;
    bit          reported;
    longint      report_delay_ps;
    longint      gap_edges;
  } frame_t;

  // SFD sent, as the MAC model saw it at its rising edge
  typedef struct {
    longint      at_ps;
    logic [3:0]  number;
    frame_t      frame;
  } sfd_t;

  // Reset flag edges of a MAC domain, at the rising edges that set and clear it
  typedef struct {
    longint rise_ps;
    longint fall_ps;
  } flag_t;

  // Cycles in which a source presents no report
  typedef struct {
    longint first;
    longint last;
  } blackout_t;

  frame_t    frames_to_send[SOURCES_MAX][$];
  sfd_t      sfd_log[SOURCES_MAX][$];
  flag_t     flag_log[SOURCES_MAX][$];
  blackout_t blackouts[SOURCES_MAX][$];
  int unsigned reset_requests[SOURCES_MAX];
  int unsigned reset_after_count[SOURCES_MAX];
  bit        reset_armed[SOURCES_MAX];
  bit        parked[SOURCES_MAX];
  bit        mac_idle[SOURCES_MAX];
  int unsigned restart_idle[SOURCES_MAX];
  real       mac_ppm[SOURCES_MAX];
  real       mac_phase_ps[SOURCES_MAX];

  // Delay of one bit change from the change time and the bit, so that the bench can repeat the
  // draw of the synchronizer model without a path into the design. A lone changing bit draws
  // as index 0.
  function automatic int unsigned bit_skew(longint change_ps, int unsigned bit_index);
    logic [63:0] h;
    h = 64'(change_ps) ^ (64'(skew_seed) << 40) ^ (64'(bit_index) << 20);
    h = h * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return (skew_max_ps == 0) ? 0 : int'(h % 64'(skew_max_ps + 1));
  endfunction

  // Time of core rising edge k, after which the cycle counter reads k
  function automatic longint core_edge_ps(longint k);
    return CORE_FIRST_EDGE_PS + (k - 1) * CORE_PERIOD_PS;
  endfunction

  // First core edge strictly after t
  function automatic longint core_edge_after(longint t);
    if (t < CORE_FIRST_EDGE_PS) return 1;
    return (t - CORE_FIRST_EDGE_PS) / CORE_PERIOD_PS + 2;
  endfunction

  // Edge at which the first synchronizer flop takes a lone bit change at t
  function automatic longint sync_catch_edge(longint t);
    longint k;
    k = core_edge_after(t);
    if (core_edge_ps(k) > t + longint'(bit_skew(t, 0))) return k;
    return k + 1;
  endfunction

endpackage
