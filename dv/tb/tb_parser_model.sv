// Parser model of one ingress port

`timescale 1ps/1ps

module tb_parser_model
  import sag_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic        i_clk,
  input  logic [31:0] i_now_ns,
  output logic        o_req_valid,
  input  logic        i_req_ready,
  output flt_req_t    o_req
);

  typedef struct {
    flt_req_t req;
    longint   not_before;
    int       kind;
  } item_t;

  item_t    pending[$];
  item_t    accepted[$];
  longint   accept_cycles[$];
  longint   cycle;

  // Line-rate babbling
  bit          babbling;
  flt_req_t    babble_req;
  int unsigned babble_gap;
  longint      babble_next;
  int unsigned babble_sent;

  initial begin
    o_req_valid = 0;
    o_req = '0;
    cycle = 0;
    babbling = 0;
  end

  function automatic void send(flt_req_t req, longint not_before, int kind);
    item_t i;
    i.req = req;
    i.not_before = not_before;
    i.kind = kind;

    // Keep requests in time order, behind the one on the channel
    for (int k = pending.size() - 1; k >= 0; k--) begin
      if (pending[k].not_before <= not_before || (k == 0 && o_req_valid)) begin
        pending.insert(k + 1, i);
        return;
      end
    end
    pending.push_front(i);
  endfunction

  // Send one frame every frame time on the wire
  function automatic void babble(bit on, logic match, int handle, int cls, int bytes);
    babbling = on;
    babble_req = '0;
    babble_req.match = match;
    babble_req.handle = 8'(handle);
    babble_req.cls = 3'(cls);
    babble_req.len = BYTES_W'(bytes);
    babble_gap = (8 * (bytes + 20) * 1000 + 1875) / 1876;
    babble_next = cycle;
  endfunction

  function automatic void clear();
    pending.delete();
    babbling = 0;
  endfunction

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (o_req_valid && i_req_ready) begin
      accepted.push_back(pending.pop_front());
      accept_cycles.push_back(cycle);
    end
    if (babbling && cycle >= babble_next) begin
      item_t i;
      i.req = babble_req;
      i.req.ts_ns = i_now_ns;
      i.not_before = 0;
      i.kind = 1;
      if (pending.size() < 4) begin
        pending.push_back(i);
        babble_sent++;
      end
      babble_next = cycle + longint'(babble_gap);
    end
  end

  always @(negedge i_clk) begin
    if (pending.size() > 0 && pending[0].not_before <= cycle) begin
      o_req_valid <= 1;
      o_req <= pending[0].req;
    end else begin
      o_req_valid <= 0;
    end
  end

endmodule
