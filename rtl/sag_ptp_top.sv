// Saguenay gPTP core top level

module sag_ptp_top
  import sag_ptp_pkg::*;
#(
    parameter int unsigned PORTS       = 8,
    parameter int unsigned FIFO_DEPTH  = FIFO_DEPTH_DEFAULT,
    parameter int unsigned SYNC_SLOTS  = SYNC_SLOTS_DEFAULT,
    parameter int unsigned SYNC_STAGES = SYNC_STAGES_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // MAC clocks, resets and SFD pulses
    input logic [PORTS-1:0] i_rx_clk,
    input logic [PORTS-1:0] i_rx_rst_n,
    input logic [PORTS-1:0] i_tx_clk,
    input logic [PORTS-1:0] i_tx_rst_n,
    input logic [PORTS-1:0] i_rx_sfd,
    input logic [PORTS-1:0] i_tx_sfd,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // Frame reports
    input  logic        [PORTS-1:0] i_rx_report_valid,
    output logic        [PORTS-1:0] o_rx_report_ready,
    input  ptp_report_t [PORTS-1:0] i_rx_report,
    input  logic        [PORTS-1:0] i_tx_report_valid,
    output logic        [PORTS-1:0] o_tx_report_ready,
    input  ptp_report_t [PORTS-1:0] i_tx_report,

    // Time output
    output logic [   SEC_W-1:0] o_ptp_sec,
    output logic [OUT_NS_W-1:0] o_ptp_ns,
    output logic                o_ptp_valid,
    output logic                o_pps
);

  localparam int unsigned SOURCES = 2 * PORTS;
  localparam int unsigned FIFO_ADDR_W = $clog2(FIFO_DEPTH);

  // Sources in the order 2 * port + direction
  logic             [         SOURCES-1:0]                   mac_clk;
  logic             [         SOURCES-1:0]                   mac_rst_n;
  logic             [         SOURCES-1:0]                   sfd;
  logic             [         SOURCES-1:0]                   report_valid;
  logic             [         SOURCES-1:0]                   report_ready;
  ptp_report_t      [         SOURCES-1:0]                   report;

  // Events and records
  logic             [         SOURCES-1:0]                   event_valid;
  logic             [         SOURCES-1:0][ EVENT_NUM_W-1:0] event_num;
  logic             [         SOURCES-1:0]                   quiet;
  logic             [         SOURCES-1:0]                   reload;
  logic             [         SOURCES-1:0]                   rec_valid;
  logic             [         SOURCES-1:0]                   rec_ready;
  ptp_record_t                                               rec                [SOURCES];
  logic             [         SOURCES-1:0][MISS_COUNT_W-1:0] report_miss;
  logic             [         SOURCES-1:0][MISS_COUNT_W-1:0] capture_miss;
  logic             [         SOURCES-1:0][      COMP_W-1:0] comp;

  // Record store
  logic                                                      grant_valid;
  ptp_record_t                                               grant;
  logic                                                      pop;
  logic                                                      pop_done;
  logic                                                      pop_hit;
  ptp_record_t                                               pop_record;
  logic             [     REC_COUNT_W-1:0]                   rec_count;
  logic             [OVERFLOW_COUNT_W-1:0]                   overflow_count;
  logic                                                      record_event;
  logic                                                      overflow_event;
  logic                                                      ram_en;
  logic                                                      ram_we;
  logic             [     FIFO_ADDR_W-1:0]                   ram_addr;
  logic             [     FIFO_WORD_W-1:0]                   ram_wdata;
  logic             [     FIFO_WORD_W-1:0]                   ram_rdata;

  // Clock
  ptp_time_t                                                 clock_time;
  logic                                                      time_valid;
  logic             [    STEP_COUNT_W-1:0]                   step_count;
  logic signed      [           ADJ_W-1:0]                   adjust_in_force;
  logic             [                31:0]                   clamp;
  logic                                                      cmd_busy;
  logic                                                      nominal_busy;
  logic                                                      pps;

  // Registers
  logic                                                      clock_cmd_valid;
  ptp_clock_cmd_t                                            clock_cmd;
  logic                                                      nominal_valid;
  logic             [       NOMINAL_W-1:0]                   nominal;
  logic                                                      adjust_valid;
  logic signed      [           ADJ_W-1:0]                   adjust;
  logic             [     PPS_WIDTH_W-1:0]                   pps_width;
  logic                                                      servo_enable;
  ptp_servo_cfg_t                                            servo_cfg;
  logic                                                      slave_write;
  logic                                                      sample_valid;
  ptp_sample_t                                               sample;

  // Servo
  logic                                                      servo_step_valid;
  ptp_step_t                                                 servo_step;
  logic                                                      servo_adjust_valid;
  logic signed      [           ADJ_W-1:0]                   servo_adjust;
  logic                                                      invalidate;
  logic                                                      servo_busy;
  logic                                                      locked;
  logic                                                      holdover;
  logic             [    DROP_COUNT_W-1:0]                   miss_count;
  logic             [    DROP_COUNT_W-1:0]                   stale_count;
  logic signed      [   LAST_OFFSET_W-1:0]                   last_offset;
  ptp_servo_event_t                                          servo_event;

  // Gather the sources
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign mac_clk[2*p]         = i_rx_clk[p];
    assign mac_clk[2*p+1]       = i_tx_clk[p];
    assign mac_rst_n[2*p]       = i_rx_rst_n[p];
    assign mac_rst_n[2*p+1]     = i_tx_rst_n[p];
    assign sfd[2*p]             = i_rx_sfd[p];
    assign sfd[2*p+1]           = i_tx_sfd[p];
    assign report_valid[2*p]    = i_rx_report_valid[p];
    assign report_valid[2*p+1]  = i_tx_report_valid[p];
    assign report[2*p]          = i_rx_report[p];
    assign report[2*p+1]        = i_tx_report[p];
    assign o_rx_report_ready[p] = report_ready[2*p];
    assign o_tx_report_ready[p] = report_ready[2*p+1];
  end

  // Register file
  sag_ptp_regs #(
      .PORTS     (PORTS),
      .FIFO_DEPTH(FIFO_DEPTH),
      .SYNC_SLOTS(SYNC_SLOTS)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_clock_cmd_valid(clock_cmd_valid),
      .o_clock_cmd      (clock_cmd),
      .o_nominal_valid  (nominal_valid),
      .o_nominal        (nominal),
      .o_adjust_valid   (adjust_valid),
      .o_adjust         (adjust),
      .o_pps_width      (pps_width),
      .i_time           (clock_time),
      .i_time_valid     (time_valid),
      .i_step_count     (step_count),
      .i_adjust_in_force(adjust_in_force),
      .i_clamp          (clamp),
      .i_cmd_busy       (cmd_busy),
      .i_nominal_busy   (nominal_busy),
      .o_servo_enable   (servo_enable),
      .o_servo_cfg      (servo_cfg),
      .o_slave_write    (slave_write),
      .o_sample_valid   (sample_valid),
      .o_sample         (sample),
      .i_busy           (servo_busy),
      .i_locked         (locked),
      .i_holdover       (holdover),
      .i_miss_count     (miss_count),
      .i_stale_count    (stale_count),
      .i_last_offset    (last_offset),
      .i_event          (servo_event),
      .o_pop            (pop),
      .i_pop_done       (pop_done),
      .i_pop_hit        (pop_hit),
      .i_pop_record     (pop_record),
      .i_count          (rec_count),
      .i_overflow_count (overflow_count),
      .i_record_event   (record_event),
      .i_overflow_event (overflow_event),
      .o_comp           (comp),
      .i_report_miss    (report_miss),
      .i_capture_miss   (capture_miss)
  );

  // Time of day
  sag_ptp_clock u_clock (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_clock_cmd_valid   (clock_cmd_valid),
      .i_clock_cmd         (clock_cmd),
      .i_nominal_valid     (nominal_valid),
      .i_nominal           (nominal),
      .i_adjust_valid      (adjust_valid),
      .i_adjust            (adjust),
      .i_pps_width         (pps_width),
      .i_step_valid        (servo_step_valid),
      .i_step              (servo_step),
      .i_servo_adjust_valid(servo_adjust_valid),
      .i_servo_adjust      (servo_adjust),
      .i_invalidate        (invalidate),
      .o_time              (clock_time),
      .o_time_valid        (time_valid),
      .o_step_count        (step_count),
      .o_adjust_in_force   (adjust_in_force),
      .o_clamp             (clamp),
      .o_cmd_busy          (cmd_busy),
      .o_nominal_busy      (nominal_busy),
      .o_pps               (pps)
  );

  assign o_ptp_sec   = clock_time.sec;
  assign o_ptp_ns    = OUT_NS_W'(clock_time.ns);
  assign o_ptp_valid = time_valid;
  assign o_pps       = pps;

  // Event path of every source
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    sag_ptp_event_sync #(
        .SYNC_STAGES(SYNC_STAGES)
    ) u_event_sync (
        .i_mac_clk  (mac_clk[s]),
        .i_mac_rst_n(mac_rst_n[s]),
        .i_sfd      (sfd[s]),
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .o_event    (event_valid[s]),
        .o_event_num(event_num[s]),
        .o_quiet    (quiet[s]),
        .o_reload   (reload[s])
    );

    sag_ptp_tsu #(
        .PORT(s / 2),
        .TX  (s % 2 == 1)
    ) u_tsu (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_event       (event_valid[s]),
        .i_event_num   (event_num[s]),
        .i_quiet       (quiet[s]),
        .i_reload      (reload[s]),
        .i_time        (clock_time),
        .i_step_count  (step_count),
        .i_comp        (comp[s]),
        .i_report_valid(report_valid[s]),
        .o_report_ready(report_ready[s]),
        .i_report      (report[s]),
        .o_rec_valid   (rec_valid[s]),
        .i_rec_ready   (rec_ready[s]),
        .o_rec         (rec[s]),
        .o_report_miss (report_miss[s]),
        .o_capture_miss(capture_miss[s])
    );
  end

  // Record FIFO
  sag_ptp_records #(
      .PORTS     (PORTS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_records (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rec_valid     (rec_valid),
      .o_rec_ready     (rec_ready),
      .i_rec           (rec),
      .o_grant_valid   (grant_valid),
      .o_grant         (grant),
      .i_pop           (pop),
      .o_pop_done      (pop_done),
      .o_pop_hit       (pop_hit),
      .o_pop_record    (pop_record),
      .o_count         (rec_count),
      .o_overflow_count(overflow_count),
      .o_record_event  (record_event),
      .o_overflow_event(overflow_event),
      .o_ram_en        (ram_en),
      .o_ram_we        (ram_we),
      .o_ram_addr      (ram_addr),
      .o_ram_wdata     (ram_wdata),
      .i_ram_rdata     (ram_rdata)
  );

  sag_ram_sp #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WORD_W)
  ) u_record_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Servo and its Sync table
  sag_ptp_servo #(
      .SYNC_SLOTS(SYNC_SLOTS)
  ) u_servo (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (servo_enable),
      .i_cfg            (servo_cfg),
      .i_slave_write    (slave_write),
      .i_sample_valid   (sample_valid),
      .i_sample         (sample),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_step_count     (step_count),
      .i_clamp          (clamp),
      .i_adjust_in_force(adjust_in_force),
      .i_time_valid     (time_valid),
      .o_step_valid     (servo_step_valid),
      .o_step           (servo_step),
      .o_adjust_valid   (servo_adjust_valid),
      .o_adjust         (servo_adjust),
      .o_invalidate     (invalidate),
      .o_busy           (servo_busy),
      .o_locked         (locked),
      .o_holdover       (holdover),
      .o_miss_count     (miss_count),
      .o_stale_count    (stale_count),
      .o_last_offset    (last_offset),
      .o_event          (servo_event)
  );

`ifndef SYNTHESIS
  // Keep the nanoseconds below one second
  a_ns_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ptp_ns < OUT_NS_W'(NS_PER_SEC));

  // Accept nothing and show no time in reset
  a_quiet_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |=> o_rx_report_ready == '0 && o_tx_report_ready == '0 && !o_pready
      && !o_ptp_valid && !o_pps);

  // Take each offered record at most once a cycle
  a_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rec_valid & rec_ready));
`endif

endmodule
