// Queue manager model of one port

`timescale 1ps/1ps

module tb_qm_model
  import sag_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic                          i_clk,
  input  logic [SLOT_W-1:0]             i_cur_slot,
  input  logic                          i_cur_slot_valid,
  input  logic [7:0]                    i_q_pop,
  output logic [7:0]                    o_q_valid,
  output logic [7:0][BYTES_W-1:0]       o_q_len
);

  typedef struct {
    int     bytes;
    int     cls;
    bit     scheduled;
    int     stream;
    int     instance_index;
    int     slot;
    longint ready_cycle;
    int     id;
  } frame_t;

  frame_t      queues[8][$];
  frame_t      held[$];
  frame_t      popped[$];
  longint      pop_cycles[$];
  int unsigned guard_ns = 64;
  int unsigned fill_bytes[8];
  bit          keep_full[8];
  bit          drop_best_effort[8];
  int unsigned dropped;
  int unsigned discards;
  int unsigned late_frames;
  int unsigned skipped;
  int unsigned bad_pops;
  int unsigned pops;
  longint      cycle;
  int          next_id;

  // Head shown in this cycle and in the two before it, -1 for none
  int          shown_id[8];
  int          shown_id_1[8];
  int          shown_id_2[8];

  initial begin
    o_q_valid = '0;
    o_q_len = '0;
    cycle = 0;
    next_id = 0;
    foreach (keep_full[c]) keep_full[c] = 0;
    foreach (drop_best_effort[c]) drop_best_effort[c] = 0;
    forget_shown();
  end

  function automatic void forget_shown();
    foreach (shown_id[c]) begin
      shown_id[c] = -1;
      shown_id_1[c] = -1;
      shown_id_2[c] = -1;
    end
  endfunction

  function automatic int slot_distance(int from, int to);
    return (to - from + int'(SLOTS)) % int'(SLOTS);
  endfunction

  // Queue a best-effort frame
  function automatic void push(int cls, int bytes);
    frame_t f;
    f.bytes = bytes;
    f.cls = cls;
    f.scheduled = 0;
    f.stream = -1;
    f.instance_index = -1;
    f.slot = -1;
    f.ready_cycle = cycle;
    f.id = next_id++;
    queues[cls].push_back(f);
  endfunction

  // Hold a scheduled frame until its eligibility slot
  function automatic void schedule(int cls, int bytes, int stream, int instance_index, int slot);
    frame_t f;
    int distance;
    f.bytes = bytes;
    f.cls = cls;
    f.scheduled = 1;
    f.stream = stream;
    f.instance_index = instance_index;
    f.slot = slot;
    f.id = next_id++;
    distance = slot_distance(slot, int'(i_cur_slot));
    if (i_cur_slot_valid && distance == 0) begin
      f.ready_cycle = cycle;
      queues[cls].push_back(f);
    end else if (i_cur_slot_valid && distance < int'(SLOTS) / 2) begin
      late_frames++;
      $display("qm%0d: stream %0d instance_index %0d slot %0d already passed (slot %0d)", PORT, stream,
               instance_index, slot, i_cur_slot);
    end else begin
      held.push_back(f);
    end
  endfunction

  function automatic void keep_class_full(int cls, int bytes);
    keep_full[cls] = 1;
    fill_bytes[cls] = bytes;
  endfunction

  // Stop filling a class and drop its best-effort frames, as for a class that a new list
  // schedules. A head that was shown is withdrawn and removed two cycles later, like a discard.
  function automatic void flush_best_effort(int cls);
    keep_full[cls] = 0;
    drop_best_effort[cls] = 1;
  endfunction

  function automatic void clear();
    foreach (queues[c]) queues[c].delete();
    held.delete();
    foreach (keep_full[c]) keep_full[c] = 0;
    foreach (drop_best_effort[c]) drop_best_effort[c] = 0;
    forget_shown();
  endfunction

  // Pop, release and discard frames
  always @(posedge i_clk) begin
    int guard_cycles;
    cycle <= cycle + 1;
    guard_cycles = int'(guard_ns * 1000 / 1876);

    if ($countones(i_q_pop) > 1) begin
      bad_pops++;
      $error("qm%0d: o_q_pop not one-hot (%08b)", PORT, i_q_pop);
    end
    for (int c = 0; c < 8; c++) begin
      if (!i_q_pop[c]) continue;
      if (queues[c].size() == 0) begin
        bad_pops++;
        $error("qm%0d: pop of empty class %0d", PORT, c);
      end else begin
        if (queues[c][0].id != shown_id_2[c]) begin
          bad_pops++;
          $error("qm%0d: pop of class %0d is not for the head shown two cycles before", PORT, c);
        end
        popped.push_back(queues[c].pop_front());
        pop_cycles.push_back(cycle);
        pops++;
      end
    end

    foreach (shown_id[c]) begin
      shown_id_2[c] = shown_id_1[c];
      shown_id_1[c] = shown_id[c];
    end

    // Drop best-effort frames of a flushed class once no pop can take them
    for (int c = 0; c < 8; c++) begin
      if (!drop_best_effort[c]) continue;
      for (int i = queues[c].size() - 1; i >= 0; i--) begin
        if (queues[c][i].scheduled || queues[c][i].id == shown_id_1[c]
            || queues[c][i].id == shown_id_2[c])
          continue;
        queues[c].delete(i);
        dropped++;
      end
    end

    for (int i = held.size() - 1; i >= 0; i--) begin
      automatic int distance = slot_distance(held[i].slot, int'(i_cur_slot));
      if (!i_cur_slot_valid) continue;
      if (distance == 0) begin
        automatic frame_t f = held[i];
        f.ready_cycle = cycle;
        queues[f.cls].push_back(f);
        held.delete(i);
      end else if (distance < int'(SLOTS) / 2 && distance > 0 && distance < 64) begin
        skipped++;
        discards++;
        $display("qm%0d: slot %0d of stream %0d skipped, frame discarded", PORT, held[i].slot,
                 held[i].stream);
        held.delete(i);
      end
    end

    for (int c = 0; c < 8; c++) begin
      while (queues[c].size() > 0 && queues[c][0].scheduled
             && cycle - queues[c][0].ready_cycle > longint'(guard_cycles)) begin
        discards++;
        $display("qm%0d: stream %0d instance_index %0d not started within guard, discarded", PORT,
                 queues[c][0].stream, queues[c][0].instance_index);
        void'(queues[c].pop_front());
      end
      while (keep_full[c] && queues[c].size() < 2) push(c, int'(fill_bytes[c]));
    end
  end

  // Present queue heads. A scheduled head is withdrawn two cycles before its discard, because
  // a pop starts the head shown two cycles before it.
  always @(negedge i_clk) begin
    for (int c = 0; c < 8; c++) begin
      automatic bit present = queues[c].size() > 0;
      automatic bit withdrawn = present && (queues[c][0].scheduled
          ? cycle - queues[c][0].ready_cycle > longint'(int'(guard_ns * 1000 / 1876) - 2)
          : drop_best_effort[c]);
      o_q_valid[c] <= present && !withdrawn;
      o_q_len[c] <= present ? BYTES_W'(queues[c][0].bytes) : '0;
      shown_id[c] = (present && !withdrawn) ? queues[c][0].id : -1;
    end
  end

endmodule
