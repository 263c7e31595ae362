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

  localparam int unsigned LOAD_W = 18;
  localparam int unsigned CONTRIB_W = L_W + 4;
  localparam int unsigned ENT_CODES = 9;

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
  logic                               config_bad;

  // Entry checks
  logic                               named_valid;
  logic                               torn_found;
  logic   [    IDX_W-1:0]             torn_idx;
  logic                               mod_found;
  logic   [    IDX_W-1:0]             mod_idx;
  logic   [         31:0]             crc;
  logic                               ent_found;
  logic   [  FAULT_W-1:0]             ent_code;
  logic   [    IDX_W-1:0]             ent_idx;
  logic   [ENT_CODES-1:0]             ent_classes;
  logic                               dup_seen;
  logic                               load_add;
  logic   [    PORTS-1:0]             load_egress;
  logic   [CONTRIB_W-1:0]             load_contrib;
  logic                               id_valid;
  logic   [   ITEM_W-1:0]             id_item;
  logic                               key_valid;
  logic   [   ITEM_W-1:0]             key_item;
  logic                               entry_last;

  // Accumulated results
  logic   [    PORTS-1:0][LOAD_W-1:0] load_r;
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
              || (i_ccfg.switch_margin > POS_W'(MAX_SWITCH_MARGIN))
              || (i_ccfg.start_guard < 11'(MIN_START_GUARD))
              || (POS_W'(i_ccfg.hold_advance) >= i_ccfg.switch_margin);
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

  // Check every entry and run the CRC
  sag_validator_check #(
      .PORTS  (PORTS),
      .STREAMS(STREAMS)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_start && (state_r == S_IDLE)),
      .i_key_pass    (key_pass_r),
      .i_incremental (incremental),
      .i_named       (named_r),
      .i_issue       (issue),
      .i_issue_pre   (issue_pre),
      .i_issue_last  (issue_last),
      .i_idx         (idx_r),
      .i_ccfg        (i_ccfg),
      .i_open        (i_open),
      .i_modified    (i_modified),
      .i_desc_data   (i_desc_data),
      .o_named_valid (named_valid),
      .o_torn_found  (torn_found),
      .o_torn_idx    (torn_idx),
      .o_mod_found   (mod_found),
      .o_mod_idx     (mod_idx),
      .o_crc         (crc),
      .o_ent_found   (ent_found),
      .o_ent_code    (ent_code),
      .o_ent_idx     (ent_idx),
      .o_ent_classes (ent_classes),
      .o_dup_seen    (dup_seen),
      .o_load_add    (load_add),
      .o_load_egress (load_egress),
      .o_load_contrib(load_contrib),
      .o_id_valid    (id_valid),
      .o_id_item     (id_item),
      .o_key_valid   (key_valid),
      .o_key_item    (key_item),
      .o_last        (entry_last)
  );

  // Add each counted entry to the loads of its egress ports
  for (genvar p = 0; p < PORTS; p++) begin : g_load
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        load_r[p] <= '0;
      end else if (i_start && (state_r == S_IDLE)) begin
        load_r[p] <= '0;
      end else if (!key_pass_r && load_add && load_egress[p]) begin
        load_r[p] <= load_r[p] + LOAD_W'(load_contrib);
      end
    end
  end

  // Load the sorter, IDs in the full pass and keys in the key pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_en_r <= 1'b0;
    end else begin
      load_en_r <= (key_pass_r && key_valid) || (!key_pass_r && (mode_r == MODE_FULL) && id_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    load_item_r <= key_pass_r ? key_item : id_item;
  end

  // Finish, CRC and load compares, then the first fault
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_r <= '0;
    end else begin
      fin_r <= {fin_r[0], entry_last};
    end
  end

  always_ff @(posedge i_clk) begin
    crc_bad_r <= (~crc != i_crc);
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

  assign add_bad    = (mode_r == MODE_ADD) && (!named_valid || named_placed_r);
  assign remove_bad = (mode_r == MODE_REMOVE) && (named_valid || !named_placed_r);

  always_comb begin
    classes_sel = '0;
    classes_sel[5'(F_GEN)] = gen_bad_r;
    classes_sel[5'(F_TORN)] = torn_found;
    classes_sel[5'(F_CONFIG)] = config_bad_r;
    classes_sel[5'(F_STALE)] = stale_bad_r;
    classes_sel[5'(F_MODIFIED)] = mod_found;
    classes_sel[5'(F_ADD_STATE)] = add_bad;
    classes_sel[5'(F_REMOVE_STATE)] = remove_bad;
    classes_sel[5'(F_BOUND_HIGH):5'(F_PORT_RANGE)] = ent_classes;
    classes_sel[5'(F_CRC)] = crc_bad_r;
    classes_sel[5'(F_LOAD)] = (load_over_r != '0);
    dup_report = (mode_r == MODE_ADD) && dup_seen && (classes_sel == '0);
    classes_sel[5'(F_DUP_ID)] = dup_report;

    code_sel = F_NONE;
    index_sel = '0;
    if (gen_bad_r) begin
      code_sel = F_GEN;
    end else if (torn_found) begin
      code_sel  = F_TORN;
      index_sel = 8'(torn_idx);
    end else if (config_bad_r) begin
      code_sel = F_CONFIG;
    end else if (stale_bad_r) begin
      code_sel = F_STALE;
    end else if (mod_found) begin
      code_sel  = F_MODIFIED;
      index_sel = 8'(mod_idx);
    end else if (add_bad) begin
      code_sel  = F_ADD_STATE;
      index_sel = 8'(named_r);
    end else if (remove_bad) begin
      code_sel  = F_REMOVE_STATE;
      index_sel = 8'(named_r);
    end else if (ent_found) begin
      code_sel  = fault_e'(ent_code);
      index_sel = 8'(ent_idx);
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

`endif

endmodule
