// Software-level commit tasks

// Test code computes in 32-bit integers and reads registers as whole words.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

import sag_gen_pkg::*;

// Register access through one server process, so that the simulator builds the bus
// transfer once and not at every call site.
typedef struct {
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
} sw_request_t;

sw_request_t sw_requests[$];
int unsigned sw_issued;
int unsigned sw_served;
logic [31:0] sw_reply_data;
logic sw_reply_err;

initial begin
  sw_issued = 0;
  sw_served = 0;
  forever begin
    sw_request_t request;
    wait (sw_requests.size() != 0);
    request = sw_requests.pop_front();
    if (request.write) u_apb.write(request.addr, request.data, sw_reply_err);
    else u_apb.read(request.addr, sw_reply_data, sw_reply_err);
    sw_served++;
  end
end

task automatic sw_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                         output logic [31:0] reply, output logic err);
  int unsigned ticket;
  sw_requests.push_back('{write, addr, data});
  ticket = ++sw_issued;
  wait (sw_served == ticket);
  reply = sw_reply_data;
  err   = sw_reply_err;
endtask

// Software layer. Its methods are not inlined at every call site, which keeps the
// simulator's build small.
class sw_layer;
  cfg_t               sw_cfg;
  logic        [47:0] sw_change_sec;
  logic        [29:0] sw_change_ns;
  longint             sw_own_cycles;
  logic        [31:0] sw_hw_cycles;
  int unsigned        sw_compare_limit = 8;
  bit                 sw_no_step;
  bit                 sw_change_now;

  task sw_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] reply;
    logic err;
    sw_access(1'b1, addr, data, reply, err);
    if (err) fail($sformatf("write 0x%04h refused", addr));
  endtask

  task sw_read(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    sw_access(1'b0, addr, 32'd0, data, err);
    if (err) fail($sformatf("read 0x%04h refused", addr));
  endtask

  // Refused write, with its APB_ERR reason
  task sw_write_refused(input logic [15:0] addr, input logic [31:0] data, input apb_err_e reason);
    logic err;
    logic [31:0] code;
    sw_access(1'b1, addr, data, code, err);
    if (!err) fail($sformatf("write 0x%04h accepted, expected refusal %0d", addr, reason));
    sw_read(A_APB_ERR, code);
    if (code[7:0] != reason)
      fail($sformatf("APB_ERR %0d after write 0x%04h, expected %0d", code[7:0], addr, reason));
  endtask

  task sw_expect(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                 input string what);
    logic [31:0] data;
    sw_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf(
           "%s: read 0x%08h, expected 0x%08h (mask 0x%08h)", what, data & mask, value & mask, mask
           ));
  endtask

  // Commit state of a fresh run, after reset
  task sw_start();
    wait (rst_n === 1'b1);
    wait_cycles(4);
    sw_change_sec = '0;
    sw_no_step = $test$plusargs("SW_NO_STEP");
    sw_change_now = 1;
    sw_change_ns = '0;
  endtask

  // Configuration registers read by the commit
  task sw_apply_cfg(input cfg_t c);
    sw_write(A_CTRL, {31'd0, c.partial});
    sw_write(A_PORT_ENABLE, {24'd0, c.port_enable});
    sw_write(A_ARRIVAL_EARLY, {16'd0, c.arrival_early});
    sw_write(A_ARRIVAL_LATE, {16'd0, c.arrival_late});
    sw_write(A_FWD_LATENCY, {16'd0, c.fwd_latency});
    sw_write(A_START_GUARD, {21'd0, c.start_guard});
    sw_write(A_HOLD_ADVANCE, {16'd0, c.hold_advance});
    sw_write(A_SWITCH_MARGIN, {9'd0, c.switch_margin});
    for (int p = 0; p < PORTS; p++) begin
      sw_write(A_PORT_CFG + 16'(4 * p), c.port_cfg[p]);
      sw_write(A_LOAD_CEILING + 16'(4 * p), {17'd0, c.load_ceiling[p]});
    end
    sw_cfg = c;
    model.set_cfg(c);
  endtask

  // Descriptor writes, to the block and the model
  task sw_write_desc(input int unsigned i, input int unsigned w, input logic [31:0] data);
    sw_write(A_DESC + 16'(16 * i + 4 * w), data);
    model.write_desc_word(i, w, data);
  endtask

  task sw_write_entry(input int unsigned i, input logic [31:0] words[4]);
    for (int w = 0; w < 4; w++) sw_write_desc(i, w, words[w]);
  endtask

  // Load a list: entries that differ from the window, or every entry when all is set
  task sw_load_list(input sag_list l, input bit all = 0);
    int unsigned written;
    written = 0;
    for (int i = 0; i < STREAMS; i++) begin
      bit differs;
      differs = all;
      for (int w = 0; w < 4; w++) if (model.desc[i][w] !== l.words[i][w]) differs = 1;
      if (!differs) continue;
      for (int w = 0; w < 4; w++) sw_write_desc(i, w, l.words[i][w]);
      written++;
    end

    // Leave torn entries open
    foreach (l.torn[k]) sw_write_desc(l.torn[k], 0, l.words[l.torn[k]][0]);
    note($sformatf("loaded %0d entries, %0d valid", written, l.count_valid()));
  endtask

  // Read the descriptor window back
  task sw_check_window();
    for (int i = 0; i < STREAMS; i++)
      for (int w = 0; w < 4; w++)
        sw_expect(A_DESC + 16'(16 * i + 4 * w), '1, model.desc[i][w], $sformatf(
                  "DESC[%0d][%0d]", i, w));
  endtask

  // Commit and compare every result register with the model
  task sw_commit(input mode_e mode, input int unsigned index, input logic [15:0] gen,
                 input logic [31:0] crc, output commit_result_t expected);
    logic [31:0] status;
    longint start;
    logic [15:0] gen_before;
    logic [127:0] change;

    // Change time, the present time unless a test set one
    change = 128'(sw_change_sec) * NS_PER_SEC_W + 128'(sw_change_ns);
    if (sw_change_now) change = u_ptp.whole_ns(u_ptp.time_at(u_ptp.next_free()));

    gen_before = model.last_gen;
    sw_write(A_FAULT_CLASSES, '1);
    sw_write(A_IRQ_STATUS, 32'h3);
    sw_write(A_IRQ_ENABLE, 32'h1);
    sw_write(A_COMMIT_CRC, crc);
    sw_write(A_CHANGE_NS, 32'(change % NS_PER_SEC_W));
    sw_write(A_CHANGE_SEC_LO, 32'(change / NS_PER_SEC_W));
    sw_write(A_CHANGE_SEC_HI, 32'((change / NS_PER_SEC_W) >> 32));
    irq_rise_cycle = -1;
    commit_write_cycle = cycle_now();
    sw_write(A_COMMIT, {gen, 8'(index), 6'd0, mode});
    start = cycle_now();
    expected = model.commit(mode, index, gen, crc);

    // Wait for ready or rejection
    do sw_read(A_STATUS, status); while (status[0] && cycle_now() - start < 2_000_000);
    sw_own_cycles = cycle_now() - start;
    if (status[0]) begin
      fail("commit still busy after 2,000,000 cycles");
      return;
    end
    sw_read(A_COMMIT_CYCLES, sw_hw_cycles);
    accept_cycle = irq_rise_cycle >= 0 ? irq_rise_cycle : cycle_now();
    if (status[1] && expected.accept) expect_switch(change);
    note($sformatf(
         "commit mode %0d index %0d gen %0d: %s code %0d index %0d, %0d cycles (own count %0d)",
         mode,
         index,
         gen,
         expected.accept ? "accepted" : "rejected",
         expected.code,
         expected.index,
         sw_hw_cycles,
         sw_own_cycles
         ));

    // Result registers
    if (status[23:16] != expected.code)
      fail($sformatf("STATUS code %0d, expected %0d", status[23:16], expected.code));
    if (status[1] != expected.accept)
      fail($sformatf("STATUS.pending %0d, expected %0d", status[1], expected.accept));
    if (status[3] != model.stale)
      fail($sformatf("STATUS.stale %0d, expected %0d", status[3], model.stale));
    sw_expect(A_LAST_GEN, 32'hFFFF, {16'd0, model.last_gen}, "LAST_GEN");
    sw_expect(A_FAULT_CLASSES, '1, expected.classes, "FAULT_CLASSES");
    sw_expect(A_IRQ_STATUS, 32'h3, expected.accept ? 32'h1 : 32'h2, "IRQ_STATUS commit bits");
    if (!expected.accept) begin
      sw_expect(A_FAULT, 32'h00FF_00FF, {8'd0, expected.index, 8'd0, expected.code}, "FAULT");
      if (model.last_gen != gen_before) fail("model moved LAST_GEN on a rejection");
    end
    if (expected.accept && mode == MODE_FULL)
      for (int w = 0; w < (STREAMS + 31) / 32; w++)
        sw_expect(A_UNPLACED + 16'(4 * w), '1, expected.unplaced[32*w+:32], $sformatf(
                  "UNPLACED[%0d]", w));
    sw_check_counts(expected.accept);
  endtask

  // Commit with the next generation and the list's own CRC
  task sw_commit_next(input mode_e mode, input int unsigned index, output commit_result_t expected);
    sw_commit(mode, index, model.last_gen + 16'd1, model.crc32_list(), expected);
  endtask

  // Entry counts: shadow after an accepted commit, active always
  task sw_check_counts(input bit shadow);
    for (int p = 0; p < PORTS; p++) begin
      logic [31:0] data;
      sw_read(A_ENTRY_COUNT + 16'(4 * p), data);
      if (shadow && data[8:0] != model.shadow_count(p))
        fail($sformatf(
             "ENTRY_COUNT[%0d] shadow %0d, expected %0d", p, data[8:0], model.shadow_count(p)));
      if (data[24:16] != model.active_count(p))
        fail($sformatf(
             "ENTRY_COUNT[%0d] active %0d, expected %0d", p, data[24:16], model.active_count(p)));
    end
  endtask

  // Active banks and LAST_GEN untouched
  task sw_check_active();
    logic [31:0] status;
    sw_expect(A_LAST_GEN, 32'hFFFF, {16'd0, model.last_gen}, "LAST_GEN");
    sw_read(A_STATUS, status);
    if (status[2] != model.active_valid)
      fail($sformatf("STATUS.active %0d, expected %0d", status[2], model.active_valid));
    sw_check_counts(0);
  endtask

  // Read one word through RB_ADDR and RB_DATA
  task sw_read_back(input rb_target_e target, input int unsigned port, input int unsigned index,
                    output logic [63:0] data);
    logic [31:0] low;
    logic [31:0] high;
    sw_write(A_RB_ADDR, {target, 1'b0, 3'(port), 12'd0, 12'(index)});
    sw_read(A_RB_DATA, low);
    high = '0;
    if (target != RB_RECORD) sw_read(A_RB_DATA + 16'd4, high);
    data = {high, low};
  endtask

  // Shadow GCLs, filter table and records against the model, word for word
  task sw_compare_shadow();
    int unsigned errors;
    int unsigned words;
    logic [63:0] data;
    errors = 0;
    words  = 0;

    // Gate control lists
    for (int p = 0; p < PORTS; p++)
      for (int j = 0; j < model.shadow_count(p); j++) begin
        sw_read_back(RB_GCL, p, j, data);
        words++;
        if (data !== model.shadow_gcl(p, j)) begin
          errors++;
          if (errors <= sw_compare_limit)
            fail($sformatf(
                 "GCL port %0d entry %0d: read 0x%016h, expected 0x%016h",
                 p,
                 j,
                 data,
                 model.shadow_gcl(
                     p, j
                 )
                 ));
        end
      end

    // Filter table
    for (int i = 0; i < STREAMS; i++) begin
      sw_read_back(RB_FILTER, 0, i, data);
      words++;
      if (data !== model.shadow_filter(i)) begin
        errors++;
        if (errors <= sw_compare_limit)
          fail($sformatf(
               "filter entry %0d: read 0x%016h, expected 0x%016h", i, data, model.shadow_filter(i)
               ));
      end
    end

    // Placement records of placed streams
    for (int i = 0; i < STREAMS; i++)
      for (int p = 0; p < PORTS; p++)
        for (int n = 0; n < MAX_INST; n++) begin
          if (!model.record_defined(p, i, n)) continue;
          sw_read_back(RB_RECORD, p, 16 * i + n, data);
          words++;
          if (data[14:0] !== 15'(model.shadow_record(p, 16 * i + n))) begin
            errors++;
            if (errors <= sw_compare_limit)
              fail($sformatf(
                   "record port %0d stream %0d instance %0d: read %0d, expected %0d",
                   p,
                   i,
                   n,
                   data[14:0],
                   model.shadow_record(
                       p, 16 * i + n
                   )
                   ));
          end
        end
    note($sformatf("read back %0d shadow words, %0d differ", words, errors));
  endtask

  // Step the time to just before the decision point, then wait for the switch.
  // The gate monitor swaps the model's banks in the switch cycle.
  task sw_wait_switch();
    logic [31:0] status;
    logic [31:0] count_before;
    logic [31:0] count_after;
    longint start;
    longint ns;
    longint position;
    longint target;
    longint delta;

    sw_read(A_STATUS, status);
    if (!status[1]) begin
      fail("no switch pending");
      return;
    end
    sw_read(A_SWITCH_COUNT, count_before);
    note($sformatf("waiting for the switch, STATUS 0x%08h", status));
    ns = u_ptp.ns_field(u_ptp.time_at(u_ptp.next_free()));
    position = ((ns - longint'(model.cfg.base_ns)) % 1_000_000_000 + 1_000_000_000) % 8_000_000;
    target = 8_000_000 - longint'(model.lcfg.switch_margin) - 3000;
    delta = (target - position + 8_000_000) % 8_000_000;
    if (sw_no_step) delta = 0;
    if (!status[8] && delta > 20_000) begin
      void'(u_ptp.step(delta));
      note($sformatf("time stepped by %0d ns to position %0d", delta, target));
    end

    start = cycle_now();
    wait_switch(sw_no_step ? 4_400_000 : 400_000);
    sw_read(A_STATUS, status);
    if (status[1]) fail($sformatf("STATUS 0x%08h: pending still set after the switch", status));
    note($sformatf("switched after %0d cycles", cycle_now() - start));
    sw_read(A_SWITCH_COUNT, count_after);
    if (count_after != count_before + 1)
      fail($sformatf("SWITCH_COUNT %0d, expected %0d", count_after, count_before + 1));
    if (!status[2]) fail("STATUS.active low after the switch");
    sw_check_counts(0);
  endtask

  // Cancel a pending switch
  task sw_cancel();
    logic [31:0] status;
    sw_write(A_COMMIT, {16'd0, 8'd0, 6'd0, MODE_CANCEL});
    model.cancel();
    switch_pending = 0;
    sw_read(A_STATUS, status);
    if (status[1]) fail("STATUS.pending still set after cancel");
    if (!status[3]) fail("STATUS.stale clear after cancel");
    sw_check_active();
  endtask

  // Full commit that must be accepted, then switch
  task sw_commit_switch(input mode_e mode, input int unsigned index);
    commit_result_t r;
    sw_commit_next(mode, index, r);
    if (!r.accept) begin
      fail($sformatf("model rejected the commit with code %0d index %0d", r.code, r.index));
      return;
    end
    sw_compare_shadow();
    sw_wait_switch();
  endtask
endclass

sw_layer sw = new();
