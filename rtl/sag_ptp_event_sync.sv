// gPTP event count and its crossing

module sag_ptp_event_sync
  import sag_ptp_pkg::*;
#(
    parameter int unsigned SYNC_STAGES  = SYNC_STAGES_DEFAULT,
    parameter int unsigned QUIET_CYCLES = QUIET_CYCLES_DEFAULT
) (
    // MAC domain
    input logic i_mac_clk,
    input logic i_mac_rst_n,
    input logic i_sfd,

    // Core domain
    input logic i_clk,
    input logic i_rst_n,

    // Events to the time-stamp unit
    output logic                   o_event,
    output logic [EVENT_NUM_W-1:0] o_event_num,
    output logic                   o_quiet,
    output logic                   o_reload
);

  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);

  logic [EVENT_NUM_W-1:0] gray_r;
  logic                   flag_r;
  logic [EVENT_NUM_W-1:0] gray_sync;
  logic                   flag_sync;
  logic                   flag_seen_r;
  logic [EVENT_NUM_W-1:0] gray_delayed_r;
  logic [EVENT_NUM_W-1:0] gray_seen_r;
  logic [EVENT_NUM_W-1:0] copy_r;
  logic [    QUIET_W-1:0] quiet_left_r;
  logic                   quiet;
  logic                   reload;
  logic                   event_seen;

  // Convert between Gray and binary
  function automatic logic [EVENT_NUM_W-1:0] to_binary(logic [EVENT_NUM_W-1:0] gray);
    logic [EVENT_NUM_W-1:0] binary;
    binary[EVENT_NUM_W-1] = gray[EVENT_NUM_W-1];
    for (int b = EVENT_NUM_W - 2; b >= 0; b--) begin
      binary[b] = binary[b+1] ^ gray[b];
    end
    return binary;
  endfunction

  function automatic logic [EVENT_NUM_W-1:0] to_gray(logic [EVENT_NUM_W-1:0] binary);
    return binary ^ (binary >> 1);
  endfunction

  // Count SFD pulses in Gray code
  always_ff @(posedge i_mac_clk) begin
    if (!i_mac_rst_n) begin
      gray_r <= '0;
    end else if (i_sfd) begin
      gray_r <= to_gray(to_binary(gray_r) + 1'b1);
    end
  end

  // Flag every MAC cycle spent in reset
  always_ff @(posedge i_mac_clk) begin
    flag_r <= !i_mac_rst_n;
  end

  // Cross the count and the flag
  sag_sync #(
      .WIDTH (EVENT_NUM_W),
      .STAGES(SYNC_STAGES)
  ) u_count_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (gray_r),
      .o_q    (gray_sync)
  );

  sag_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_flag_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (flag_r),
      .o_q    (flag_sync)
  );

  // Register the flag once and the count twice, so a count cleared by the reset is never seen
  // before its flag, whatever the skew of the crossing. The flag reads as set during the core
  // reset, so the window after it starts in the first cycle out of reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_seen_r    <= 1'b1;
      gray_delayed_r <= '0;
      gray_seen_r    <= '0;
    end else begin
      flag_seen_r    <= flag_sync;
      gray_delayed_r <= gray_sync;
      gray_seen_r    <= gray_delayed_r;
    end
  end

  // Hold the quiet window after the flag falls
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flag_seen_r) begin
      quiet_left_r <= QUIET_W'(QUIET_CYCLES);
    end else if (quiet_left_r != '0) begin
      quiet_left_r <= quiet_left_r - 1'b1;
    end
  end

  assign quiet = flag_seen_r || quiet_left_r != '0;
  assign reload = !flag_seen_r && quiet_left_r == QUIET_W'(1);

  // Detect a change against the copy and reload the copy as the window ends
  assign event_seen = !quiet && gray_seen_r != copy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= '0;
    end else if (event_seen || reload) begin
      copy_r <= gray_seen_r;
    end
  end

  assign o_event     = event_seen;
  assign o_event_num = to_binary((event_seen || reload) ? gray_seen_r : copy_r);
  assign o_quiet     = quiet;
  assign o_reload    = reload;

`ifndef SYNTHESIS
  // Step the copy by exactly one Gray code outside the window
  logic [EVENT_NUM_W-1:0] change;
  logic                   one_step;

  assign change   = gray_seen_r ^ copy_r;
  assign one_step = change != '0 && (change & (change - 1'b1)) == '0;

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_seen |-> one_step);

  // Reload only inside a window and never capture in one
  a_reload_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reload |-> o_quiet);
  a_no_event_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet |-> !o_event);
  a_window_ends_with_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_quiet && !o_reload |=> o_quiet);

  // Space the SFD pulses as the MAC must
  a_sfd_spacing :
  assert property (@(posedge i_mac_clk) disable iff (!i_mac_rst_n) i_sfd |=> !i_sfd [* 7]);
`endif

endmodule
