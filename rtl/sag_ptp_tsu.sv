// gPTP time-stamp unit of one port and direction

module sag_ptp_tsu
  import sag_ptp_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit          TX   = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Events
    input logic                   i_event,
    input logic [EVENT_NUM_W-1:0] i_event_num,
    input logic                   i_quiet,
    input logic                   i_reload,

    // Clock and compensation
    input ptp_time_t                    i_time,
    input logic      [STEP_COUNT_W-1:0] i_step_count,
    input logic      [      COMP_W-1:0] i_comp,

    // Frame reports
    input  logic        i_report_valid,
    output logic        o_report_ready,
    input  ptp_report_t i_report,

    // Record offer
    output logic        o_rec_valid,
    input  logic        i_rec_ready,
    output ptp_record_t o_rec,

    // Miss counters
    output logic [MISS_COUNT_W-1:0] o_report_miss,
    output logic [MISS_COUNT_W-1:0] o_capture_miss
);

  localparam int unsigned SLOTS = CAPTURE_SLOTS;
  localparam int unsigned DIFF_W = NS_W + 1;
  localparam int unsigned WAIT_W = $clog2(REPORT_WAIT + 1);
  localparam int unsigned DROP_W = $clog2(SLOTS + 2);
  localparam int unsigned QUEUE_DEPTH = SLOTS + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SEC_LOW_W = SEC_W / 2;
  localparam logic [DIFF_W-1:0] NS_WRAP = DIFF_W'(NS_PER_SEC);

  // Capture with the compensation taken off the nanoseconds, which may go negative
  typedef struct packed {
    logic [SEC_W-1:0]        sec;
    logic [DIFF_W-1:0]       diff;
    logic [STEP_COUNT_W-1:0] step_count;
  } capture_t;

  // Report fields of a record
  typedef struct packed {
    logic [MSG_TYPE_W-1:0] msg_type;
    logic [DOMAIN_W-1:0]   domain;
    logic [SEQ_ID_W-1:0]   seq_id;
  } fields_t;

  // Record fields that the unit holds
  typedef struct packed {
    logic [MSG_TYPE_W-1:0]   msg_type;
    logic [DOMAIN_W-1:0]     domain;
    logic [SEQ_ID_W-1:0]     seq_id;
    logic [SEC_W-1:0]        sec;
    logic [NS_W-1:0]         ns;
    logic [STEP_COUNT_W-1:0] step_count;
  } entry_t;

  // Copy of the event count
  logic        [  EVENT_NUM_W-1:0]                  copy_r;
  logic        [  EVENT_NUM_W-1:0]                  copy;

  // Capture list
  logic        [        SLOTS-1:0]                  slot_valid_r;
  logic        [        SLOTS-1:0][EVENT_NUM_W-1:0] slot_num_r;
  capture_t                                         slot_data_r     [      SLOTS];
  logic        [        SLOTS-1:0][      SLOTS-1:0] slot_before_r;
  capture_t                                         fresh;

  // Waiting report
  logic                                             waiting_r;
  ptp_report_t                                      wait_report_r;
  logic        [       WAIT_W-1:0]                  wait_cycles_r;
  logic                                             ready_r;

  // Judgement of this cycle
  logic                                             accept;
  ptp_report_t                                      report;
  logic        [  EVENT_NUM_W-1:0]                  distance;
  logic                                             judge;
  logic                                             ahead;
  logic        [        SLOTS-1:0]                  slot_older;
  logic        [        SLOTS-1:0]                  slot_match;
  logic        [        SLOTS-1:0]                  slot_pick;
  logic                                             fresh_match;
  logic                                             fresh_store;
  logic                                             fresh_push;
  logic                                             fresh_older;
  logic                                             pair;
  logic                                             pair_from_slot;
  logic                                             pair_fresh;
  logic                                             report_missed;
  logic                                             fresh_missed;
  logic                                             timed_out;
  logic                                             waiting_nxt;
  logic        [        SLOTS-1:0]                  slot_keep;
  logic        [        SLOTS-1:0]                  slot_evict;
  logic        [        SLOTS-1:0]                  slot_live;
  logic        [        SLOTS-1:0]                  slot_oldest;
  logic        [        SLOTS-1:0]                  slot_free;
  logic        [        SLOTS-1:0]                  slot_write;
  logic        [        SLOTS-1:0]                  slot_store;
  logic                                             list_full;
  logic        [       DROP_W-1:0]                  capture_drops;
  capture_t                                         pick_data;

  // Record pipeline
  logic                                             pair_valid_r;
  fields_t                                          pair_fields_r;
  capture_t                                         pair_data_r;
  logic                                             fix_valid_r;
  entry_t                                           fix_entry_r;
  logic                                             fix_borrow_r;
  logic        [SEC_W-1:SEC_LOW_W]                  fix_sec_high_r;
  logic                                             done_valid;
  entry_t                                           done_entry;
  logic        [      SEC_LOW_W:0]                  sec_low_less;

  // Record queue
  entry_t                                           queue_r         [QUEUE_DEPTH];
  logic        [      QUEUE_W-1:0]                  queue_count_r;
  logic                                             queue_pop;
  logic        [      QUEUE_W-1:0]                  queue_after_pop;

  // Counters
  logic        [ MISS_COUNT_W-1:0]                  report_miss_r;
  logic        [ MISS_COUNT_W-1:0]                  capture_base_r;
  logic        [       DROP_W-1:0]                  capture_drops_r;
  logic        [   MISS_COUNT_W:0]                  capture_sum;
  logic        [ MISS_COUNT_W-1:0]                  capture_miss;

  // Keep the copy of the event count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_r <= '0;
    end else if (i_event || i_reload) begin
      copy_r <= i_event_num;
    end
  end

  assign copy = (i_event || i_reload) ? i_event_num : copy_r;

  // Take the capture of this cycle with its compensation
  always_comb begin
    fresh            = '0;
    fresh.sec        = i_time.sec;
    fresh.diff       = {1'b0, i_time.ns} - DIFF_W'(i_comp);
    fresh.step_count = i_step_count;
  end

  // Judge an accepted report, or the waiting one against a new capture
  assign accept   = i_report_valid && ready_r;
  assign report   = waiting_r ? wait_report_r : i_report;
  assign distance = report.event_num - copy;
  assign judge    = accept && !i_quiet;
  assign ahead    = distance != '0 && !distance[EVENT_NUM_W-1];

  // Enter a capture first, dropping the oldest from a full list
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic earlier;
      earlier = 1'b0;
      for (int t = 0; t < SLOTS; t++) begin
        if (t != s && slot_valid_r[t] && slot_before_r[t][s]) begin
          earlier = 1'b1;
        end
      end
      slot_oldest[s] = slot_valid_r[s] && !earlier;
    end
  end

  assign fresh_push = i_event && !i_quiet && !waiting_r;
  assign list_full  = &slot_valid_r;
  assign slot_evict = (fresh_push && list_full) ? slot_oldest : '0;
  assign slot_live  = slot_valid_r & ~slot_evict;

  // Compare the list with the report number
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [EVENT_NUM_W-1:0] age;
      age           = report.event_num - slot_num_r[s];
      slot_older[s] = slot_live[s] && age != '0 && !age[EVENT_NUM_W-1];
      slot_match[s] = slot_live[s] && slot_num_r[s] == report.event_num;
    end
  end

  // Pick the oldest capture of the matching number
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic earlier;
      earlier = 1'b0;
      for (int t = 0; t < SLOTS; t++) begin
        if (t != s && slot_match[t] && slot_before_r[t][s]) begin
          earlier = 1'b1;
        end
      end
      slot_pick[s] = slot_match[s] && !earlier;
    end
  end

  assign fresh_match = i_event && i_event_num == report.event_num;
  assign pair_from_slot = judge && !ahead && slot_match != '0;
  assign pair_fresh = fresh_match && !i_quiet
      && (waiting_r || (judge && !ahead && slot_match == '0));
  assign pair = pair_from_slot || pair_fresh;
  assign timed_out = waiting_r && !i_quiet && !fresh_match && wait_cycles_r == WAIT_W'(REPORT_WAIT);
  assign report_missed = (accept && i_quiet) || (waiting_r && i_quiet) || timed_out
      || (judge && !ahead && !pair);
  assign waiting_nxt = judge ? ahead : waiting_r && !i_quiet && !pair_fresh && !timed_out;

  // Drop the captures older than a judged report, and one of another number while a report waits
  assign fresh_missed = i_event && !i_quiet && !fresh_match && waiting_r;
  assign fresh_older = fresh_push && judge && ahead;
  assign fresh_store = fresh_push && !pair_fresh && !fresh_older;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_keep[s] = slot_live[s] && !i_quiet
          && !(judge && (slot_older[s] || (!ahead && slot_pick[s])));
    end
  end

  // Write a new capture into the slot it evicts or the first free one. The data and the order
  // are written whatever the report of the cycle decides, which keeps the report off the wide
  // write enables, and only the valid bit waits for the decision.
  always_comb begin
    slot_free = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_r[s]) begin
        slot_free    = '0;
        slot_free[s] = 1'b1;
      end
    end
    slot_write = '0;
    if (fresh_push) begin
      slot_write = list_full ? slot_evict : slot_free;
    end
    slot_store = fresh_store ? slot_write : '0;
  end

  // Count the captures that leave without a report
  always_comb begin
    capture_drops = DROP_W'(fresh_missed) + DROP_W'(fresh_older) + DROP_W'(slot_evict != '0);
    if (judge) begin
      for (int s = 0; s < SLOTS; s++) begin
        capture_drops = capture_drops + DROP_W'(slot_older[s]);
      end
    end
  end

  // Update the capture list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r  <= '0;
      slot_before_r <= '0;
    end else begin
      slot_valid_r <= slot_keep | slot_store;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_write[s]) begin
          for (int t = 0; t < SLOTS; t++) begin
            slot_before_r[t][s] <= t != s && slot_valid_r[t];
            slot_before_r[s][t] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_write[s]) begin
        slot_num_r[s]  <= i_event_num;
        slot_data_r[s] <= fresh;
      end
    end
  end

  // Hold a report that waits for its capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r     <= 1'b0;
      wait_cycles_r <= '0;
      ready_r       <= 1'b0;
    end else begin
      waiting_r     <= waiting_nxt;
      wait_cycles_r <= judge ? WAIT_W'(1) : wait_cycles_r + WAIT_W'(waiting_r);
      ready_r       <= !waiting_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (judge) begin
      wait_report_r <= i_report;
    end
  end

  assign o_report_ready = ready_r;

  // Register the pair
  always_comb begin
    pick_data = fresh;
    for (int s = 0; s < SLOTS; s++) begin
      if (pair_from_slot && slot_pick[s]) begin
        pick_data = slot_data_r[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
    end else begin
      pair_valid_r <= pair && report.is_event;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_fields_r.msg_type <= report.msg_type;
    pair_fields_r.domain <= report.domain;
    pair_fields_r.seq_id <= report.seq_id;
    pair_data_r <= pick_data;
  end

  // Wrap a negative compensated time into the previous second, the low seconds first
  assign sec_low_less = {1'b0, pair_data_r.sec[SEC_LOW_W-1:0]}
      - (SEC_LOW_W + 1)'(pair_data_r.diff[DIFF_W-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
    end else begin
      fix_valid_r <= pair_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    fix_entry_r.msg_type <= pair_fields_r.msg_type;
    fix_entry_r.domain <= pair_fields_r.domain;
    fix_entry_r.seq_id <= pair_fields_r.seq_id;
    fix_entry_r.sec <= {pair_data_r.sec[SEC_W-1:SEC_LOW_W], sec_low_less[SEC_LOW_W-1:0]};
    fix_entry_r.ns         <= NS_W'(pair_data_r.diff[DIFF_W-1] ? pair_data_r.diff + NS_WRAP
                                                                : pair_data_r.diff);
    fix_entry_r.step_count <= pair_data_r.step_count;
    fix_borrow_r <= sec_low_less[SEC_LOW_W];
    fix_sec_high_r <= pair_data_r.sec[SEC_W-1:SEC_LOW_W];
  end

  always_comb begin
    done_valid = fix_valid_r;
    done_entry = fix_entry_r;
    done_entry.sec[SEC_W-1:SEC_LOW_W] = fix_sec_high_r - (SEC_W - SEC_LOW_W)'(fix_borrow_r);
  end

  // Queue the records for the store
  assign queue_pop       = o_rec_valid && i_rec_ready;
  assign queue_after_pop = queue_count_r - QUEUE_W'(queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_after_pop + QUEUE_W'(done_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < QUEUE_DEPTH; q++) begin
      if (done_valid && QUEUE_W'(q) == queue_after_pop) begin
        queue_r[q] <= done_entry;
      end else if (queue_pop && q + 1 < QUEUE_DEPTH) begin
        queue_r[q] <= queue_r[(q+1)%QUEUE_DEPTH];
      end
    end
  end

  always_comb begin
    o_rec            = '0;
    o_rec.port       = PORT_W'(PORT);
    o_rec.tx         = TX;
    o_rec.msg_type   = queue_r[0].msg_type;
    o_rec.domain     = queue_r[0].domain;
    o_rec.seq_id     = queue_r[0].seq_id;
    o_rec.sec        = queue_r[0].sec;
    o_rec.ns         = queue_r[0].ns;
    o_rec.step_count = queue_r[0].step_count;
  end

  assign o_rec_valid = queue_count_r != '0;

  // Count misses, saturating. The captures dropped in a cycle are kept apart for one cycle and
  // added on the way out, which keeps the count's carry chain off the path from the report.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_miss_r   <= '0;
      capture_base_r  <= '0;
      capture_drops_r <= '0;
    end else begin
      if (report_missed && report_miss_r != '1) begin
        report_miss_r <= report_miss_r + 1'b1;
      end
      capture_base_r  <= capture_miss;
      capture_drops_r <= capture_drops;
    end
  end

  assign capture_sum = {1'b0, capture_base_r} + (MISS_COUNT_W + 1)'(capture_drops_r);
  assign capture_miss = capture_sum[MISS_COUNT_W] ? '1 : capture_sum[MISS_COUNT_W-1:0];

  assign o_report_miss = report_miss_r;
  assign o_capture_miss = capture_miss;

`ifndef SYNTHESIS
  // Report handshake
  a_no_accept_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_r |-> !o_report_ready);
  a_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      waiting_r |-> wait_cycles_r <= WAIT_W'(REPORT_WAIT));

  // No capture in a quiet window, and at most one pair per cycle
  a_no_event_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quiet |-> !i_event);
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(slot_pick));

  // Keep the list order strict
  for (genvar s = 0; s < SLOTS; s++) begin : g_order
    a_not_before_self :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_before_r[s][s]);
    for (genvar t = s + 1; t < SLOTS; t++) begin : g_pair
      a_one_way :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          slot_valid_r[s] && slot_valid_r[t] |-> slot_before_r[s][t] != slot_before_r[t][s]);
    end
  end

  // Queue room and record offer
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid |-> queue_after_pop < QUEUE_W'(QUEUE_DEPTH));
  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ));
`endif

endmodule
