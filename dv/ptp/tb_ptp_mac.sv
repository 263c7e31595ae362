// MAC event source model

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`timescale 1ps / 1ps

module tb_ptp_mac #(
    parameter int unsigned SOURCE = 0
) (
    input  logic                       i_core_clk,
    input  logic                       i_core_rst_n,
    input  longint                     i_cycle,
    input  logic                       i_report_ready,
    output logic                       o_mac_clk,
    output logic                       o_mac_rst_n,
    output logic                       o_sfd,
    output logic                       o_report_valid,
    output sag_ptp_pkg::ptp_report_t   o_report
);
  import tb_ptp_bench_pkg::*;

  typedef logic [$bits(sag_ptp_pkg::ptp_report_t)-1:0] report_bits_t;

  localparam real NOMINAL_PERIOD_PS = 8000.0;

  // Lead in MAC cycles from planning a frame to its SFD, so that a report can go out up to
  // 256 core cycles (480 ns) ahead of its SFD
  localparam longint PLAN_LEAD = 64;

  // Quiet MAC cycles before a reset may start
  localparam longint RESET_GUARD = 3;

  typedef struct {
    longint     sfd_edge;
    logic [3:0] number;
    frame_t     frame;
  } planned_t;

  typedef struct {
    longint     due_ps;
    longint     sfd_edge;
    logic [3:0] number;
    frame_t     frame;
  } report_t;

  real         period_ps;
  real         phase_ps;
  longint      edge_index;
  planned_t    planned     [$];
  report_t     reports     [$];
  longint      next_free_edge;
  longint      last_sfd_edge;
  logic [3:0]  count;
  logic [3:0]  planned_count;
  int unsigned frames_sent;
  int unsigned reports_given;
  int unsigned reset_left;
  bit          in_reset;

  initial begin
    o_mac_clk = 0;
    o_mac_rst_n = 0;
    o_sfd = 0;
    o_report_valid = 0;
    o_report = '0;
    edge_index = 0;
    next_free_edge = 0;
    last_sfd_edge = -100;
    count = '0;
    planned_count = '0;
    frames_sent = 0;
    reports_given = 0;
    reset_left = 4;
    in_reset = 1;
  end

  // Time of rising edge k
  function automatic longint edge_ps(longint k);
    return longint'(phase_ps + real'(k) * period_ps);
  endfunction

  // Generate the clock from absolute edge times, so that the mean frequency is exact
  initial begin
    #1;
    period_ps = NOMINAL_PERIOD_PS * (1.0 + mac_ppm[SOURCE] * 1.0e-6);
    phase_ps = mac_phase_ps[SOURCE] + 2.0;
    forever begin
      longint rise;
      longint fall;
      rise = edge_ps(edge_index);
      fall = longint'(phase_ps + (real'(edge_index) + 0.5) * period_ps);
      if (rise > $time) #(rise - $time);
      if (!parked[SOURCE]) o_mac_clk = 1;
      edge_index++;
      if (fall > $time) #(fall - $time);
      o_mac_clk = 0;
      if (!parked[SOURCE]) falling_edge();
    end
  end

  // Drive SFD and reset on the falling edge, so that rising edge edge_index samples them
  task automatic falling_edge();
    longint next_rise;
    next_rise = edge_index;
    o_sfd = 0;

    // Start a requested reset once the last SFD lies RESET_GUARD edges back
    if (!in_reset && reset_requests[SOURCE] > 0 && next_rise - last_sfd_edge > RESET_GUARD &&
        (!reset_armed[SOURCE] || count == 4'(reset_after_count[SOURCE]))) begin
      reset_left = reset_requests[SOURCE];
      reset_requests[SOURCE] = 0;
      reset_armed[SOURCE] = 0;
      flag_log[SOURCE].push_back('{rise_ps: edge_ps(next_rise), fall_ps: -1});
      cancel_planned();
    end
    if (reset_left > 0) begin
      o_mac_rst_n = 0;
      in_reset = 1;
      reset_left--;
      return;
    end
    if (in_reset) begin
      o_mac_rst_n = 1;
      in_reset = 0;
      count = '0;
      planned_count = '0;
      if (flag_log[SOURCE].size() != 0) flag_log[SOURCE][$].fall_ps = edge_ps(next_rise);
      next_free_edge = next_rise + restart_idle[SOURCE];
    end

    // Plan the next frame, PLAN_LEAD edges ahead when its report goes out before the SFD
    if (frames_to_send[SOURCE].size() != 0 &&
        next_free_edge <= next_rise + lead_of(frames_to_send[SOURCE][0]) &&
        !(reset_requests[SOURCE] > 0 && !reset_armed[SOURCE])) begin
      planned_t entry;
      report_t report;
      entry.frame = frames_to_send[SOURCE].pop_front();
      entry.sfd_edge = next_rise + lead_of(entry.frame);
      if (entry.sfd_edge < next_free_edge) entry.sfd_edge = next_free_edge;
      planned_count = planned_count + 4'd1;
      entry.number = planned_count;
      next_free_edge = entry.sfd_edge + ((entry.frame.gap_edges < 8) ? 8 : entry.frame.gap_edges);
      planned.push_back(entry);
      if (entry.frame.reported) begin
        report.due_ps = edge_ps(entry.sfd_edge) + entry.frame.report_delay_ps;
        report.sfd_edge = entry.sfd_edge;
        report.number = entry.number;
        report.frame = entry.frame;
        reports.push_back(report);
      end
    end

    // Send the SFD planned for the next rising edge
    if (planned.size() != 0 && planned[0].sfd_edge == next_rise) begin
      planned_t entry;
      entry = planned.pop_front();
      count = count + 4'd1;
      o_sfd = 1;
      frames_sent++;
      last_sfd_edge = next_rise;
      sfd_log[SOURCE].push_back('{at_ps: edge_ps(next_rise), number: count, frame: entry.frame});
    end
  endtask

  function automatic longint lead_of(frame_t frame);
    return (frame.report_delay_ps < 0) ? PLAN_LEAD : 0;
  endfunction

  // Drop the frames not yet started and their reports, which the parser never gives
  function automatic void cancel_planned();
    foreach (planned[i]) begin
      for (int r = reports.size() - 1; r >= 0; r--)
        if (reports[r].sfd_edge == planned[i].sfd_edge) reports.delete(r);
    end
    planned.delete();
  endfunction

  function automatic bit blacked_out(longint at);
    for (int i = 0; i < blackouts[SOURCE].size(); i++)
      if (at >= blackouts[SOURCE][i].first && at <= blackouts[SOURCE][i].last) return 1;
    return 0;
  endfunction

  // Present reports in frame order, each held until the core takes it
  bit taken = 0;
  longint unsigned noise = 64'h9E37_79B9_7F4A_7C15;

  // Draw report field noise from a generator of its own, so that the test's random draws stay
  // as they are
  function automatic report_bits_t noise_fields();
    noise ^= noise << 13;
    noise ^= noise >> 7;
    noise ^= noise << 17;
    return report_bits_t'(noise);
  endfunction

  initial begin
    #1;
    noise ^= 64'(skew_seed) * 64'h0000_0100_0000_01B3 + 64'(SOURCE + 1);
  end

  always @(posedge i_core_clk) begin
    if (o_report_valid && i_report_ready && i_core_rst_n) begin
      taken = 1;
      reports_given++;
    end
  end

  always @(negedge i_core_clk) begin
    bit presenting;
    presenting = o_report_valid && !taken;
    taken = 0;
    if (!presenting && reports.size() != 0 && reports[0].due_ps <= $time &&
        !blacked_out(i_cycle)) begin
      report_t report;
      report = reports.pop_front();
      presenting = 1;
      o_report.event_num <= report.number;
      o_report.is_event <= report.frame.is_event;
      o_report.msg_type <= report.frame.msg_type;
      o_report.domain <= report.frame.domain;
      o_report.seq_id <= report.frame.seq_id;
    end

    // Drive noise on the fields while no report is valid, because they count only with valid
    if (!presenting) o_report <= sag_ptp_pkg::ptp_report_t'(noise_fields());
    o_report_valid <= presenting;
  end

  always @(negedge i_core_clk) mac_idle[SOURCE] = idle();

  function automatic bit idle();
    return frames_to_send[SOURCE].size() == 0 && planned.size() == 0 && reports.size() == 0 &&
        !o_report_valid;
  endfunction

  function automatic int unsigned backlog();
    return frames_to_send[SOURCE].size() + planned.size();
  endfunction

endmodule
