// Validator entry checks and CRC

module sag_validator_check
  import sag_pkg::*;
#(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control from the list walk
    input logic                i_clear,
    input logic                i_key_pass,
    input logic                i_incremental,
    input logic  [  IDX_W-1:0] i_named,
    input logic                i_issue,
    input logic                i_issue_pre,
    input logic                i_issue_last,
    input logic  [  IDX_W-1:0] i_idx,
    // Only the commit's own fields of the latched configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                i_ccfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic  [STREAMS-1:0] i_open,
    input logic  [STREAMS-1:0] i_modified,
    input desc_t               i_desc_data,

    // Named entry, torn and modified entries
    output logic             o_named_valid,
    output logic             o_torn_found,
    output logic [IDX_W-1:0] o_torn_idx,
    output logic             o_mod_found,
    output logic [IDX_W-1:0] o_mod_idx,

    // CRC, first entry fault and duplicate of the named ID
    output logic [       31:0] o_crc,
    output logic               o_ent_found,
    output logic [FAULT_W-1:0] o_ent_code,
    output logic [  IDX_W-1:0] o_ent_idx,
    output logic [        8:0] o_ent_classes,
    output logic               o_dup_seen,

    // Load contribution of a counted entry
    output logic             o_load_add,
    output logic [PORTS-1:0] o_load_egress,
    output logic [L_W+4-1:0] o_load_contrib,

    // Sorter items and the last entry
    output logic              o_id_valid,
    output logic [ITEM_W-1:0] o_id_item,
    output logic              o_key_valid,
    output logic [ITEM_W-1:0] o_key_item,
    output logic              o_last
);

  localparam int unsigned DESC_W = $bits(desc_t);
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

  // Named entry and list scans
  logic                  named_valid_r;
  logic  [         15:0] named_id_r;
  logic                  torn_found_r;
  logic  [    IDX_W-1:0] torn_idx_r;
  logic                  mod_found_r;
  logic  [    IDX_W-1:0] mod_idx_r;

  // Stage 1, descriptor read in flight
  logic                  s1_v_r;
  logic                  s1_pre_r;
  logic                  s1_last_r;
  logic  [    IDX_W-1:0] s1_idx_r;
  logic                  s1_open_r;
  logic                  s1_mod_r;

  // Stage 2, descriptor registered
  logic                  s2_v_r;
  logic                  s2_last_r;
  logic  [    IDX_W-1:0] s2_idx_r;
  logic                  s2_open_r;
  logic                  s2_mod_r;
  desc_t                 s2_desc_r;

  // Stage 2 checks
  logic                  s2_valid;
  logic                  f_range;
  logic                  f_mask;
  logic                  f_disabled;
  logic                  f_class;
  logic                  f_bytes;
  logic                  f_period;
  logic                  f_offset;
  logic                  f_bound_high;
  logic  [  PCODE_W-1:0] s2_pcode;
  logic  [          7:0] offset_ge;
  logic  [          7:0] bound_gt;
  logic  [         31:0] crc_data_term;

  // Stage 3
  logic                  s3_v_r;
  logic                  s3_last_r;
  logic                  s3_valid_r;
  logic  [    IDX_W-1:0] s3_idx_r;
  logic  [ENT_CODES-1:0] s3_faults_r;
  logic                  s3_skip_r;
  logic  [         17:0] s3_delay_r;
  logic  [      L_W-1:0] s3_slots_r;
  logic  [  PCODE_W-1:0] s3_pcode_r;
  logic  [         19:0] s3_bound_r;
  logic  [    PORTS-1:0] s3_egress_r;
  logic  [          2:0] s3_crit_r;
  logic  [         15:0] s3_id_r;
  logic                  s3_id_eq_r;
  logic  [         31:0] s3_crc_term_r;

  // Stage 4
  logic                  s4_v_r;
  logic                  s4_last_r;
  logic                  s4_valid_r;
  logic  [    IDX_W-1:0] s4_idx_r;
  logic  [ENT_CODES-1:0] s4_faults_r;
  logic                  s4_skip_r;
  logic  [   NEED_W-1:0] s4_need_r;
  logic  [CONTRIB_W-1:0] s4_contrib_r;
  logic  [  PCODE_W-1:0] s4_pcode_r;
  logic  [         19:0] s4_bound_r;
  logic  [    PORTS-1:0] s4_egress_r;
  logic  [          2:0] s4_crit_r;
  logic  [         15:0] s4_id_r;
  logic                  s4_id_eq_r;

  // Stage 5
  logic                  s5_v_r;
  logic                  s5_last_r;
  logic                  s5_valid_r;
  logic  [    IDX_W-1:0] s5_idx_r;
  logic  [ENT_CODES-1:0] s5_faults_r;
  logic  [         19:0] s5_slack_r;
  logic  [  PCODE_W-1:0] s5_pcode_r;
  logic  [          2:0] s5_crit_r;
  logic  [         15:0] s5_id_r;
  logic                  s5_id_eq_r;

  // Accumulated results
  logic  [         31:0] crc_r;
  logic  [         31:0] crc_state_term;
  logic                  ent_found_r;
  logic  [  FAULT_W-1:0] ent_code_r;
  logic  [    IDX_W-1:0] ent_idx_r;
  logic  [ENT_CODES-1:0] ent_classes_r;
  logic                  dup_seen_r;
  logic  [  FAULT_W-1:0] s5_first_code;

  // Stage 1, select the entry's vector bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r    <= 1'b0;
      s1_pre_r  <= 1'b0;
      s1_last_r <= 1'b0;
    end else begin
      s1_v_r    <= i_issue && !i_issue_pre;
      s1_pre_r  <= i_issue_pre;
      s1_last_r <= i_issue_last;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_idx_r  <= i_idx;
    s1_open_r <= i_open[i_idx];
    s1_mod_r  <= i_modified[i_idx];
  end

  // Keep the named entry of an incremental commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      named_valid_r <= 1'b0;
      named_id_r    <= '0;
    end else if (i_clear) begin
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
    end else if (i_clear) begin
      torn_found_r <= 1'b0;
      torn_idx_r   <= '0;
      mod_found_r  <= 1'b0;
      mod_idx_r    <= '0;
    end else if (s2_v_r && !i_key_pass) begin
      if (s2_open_r && !torn_found_r) begin
        torn_found_r <= 1'b1;
        torn_idx_r   <= s2_idx_r;
      end
      if (i_incremental && (s2_mod_r != (s2_idx_r == i_named)) && !mod_found_r) begin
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
    end else if (i_clear) begin
      crc_r <= '1;
    end else if (s3_v_r && !i_key_pass) begin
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
    end else if (i_clear) begin
      ent_found_r   <= 1'b0;
      ent_code_r    <= '0;
      ent_idx_r     <= '0;
      ent_classes_r <= '0;
      dup_seen_r    <= 1'b0;
    end else if (s5_v_r && !i_key_pass) begin
      ent_classes_r <= ent_classes_r | s5_faults_r;
      if ((s5_faults_r != '0) && !ent_found_r) begin
        ent_found_r <= 1'b1;
        ent_code_r  <= s5_first_code;
        ent_idx_r   <= s5_idx_r;
      end
      if (s5_valid_r && s5_id_eq_r && (s5_idx_r != i_named)) begin
        dup_seen_r <= 1'b1;
      end
    end
  end

  // Sorter items, IDs in the full pass and keys in the key pass
  assign o_id_valid     = s2_valid;
  assign o_id_item      = {40'd0, s2_desc_r.id, 8'(s2_idx_r)};
  assign o_key_valid    = s5_v_r && s5_valid_r;
  assign o_key_item     = {14'd0, ~s5_crit_r, s5_pcode_r, s5_slack_r, s5_id_r, 8'(s5_idx_r)};
  assign o_last         = s5_v_r && s5_last_r;

  assign o_named_valid  = named_valid_r;
  assign o_torn_found   = torn_found_r;
  assign o_torn_idx     = torn_idx_r;
  assign o_mod_found    = mod_found_r;
  assign o_mod_idx      = mod_idx_r;
  assign o_crc          = crc_r;
  assign o_ent_found    = ent_found_r;
  assign o_ent_code     = ent_code_r;
  assign o_ent_idx      = ent_idx_r;
  assign o_ent_classes  = ent_classes_r;
  assign o_dup_seen     = dup_seen_r;
  assign o_load_add     = s4_v_r && s4_valid_r && !s4_skip_r;
  assign o_load_egress  = s4_egress_r;
  assign o_load_contrib = s4_contrib_r;

`ifndef SYNTHESIS
  // The key pass runs on a validated list only, so every slack is in range
  a_key_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_key_pass && s5_v_r && s5_valid_r |-> (s5_faults_r == '0));
`endif

endmodule
