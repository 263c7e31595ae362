// gPTP Sync receive time table

module sag_ptp_sync_table
  import sag_ptp_pkg::*;
#(
    parameter int unsigned SYNC_SLOTS = 4,
    parameter int unsigned SLOT_W     = (SYNC_SLOTS > 1) ? $clog2(SYNC_SLOTS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slave port selection
    input logic [  PORT_W-1:0] i_slave_port,
    input logic [DOMAIN_W-1:0] i_slave_domain,
    input logic                i_clear,

    // Records taken by the record store
    input logic        i_grant_valid,
    input ptp_record_t i_grant,

    // Lookup by sequenceId, seen in the same cycle
    input  logic      [    SEQ_ID_W-1:0] i_lookup_seq,
    output logic                         o_hit,
    output ptp_time_t                    o_time,
    output logic      [STEP_COUNT_W-1:0] o_step_count
);

  logic                         take;
  logic      [  SYNC_SLOTS-1:0] same;
  logic                         any_same;
  logic      [  SYNC_SLOTS-1:0] write;
  logic      [  SYNC_SLOTS-1:0] found;
  ptp_time_t                    found_time;
  logic      [STEP_COUNT_W-1:0] found_step_count;

  logic      [  SYNC_SLOTS-1:0] valid_r;
  logic      [      SLOT_W-1:0] pointer_r;
  logic      [    SEQ_ID_W-1:0] seq_r            [SYNC_SLOTS];
  ptp_time_t                    time_r           [SYNC_SLOTS];
  logic      [STEP_COUNT_W-1:0] step_count_r     [SYNC_SLOTS];

  // Keep receive Syncs of the slave port and domain
  assign take = i_grant_valid && (i_grant.port == i_slave_port) && !i_grant.tx &&
      (i_grant.msg_type == MSG_SYNC) && (i_grant.domain == i_slave_domain);

  // Overwrite the slot of the same sequenceId, else the oldest
  always_comb begin
    for (int k = 0; k < SYNC_SLOTS; k++) begin
      same[k] = valid_r[k] && (seq_r[k] == i_grant.seq_id);
    end
    any_same = |same;
    for (int k = 0; k < SYNC_SLOTS; k++) begin
      write[k] = take && (any_same ? same[k] : (pointer_r == SLOT_W'(k)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r   <= '0;
      pointer_r <= '0;
    end else if (take) begin
      valid_r <= valid_r | write;
      if (!any_same) begin
        pointer_r <= (pointer_r == SLOT_W'(SYNC_SLOTS - 1)) ? '0 : pointer_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SYNC_SLOTS; k++) begin
      if (write[k]) begin
        seq_r[k]        <= i_grant.seq_id;
        time_r[k]       <= '{sec: i_grant.sec, ns: i_grant.ns};
        step_count_r[k] <= i_grant.step_count;
      end
    end
  end

  // Look up the slot of a sequenceId, at most one matches
  always_comb begin
    found_time       = '0;
    found_step_count = '0;
    for (int k = 0; k < SYNC_SLOTS; k++) begin
      found[k] = valid_r[k] && (seq_r[k] == i_lookup_seq);
      if (found[k]) begin
        found_time       = found_time | time_r[k];
        found_step_count = found_step_count | step_count_r[k];
      end
    end
  end

  assign o_hit        = |found;
  assign o_time       = found_time;
  assign o_step_count = found_step_count;

  // Sequence IDs of valid slots stay distinct
  for (genvar a = 0; a < SYNC_SLOTS; a++) begin : g_unique_a
    for (genvar b = a + 1; b < SYNC_SLOTS; b++) begin : g_unique_b
      a_unique_seq :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[a] && valid_r[b] && seq_r[a] == seq_r[b]));
    end
  end

  a_one_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(found));
  a_one_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write));

endmodule
