// Stream list validator

module sag_validator
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Validate pass
    input  logic                 i_start,
    input  mode_e                i_mode,
    input  logic   [  IDX_W-1:0] i_index,
    input  logic   [       15:0] i_gen,
    input  logic   [       15:0] i_last_gen,
    input  logic   [       31:0] i_crc,
    // Only the commit's own fields of the latched configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                 i_ccfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [STREAMS-1:0] i_open,
    input  logic   [STREAMS-1:0] i_modified,
    input  logic   [STREAMS-1:0] i_placed,
    input  logic                 i_stale,
    output logic                 o_done,
    output logic                 o_fault,
    output fault_e               o_fault_code,
    output logic   [        7:0] o_fault_index,
    output logic   [       31:0] o_fault_classes,

    // Priority key pass
    input  logic i_key_start,
    output logic o_key_done,

    // Descriptor read port
    output logic              o_desc_en,
    output logic  [IDX_W-1:0] o_desc_idx,
    input  desc_t             i_desc_data,

    // Sorter load port
    output logic              o_load_en,
    output logic [ITEM_W-1:0] o_load_item
);

  localparam int unsigned DESC_W = $bits(desc_t);
  localparam int unsigned LOAD_W = 18;
  localparam int unsigned NEED_W = 20;
  localparam int unsigned CONTRIB_W = L_W + 4;
  localparam int unsigned ENT_FIRST = 8;
  localparam int unsigned ENT_CODES = 9;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [7:0] PORT_MASK = 8'((16'd1 << PORTS) - 16'd1);

  // Reflected CRC-32 over a bit stream, bit 0 first, no pre or post complement
  function automatic logic [31:0] crc_serial(input logic [31:0] crc, input logic [DESC_W-1:0] data);
    logic [31:0] c;
    logic        feedback;
    c = crc;
    for (int i = 0; i < int'(DESC_W); i++) begin
      feedback = c[0] ^ data[i];
      c = c >> 1;
      if (feedback) begin
        c = c ^ CRC_POLY;
      end
    end
    return c;
  endfunction

  // Data terms of each next-state bit
  function automatic logic [31:0][DESC_W-1:0] crc_data_masks();
    logic [31:0][DESC_W-1:0] m;
    logic [31:0]             col;
    m = '0;
    for (int i = 0; i < int'(DESC_W); i++) begin
      col = crc_serial(32'd0, DESC_W'(1) << i);
      for (int j = 0; j < 32; j++) begin
        m[j][i] = col[j];
      end
    end
    return m;
  endfunction

  // State terms of each next-state bit
  function automatic logic [31:0][31:0] crc_state_masks();
    logic [31:0][31:0] m;
    logic [31:0]       col;
    m = '0;
    for (int i = 0; i < 32; i++) begin
      col = crc_serial(32'd1 << i, '0);
      for (int j = 0; j < 32; j++) begin
        m[j][i] = col[j];
      end
    end
    return m;
  endfunction

  localparam logic [31:0][DESC_W-1:0] CRC_DMASK = crc_data_masks();
  localparam logic [31:0][31:0] CRC_SMASK = crc_state_masks();

  // Period in ns of each period code
  function automatic logic [POS_W-1:0] period_ns(input int unsigned code);
    return POS_W'(500_000 << code);
  endfunction

  typedef enum logic [1:0] {
    S_IDLE,
    S_PRE,
    S_STREAM,
    S_WAIT
  } state_e;

  state_e                             state_r;
  logic                               key_pass_r;
  mode_e                              mode_r;
  logic   [    IDX_W-1:0]             named_r;
  logic   [    IDX_W-1:0]             idx_r;
  logic                               incremental;
  logic                               issue;
  logic                               issue_pre;
  logic                               issue_last;

  // Commit-level checks
  logic                               gen_bad_r;
  logic                               config_bad_r;
  logic                               stale_bad_r;
  logic                               named_placed_r;
  logic                               named_valid_r;
  logic   [         15:0]             named_id_r;
  logic                               torn_found_r;
  logic   [    IDX_W-1:0]             torn_idx_r;
  logic                               mod_found_r;
  logic   [    IDX_W-1:0]             mod_idx_r;
  logic                               config_bad;

  // Stage 1, descriptor read in flight
  logic                               s1_v_r;
  logic                               s1_pre_r;
  logic                               s1_last_r;
  logic   [    IDX_W-1:0]             s1_idx_r;
  logic                               s1_open_r;
  logic                               s1_mod_r;

  // Stage 2, descriptor registered
  logic                               s2_v_r;
  logic                               s2_last_r;
  logic   [    IDX_W-1:0]             s2_idx_r;
  logic                               s2_open_r;
  logic                               s2_mod_r;
  desc_t                              s2_desc_r;

  // Stage 2 checks
  logic                               s2_valid;
  logic                               f_range;
  logic                               f_mask;
  logic                               f_disabled;
  logic                               f_class;
  logic                               f_bytes;
  logic                               f_period;
  logic                               f_offset;
  logic                               f_bound_high;
  logic   [  PCODE_W-1:0]             s2_pcode;
  logic   [          7:0]             offset_ge;
  logic   [          7:0]             bound_gt;
  logic   [         31:0]             crc_data_term;

  // Stage 3
  logic                               s3_v_r;
  logic                               s3_last_r;
  logic                               s3_valid_r;
  logic   [    IDX_W-1:0]             s3_idx_r;
  logic   [ENT_CODES-1:0]             s3_faults_r;
  logic                               s3_skip_r;
  logic   [         17:0]             s3_delay_r;
  logic   [      L_W-1:0]             s3_slots_r;
  logic   [  PCODE_W-1:0]             s3_pcode_r;
  logic   [         19:0]             s3_bound_r;
  logic   [    PORTS-1:0]             s3_egress_r;
  logic   [          2:0]             s3_crit_r;
  logic   [         15:0]             s3_id_r;
  logic                               s3_id_eq_r;
  logic   [         31:0]             s3_crc_term_r;

  // Stage 4
  logic                               s4_v_r;
  logic                               s4_last_r;
  logic                               s4_valid_r;
  logic   [    IDX_W-1:0]             s4_idx_r;
  logic   [ENT_CODES-1:0]             s4_faults_r;
  logic                               s4_skip_r;
  logic   [   NEED_W-1:0]             s4_need_r;
  logic   [CONTRIB_W-1:0]             s4_contrib_r;
  logic   [  PCODE_W-1:0]             s4_pcode_r;
  logic   [         19:0]             s4_bound_r;
  logic   [    PORTS-1:0]             s4_egress_r;
  logic   [          2:0]             s4_crit_r;
  logic   [         15:0]             s4_id_r;
  logic                               s4_id_eq_r;

  // Stage 5
  logic                               s5_v_r;
  logic                               s5_last_r;
  logic                               s5_valid_r;
  logic   [    IDX_W-1:0]             s5_idx_r;
  logic   [ENT_CODES-1:0]             s5_faults_r;
  logic   [         19:0]             s5_slack_r;
  logic   [  PCODE_W-1:0]             s5_pcode_r;
  logic   [          2:0]             s5_crit_r;
  logic   [         15:0]             s5_id_r;
  logic                               s5_id_eq_r;

  // Accumulated results
  logic   [         31:0]             crc_r;
  logic   [         31:0]             crc_state_term;
  logic   [    PORTS-1:0][LOAD_W-1:0] load_r;
  logic                               ent_found_r;
  logic   [  FAULT_W-1:0]             ent_code_r;
  logic   [    IDX_W-1:0]             ent_idx_r;
  logic   [ENT_CODES-1:0]             ent_classes_r;
  logic                               dup_seen_r;
  logic   [  FAULT_W-1:0]             s5_first_code;
  logic   [          1:0]             fin_r;
  logic                               crc_bad_r;
  logic   [    PORTS-1:0]             load_over_r;
  logic   [          2:0]             load_port;

  // Results
  logic                               done_r;
  logic                               key_done_r;
  logic                               fault_r;
  fault_e                             code_r;
  logic   [          7:0]             index_r;
  logic   [         31:0]             classes_r;
  fault_e                             code_sel;
  logic   [          7:0]             index_sel;
  logic   [         31:0]             classes_sel;
  logic                               add_bad;
  logic                               remove_bad;
  logic                               dup_report;

  logic                               load_en_r;
  logic   [   ITEM_W-1:0]             load_item_r;

  assign incremental = (mode_r == MODE_ADD) || (mode_r == MODE_REMOVE);

  // Walk the list once per pass
  assign issue       = (state_r == S_PRE) || (state_r == S_STREAM);
  assign issue_pre   = (state_r == S_PRE);
  assign issue_last  = (state_r == S_STREAM) && (idx_r == IDX_W'(STREAMS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      key_pass_r <= 1'b0;
      mode_r     <= MODE_FULL;
      named_r    <= '0;
      idx_r      <= '0;
    end else begin
      unique case (state_r)
        S_IDLE: begin
          idx_r <= '0;
          if (i_start) begin
            key_pass_r <= 1'b0;
            mode_r     <= i_mode;
            named_r    <= i_index;
            state_r    <= (i_mode == MODE_ADD || i_mode == MODE_REMOVE) ? S_PRE : S_STREAM;
          end else if (i_key_start) begin
            key_pass_r <= 1'b1;
            state_r    <= S_STREAM;
          end
        end
        S_PRE:   state_r <= S_STREAM;
        S_STREAM: begin
          idx_r <= idx_r + IDX_W'(1);
          if (issue_last) begin
            state_r <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (fin_r[1]) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  assign o_desc_en  = issue;
  assign o_desc_idx = issue_pre ? named_r : idx_r;

  // Check the latched configuration
  always_comb begin
    config_bad = (i_ccfg.hold_advance < 16'(MIN_HOLD_ADVANCE))
              || (i_ccfg.switch_margin < POS_W'(MIN_SWITCH_MARGIN))
              || (i_ccfg.switch_margin > POS_W'(MAX_SWITCH_MARGIN));
    for (int p = 0; p < int'(PORTS); p++) begin
      if (i_ccfg.port_enable[p]
          && ((i_ccfg.port_cfg[p].sched & ~i_ccfg.port_cfg[p].express) != 8'd0)) begin
        config_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_bad_r      <= 1'b0;
      config_bad_r   <= 1'b0;
      stale_bad_r    <= 1'b0;
      named_placed_r <= 1'b0;
    end else if (i_start && (state_r == S_IDLE)) begin
      gen_bad_r      <= (i_gen != i_last_gen + 16'd1);
      config_bad_r   <= config_bad;
      stale_bad_r    <= (i_mode == MODE_ADD || i_mode == MODE_REMOVE) && i_stale;
      named_placed_r <= i_placed[i_index];
    end
  end

  // Stage 1, select the entry's vector bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r    <= 1'b0;
      s1_pre_r  <= 1'b0;
      s1_last_r <= 1'b0;
    end else begin
      s1_v_r    <= issue && !issue_pre;
      s1_pre_r  <= issue_pre;
      s1_last_r <= issue_last;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_idx_r  <= idx_r;
    s1_open_r <= i_open[idx_r];
    s1_mod_r  <= i_modified[idx_r];
  end

  // Keep the named entry of an incremental commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_valid_r <= 1'b0;
      named_id_r    <= '0;
    end else if (i_start && (state_r == S_IDLE)) begin
      named_valid_r <= 1'b0;
      named_id_r    <= '0;
    end else if (s1_pre_r) begin
      named_valid_r <= i_desc_data.valid;
      named_id_r    <= i_desc_data.id;
    end
  end

  // Stage 2, register the descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_v_r    <= 1'b0;
      s2_last_r <= 1'b0;
    end else begin
      s2_v_r    <= s1_v_r;
      s2_last_r <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_idx_r  <= s1_idx_r;
    s2_open_r <= s1_open_r;
    s2_mod_r  <= s1_mod_r;
    s2_desc_r <= i_desc_data;
  end

  // Scan for the first open and the first wrongly modified entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      torn_found_r <= 1'b0;
      torn_idx_r   <= '0;
      mod_found_r  <= 1'b0;
      mod_idx_r    <= '0;
    end else if (i_start && (state_r == S_IDLE)) begin
      torn_found_r <= 1'b0;
      torn_idx_r   <= '0;
      mod_found_r  <= 1'b0;
      mod_idx_r    <= '0;
    end else if (s2_v_r && !key_pass_r) begin
      if (s2_open_r && !torn_found_r) begin
        torn_found_r <= 1'b1;
        torn_idx_r   <= s2_idx_r;
      end
      if (incremental && (s2_mod_r != (s2_idx_r == named_r)) && !mod_found_r) begin
        mod_found_r <= 1'b1;
        mod_idx_r   <= s2_idx_r;
      end
    end
  end

  // Check the entry fields
  assign s2_valid = s2_v_r && s2_desc_r.valid;
  assign s2_pcode = period_code(s2_desc_r.period_us);

  always_comb begin
    f_range = (32'(s2_desc_r.ingress) >= PORTS) || ((s2_desc_r.egress & ~PORT_MASK) != 8'd0);
    f_mask = (s2_desc_r.egress == 8'd0) || s2_desc_r.egress[s2_desc_r.ingress];
    f_disabled = !i_ccfg.port_enable[s2_desc_r.ingress]
              || ((s2_desc_r.egress & ~i_ccfg.port_enable) != 8'd0);
    f_class = 1'b0;
    for (int p = 0; p < int'(PORTS); p++) begin
      if (s2_desc_r.egress[p] && !i_ccfg.port_cfg[p].sched[s2_desc_r.cls]) begin
        f_class = 1'b1;
      end
    end
    f_bytes  = (s2_desc_r.bytes < BYTES_W'(MIN_BYTES)) || (s2_desc_r.bytes > BYTES_W'(MAX_BYTES));
    f_period = !period_ok(s2_desc_r.period_us);

    // Compare with every period at once, then pick one
    for (int k = 0; k < 8; k++) begin
      offset_ge[k] = (k < 5) && (s2_desc_r.offset_ns >= period_ns(k));
      bound_gt[k]  = (k < 5) && ({3'd0, s2_desc_r.bound_ns} > period_ns(k));
    end
    f_offset     = offset_ge[s2_pcode];
    f_bound_high = bound_gt[s2_pcode];
  end

  // Fold the entry into the CRC terms
  for (genvar j = 0; j < 32; j++) begin : g_crc
    assign crc_data_term[j]  = ^(s2_desc_r & CRC_DMASK[j]);
    assign crc_state_term[j] = ^(crc_r & CRC_SMASK[j]);
  end

  // Stage 3, fault bits and window terms
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_v_r    <= 1'b0;
      s3_last_r <= 1'b0;
    end else begin
      s3_v_r    <= s2_v_r;
      s3_last_r <= s2_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_valid_r <= s2_valid;
    s3_idx_r <= s2_idx_r;
    s3_faults_r <= {
      f_bound_high, 1'b0, f_offset, f_period, f_bytes, f_class, f_disabled, f_mask, f_range
    };
    s3_skip_r <= f_range || f_bytes || f_period;
    s3_delay_r <= queue_delay(s2_desc_r.bytes, i_ccfg.arrival_late, i_ccfg.fwd_latency);
    s3_slots_r <= window_slots(s2_desc_r.bytes, i_ccfg.start_guard);
    s3_pcode_r <= s2_pcode;
    s3_bound_r <= s2_desc_r.bound_ns;
    s3_egress_r <= s2_desc_r.egress[PORTS-1:0];
    s3_crit_r <= s2_desc_r.crit;
    s3_id_r <= s2_desc_r.id;
    s3_id_eq_r <= (s2_desc_r.id == named_id_r);
    s3_crc_term_r <= crc_data_term;
  end

  // Run the CRC, one entry per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= '1;
    end else if (i_start && (state_r == S_IDLE)) begin
      crc_r <= '1;
    end else if (s3_v_r && !key_pass_r) begin
      crc_r <= crc_state_term ^ s3_crc_term_r;
    end
  end

  // Stage 4, bound need and load contribution
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_v_r    <= 1'b0;
      s4_last_r <= 1'b0;
    end else begin
      s4_v_r    <= s3_v_r;
      s4_last_r <= s3_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_valid_r   <= s3_valid_r;
    s4_idx_r     <= s3_idx_r;
    s4_faults_r  <= s3_faults_r;
    s4_skip_r    <= s3_skip_r;
    s4_need_r    <= NEED_W'(s3_delay_r) + NEED_W'({s3_slots_r, 8'd0});
    s4_contrib_r <= CONTRIB_W'({s3_slots_r, 4'd0} >> s3_pcode_r);
    s4_pcode_r   <= s3_pcode_r;
    s4_bound_r   <= s3_bound_r;
    s4_egress_r  <= s3_egress_r;
    s4_crit_r    <= s3_crit_r;
    s4_id_r      <= s3_id_r;
    s4_id_eq_r   <= s3_id_eq_r;
  end

  // Add each counted entry to the loads of its egress ports
  for (genvar p = 0; p < PORTS; p++) begin : g_load
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        load_r[p] <= '0;
      end else if (i_start && (state_r == S_IDLE)) begin
        load_r[p] <= '0;
      end else if (s4_v_r && !key_pass_r && s4_valid_r && !s4_skip_r && s4_egress_r[p]) begin
        load_r[p] <= load_r[p] + LOAD_W'(s4_contrib_r);
      end
    end
  end

  // Stage 5, low bound and slack
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_v_r    <= 1'b0;
      s5_last_r <= 1'b0;
    end else begin
      s5_v_r    <= s4_v_r;
      s5_last_r <= s4_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_valid_r <= s4_valid_r;
    s5_idx_r <= s4_idx_r;
    s5_faults_r <= s4_valid_r
                 ? (s4_faults_r & ~({ENT_CODES{s4_skip_r}} & 9'b1_1100_1000))
                   | {1'b0, !s4_skip_r && (s4_bound_r < s4_need_r), 7'd0}
                 : '0;
    s5_slack_r <= s4_bound_r - s4_need_r;
    s5_pcode_r <= s4_pcode_r;
    s5_crit_r <= s4_crit_r;
    s5_id_r <= s4_id_r;
    s5_id_eq_r <= s4_id_eq_r;
  end

  // Keep the first entry fault, lowest index then lowest code
  always_comb begin
    s5_first_code = '0;
    for (int k = ENT_CODES - 1; k >= 0; k--) begin
      if (s5_faults_r[k]) begin
        s5_first_code = FAULT_W'(ENT_FIRST + k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_found_r   <= 1'b0;
      ent_code_r    <= '0;
      ent_idx_r     <= '0;
      ent_classes_r <= '0;
      dup_seen_r    <= 1'b0;
    end else if (i_start && (state_r == S_IDLE)) begin
      ent_found_r   <= 1'b0;
      ent_code_r    <= '0;
      ent_idx_r     <= '0;
      ent_classes_r <= '0;
      dup_seen_r    <= 1'b0;
    end else if (s5_v_r && !key_pass_r) begin
      ent_classes_r <= ent_classes_r | s5_faults_r;
      if ((s5_faults_r != '0) && !ent_found_r) begin
        ent_found_r <= 1'b1;
        ent_code_r  <= s5_first_code;
        ent_idx_r   <= s5_idx_r;
      end
      if (s5_valid_r && s5_id_eq_r && (s5_idx_r != named_r)) begin
        dup_seen_r <= 1'b1;
      end
    end
  end

  // Load the sorter, IDs in the full pass and keys in the key pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_en_r <= 1'b0;
    end else begin
      load_en_r <= (key_pass_r && s5_v_r && s5_valid_r)
                || (!key_pass_r && (mode_r == MODE_FULL) && s2_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (key_pass_r) begin
      load_item_r <= {14'd0, ~s5_crit_r, s5_pcode_r, s5_slack_r, s5_id_r, 8'(s5_idx_r)};
    end else begin
      load_item_r <= {40'd0, s2_desc_r.id, 8'(s2_idx_r)};
    end
  end

  // Finish, CRC and load compares, then the first fault
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_r <= '0;
    end else begin
      fin_r <= {fin_r[0], s5_v_r && s5_last_r};
    end
  end

  always_ff @(posedge i_clk) begin
    crc_bad_r <= (~crc_r != i_crc);
    for (int p = 0; p < int'(PORTS); p++) begin
      load_over_r[p] <= (load_r[p] > LOAD_W'(i_ccfg.load_ceiling[p]));
    end
  end

  always_comb begin
    load_port = '0;
    for (int p = int'(PORTS) - 1; p >= 0; p--) begin
      if (load_over_r[p]) begin
        load_port = 3'(p);
      end
    end
  end

  assign add_bad    = (mode_r == MODE_ADD) && (!named_valid_r || named_placed_r);
  assign remove_bad = (mode_r == MODE_REMOVE) && (named_valid_r || !named_placed_r);

  always_comb begin
    classes_sel = '0;
    classes_sel[5'(F_GEN)] = gen_bad_r;
    classes_sel[5'(F_TORN)] = torn_found_r;
    classes_sel[5'(F_CONFIG)] = config_bad_r;
    classes_sel[5'(F_STALE)] = stale_bad_r;
    classes_sel[5'(F_MODIFIED)] = mod_found_r;
    classes_sel[5'(F_ADD_STATE)] = add_bad;
    classes_sel[5'(F_REMOVE_STATE)] = remove_bad;
    classes_sel[5'(F_BOUND_HIGH):5'(F_PORT_RANGE)] = ent_classes_r;
    classes_sel[5'(F_CRC)] = crc_bad_r;
    classes_sel[5'(F_LOAD)] = (load_over_r != '0);
    dup_report = (mode_r == MODE_ADD) && dup_seen_r && (classes_sel == '0);
    classes_sel[5'(F_DUP_ID)] = dup_report;

    code_sel = F_NONE;
    index_sel = '0;
    if (gen_bad_r) begin
      code_sel = F_GEN;
    end else if (torn_found_r) begin
      code_sel  = F_TORN;
      index_sel = 8'(torn_idx_r);
    end else if (config_bad_r) begin
      code_sel = F_CONFIG;
    end else if (stale_bad_r) begin
      code_sel = F_STALE;
    end else if (mod_found_r) begin
      code_sel  = F_MODIFIED;
      index_sel = 8'(mod_idx_r);
    end else if (add_bad) begin
      code_sel  = F_ADD_STATE;
      index_sel = 8'(named_r);
    end else if (remove_bad) begin
      code_sel  = F_REMOVE_STATE;
      index_sel = 8'(named_r);
    end else if (ent_found_r) begin
      code_sel  = fault_e'(ent_code_r);
      index_sel = 8'(ent_idx_r);
    end else if (crc_bad_r) begin
      code_sel = F_CRC;
    end else if (load_over_r != '0) begin
      code_sel  = F_LOAD;
      index_sel = 8'(load_port);
    end else if (dup_report) begin
      code_sel  = F_DUP_ID;
      index_sel = 8'(named_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r     <= 1'b0;
      key_done_r <= 1'b0;
      fault_r    <= 1'b0;
      code_r     <= F_NONE;
      index_r    <= '0;
      classes_r  <= '0;
    end else begin
      done_r     <= fin_r[1] && !key_pass_r;
      key_done_r <= fin_r[1] && key_pass_r;
      if (fin_r[1] && !key_pass_r) begin
        fault_r   <= (code_sel != F_NONE);
        code_r    <= code_sel;
        index_r   <= index_sel;
        classes_r <= classes_sel;
      end
    end
  end

  assign o_done          = done_r;
  assign o_key_done      = key_done_r;
  assign o_fault         = fault_r;
  assign o_fault_code    = code_r;
  assign o_fault_index   = index_r;
  assign o_fault_classes = classes_r;
  assign o_load_en       = load_en_r;
  assign o_load_item     = load_item_r;

`ifndef SYNTHESIS
  // Passes start only while idle
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start || i_key_start) |-> (state_r == S_IDLE) && !(i_start && i_key_start));
  a_start_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_mode != MODE_CANCEL);

  // Done pulses last one cycle and close the pass
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_r || key_done_r) |=> !(done_r || key_done_r));
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_r || key_done_r) |-> (state_r == S_IDLE));

  // Reads only while walking, loads only while a pass runs
  a_read_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_en |-> (state_r == S_PRE) || (state_r == S_STREAM));
  a_load_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_en |-> (state_r != S_IDLE));
  a_fault_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> (fault_r == (code_r != F_NONE)) && (fault_r == (classes_r != '0)));

  // The key pass runs on a validated list only, so every slack is in range
  a_key_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    key_pass_r && s5_v_r && s5_valid_r |-> (s5_faults_r == '0));
`endif

endmodule
