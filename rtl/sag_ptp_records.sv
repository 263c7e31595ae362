// gPTP record store

module sag_ptp_records
  import sag_ptp_pkg::*;
#(
    parameter int unsigned PORTS      = 8,
    parameter int unsigned FIFO_DEPTH = FIFO_DEPTH_DEFAULT,
    parameter int unsigned SOURCES    = 2 * PORTS,
    parameter int unsigned ADDR_W     = $clog2(FIFO_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Record sources
    input  logic        [SOURCES-1:0] i_rec_valid,
    output logic        [SOURCES-1:0] o_rec_ready,
    input  ptp_record_t               i_rec      [SOURCES],

    // Taken records to the Sync table
    output logic        o_grant_valid,
    output ptp_record_t o_grant,

    // Software pop
    input  logic        i_pop,
    output logic        o_pop_done,
    output logic        o_pop_hit,
    output ptp_record_t o_pop_record,

    // Counts and events
    output logic [     REC_COUNT_W-1:0] o_count,
    output logic [OVERFLOW_COUNT_W-1:0] o_overflow_count,
    output logic                        o_record_event,
    output logic                        o_overflow_event,

    // Record RAM
    output logic                   o_ram_en,
    output logic                   o_ram_we,
    output logic [     ADDR_W-1:0] o_ram_addr,
    output logic [FIFO_WORD_W-1:0] o_ram_wdata,
    input  logic [FIFO_WORD_W-1:0] i_ram_rdata
);

  localparam int unsigned TURN_W = $clog2(SOURCES);
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic        [         SOURCES-1:0] after_last;
  logic        [         SOURCES-1:0] pick;
  logic                               found;
  logic        [          TURN_W-1:0] turn;
  logic        [          TURN_W-1:0] last_r;
  logic                               take;
  ptp_record_t                        taken;
  logic                               full;
  logic                               enter;
  logic                               drop;
  logic                               hit;

  logic        [         COUNT_W-1:0] count_r;
  logic        [          ADDR_W-1:0] write_ptr_r;
  logic        [          ADDR_W-1:0] read_ptr_r;
  logic                               hold_valid_r;
  logic        [          ADDR_W-1:0] hold_addr_r;
  logic        [     FIFO_WORD_W-1:0] hold_word_r;
  logic                               write_now;
  logic                               write_hold;
  logic                               pop_done_r;
  logic                               pop_hit_r;
  logic        [OVERFLOW_COUNT_W-1:0] overflow_count_r;

  // Give the turn to the first offering source after the last one taken
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      after_last[s] = TURN_W'(s) > last_r;
    end
  end

  always_comb begin
    found = 1'b0;
    turn  = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (i_rec_valid[s]) begin
        found = 1'b1;
        turn  = TURN_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (i_rec_valid[s] && after_last[s]) begin
        turn = TURN_W'(s);
      end
    end
  end

  // Take nothing while a record still waits for the RAM port
  assign take = found && !hold_valid_r;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      pick[s] = take && turn == TURN_W'(s);
    end
  end

  always_comb begin
    taken = '0;
    for (int s = 0; s < SOURCES; s++) begin
      taken = taken | (pick[s] ? i_rec[s] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= TURN_W'(SOURCES - 1);
    end else if (take) begin
      last_r <= turn;
    end
  end

  assign o_rec_ready   = pick;
  assign o_grant_valid = take;
  assign o_grant       = taken;

  // Enter the record or drop it on a full FIFO
  assign full          = count_r == COUNT_W'(FIFO_DEPTH);
  assign enter         = take && !full;
  assign drop          = take && full;
  assign hit           = i_pop && count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(enter) - COUNT_W'(hit);
      if (enter) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (hit) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
    end
  end

  // Give the RAM port to a pop first, and hold a record taken meanwhile
  assign write_now  = enter && !i_pop;
  assign write_hold = hold_valid_r && !i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= (hold_valid_r || enter) && i_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      hold_addr_r <= write_ptr_r;
      hold_word_r <= taken[RECORD_W-1:STEP_COUNT_W];
    end
  end

  always_comb begin
    o_ram_en    = hit || write_now || write_hold;
    o_ram_we    = !i_pop;
    o_ram_addr  = read_ptr_r;
    o_ram_wdata = taken[RECORD_W-1:STEP_COUNT_W];
    if (write_hold) begin
      o_ram_addr  = hold_addr_r;
      o_ram_wdata = hold_word_r;
    end else if (write_now) begin
      o_ram_addr = write_ptr_r;
    end
  end

  // Answer the pop in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_done_r <= 1'b0;
      pop_hit_r  <= 1'b0;
    end else begin
      pop_done_r <= i_pop;
      pop_hit_r  <= hit;
    end
  end

  assign o_pop_done   = pop_done_r;
  assign o_pop_hit    = pop_hit_r;
  assign o_pop_record = pop_hit_r ? {i_ram_rdata, STEP_COUNT_W'(0)} : '0;

  // Count the dropped records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_count_r <= '0;
    end else if (drop) begin
      overflow_count_r <= overflow_count_r + 1'b1;
    end
  end

  assign o_count          = REC_COUNT_W'(count_r);
  assign o_overflow_count = overflow_count_r;
  assign o_record_event   = enter;
  assign o_overflow_event = drop;

`ifndef SYNTHESIS
  // Offers and the take
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    a_offer_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rec_valid[s] && !o_rec_ready[s] |=> i_rec_valid[s]);
    a_ready_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_ready[s] |-> i_rec_valid[s]);
  end

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rec_ready));

  // FIFO bounds and pointers
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(FIFO_DEPTH));
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ADDR_W'(write_ptr_r - read_ptr_r) == ADDR_W'(count_r));

  // Pops are spaced by the register read, so a held record is written before the next pop
  a_pop_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |=> !i_pop);
  a_hold_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r |=> !hold_valid_r);

  // Wait of a record at the head of a source for its turn
  localparam int unsigned TAKE_BOUND = 2 * SOURCES;

  for (genvar s = 0; s < SOURCES; s++) begin : g_wait
    int unsigned wait_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_rec_valid[s] || o_rec_ready[s]) begin
        wait_r <= 0;
      end else begin
        wait_r <= wait_r + 1;
      end
    end

    a_take_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r < TAKE_BOUND);
  end
`endif

endmodule
