// Ingress stream filter

module sag_ingress_filter
  import sag_pkg::*;
  import sag_flt_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS),
    parameter int unsigned REC_W   = IDX_W + INST_W
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    // Only the base and the threshold are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     15:0]      i_act_early,
    input logic [     15:0]      i_act_late,
    input logic [PORTS-1:0][7:0] i_act_sched,
    input logic                  i_active,

    // Pending schedule, from the decision of a switch to its output cycle
    input logic        i_decided,
    input logic        i_swap,
    input logic [15:0] i_new_early,
    input logic [15:0] i_new_late,

    // Request and response channels
    input  logic     [PORTS-1:0] i_req_valid,
    output logic     [PORTS-1:0] o_req_ready,
    input  flt_req_t [PORTS-1:0] i_req,
    output logic     [PORTS-1:0] o_rsp_valid,
    output flt_rsp_t [PORTS-1:0] o_rsp,

    // Active filter table and the placement records of the same bank, one cycle latency
    input  logic                              i_bank,
    output logic                              o_ft_en,
    output logic      [IDX_W-1:0]             o_ft_addr,
    input  ft_entry_t                         i_ft_data,
    output logic      [PORTS-1:0]             o_rec_en,
    output logic                              o_rec_bank,
    output logic      [PORTS-1:0][ REC_W-1:0] o_rec_addr,
    input  logic      [PORTS-1:0][SLOT_W-1:0] i_rec_data,

    // Filter table writes of the compiler, copied for the pending schedule
    input logic                  i_ft_we,
    input logic      [IDX_W-1:0] i_ft_waddr,
    input ft_entry_t             i_ft_wdata,

    // Software access
    input  logic             i_unblock_valid,
    input  logic [IDX_W-1:0] i_unblock_idx,
    input  logic             i_rb_req,
    input  logic [IDX_W-1:0] i_rb_index,
    output logic             o_rb_ack,
    output logic [    255:0] o_rb_data,

    // Events
    output logic             o_blocked_event,
    output logic [PORTS-1:0] o_unmatched_drop,
    output logic             o_sweeping
);

  // Stage of each step, counted from the accept cycle
  localparam int unsigned ST_FT = 1;
  localparam int unsigned ST_INST = 10;
  localparam int unsigned ST_STATE = 17;
  localparam int unsigned ST_REC = ST_FT + FLT_REC_LAG;
  localparam int unsigned ST_RSP = 21;
  localparam int unsigned LATENCY = ST_RSP + 1;
  localparam int unsigned CHAN_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  logic     sweeping;
  logic     sweeping_nxt;
  flt_ctl_t ctl_r        [LATENCY];

  // Issue slots every other cycle, so reads and writes of the counter RAM never meet
  logic     phase_r;
  logic     slot_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // Leave the slot after a frame of the decided stretch empty, because its counter update
  // waits two more cycles for the record read that settles it
  logic decided_now;
  logic skip_now;
  logic skip_r;

  assign decided_now = i_decided || i_swap;
  assign skip_now    = decided_now && (ctl_r[0].op == OP_FRAME);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b0;
    end else begin
      skip_r <= skip_now;
    end
  end

  assign slot_free = i_rst_n && !sweeping && !phase_r && !skip_r;

  // Hold an unblock until it gets a slot. An unblock during the sweep is dropped,
  // because the sweep clears every block anyway.
  logic             unblock_pend_r;
  logic             unblock_pend_nxt;
  logic [IDX_W-1:0] unblock_idx_r;
  logic             take_unblock;
  logic             take_read;
  logic             take_sweep_read;
  logic             read_want;
  logic             read_slot_r;
  logic             read_busy_r;
  logic             sweep_ack_r;
  logic             state_rb_ack;
  logic [    255:0] state_rb_data;

  assign take_unblock     = slot_free && unblock_pend_r;
  assign take_read        = slot_free && read_slot_r;
  assign unblock_pend_nxt = (unblock_pend_r && !take_unblock) || (i_unblock_valid && !sweeping);

  // Answer a counter read during the sweep with zero at once. No frame has been counted
  // since reset, and waiting for the sweep would exceed the read-back wait limit.
  assign read_want        = i_rb_req && !read_busy_r && !sweeping;
  assign take_sweep_read  = i_rst_n && sweeping && i_rb_req && !read_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unblock_pend_r <= 1'b0;
      read_busy_r    <= 1'b0;
      sweep_ack_r    <= 1'b0;
    end else begin
      unblock_pend_r <= unblock_pend_nxt;
      sweep_ack_r    <= take_sweep_read;
      if (take_read || take_sweep_read) begin
        read_busy_r <= 1'b1;
      end else if (o_rb_ack) begin
        read_busy_r <= 1'b0;
      end
    end
    if (i_unblock_valid) begin
      unblock_idx_r <= i_unblock_idx;
    end
  end

  assign o_rb_ack  = state_rb_ack || sweep_ack_r;
  assign o_rb_data = sweep_ack_r ? '0 : state_rb_data;

  // Give the next slot to an unblock, then a read-back, then a frame, one cycle ahead,
  // so that ready leaves a flop
  logic slot_next;
  logic frame_open;

  assign slot_next  = phase_r && !sweeping_nxt && !skip_now;
  assign frame_open = slot_next && !unblock_pend_nxt && !read_want;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= 1'b0;
    end else begin
      read_slot_r <= slot_next && !unblock_pend_nxt && read_want;
    end
  end

  // Arbitrate the channels for the remaining slots
  logic [ PORTS-1:0] grant;
  logic [CHAN_W-1:0] grant_idx;
  logic              grant_any;

  sag_flt_arb #(
      .N(PORTS)
  ) u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_req_valid),
      .i_sample(phase_r),
      .i_open  (frame_open),
      .i_take  (grant_any),
      .o_grant (grant),
      .o_ready (o_req_ready),
      .o_index (grant_idx)
  );

  assign grant_any = i_rst_n && ((i_req_valid & o_req_ready) != '0);

  // Find the classes that the active schedule gates on any port
  logic [7:0] sched_any;

  always_comb begin
    sched_any = '0;
    for (int p = 0; p < PORTS; p++) begin
      sched_any |= i_act_sched[p];
    end
  end

  // Accept one operation into the pipeline, a read-back ahead of frames. A handle
  // at or above STREAMS is treated as an inactive entry and counts nowhere.
  flt_ctl_t    ctl_nxt;
  flt_req_t    req_sel;
  logic [31:0] ts_r;

  assign req_sel = i_req[grant_idx];

  always_comb begin
    ctl_nxt = '0;
    if (take_unblock) begin
      ctl_nxt.op     = OP_UNBLOCK;
      ctl_nxt.handle = 8'(unblock_idx_r);
    end else if (take_read) begin
      ctl_nxt.op     = OP_READ;
      ctl_nxt.handle = 8'(i_rb_index);
    end else if (grant_any) begin
      ctl_nxt.op             = OP_FRAME;
      ctl_nxt.chan           = PORT_W'(grant_idx);
      ctl_nxt.match          = req_sel.match;
      ctl_nxt.in_range       = ({1'b0, req_sel.handle} < 9'(STREAMS));
      ctl_nxt.live           = i_active;
      ctl_nxt.handle         = req_sel.handle;
      ctl_nxt.cls            = req_sel.cls;
      ctl_nxt.unmatched_drop = !req_sel.match && sched_any[req_sel.cls];
    end
  end

  logic [BYTES_W-1:0] len_r[ST_FT+1];

  always_ff @(posedge i_clk) begin
    ctl_r[0] <= ctl_nxt;
    if (!i_rst_n) begin
      ctl_r[0].op <= OP_NONE;
    end
    ts_r     <= req_sel.ts_ns;
    len_r[0] <= req_sel.len;
    len_r[1] <= len_r[0];
  end

  // Carry the control through the stages
  logic frame_ft;
  // Reserved entry bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ft_entry_t ft_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read an entry as inactive when no schedule was active at the request's acceptance
  assign ft_entry = ctl_r[ST_FT].live ? i_ft_data : '0;

  // Keep a copy of the table that the compiler writes last, which is the pending one while a
  // switch is decided. No commit writes it from the decision to the switch.
  logic                  new_ft_en;
  logic                  new_ft_we;
  logic      [IDX_W-1:0] new_ft_addr;
  ft_entry_t             new_ft_data;
  /* verilator lint_off UNUSEDSIGNAL */
  ft_entry_t             new_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_ft_we   = i_ft_we;
  assign new_ft_en   = i_ft_we || (frame_ft && decided_now);
  assign new_ft_addr = i_ft_we ? i_ft_waddr : o_ft_addr;

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH($bits(ft_entry_t))
  ) u_new_ft (
      .i_clk  (i_clk),
      .i_en   (new_ft_en),
      .i_we   (new_ft_we),
      .i_addr (new_ft_addr),
      .i_wdata(i_ft_wdata),
      .o_rdata(new_ft_data)
  );

  assign new_entry = ctl_r[ST_FT].decided ? new_ft_data : '0;

  for (genvar s = 1; s < LATENCY; s++) begin : g_ctl
    if (s == ST_FT) begin : g_bank
      // Tie the request to the bank of its table read and to the decision of that cycle
      always_ff @(posedge i_clk) begin
        ctl_r[s]         <= ctl_r[s-1];
        ctl_r[s].bank    <= i_bank;
        ctl_r[s].decided <= decided_now && ctl_r[s-1].live;
        if (!i_rst_n) begin
          ctl_r[s].op <= OP_NONE;
        end
      end
    end else if (s == ST_FT + 1) begin : g_flags
      // Check the entry fields as the table answers
      always_ff @(posedge i_clk) begin
        ctl_r[s] <= ctl_r[s-1];
        ctl_r[s].inactive <= !ft_entry.active || !ctl_r[s-1].in_range;
        ctl_r[s].wrong_port <= ft_entry.ingress != ctl_r[s-1].chan;
        ctl_r[s].too_long <= len_r[1] > ft_entry.bytes;
        ctl_r[s].egress <= ft_entry.egress;
        ctl_r[s].ent_cls <= ft_entry.cls;
        ctl_r[s].new_fit    <= new_entry.active && ctl_r[s-1].in_range
            && new_entry.ingress == ctl_r[s-1].chan && len_r[1] <= new_entry.bytes;
        ctl_r[s].new_egress <= new_entry.egress;
        ctl_r[s].new_cls <= new_entry.cls;
        if (!i_rst_n) begin
          ctl_r[s].op <= OP_NONE;
        end
      end
    end else begin : g_carry
      always_ff @(posedge i_clk) begin
        ctl_r[s] <= ctl_r[s-1];
        if (!i_rst_n) begin
          ctl_r[s].op <= OP_NONE;
        end
      end
    end
  end

  // Read the active filter entry
  assign frame_ft  = (ctl_r[ST_FT-1].op == OP_FRAME) && ctl_r[ST_FT-1].match;
  assign o_ft_en   = frame_ft;
  assign o_ft_addr = ctl_r[ST_FT-1].handle[IDX_W-1:0];

  // Keep offset and period until the instance stage
  logic [POS_W-1:0] offset_r[ST_FT+1:ST_INST-1];
  logic [PCODE_W-1:0] pcode_r[ST_FT+1:ST_INST-1];

  logic [POS_W-1:0] new_offset_r[ST_FT+1:ST_INST-1];
  logic [PCODE_W-1:0] new_pcode_r[ST_FT+1:ST_INST-1];

  always_ff @(posedge i_clk) begin
    offset_r[ST_FT+1]     <= ft_entry.offset_ns;
    pcode_r[ST_FT+1]      <= ft_entry.pcode;
    new_offset_r[ST_FT+1] <= new_entry.offset_ns;
    new_pcode_r[ST_FT+1]  <= new_entry.pcode;
    for (int s = ST_FT + 2; s < ST_INST; s++) begin
      offset_r[s]     <= offset_r[s-1];
      pcode_r[s]      <= pcode_r[s-1];
      new_offset_r[s] <= new_offset_r[s-1];
      new_pcode_r[s]  <= new_pcode_r[s-1];
    end
  end

  // Find the position of the timestamp
  logic [HYPER_W-1:0] pos_hyper;
  logic [  POS_W-1:0] pos;

  sag_flt_pos u_pos (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_ts_ns  (ts_r),
      .i_base_ns(i_cfg.base_ns),
      .o_hyper  (pos_hyper),
      .o_pos    (pos)
  );

  // Keep the early and late values of each bank. The values follow the switch one
  // cycle ahead of the bank select, so the delayed copy belongs to the current bank.
  logic [15:0]       early_cur_r;
  logic [15:0]       late_cur_r;
  logic [ 1:0][15:0] early_bank_r;
  logic [ 1:0][15:0] late_bank_r;
  logic              inst_bank;
  logic [15:0]       inst_early;
  logic [15:0]       inst_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_cur_r  <= '0;
      late_cur_r   <= '0;
      early_bank_r <= '0;
      late_bank_r  <= '0;
    end else begin
      early_cur_r          <= i_act_early;
      late_cur_r           <= i_act_late;
      early_bank_r[i_bank] <= early_cur_r;
      late_bank_r[i_bank]  <= late_cur_r;
    end
  end

  // Take the values of the request's own bank, the current ones bypassing the copy
  assign inst_bank  = ctl_r[ST_INST-1].bank;
  assign inst_early = (inst_bank == i_bank) ? early_cur_r : early_bank_r[inst_bank];
  assign inst_late  = (inst_bank == i_bank) ? late_cur_r : late_bank_r[inst_bank];

  // Find the instance and the stream gate
  logic [HYPER_W-1:0] inst_hyper;
  logic [ INST_W-1:0] inst;
  logic               inst_open;
  logic [  POS_W-1:0] inst_release;
  logic               inst_ahead;
  logic               inst_behind;

  sag_flt_inst u_inst (
      .i_clk    (i_clk),
      .i_hyper  (pos_hyper),
      .i_pos    (pos),
      .i_offset (offset_r[ST_INST-1]),
      .i_pcode  (pcode_r[ST_INST-1]),
      .i_early  (inst_early),
      .i_late   (inst_late),
      .o_hyper  (inst_hyper),
      .o_inst   (inst),
      .o_open   (inst_open),
      .o_release(inst_release),
      .o_ahead  (inst_ahead),
      .o_behind (inst_behind)
  );

  // Take the early and late values of the pending schedule while the switch is decided
  logic [15:0] new_early_r;
  logic [15:0] new_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_early_r <= '0;
      new_late_r  <= '0;
    end else if (i_decided) begin
      new_early_r <= i_new_early;
      new_late_r  <= i_new_late;
    end
  end

  // Find the instance and the gate of the same frame in the pending schedule
  // The hypercycle number of the pending schedule is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HYPER_W-1:0] new_hyper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ INST_W-1:0] new_inst;
  logic               new_open;
  logic [  POS_W-1:0] new_release;
  logic               new_ahead;
  logic               new_behind;

  sag_flt_inst u_new_inst (
      .i_clk    (i_clk),
      .i_hyper  (pos_hyper),
      .i_pos    (pos),
      .i_offset (new_offset_r[ST_INST-1]),
      .i_pcode  (new_pcode_r[ST_INST-1]),
      .i_early  (new_early_r),
      .i_late   (new_late_r),
      .o_hyper  (new_hyper),
      .o_inst   (new_inst),
      .o_open   (new_open),
      .o_release(new_release),
      .o_ahead  (new_ahead),
      .o_behind (new_behind)
  );

  // Keep per-stream state, counters and read-back
  // Each stage reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  flt_ctl_t ctl_state;
  flt_ctl_t ctl_rec;
  flt_ctl_t ctl_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  flt_op_e  state_op;
  reason_e  state_reason;
  logic     switched;

  assign ctl_state = ctl_r[ST_STATE-1];

  always_comb begin
    state_op = ctl_state.op;
    if (ctl_state.op == OP_FRAME && !(ctl_state.match && ctl_state.in_range)) begin
      state_op = OP_NONE;
    end
  end

  sag_flt_state #(
      .STREAMS(STREAMS)
  ) u_state (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_threshold    (i_cfg.block_threshold),
      .i_op           (state_op),
      .i_idx          (ctl_state.handle[IDX_W-1:0]),
      .i_inactive     (ctl_state.inactive),
      .i_wrong_port   (ctl_state.wrong_port),
      .i_too_long     (ctl_state.too_long),
      .i_closed       (!inst_open),
      .i_hyper        (inst_hyper),
      .i_inst         (inst),
      .i_late         (ctl_state.decided),
      .o_reason       (state_reason),
      .o_blocked_event(o_blocked_event),
      .i_switched     (switched),
      .o_rb_ack       (state_rb_ack),
      .o_rb_data      (state_rb_data),
      .o_sweeping     (sweeping),
      .o_sweeping_nxt (sweeping_nxt)
  );

  assign o_sweeping = sweeping;

  // Keep both instances until the record read, and the new release until the answer
  logic [     INST_W-1:0] inst_r       [ST_STATE:ST_REC-1];
  logic [     INST_W-1:0] new_inst_r   [ST_STATE:ST_REC-1];
  logic [ST_REC:ST_STATE] new_open_r;
  logic [ST_REC:ST_STATE] new_ahead_r;
  logic [ST_REC:ST_STATE] new_behind_r;
  logic [      POS_W-1:0] new_release_r[  ST_STATE:ST_REC];

  always_ff @(posedge i_clk) begin
    inst_r[ST_STATE]        <= inst;
    new_inst_r[ST_STATE]    <= new_inst;
    new_open_r[ST_STATE]    <= new_open;
    new_ahead_r[ST_STATE]   <= new_ahead;
    new_behind_r[ST_STATE]  <= new_behind;
    new_release_r[ST_STATE] <= new_release;
    for (int s = ST_STATE + 1; s < ST_REC; s++) begin
      inst_r[s]     <= inst_r[s-1];
      new_inst_r[s] <= new_inst_r[s-1];
    end
    for (int s = ST_STATE + 1; s <= ST_REC; s++) begin
      new_open_r[s]    <= new_open_r[s-1];
      new_ahead_r[s]   <= new_ahead_r[s-1];
      new_behind_r[s]  <= new_behind_r[s-1];
      new_release_r[s] <= new_release_r[s-1];
    end
  end

  // Read the old records of a frame of the decided stretch as soon as its instance is known,
  // to learn whether any of its windows starts at or after the boundary. These reads fall in
  // the cycles between the record reads of the pass stage, which are every other cycle.
  logic                       early_rec_en;
  logic                       early_rec_r;
  logic [                7:0] early_egress_r;
  logic [          POS_W-1:0] early_release_r;
  logic                       early_ahead_r;
  logic                       early_behind_r;
  logic                       later;
  logic [ST_REC-1:ST_STATE+1] later_r;

  assign early_rec_en = (ctl_state.op == OP_FRAME) && ctl_state.match && ctl_state.in_range
      && ctl_state.decided;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_rec_r <= 1'b0;
    end else begin
      early_rec_r <= early_rec_en;
    end
    early_egress_r  <= ctl_state.egress;
    early_release_r <= inst_release;
    early_ahead_r   <= inst_ahead;
    early_behind_r  <= inst_behind;
  end

  // A window starts at or after the boundary when the instance lies in the next hypercycle, or
  // when it lies in this one and its window wrapped to a slot before the release
  always_comb begin
    later = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (early_egress_r[p] && {i_rec_data[p], 8'd0} < early_release_r) begin
        later = 1'b1;
      end
    end
    later = early_rec_r && (early_ahead_r || (!early_behind_r && later));
  end

  always_ff @(posedge i_clk) begin
    later_r[ST_STATE+1] <= later;
    for (int s = ST_STATE + 2; s < ST_REC; s++) begin
      later_r[s] <= later_r[s-1];
    end
  end

  // Settle the verdict and read the placement records of a pass. A pass of the decided stretch
  // with a window at or after the boundary reads the records of the pending schedule instead,
  // when that schedule passes the frame too.
  reason_e reason;
  reason_e reason_r;
  logic    stream_pass;
  logic    stream_pass_r;
  logic    across;
  logic    across_r;
  logic    new_try;
  logic    new_try_r;

  assign ctl_rec = ctl_r[ST_REC-1];

  always_comb begin
    if (!ctl_rec.match) begin
      reason = ctl_rec.unmatched_drop ? R_UNMATCHED : R_PASS;
    end else if (!ctl_rec.in_range) begin
      reason = R_INACTIVE;
    end else begin
      reason = state_reason;
    end
  end

  assign stream_pass = (ctl_rec.op == OP_FRAME) && ctl_rec.match && (reason == R_PASS);
  assign across      = stream_pass && ctl_rec.decided && later_r[ST_REC-1];
  assign new_try     = across && ctl_rec.new_fit && new_open_r[ST_REC-1];

  for (genvar p = 0; p < PORTS; p++) begin : g_rec
    always_comb begin
      if (early_rec_en) begin
        o_rec_en[p]   = ctl_state.egress[p];
        o_rec_addr[p] = {ctl_state.handle[IDX_W-1:0], inst};
      end else if (across) begin
        o_rec_en[p]   = new_try && ctl_rec.new_egress[p];
        o_rec_addr[p] = {ctl_rec.handle[IDX_W-1:0], new_inst_r[ST_REC-1]};
      end else begin
        o_rec_en[p]   = stream_pass && ctl_rec.egress[p];
        o_rec_addr[p] = {ctl_rec.handle[IDX_W-1:0], inst_r[ST_REC-1]};
      end
    end
  end

  always_comb begin
    if (early_rec_en) begin
      o_rec_bank = ctl_state.bank;
    end else begin
      o_rec_bank = across ? !ctl_rec.bank : ctl_rec.bank;
    end
  end

  always_ff @(posedge i_clk) begin
    reason_r      <= reason;
    stream_pass_r <= stream_pass;
    across_r      <= across;
    new_try_r     <= new_try;
  end

  // Pass the frame from the pending schedule when each of its windows there starts at or after
  // the boundary, and drop it as switched otherwise
  logic new_later;
  logic use_new;

  always_comb begin
    new_later = !new_behind_r[ST_REC];
    for (int p = 0; p < PORTS; p++) begin
      if (ctl_rsp.new_egress[p] && !({i_rec_data[p], 8'd0} < new_release_r[ST_REC])) begin
        new_later = 1'b0;
      end
    end
    new_later = new_ahead_r[ST_REC] || new_later;
  end

  assign use_new  = new_try_r && new_later;
  assign switched = across_r && !use_new;

  // Answer on the request's own channel
  flt_rsp_t             rsp_nxt;
  flt_rsp_t             rsp_r;
  logic     [PORTS-1:0] rsp_valid_r;
  logic     [PORTS-1:0] unmatched_r;

  assign ctl_rsp = ctl_r[ST_RSP-1];

  always_comb begin
    rsp_nxt        = '0;
    rsp_nxt.pass   = (reason_r == R_PASS) && !switched;
    rsp_nxt.reason = switched ? R_SWITCHED : reason_r;
    rsp_nxt.cls    = ctl_rsp.cls;
    if (stream_pass_r && !switched) begin
      rsp_nxt.egress = use_new ? ctl_rsp.new_egress : ctl_rsp.egress;
      rsp_nxt.cls    = use_new ? ctl_rsp.new_cls : ctl_rsp.ent_cls;
      for (int p = 0; p < PORTS; p++) begin
        if (rsp_nxt.egress[p]) begin
          rsp_nxt.elig[p] = i_rec_data[p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
      unmatched_r <= '0;
    end else begin
      rsp_valid_r <= '0;
      unmatched_r <= '0;
      if (ctl_rsp.op == OP_FRAME) begin
        rsp_valid_r[ctl_rsp.chan[CHAN_W-1:0]] <= 1'b1;
        unmatched_r[ctl_rsp.chan[CHAN_W-1:0]] <= (reason_r == R_UNMATCHED);
      end
    end
    rsp_r <= rsp_nxt;
  end

  assign o_rsp_valid      = rsp_valid_r;
  assign o_unmatched_drop = unmatched_r;

  for (genvar p = 0; p < PORTS; p++) begin : g_rsp
    assign o_rsp[p] = rsp_r;
  end

`ifndef SYNTHESIS
  logic [PORTS-1:0] accepted;

  assign accepted = i_req_valid & o_req_ready;

  for (genvar p = 0; p < PORTS; p++) begin : g_chk
    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[p] && !o_req_ready[p] |=> i_req_valid[p] && $stable(
        i_req[p]
    ));
    a_rsp_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accepted[p] |-> ##LATENCY o_rsp_valid[p]);
  end

  // Track accepted requests to their answers
  logic [PORTS-1:0] accepted_hist_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_hist_r <= '{default: '0};
    end else begin
      accepted_hist_r[0] <= accepted;
      for (int s = 1; s < LATENCY; s++) begin
        accepted_hist_r[s] <= accepted_hist_r[s-1];
      end
    end
  end

  a_rsp_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid == accepted_hist_r[LATENCY-1]);

  a_ready_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_req_ready));
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_req_ready == '0);
  a_ready_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_ready & ~grant) == '0);
  a_ready_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req_ready != '0 |-> slot_free && !unblock_pend_r && !read_slot_r);
  a_ready_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready != '0 |-> grant_any);
  a_read_slot_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_read |-> i_rb_req && !read_busy_r && !unblock_pend_r);
  a_sweep_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_sweep_read && take_read));

  // A reset discards every request in flight, so no response follows it
  logic flight_any;

  always_comb begin
    flight_any = 1'b0;
    for (int s = 0; s < LATENCY; s++) begin
      flight_any |= ctl_r[s].op != OP_NONE;
    end
  end

  a_reset_discards :
  assert property (@(posedge i_clk) !i_rst_n |=> !flight_any && o_rsp_valid == '0);
  a_ready_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweeping |-> o_req_ready == '0);
  a_rsp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rsp_valid));
  a_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctl_nxt.op != OP_NONE |=> ctl_nxt.op == OP_NONE);
  a_one_slot_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_unblock, take_read, grant_any}
  ));
  a_unblock_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_unblock_valid |-> !unblock_pend_r || take_unblock);
  a_rb_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rb_ack |-> read_busy_r);
  a_ts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant_any |-> req_sel.ts_ns < NS_PER_SEC);
  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctl_r[ST_INST-1].op == OP_FRAME |-> pos < POS_W'(CYCLE_NS) && pos_hyper < HYPER_W'(HYPER_PER_SEC));
  a_rec_onehot_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_en != '0 |-> ctl_rec.op == OP_FRAME || early_rec_en);
  a_early_rec_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) early_rec_en |-> ctl_rec.op == OP_NONE);
  a_skip_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r |-> ctl_nxt.op == OP_NONE);
  a_new_ft_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decided_now |-> !i_ft_we);

  // Count cycles since the last bank change
  logic       bank_prev_r;
  logic [5:0] since_change_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_prev_r    <= 1'b0;
      since_change_r <= 6'(LATENCY);
    end else begin
      bank_prev_r <= i_bank;
      if (i_bank != bank_prev_r) begin
        since_change_r <= '0;
      end else if (since_change_r != 6'(LATENCY)) begin
        since_change_r <= since_change_r + 6'd1;
      end
    end
  end

  // Every request in flight belongs to the current or the previous bank
  a_one_change_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bank != bank_prev_r |-> since_change_r == 6'(LATENCY));
  a_old_rec_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_en != '0 && o_rec_bank != i_bank && !across |->
      i_bank != bank_prev_r || since_change_r < 6'(FLT_REC_LAG - 1));
`endif

endmodule
