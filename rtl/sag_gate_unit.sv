// Gate executor unit

module sag_gate_unit
  import sag_pkg::*;
#(
    parameter int unsigned PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    // The unit reads only its time, switch and gate fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    input cfg_t i_ccfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_base_setup,
    input logic i_base_written,

    // PTP time, TIME_LEAD cycles ahead of the outputs
    input logic [47:0] i_ptp_sec,
    input logic [31:0] i_ptp_ns,
    input logic        i_ptp_valid,

    // Switchover requests
    input  logic                  i_sw_ready,
    input  logic                  i_sw_cancel,
    input  ptp_t                  i_change_time,
    output logic                  o_decided,
    output logic                  o_swap,
    output logic                  o_late,
    output logic                  o_active,
    output logic [     15:0]      o_act_early,
    output logic [     15:0]      o_act_late,
    output logic [PORTS-1:0][7:0] o_act_sched,

    // List reads, one cycle latency
    output logic       [PORTS-1:0]                 o_ex_act_en,
    output logic       [PORTS-1:0][GCL_ADDR_W-1:0] o_ex_act_addr,
    input  gcl_entry_t [PORTS-1:0]                 i_ex_act_data,
    output logic       [PORTS-1:0]                 o_ex_new_en,
    output logic       [PORTS-1:0][GCL_ADDR_W-1:0] o_ex_new_addr,
    input  gcl_entry_t [PORTS-1:0]                 i_ex_new_data,
    input  logic       [PORTS-1:0][ GCL_CNT_W-1:0] i_shadow_count,
    input  logic       [PORTS-1:0][ GCL_CNT_W-1:0] i_active_count,

    // Owners of the active list's last slot and the new list's first slot
    input owner_t [PORTS-1:0] i_act_tail,
    input owner_t [PORTS-1:0] i_new_head,

    // Gate outputs and time until close, per port
    output logic [ PORTS-1:0][ 7:0] o_gate_state,
    output logic [ PORTS-1:0]       o_hold,
    output logic [ PORTS-1:0][15:0] o_close_sched,
    output logic [ PORTS-1:0][15:0] o_close_other,
    output logic [       7:0]       o_next_inc,
    output logic [SLOT_W-1:0]       o_cur_slot,
    output logic                    o_cur_slot_valid,

    // Time status
    output logic o_safe,
    output logic o_synced,
    output logic o_holdover,
    output logic o_step,
    output logic o_safe_enter
);

  // Cycle timer
  ptp_t             cycle_start;
  logic             cycle_start_ok;
  logic             next_exact;
  logic             lookup;
  logic             next_track;
  logic [      7:0] next_inc;
  logic [POS_W-1:0] next_pos;
  logic [  POS_W:0] next_pos_end;
  logic [POS_W-1:0] next_pos1;
  logic             next_bnd;
  logic [     16:0] next_dist_bnd;
  logic             next_safe;
  logic             seek;
  logic [POS_W-1:0] seek_pos;
  logic [     15:0] trav;
  logic [PORTS-1:0] port_ready;
  logic             resync;
  logic             reseek;
  logic             freeze;
  ptp_t             probe_time;
  logic             probe_valid;
  logic             jump_next;

  sag_cycle_timer #(
      .PORTS(PORTS)
  ) u_timer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_base_ns       (i_cfg.base_ns),
      .i_base_setup    (i_base_setup),
      .i_base_written  (i_base_written),
      .i_nominal_inc   (i_cfg.nominal_inc),
      .i_inc_min       (i_cfg.inc_min),
      .i_inc_max       (i_cfg.inc_max),
      .i_holdover      (i_cfg.holdover),
      .i_ptp_sec       (i_ptp_sec),
      .i_ptp_ns        (i_ptp_ns),
      .i_ptp_valid     (i_ptp_valid),
      .o_next_track    (next_track),
      .o_next_inc      (next_inc),
      .o_next_pos      (next_pos),
      .o_next_pos_end  (next_pos_end),
      .o_next_pos1     (next_pos1),
      .o_next_bnd      (next_bnd),
      .o_next_exact    (next_exact),
      .o_next_dist_bnd (next_dist_bnd),
      .o_next_safe     (next_safe),
      .o_seek          (seek),
      .o_seek_pos      (seek_pos),
      .o_trav          (trav),
      .i_port_ready    (port_ready),
      .o_resync        (resync),
      .o_lookup        (lookup),
      .i_reseek        (reseek),
      .o_freeze        (freeze),
      .o_probe_time    (probe_time),
      .o_probe_valid   (probe_valid),
      .o_jump_next     (jump_next),
      .o_cycle_start   (cycle_start),
      .o_cycle_start_ok(cycle_start_ok),
      .o_cur_slot      (o_cur_slot),
      .o_cur_slot_valid(o_cur_slot_valid),
      .o_safe          (o_safe),
      .o_synced        (o_synced),
      .o_holdover      (o_holdover),
      .o_step          (o_step),
      .o_safe_enter    (o_safe_enter)
  );

  // Switchover
  logic                  fetch_new;
  logic                  fetch_stop;
  logic [POS_W-1:0]      lead_from;
  logic                  next_decided;
  logic                  next_swap;
  logic                  next_quiet;
  logic [PORTS-1:0][7:0] ccfg_sched;
  logic [PORTS-1:0][7:0] new_sched;

  for (genvar p = 0; p < PORTS; p++) begin : g_sched
    assign ccfg_sched[p] = i_ccfg.port_cfg[p].sched;
  end

  sag_switchover #(
      .PORTS(PORTS)
  ) u_switch (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sw_ready      (i_sw_ready),
      .i_sw_cancel     (i_sw_cancel),
      .i_change_time   (i_change_time),
      .i_margin        (i_ccfg.switch_margin),
      .i_early         (i_ccfg.arrival_early),
      .i_late          (i_ccfg.arrival_late),
      .i_sched         (ccfg_sched),
      .i_base_ns       (i_cfg.base_ns),
      .i_cycle_start   (cycle_start),
      .i_cycle_start_ok(cycle_start_ok),
      .i_next_track    (next_track),
      .i_next_pos      (next_pos),
      .i_next_bnd      (next_bnd),
      .i_next_exact    (next_exact),
      .i_resync        (resync),
      .i_lookup        (lookup),
      .i_jump_next     (jump_next),
      .i_probe_time    (probe_time),
      .i_probe_valid   (probe_valid),
      .o_reseek        (reseek),
      .o_fetch_new     (fetch_new),
      .o_fetch_stop    (fetch_stop),
      .o_lead_from     (lead_from),
      .o_next_decided  (next_decided),
      .o_next_swap     (next_swap),
      .o_next_quiet    (next_quiet),
      .o_decided       (o_decided),
      .o_swap          (o_swap),
      .o_late          (o_late),
      .o_active        (o_active),
      .o_act_early     (o_act_early),
      .o_act_late      (o_act_late),
      .o_act_sched     (o_act_sched),
      .o_new_sched     (new_sched)
  );

  // Port executors
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    sag_port_exec u_exec (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_dflt         (i_cfg.port_cfg[p].dflt),
        .i_safe_gates   (i_cfg.port_cfg[p].safe),
        .i_sched        (o_act_sched[p]),
        .i_new_sched    (new_sched[p]),
        .i_next_inc     (next_inc),
        .i_next_pos_end (next_pos_end),
        .i_next_pos1    (next_pos1),
        .i_next_dist_bnd(next_dist_bnd),
        .i_next_safe    (next_safe),
        .i_seek         (seek),
        .i_seek_pos     (seek_pos),
        .i_trav         (trav),
        .i_freeze       (freeze),
        .o_ready        (port_ready[p]),
        .i_fetch_new    (fetch_new),
        .i_fetch_stop   (fetch_stop),
        .i_lead_from    (lead_from),
        .i_next_decided (next_decided),
        .i_next_swap    (next_swap),
        .i_next_quiet   (next_quiet),
        .o_act_en       (o_ex_act_en[p]),
        .o_act_addr     (o_ex_act_addr[p]),
        .i_act_data     (i_ex_act_data[p]),
        .o_new_en       (o_ex_new_en[p]),
        .o_new_addr     (o_ex_new_addr[p]),
        .i_new_data     (i_ex_new_data[p]),
        .i_shadow_count (i_shadow_count[p]),
        .i_active_count (i_active_count[p]),
        .i_act_tail     (i_act_tail[p]),
        .i_new_head     (i_new_head[p]),
        .o_gate         (o_gate_state[p]),
        .o_hold         (o_hold[p]),
        .o_close_sched  (o_close_sched[p]),
        .o_close_other  (o_close_other[p])
    );
  end

  assign o_next_inc = next_inc;

`ifndef SYNTHESIS
  // Swap only in a decided cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap |-> $past(o_decided));
`endif

endmodule
