// FRER parser model of one ingress port

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

`timescale 1ps / 1ps

module tb_frer_parser #(
    parameter int unsigned PORT        = 0,
    parameter int unsigned HANDLE_BITS = 8
) (
    input  logic                     i_clk,
    input  longint                   i_cycle,
    input  logic                     i_hold,
    input  logic                     i_req_ready,
    output logic                     o_req_valid,
    output logic   [            7:0] o_req_tag,
    output logic   [HANDLE_BITS-1:0] o_req_stream,
    output logic                     o_req_has_seq,
    output logic   [           15:0] o_req_seq
);

  typedef struct {
    int unsigned stream;
    bit          has_seq;
    logic [15:0] seq;
    longint      not_before;
  } item_t;

  // Babble number patterns
  typedef enum int {
    BABBLE_REPEAT,
    BABBLE_FUTURE,
    BABBLE_RANDOM
  } babble_e;

  item_t              pending       [$];
  bit                 presenting;
  logic        [ 7:0] next_tag;
  int unsigned        sent;
  int unsigned        accepted;
  logic        [31:0] digest;

  // Line-rate babbling
  bit                 babbling;
  babble_e            babble_kind;
  int unsigned        babble_stream;
  logic        [15:0] babble_seq;
  int unsigned        babble_step;
  real                babble_gap;
  real                babble_next;
  int unsigned        babble_sent;

  initial begin
    o_req_valid = 0;
    o_req_tag = '0;
    o_req_stream = '0;
    o_req_has_seq = 0;
    o_req_seq = '0;
    next_tag = 8'(PORT * 32);
    presenting = 0;
    babbling = 0;
    digest = 32'h811c_9dc5;
  end

  // Fold one queued frame into the digest, byte by byte (FNV-1a)
  //
  // The due cycle is taken relative to the current cycle, so that the digest depends on the
  // frames a test chose and not on when the test reached them.
  function automatic void fold(int unsigned stream, bit has_seq, logic [15:0] seq,
                               longint not_before);
    logic [63:0] word;
    longint lead;
    lead = (not_before > i_cycle) ? not_before - i_cycle : 0;
    word = {32'(lead), 8'(stream), 7'd0, has_seq, seq};
    for (int b = 0; b < 8; b++) digest = (digest ^ 32'(word[8*b+:8])) * 32'h0100_0193;
  endfunction

  // Queue one frame, in time order behind frames due no later
  function automatic void send(int unsigned stream, bit has_seq, logic [15:0] seq,
                               longint not_before);
    item_t item;
    item.stream = stream;
    item.has_seq = has_seq;
    item.seq = seq;
    item.not_before = not_before;
    sent++;
    fold(stream, has_seq, seq, not_before);
    for (int k = pending.size() - 1; k >= 0; k--) begin
      if (pending[k].not_before <= not_before || (k == 0 && presenting)) begin
        pending.insert(k + 1, item);
        return;
      end
    end
    pending.push_front(item);
  endfunction

  // Send one frame of the stream every gap cycles with numbers of the given kind
  function automatic void babble(bit on, int kind, int unsigned stream, logic [15:0] seq,
                                 int unsigned step, real gap);
    babbling = on;
    babble_kind = babble_e'(kind);
    babble_stream = stream;
    babble_seq = seq;
    babble_step = step;
    babble_gap = gap;
    babble_next = real'(i_cycle);
  endfunction

  function automatic void clear();
    pending.delete();
    presenting = 0;
    babbling   = 0;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !presenting;
  endfunction

  function automatic int unsigned backlog();
    return pending.size();
  endfunction

  // Accept and babble
  always @(posedge i_clk) begin
    if (presenting && o_req_valid && i_req_ready) begin
      void'(pending.pop_front());
      presenting = 0;
      next_tag <= next_tag + 1;
      accepted++;
    end
    if (babbling && real'(i_cycle) >= babble_next) begin
      logic [15:0] seq;
      case (babble_kind)
        BABBLE_REPEAT: seq = babble_seq;
        BABBLE_FUTURE: begin
          seq = babble_seq;
          babble_seq = babble_seq + 16'(babble_step);
        end
        default: seq = 16'($urandom);
      endcase
      if (pending.size() < 4) begin
        send(babble_stream, 1'b1, seq, 0);
        babble_sent++;
      end
      babble_next = babble_next + babble_gap;
    end
  end

  // Present the oldest due frame, and noise on an idle channel
  always @(negedge i_clk) begin
    if (presenting) begin
      o_req_valid <= 1;
    end else if (pending.size() > 0 && pending[0].not_before <= i_cycle && !i_hold) begin
      presenting = 1;
      o_req_valid <= 1;
      o_req_tag <= next_tag;
      o_req_stream <= HANDLE_BITS'(pending[0].stream);
      o_req_has_seq <= pending[0].has_seq;
      o_req_seq <= pending[0].seq;
    end else begin
      o_req_valid <= 0;
      o_req_tag <= 8'($urandom);
      o_req_stream <= HANDLE_BITS'($urandom);
      o_req_has_seq <= 1'($urandom);
      o_req_seq <= 16'($urandom);
    end
  end

endmodule
