// FRER top-level tests

// The testbench computes in 32- and 64-bit integers.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

// Several tests name streams above 15 by constants. The reduced bench never runs them, but
// compiles them.
/* verilator lint_off SELRANGE */

  class frer_suite extends frer_bench;

    // Expect a count from the answers or the model
    function void expect_count(longint seen, longint expected, string what);
      if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
      else note($sformatf("%s: %0d as expected", what, seen));
    endfunction

    // Every number of the range passed exactly once, and dropped the given number of times
    function void expect_once(int unsigned stream, logic [15:0] first, int unsigned count,
                              int drops = -1, string what = "");
      int unsigned bad;
      bad = 0;
      for (int k = 0; k < count; k++) begin
        logic [15:0] seq;
        seq = first + 16'(k);
        if (passes_of(stream, seq) != 1 || (drops >= 0 && drops_of(stream, seq) != drops)) begin
          if (bad < 4)
            fail($sformatf("%s stream %0d number %0d passed %0d times and dropped %0d times", what,
                           stream, seq, passes_of(stream, seq), drops_of(stream, seq)));
          bad++;
        end
      end
      if (bad == 0) note($sformatf("%s stream %0d: %0d numbers passed once each", what, stream,
                                   count));
    endfunction

    // Send the same numbers over several ports with fixed skews in cycles
    function void plan_paths(int unsigned stream, int unsigned ports[$], longint skews[$],
                             logic [15:0] first, int unsigned count, longint start,
                             real gap);
      foreach (ports[i]) plan_path(ports[i], stream, first, count, start, gap, skews[i]);
    endfunction

    // Generation and split

    task t_generate_split();
      frer_cfg_t two;
      frer_cfg_t seven;
      int unsigned total;
      int unsigned sent;
      int unsigned seen;
      int unsigned side;
      logic [15:0] next_seq;
      bit order_ok;
      bench_start("frer_generate_split");
      quiet_enable = 0;
      apb_write(FA_CTRL, 0, "CTRL");

      // Split to two and to seven ports, with reserved bits set on the write
      two = make_cfg(MODE_GENERATE, ALG_VECTOR, 8, 2, 8'b0000_0110, 8'b0000_0100);
      two.reserved_05 = '1;
      two.reserved_0b = 8'ha5;
      seven = make_cfg(MODE_GENERATE, ALG_MATCH, 0, 0, 8'b0111_1111, 8'b0101_0101, 0);
      seven.reserved_09 = '1;
      set_cfg(3, two);
      set_cfg(17, seven);
      read_stream(3, "masked configuration");
      apb_expect(FA_RB, {8'd0, 4'd0, 4'd2, 2'd0, 6'd8, 3'd0, 1'b0, 1'b0, 1'b0, 2'd1}, '1,
                 "stream 3 CFG0 with reserved bits cleared");
      read_stream(17, "masked configuration");

      // Numbers 0 through the wrap on stream 3, tagged or not, from every port
      total = 65_536 + 40;
      side = 0;
      sent = 0;
      seen = 0;
      next_seq = 0;
      order_ok = 1;
      log_answers = 1;
      while (seen < total + side) begin
        for (int p = 0; p < PORTS && sent < total; p++) begin
          if (port_backlog(p) < 8) begin
            port_send(p, 3, 1'($urandom), 16'($urandom), cycle);
            sent++;
            if (sent % 64 == 0 && side < 400) begin
              port_send((p + 3) % PORTS, 17, 1'b1, 16'(side * 7), cycle);
              side++;
            end
          end
        end
        while (answer_log.size() > 0) begin
          answer_log_t entry;
          entry = answer_log.pop_front();
          seen++;
          if (entry.stream != 3) continue;
          if (entry.answer.seq != next_seq && order_ok) begin
            fail($sformatf("stream 3 answer %0d carries %0d, expected %0d", seen, entry.answer.seq,
                           next_seq));
            order_ok = 0;
          end
          if (entry.answer.split != 8'b0000_0110 || entry.answer.rtag != 8'b0000_0100) begin
            if (order_ok) fail("stream 3 answer masks differ from the configuration");
            order_ok = 0;
          end
          next_seq++;
        end
        if (sent % 8192 == 0 && sent != 0) note($sformatf("generate: %0d frames sent", sent));
        wait_cycles(4);
        if (cycle > 6_000_000) break;
      end
      log_answers = 0;
      expect_count(seen, total + side, "answers of the generate streams");
      expect_count(next_seq, 16'(total), "stream 3 next number after the wrap");
      expect_count(reason_seen[3][RSN_GENERATED], total, "stream 3 generated answers");
      expect_count(reason_seen[17][RSN_GENERATED], side, "stream 17 generated answers");
      read_stream(3, "after the wrap");
      read_stream(17, "seven ports");

      // Reset generation restarts at 0, and a tag mask of zero
      run_cmd(CMD_RESET_GEN, 3, "reset generation");
      set_cfg(17, make_cfg(MODE_GENERATE, ALG_MATCH, 0, 0, 8'b0111_1111, 8'h00));
      clear_tallies();
      log_answers = 1;
      for (int k = 0; k < 3; k++) port_send(0, 3, 1'b1, 16'hffff, cycle + 20 * k);
      port_send(1, 17, 1'b0, 0, cycle);
      wait_drain();
      next_seq = 0;
      foreach (answer_log[i]) begin
        if (answer_log[i].stream == 3) begin
          check(answer_log[i].answer.seq == next_seq, "stream 3 numbers after reset generation");
          next_seq++;
        end else begin
          check(answer_log[i].answer.rtag == 0 && answer_log[i].answer.split == 8'h7f,
                "stream 17 masks with no tag ports");
        end
      end
      expect_count(next_seq, 3, "stream 3 frames after reset generation");
      log_answers = 0;
      report_stimulus();
    endtask

    // Vector recovery

    task t_vector_paths();
      int unsigned first;
      longint start;
      real gap;
      bench_start("frer_vector_paths");
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(10, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2, 8'h30, 8'h10));
      set_cfg(11, make_cfg(MODE_RECOVER, ALG_VECTOR, 32, 3, 8'hc0, 8'h80));
      set_cfg(12, make_cfg(MODE_RECOVER, ALG_VECTOR, 2, 2, 8'h01, 8'h01));
      gap = 40.0;

      // Two paths, skew from none to one less than the history
      first = 65_000;
      for (int i = 0; i < 4; i++) begin
        int unsigned skew_numbers;
        skew_numbers = (i == 0) ? 0 : (i == 1) ? 1 : (i == 2) ? 4 : 6;
        start = cycle + 20;
        plan_paths(10, '{0, 1}, '{0, longint'(real'(skew_numbers) * gap) + 17}, 16'(first), 60,
                   start, gap);
        wait_drain();
        expect_once(10, 16'(first), 60, 1, $sformatf("skew %0d numbers", skew_numbers));
        first += 60;
      end
      read_stream(10, "two paths");
      expect_count(m_cnt[10][CNT_LOST], 0, "stream 10 lost in the model");
      expect_count(m_cnt[10][CNT_OUT_OF_ORDER], 0, "stream 10 out of order in the model");

      // Skew of the full history, where the late copy falls out of the window
      start = cycle + 20;
      plan_paths(10, '{0, 1}, '{0, longint'(8.0 * gap) + 17}, 16'(first), 40, start, gap);
      wait_drain();
      expect_once(10, 16'(first), 40, 1, "skew of the history");

      // Three paths over 32 numbers of history, refused at two ports
      start = cycle + 20;
      if (PORTS >= 3)
        plan_paths(11, '{2, 3, 4}, '{0, longint'(10.0 * gap) + 5, longint'(29.0 * gap) + 11},
                   16'd100, 200, start, gap);

      // History of 2 with a skew of one number
      plan_paths(12, '{5 % PORTS, 6 % PORTS}, '{0, longint'(gap) + 7}, 16'd65_500, 80, start,
                 2.0 * gap);
      wait_drain();
      if (PORTS >= 3) begin
        expect_once(11, 16'd100, 200, 2, "three paths");
        expect_count(m_cnt[11][CNT_DISCARDED], 400, "stream 11 discarded in the model");
      end
      expect_once(12, 16'd65_500, 80, 1, "history 2");
      read_stream(11, "three paths");
      read_stream(12, "history 2");
    endtask

    task t_vector_loss_reorder();
      real gap;
      longint start;
      int unsigned lost_numbers;
      int unsigned both_lost[int];
      bench_start("frer_vector_loss_reorder");
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(20, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2));
      set_cfg(21, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2));
      set_cfg(22, make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2));
      set_cfg(23, make_cfg(MODE_RECOVER, ALG_VECTOR, 32, 3));
      gap = 50.0;
      start = cycle + 20;

      // Loss on one path
      plan_path(0, 20, 16'd0, 150, start, gap, 0);
      plan_path(1, 20, 16'd0, 150, start, gap, 70, 30);

      // Loss on both paths, and on each path alone
      lost_numbers = 0;
      for (int k = 0; k < 150; k++) begin
        longint when;
        int choice;
        when = start + longint'(real'(k) * gap);
        choice = (k > 0 && k < 140 && k % 9 == 4) ? 3 : $urandom_range(2);
        if (choice == 3) begin
          both_lost[k] = 1;
          lost_numbers++;
        end
        if (choice == 0 || choice == 1) port_send(2, 21, 1'b1, 16'(1000 + k), when);
        if (choice == 0 || choice == 2) port_send(3, 21, 1'b1, 16'(1000 + k), when + 90);
      end

      // Neighbours swapped on both paths, and numbers displaced within the history
      plan_path(4, 22, 16'd65_500, 150, start, gap, 0, 0, 30);
      plan_path(5, 22, 16'd65_500, 150, start, gap, 33, 0, 30);
      for (int k = 0; k < 150; k++) begin
        longint when;
        when = start + longint'(real'(k) * gap);
        if (k % 20 == 10) when += longint'(real'($urandom_range(2, 12)) * gap);
        port_send(6, 23, 1'b1, 16'(30_000 + k), when);
        port_send(7, 23, 1'b1, 16'(30_000 + k), when + 23);
        if (k % 3 == 0) port_send(0, 23, 1'b1, 16'(30_000 + k), when + 41);
      end
      wait_drain();

      expect_once(20, 16'd0, 150, -1, "loss on one path");
      for (int k = 0; k < 150; k++) begin
        if (both_lost.exists(k)) check(passes_of(21, 16'(1000 + k)) == 0,
                                       $sformatf("stream 21 lost number %0d passed", 1000 + k));
        else check(passes_of(21, 16'(1000 + k)) == 1,
                   $sformatf("stream 21 number %0d passed %0d times", 1000 + k,
                             passes_of(21, 16'(1000 + k))));
      end
      expect_count(m_cnt[21][CNT_LOST], lost_numbers, "stream 21 numbers lost on both paths");
      expect_once(22, 16'd65_500, 150, 1, "swapped neighbours");
      expect_once(23, 16'd30_000, 150, -1, "displaced numbers");
      check(m_cnt[22][CNT_OUT_OF_ORDER] > 0, "stream 22 counts no out-of-order number");
      check(m_cnt[23][CNT_OUT_OF_ORDER] > 0, "stream 23 counts no out-of-order number");
      expect_count(m_cnt[22][CNT_LOST], 0, "stream 22 lost");
      for (int s = 20; s <= 23; s++) read_stream(s, "loss and reordering");
      report_stimulus();
    endtask

    // Match recovery

    task t_match();
      int unsigned first;
      int unsigned second;
      logic [15:0] numbers[$];
      bit passes[$];
      int unsigned ooo;
      bench_start("frer_match");
      first = stream_handle(30);
      second = stream_handle(31);
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(first, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 2, 8'h0c, 8'h08));
      set_cfg(second, make_cfg(MODE_RECOVER, ALG_MATCH, 2, 2));

      // TakeAny, duplicates, in order, jumps both ways, far numbers and the wrap
      numbers = '{100, 100, 101, 101, 105, 103, 103, 40000, 65535, 0, 0, 65535, 65535, 1};
      passes = '{1, 0, 1, 0, 1, 1, 0, 1, 1, 1, 0, 1, 0, 1};
      ooo = 6;
      log_answers = 1;
      foreach (numbers[i]) port_send(i % 2, first, 1'b1, numbers[i], cycle + 30 * i);
      wait_drain();
      expect_count(answer_log.size(), numbers.size(), "match answers");
      foreach (answer_log[i]) begin
        if (i >= passes.size()) break;
        check(answer_log[i].seq == numbers[i] && answer_log[i].answer.pass == passes[i],
              $sformatf("match frame %0d number %0d: pass %0d, expected %0d", i,
                        answer_log[i].seq, answer_log[i].answer.pass, passes[i]));
        if (passes[i]) check(answer_log[i].answer.seq == numbers[i] && answer_log[i].answer.split
                             == (8'h0c & ref_port_mask(PORTS))
                             && answer_log[i].answer.rtag == (8'h08 & ref_port_mask(PORTS)),
                             $sformatf("match frame %0d fields", i));
        else check(answer_log[i].answer.reason == RSN_DUPLICATE,
                   $sformatf("match frame %0d reason %0d", i, answer_log[i].answer.reason));
      end
      expect_count(m_cnt[first][CNT_PASSED], 9, "match passed");
      expect_count(m_cnt[first][CNT_DISCARDED], 5, "match discarded");
      expect_count(m_cnt[first][CNT_OUT_OF_ORDER], ooo, "match out of order");
      expect_count(m_cnt[first][CNT_ROGUE] + m_cnt[first][CNT_LOST], 0, "match rogue and lost");
      read_stream(first, "match cases");

      // Reset recovery, then any number is taken
      run_cmd(CMD_RESET_RCVY, first, "reset recovery");
      clear_tallies();
      port_send(0, first, 1'b1, 16'd7, cycle);
      port_send(1, first, 1'b1, 16'd7, cycle + 30);
      wait_drain();
      expect_count(passes_of(first, 7), 1, "match number 7 after reset recovery");
      read_stream(first, "after reset recovery");

      // Two paths without skew, every number once
      clear_tallies();
      log_answers = 0;
      plan_paths(second, '{2 % PORTS, 3 % PORTS}, '{0, 3}, 16'd65_530, 60, cycle + 10, 30.0);
      wait_drain();
      expect_once(second, 16'd65_530, 60, 1, "match over two paths");
      read_stream(second, "two paths");
    endtask

    // Rogue numbers and outage

    task t_rogue_outage();
      real gap;
      longint start;
      int unsigned rogue_before;
      int unsigned remaining_before;
      bench_start("frer_rogue_outage");
      set_ticks(6000, 1);
      set_cfg(40, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2, 8'h0f, 8'h03, 3));
      gap = 60.0;

      // Healthy, then path 1 down for 50 numbers
      start = cycle + 10;
      plan_path(0, 40, 16'd0, 80, start, gap, 0);
      plan_path(1, 40, 16'd0, 30, start, gap, 25);
      wait_drain();

      // Path 1 returns with its stale numbers, then future numbers on port 2
      start = cycle + 10;
      plan_path(1, 40, 16'd30, 10, start, gap, 0);
      port_send(2, 40, 1'b1, 16'd79 + 16'd100, start + 700);
      port_send(2, 40, 1'b1, 16'd79 + 16'd8, start + 760);
      port_send(2, 40, 1'b1, 16'd79 + 16'd32_767, start + 820);
      wait_drain();
      expect_count(reason_seen[40][RSN_ROGUE], 13, "rogue answers");
      expect_once(40, 16'd0, 80, -1, "outage");
      read_stream(40, "rogue numbers");
      rogue_before = m_cnt[40][CNT_ROGUE];

      // No visit while TICK_EN is clear
      set_ticks(6000, 0);
      remaining_before = m_state[40].remaining;
      wait_cycles(4 * 6000);
      expect_count(m_state[40].remaining, remaining_before, "REMAINING with ticks disabled");
      read_stream(40, "ticks disabled");
      set_ticks(6000, 1);

      // No frame for the recovery timeout, so the stream resets to TakeAny
      note("waiting for the recovery timeout");
      wait_cycles(5 * 6000 + 500);
      expect_count(m_cnt[40][CNT_RESETS], 1, "resets in the model");
      check(m_state[40].take_any, "model not in TakeAny after the timeout");
      read_stream(40, "after the recovery timeout");

      // A number far away is now taken
      clear_tallies();
      start = cycle + 10;
      plan_path(0, 40, 16'd30_000, 20, start, gap, 0);
      plan_path(1, 40, 16'd30_000, 20, start, gap, 13);
      wait_drain();
      expect_once(40, 16'd30_000, 20, 1, "after TakeAny");
      expect_count(m_cnt[40][CNT_ROGUE], rogue_before, "rogue after TakeAny");
      read_stream(40, "after TakeAny");
    endtask

    // Frames without an R-TAG

    task t_tagless_unconfigured();
      frer_cfg_t keep;
      frer_cfg_t drop;
      frer_cfg_t off;
      int unsigned off_frames;
      logic [31:0] state_before[RB_WORDS];
      logic [31:0] state_after[RB_WORDS];
      bench_start("frer_tagless_unconfigured");
      apb_write(FA_CTRL, 0, "CTRL");
      keep = make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2);
      keep.take_no_seq = 1;
      drop = make_cfg(MODE_RECOVER, ALG_MATCH, 8, 2);
      off = make_cfg(MODE_OFF, ALG_MATCH, 12, 3, 8'hff, 8'hff, 9);
      off.take_no_seq = 1;
      set_cfg(50, keep);
      set_cfg(51, drop);
      set_cfg(52, make_cfg(MODE_GENERATE));
      set_cfg(53, off);

      // Tagged frames first, so that the state is not the reset state
      for (int k = 0; k < 5; k++) begin
        port_send(0, 50, 1'b1, 16'(200 + k), cycle + 20 * k);
        port_send(1, 51, 1'b1, 16'(300 + k), cycle + 20 * k);
      end
      wait_drain();
      stream_words(50, state_before);

      // Frames without an R-TAG, and frames of streams in off mode
      off_frames = 0;
      clear_tallies();
      for (int k = 0; k < 40; k++) begin
        longint when;
        when = cycle + 10 + 15 * k;
        port_send(k % 8, 50, 1'b0, 16'($urandom), when);
        port_send((k + 1) % 8, 51, 1'b0, 16'($urandom), when);
        port_send((k + 2) % 8, 52, 1'b0, 16'($urandom), when);
        port_send((k + 3) % 8, 53, 1'($urandom), 16'($urandom), when);
        port_send((k + 4) % 8, 100 + k, 1'($urandom), 16'($urandom), when);
        off_frames += 2;
      end
      wait_drain();
      stream_words(50, state_after);
      for (int w = CFG_WORDS; w < CFG_WORDS + STATE_WORDS; w++)
        check(state_after[w] == state_before[w], $sformatf("tagless frames change state word %0d",
                                                           w - CFG_WORDS));
      expect_count(reason_seen[50][RSN_TAGLESS_PASS], 40, "tagless passes");
      expect_count(reason_seen[51][RSN_TAGLESS_DROP], 40, "tagless drops");
      expect_count(reason_seen[52][RSN_GENERATED], 40, "untagged frames of a generate stream");
      expect_count(reason_seen[53][RSN_OFF], 40, "frames of a stream written off");
      expect_count(m_cnt[50][CNT_TAGLESS], 40, "tagless count of stream 50");
      apb_expect(FA_UNCONF_COUNT, off_frames, '1, "UNCONF_COUNT of the test");
      for (int s = 50; s <= 53; s++) read_stream(s, "tagless");
      read_stream(100, "never configured");

      // Tagged frames still continue from the state before
      clear_tallies();
      for (int k = 0; k < 5; k++) port_send(2, 50, 1'b1, 16'(205 + k), cycle + 20 * k);
      wait_drain();
      expect_once(50, 16'd205, 5, 0, "after tagless frames");
      expect_count(m_cnt[50][CNT_OUT_OF_ORDER], 0, "stream 50 out of order");
      report_stimulus();
    endtask

    // Copies in one cycle

    task t_same_cycle();
      longint start;
      bench_start("frer_same_cycle");
      apb_write(FA_CTRL, 0, "CTRL");
      for (int n = 2; n <= PORTS; n++) begin
        set_cfg(60 + n, make_cfg(MODE_RECOVER, ALG_VECTOR, 16, n));
        set_cfg(70 + n, make_cfg(MODE_RECOVER, ALG_MATCH, 4, n));
      end
      set_cfg(80, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'hff, 8'h0f));

      for (int n = 2; n <= PORTS; n++) begin
        int unsigned ports[$];
        longint skews[$];
        ports.delete();
        skews.delete();
        for (int p = 0; p < n; p++) begin
          ports.push_back((p + n) % PORTS);
          skews.push_back(0);
        end
        start = cycle + 10;
        plan_paths(60 + n, ports, skews, 16'(65_520 + n), 30, start, 160.0);
        wait_drain();
        start = cycle + 10;
        plan_paths(70 + n, ports, skews, 16'(n * 1000), 30, start, 160.0);
        wait_drain();
        expect_once(60 + n, 16'(65_520 + n), 30, n - 1, $sformatf("vector, %0d copies", n));
        expect_once(70 + n, 16'(n * 1000), 30, n - 1, $sformatf("match, %0d copies", n));
      end

      // Generation from every port at once gives distinct numbers
      log_answers = 1;
      for (int k = 0; k < 10; k++)
        for (int p = 0; p < PORTS; p++) port_send(p, 80, 1'b0, 0, cycle + 10 + 100 * k);
      wait_drain();
      begin
        bit seen_number[int];
        foreach (answer_log[i])
          if (answer_log[i].stream == 80) seen_number[answer_log[i].answer.seq] = 1;
        expect_count(seen_number.size(), 10 * PORTS, "distinct generated numbers");
      end
      log_answers = 0;
      for (int n = 2; n <= PORTS; n++) begin
        read_stream(60 + n, "same cycle");
        read_stream(70 + n, "same cycle");
      end
    endtask

    // Babbling port

    task t_babble();
      longint start;
      int unsigned count;
      bench_start("frer_babble");
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(90, make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2));
      set_cfg(91, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 3));
      set_cfg(92, make_cfg(MODE_RECOVER, ALG_VECTOR, 32, 2));
      set_cfg(93, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2));
      latency_budget = LATENCY_LOADED;
      ready_low_budget = READY_LOW_MAX;
      max_latency = 0;
      max_ready_low = 0;

      // Every other port at line rate, port 7 babbling on its own stream
      count = 300;
      start = cycle + 10;
      plan_path(0, 90, 16'd0, count, start, LINE_RATE_GAP, 0);
      plan_path(1, 90, 16'd0, count, start, LINE_RATE_GAP, 400);
      plan_path(2, 91, 16'd65_400, count, start + 50, LINE_RATE_GAP, 0);
      plan_path(3, 91, 16'd65_400, count, start + 50, LINE_RATE_GAP, 3);
      plan_path(4, 91, 16'd65_400, count, start + 50, LINE_RATE_GAP, 5);
      plan_path(5, 92, 16'd5000, count, start + 100, LINE_RATE_GAP, 0);
      plan_path(6, 92, 16'd5000, count, start + 100, LINE_RATE_GAP, 2000);
      for (int kind = 0; kind < 3; kind++) begin
        note($sformatf("babble with pattern %0d", kind));
        port_babble(7, 1, kind, 93, 16'd1234, 977, LINE_RATE_GAP);
        wait_cycles(longint'(real'(count) * LINE_RATE_GAP / 3.0));
      end
      port_babble(7, 0, 0, 93, 0, 0, LINE_RATE_GAP);
      wait_drain();
      latency_budget = 0;
      ready_low_budget = 0;
      note($sformatf("babble: largest latency %0d, longest ready low %0d", max_latency,
                     max_ready_low));
      check(reason_seen[93][RSN_DUPLICATE] + reason_seen[93][RSN_ROGUE] > 100,
            "the babbled stream drops too few frames");
      expect_once(90, 16'd0, count, 1, "beside the babbler");
      expect_once(91, 16'd65_400, count, 2, "beside the babbler");
      expect_once(92, 16'd5000, count, 1, "beside the babbler");
      for (int s = 90; s <= 92; s++) expect_count(m_cnt[s][CNT_LOST], 0,
                                                  $sformatf("stream %0d lost", s));
      for (int s = 90; s <= 93; s++) read_stream(s, "babble");
      report_stimulus();
    endtask

    // Latent error

    // Frames of one range of numbers on a pair of paths, optionally without the second path
    task latent_traffic(int unsigned stream, int unsigned port_a, int unsigned port_b,
                        bit second, inout int unsigned next_number, input int unsigned count,
                        input longint start, input real gap);
      plan_path(port_a, stream, 16'(next_number), count, start, gap, 0);
      if (second) plan_path(port_b, stream, 16'(next_number), count, start, gap, 13);
      next_number += count;
    endtask

    task t_latent_error();
      int unsigned healthy_next;
      int unsigned failing_next;
      int unsigned onset_sweep;
      int fail_ticks;
      bench_start("frer_latent_error");
      set_ticks(8000, 1);
      set_cfg(100, with_latent(make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2), 3, 7, 4));
      set_cfg(101, with_latent(make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2), 3, 7, 4));
      set_cfg(102, with_latent(make_cfg(MODE_RECOVER, ALG_MATCH, 8, 3), 2, 5, 0));
      healthy_next = 0;
      failing_next = 500;

      // Both pairs and a triple healthy, one burst between each pair of ticks
      for (int t = 0; t < 8; t++) begin
        int unsigned n;
        wait_room(2500);
        n = healthy_next;
        latent_traffic(100, 0, 1, 1, healthy_next, 20, cycle + 5, 60.0);
        latent_traffic(101, 2, 3, 1, failing_next, 20, cycle + 5, 60.0);
        plan_path(4, 102, 16'(n), 20, cycle + 5, 60.0, 0);
        plan_path(5, 102, 16'(n), 20, cycle + 5, 60.0, 3);
        plan_path(6, 102, 16'(n), 20, cycle + 5, 60.0, 6);
        wait_drain();
        wait_sweep();
      end
      expect_count(m_latent_fails, 0, "latent errors of healthy streams");

      // The second path of stream 101 fails silently
      onset_sweep = sweeps_applied;
      note("path on port 3 fails");
      for (int t = 0; t < 6; t++) begin
        wait_room(2500);
        latent_traffic(100, 0, 1, 1, healthy_next, 20, cycle + 5, 60.0);
        latent_traffic(101, 2, 3, 0, failing_next, 20, cycle + 5, 60.0);
        wait_drain();
        wait_sweep();
      end
      fail_ticks = -1;
      foreach (latent_fail_sweep[i])
        if (fail_ticks < 0 && latent_fail_stream[i] == 101 && latent_fail_sweep[i] >= onset_sweep)
          fail_ticks = latent_fail_sweep[i] - onset_sweep + 1;
      check(m_state[101].latent_error, "model: stream 101 shows no latent error");
      check(!m_state[100].latent_error, "model: healthy stream 100 shows a latent error");
      check(!m_state[102].latent_error, "model: healthy stream 102 shows a latent error");
      check(fail_ticks > 0 && fail_ticks <= 3,
            $sformatf("latent error %0d ticks after the failure, test period 3", fail_ticks));
      note($sformatf("latent error raised %0d ticks after the failure", fail_ticks));
      check(m_cnt[100][CNT_LATENT_RESETS] >= 2, "too few latent resets counted");
      apb_expect(FA_LATENT_STREAM, 101, 32'hff, "LATENT_STREAM");
      apb_expect(FA_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.LATENT");
      for (int s = 100; s <= 102; s++) read_stream(s, "latent error");

      // Clear the interrupt and the error
      apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_LATENT), "IRQ_STATUS");
      run_cmd(CMD_CLEAR_CNT, 101, "clear counters");
      apb_expect(FA_IRQ_STATUS, 0, 32'h2, "IRQ_STATUS.LATENT after clear");
      read_stream(101, "after clear counters");
    endtask

    // Commands in traffic

    task t_cmd_midtraffic();
      frer_cfg_t cfg;
      logic [31:0] status;
      bit done;
      bench_start("frer_cmd_midtraffic");
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(110, make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2));
      set_cfg(111, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'hf0, 8'h30));
      set_cfg(112, with_latent(make_cfg(MODE_RECOVER, ALG_MATCH, 4, 2), 5, 9, 10));

      // Continuous traffic on three streams
      plan_path(0, 110, 16'd60_000, 1500, cycle + 10, 24.0, 0, 2, 5, 2);
      plan_path(1, 110, 16'd60_000, 1500, cycle + 10, 24.0, 40, 2, 5, 2);
      plan_path(2, 111, 16'd0, 1500, cycle + 10, 24.0, 0);
      plan_path(3, 111, 16'd0, 1500, cycle + 10, 24.0, 11);
      plan_path(4, 112, 16'd100, 1500, cycle + 10, 24.0, 0);
      plan_path(5, 112, 16'd100, 1500, cycle + 10, 24.0, 5);
      wait_cycles(500);

      // Run every command on a stream without frames while the others carry them
      set_cfg(113, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 2));
      run_cmd(CMD_RESET_GEN, 113, "reset generation beside traffic");
      run_cmd(CMD_RESET_RCVY, 113, "reset recovery beside traffic");
      run_cmd(CMD_CLEAR_CNT, 113, "clear counters beside traffic");
      read_stream(113, "beside traffic");

      // Every command while frames are in flight, each followed by a read-back of every stream
      cfg = make_cfg(MODE_RECOVER, ALG_VECTOR, 24, 2, 8'h0f, 8'h0e);
      set_cfg(110, cfg);
      read_used("history change");
      cfg.split_mask = 8'h33;
      set_cfg(110, cfg);
      read_used("mask change");
      run_cmd(CMD_RESET_GEN, 111, "reset generation");
      read_used("reset generation");
      run_cmd(CMD_RESET_RCVY, 110, "reset recovery");
      read_used("reset recovery");
      run_cmd(CMD_CLEAR_CNT, 110, "clear counters");
      read_used("clear counters");
      run_cmd(CMD_CLEAR_CNT, 112, "clear counters");
      read_used("clear counters");
      set_cfg(112, with_latent(make_cfg(MODE_RECOVER, ALG_MATCH, 4, 2), 6, 9, 10));
      read_used("latent period change");
      set_cfg(111, make_cfg(MODE_OFF));
      read_used("generate to off");
      set_cfg(111, make_cfg(MODE_GENERATE));
      read_used("off to generate");
      for (int k = 0; k < 5; k++) read_stream(110 + k % 3, "read in traffic");

      // A command while another runs is refused
      apb_pace(0, 4'hf);
      cmd_start(CMD_CLEAR_CNT, 110, "clear counters");
      apb_read(FA_STATUS, status, "STATUS");
      check(status[1], "STATUS.CMD_BUSY clear while a command runs");
      apb_write(FA_CMD, {16'd0, 8'd111, 5'd0, 3'(CMD_READ)}, "command while busy");
      apb_pace(1, 4'hf);
      cmd_finish(done);
      apb_expect(FA_APB_ERR, FERR_BUSY, 32'hf, "APB_ERR after the busy refusal");
      apb_expect(FA_CMD, {16'd0, 8'd110, 5'd0, 3'(CMD_CLEAR_CNT)}, '1, "CMD");

      // A refused configuration writes nothing
      cfg = make_cfg(MODE_RECOVER, ALG_VECTOR, 40, 2);
      stage_cfg(cfg);
      apb_write(FA_CMD, {16'd0, 8'd110, 5'd0, 3'(CMD_WRITE_CFG)}, "history 40");
      read_stream(110, "after a refused write");
      wait_drain();
      for (int s = 110; s <= 112; s++) read_stream(s, "after traffic");
      report_stimulus();
    endtask

    // Reset in traffic

    function bit every_channel_busy();
      for (int p = 0; p < PORTS; p++) if (outstanding[p].size() == 0) return 0;
      return 1;
    endfunction

    task t_reset_midtraffic();
      logic [31:0] data;
      logic err;
      int unsigned waits;
      int unsigned waited;
      int unsigned unanswered;
      for (int round = 0; round < 3; round++) begin
        if (round == 0) bench_start("frer_reset_midtraffic");
        apb_write(FA_CTRL, 0, "CTRL");
        set_cfg(120, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 4));
        set_cfg(121, make_cfg(MODE_GENERATE));
        set_cfg(122, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 4));
        for (int p = 0; p < PORTS; p++)
          plan_path(p, 120 + p % 3, 16'(round * 1000), 400, cycle + 5 + p, 9.0, 0);
        wait_cycles(drawn($sformatf("reset%0d_delay", round), $urandom_range(300, 2500)));
        waited = 0;
        while (!every_channel_busy() && waited < 2000) begin
          wait_cycles(1);
          waited++;
        end
        check(every_channel_busy(), "no cycle with a request in flight on every channel");

        // Reset with a request on every channel
        unanswered = 0;
        for (int p = 0; p < PORTS; p++) unanswered += outstanding[p].size();
        note($sformatf("reset %0d in traffic, %0d requests unanswered", round, unanswered));
        apply_reset(drawn($sformatf("reset%0d_cycles", round), $urandom_range(1, 6)), 0);

        // Access in the first cycle after reset
        apb_access(0, FA_ID, 0, data, err, waits);
        check(!err && data == FRER_ID_VALUE && waits == 0,
              $sformatf("first access after reset: ID 0x%08h error %b waits %0d", data, err,
                        waits));
        apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE), "IRQ_ENABLE during the walk");
        if (!init_done) apb_write(FA_CMD, {16'd0, 8'd120, 5'd0, 3'(CMD_READ)},
                                  "command during the walk");
        wait_init();

        // Registers back at their reset values
        apb_expect(FA_CTRL, 1, 32'h1, "CTRL after reset");
        apb_expect(FA_TICK_CYCLES, TICK_CYCLES_RESET, '1, "TICK_CYCLES after reset");
        apb_expect(FA_STATUS, 1, 32'hb, "STATUS after reset");
        apb_expect(FA_IRQ_STATUS, 0, 32'h7, "IRQ_STATUS after reset");
        apb_expect(FA_UNCONF_COUNT, 0, '1, "UNCONF_COUNT after reset");
        apb_expect(FA_LATENT_STREAM, 0, '1, "LATENT_STREAM after reset");
        apb_expect(FA_CMD, 0, '1, "CMD after reset");
        for (int w = 0; w < CFG_WORDS; w++) apb_expect(FA_CFG + 12'(4 * w), 0, '1,
                                                       "CFG after reset");
        for (int w = 0; w < RB_WORDS; w++) apb_expect(FA_RB + 12'(4 * w), 0, '1, "RB after reset");
        for (int s = 120; s <= 122; s++) read_stream(s, "after reset");

        // Traffic on the unconfigured streams right after the walk
        for (int p = 0; p < PORTS; p++) plan_path(p, 120 + p % 3, 16'd0, 10, cycle, 9.0, 0);
        wait_drain();
        expect_count(m_unconf, 10 * PORTS, "frames of streams off after reset");
      end
    endtask

    // Performance

    // Line-rate frames of one stream on every port for the given cycles
    function void full_load(int unsigned stream, longint cycles, bit aligned);
      int unsigned count;
      longint start;
      count = int'(real'(cycles) / LINE_RATE_GAP);
      start = cycle + 10;
      for (int p = 0; p < PORTS; p++)
        plan_path(p, stream, 16'($urandom), count,
                  aligned ? start : start + longint'($urandom_range(0, 357)), LINE_RATE_GAP, 0);
    endfunction

    // Full load on stream 131 with commands on it, optionally measuring the next sweep
    task loaded_run(longint cycles, bit aligned, bit measure, output longint sweep);
      longint stop;
      bit done;
      note($sformatf("full load for %0d cycles, ports %s", cycles, aligned ? "in phase" :
                     "at random phases"));
      full_load(131, cycles, aligned);
      stop = cycle + cycles;
      sweep = -1;
      if (measure) measure_sweep(sweep);
      while (cycle < stop - 2000) begin
        cmd_start(frer_cmd_e'(($urandom_range(1) == 0) ? CMD_READ : CMD_RESET_GEN), 131);
        cmd_finish(done);
        if (tick_next - cycle < 400 && tick_next - cycle > 70) begin
          cmd_start(CMD_CLEAR_CNT, 131);
          cmd_finish(done);
        end
        wait_cycles(200);
      end
      wait_drain();
    endtask

    // Poll STATUS around the next tick and return the sweep's length
    task measure_sweep(output longint length);
      logic [31:0] status;
      longint tick;
      longint rise;
      longint fall;
      length = -1;
      rise = -1;
      fall = -1;
      tick = tick_next;
      while (cycle < tick - 64) wait_cycles(1);
      while (cycle < tick + 2 * SWEEP_MAX && fall < 0) begin
        apb_read(FA_STATUS, status, "STATUS");
        if (status[2] && rise < 0) rise = cycle;
        if (!status[2] && rise >= 0) fall = cycle;
      end
      if (rise < 0 || fall < 0) begin
        fail("sweep not seen in STATUS.SWEEP_BUSY");
        return;
      end
      note($sformatf("SWEEP_BUSY seen from cycle %0d to %0d, tick expected at %0d", rise, fall,
                     tick));
      length = fall - tick;
    endtask

    task t_perf();
      longint alone;
      longint loaded;
      longint ready_low;
      longint sweep;
      longint sweep_fast;
      longint unused;
      bench_start("frer_perf");
      quiet_enable = 0;
      apb_write(FA_CTRL, 0, "CTRL");
      set_cfg(130, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'hff, 8'h0f));
      set_cfg(131, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'h3c, 8'h00));

      // One channel alone
      latency_budget = LATENCY_ALONE;
      max_latency = 0;
      for (int k = 0; k < 64; k++) port_send(k % PORTS, 130, 1'b1, 16'(k), cycle + 10 + 40 * k);
      wait_drain();
      alone = max_latency;
      $display("perf: latency of one channel alone %0d cycles (budget %0d)", alone, LATENCY_ALONE);

      // Recover streams for the sweep to visit
      for (int s = 0; s < 24; s++)
        set_cfg(140 + s, with_latent(make_cfg(MODE_RECOVER, s % 2 ? ALG_MATCH : ALG_VECTOR, 8, 2,
                                              8'h0f, 8'h03, 2 + s % 3), 2, 3, 100));

      // Full load with the sweep and a command
      set_ticks(20_000, 1);
      latency_budget = LATENCY_LOADED;
      ready_low_budget = READY_LOW_MAX;
      max_latency = 0;
      max_ready_low = 0;
      loaded_run(70_000, 0, 1, sweep);
      loaded_run(40_000, 1, 0, unused);
      loaded = max_latency;
      ready_low = max_ready_low;
      $display("perf: largest latency at full load %0d cycles (budget %0d)", loaded,
               LATENCY_LOADED);
      $display("perf: longest ready low at full load %0d cycles (budget %0d)", ready_low,
               READY_LOW_MAX);
      if (sweep >= 0) begin
        $display("perf: sweep %0d cycles from the tick (budget %0d)", sweep, SWEEP_MAX);
        check(sweep <= SWEEP_MAX, "sweep longer than its budget");
      end

      // Shortest tick period at full load
      set_ticks(TICK_CYCLES_MIN, 1);
      max_latency = 0;
      max_ready_low = 0;
      loaded_run(45_000, 1, 1, sweep_fast);
      if (sweep_fast >= 0) begin
        $display("perf: sweep %0d cycles from the tick with TICK_CYCLES %0d (budget %0d)",
                 sweep_fast, TICK_CYCLES_MIN, SWEEP_MAX);
        check(sweep_fast <= SWEEP_MAX, "sweep longer than its budget");
      end
      $display("perf: at TICK_CYCLES %0d largest latency %0d, longest ready low %0d",
               TICK_CYCLES_MIN,
               max_latency, max_ready_low);
      apb_expect(FA_STATUS, 0, 32'h8, "STATUS.OVERRUN");
      apb_expect(FA_IRQ_STATUS, 0, 32'h4, "IRQ_STATUS.OVERRUN");
      latency_budget = 0;
      ready_low_budget = 0;
      set_ticks(TICK_CYCLES_RESET, 0);
      wait_cycles(SWEEP_MAX + quiet_lead);
      report_stimulus();
    endtask

    // First frame

    task t_first_frame();
      int unsigned vector;
      int unsigned match;
      bench_start("frer_first_frame");
      vector = stream_handle(140);
      match = stream_handle(141);
      apb_write(FA_CTRL, 0, "CTRL");
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          apply_reset();
          apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE));
          apb_write(FA_CTRL, 0, "CTRL");
          clear_tallies();
        end
        set_cfg(vector, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2));
        set_cfg(match, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 2));
        read_stream(vector, "before the first frame");
        port_send(round, vector, 1'b1, 16'd12_345, cycle);
        port_send((round + 2) % PORTS, match, 1'b1, 16'd65_535, cycle);
        wait_drain();
        expect_count(passes_of(vector, 16'd12_345), 1, "first frame of the vector stream");
        expect_count(passes_of(match, 16'd65_535), 1, "first frame of the match stream");
        read_stream(vector, "after the first frame");
      end

      // Recover, off, recover
      plan_path(0, vector, 16'd12_346, 20, cycle, 30.0, 0);
      wait_drain();
      set_cfg(vector, make_cfg(MODE_OFF, ALG_VECTOR, 8, 2));
      port_send(1, vector, 1'b1, 16'd12_366, cycle);
      wait_drain();
      set_cfg(vector, make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2));
      clear_tallies();
      port_send(2 % PORTS, vector, 1'b1, 16'd500, cycle);
      port_send(3 % PORTS, vector, 1'b1, 16'd501, cycle + 30);
      wait_drain();
      expect_count(passes_of(vector, 16'd500), 1, "first frame after off and recover");
      expect_count(passes_of(vector, 16'd501), 1, "second frame after off and recover");
      read_stream(vector, "after off and recover");

      // Off to generate to recover
      set_cfg(match, make_cfg(MODE_GENERATE));
      port_send(4 % PORTS, match, 1'b1, 16'd9, cycle);
      wait_drain();
      set_cfg(match, make_cfg(MODE_RECOVER, ALG_MATCH, 8, 2));
      port_send(5 % PORTS, match, 1'b1, 16'd65_535, cycle);
      wait_drain();
      expect_count(passes_of(match, 16'd65_535), 1, "match frame after generate and recover");
      read_stream(match, "after generate and recover");
    endtask

    // Configuration ranges

    task try_cfg(frer_cfg_t cfg, bit legal, string what);
      bit done;
      check(ref_cfg_legal(cfg, PORTS) == legal,
            $sformatf("%s: the model takes it as %s", what, legal ? "illegal" : "legal"));
      used[stream_handle(150)] = 1;
      stage_cfg(cfg);
      apb_expect(FA_CFG, m_stage[0], '1, {what, " CFG0 with its defined fields"});
      apb_write(FA_CMD, {16'd0, 8'(stream_handle(150)), 5'd0, 3'(CMD_WRITE_CFG)}, what);
      if (cmd_pending) cmd_finish(done);
      apb_expect(FA_CMD, m_cmd_reg, '1, {what, " CMD"});
      read_stream(stream_handle(150), what);
    endtask

    task t_config_ranges();
      frer_cfg_t base;
      frer_cfg_t cfg;
      logic [31:0] data;
      logic err;
      int unsigned waits;
      bench_start("frer_config_ranges");
      apb_expect(FA_ID, FRER_ID_VALUE, '1, "ID");
      base = make_cfg(MODE_RECOVER, ALG_VECTOR, 8, 2, 8'hff, 8'hff, 10);
      try_cfg(base, 1, "base");

      // History
      for (int i = 0; i < 6; i++) begin
        int unsigned value;
        value = (i == 0) ? 0 : (i == 1) ? 1 : (i == 2) ? 2 : (i == 3) ? 32 : (i == 4) ? 33 : 63;
        cfg = base;
        cfg.history = HIST_LEN_W'(value);
        try_cfg(cfg, value >= 2 && value <= 32, $sformatf("history %0d", value));
      end

      // Paths
      for (int value = 0; value < 16; value++) begin
        cfg = base;
        cfg.paths = PATHS_W'(value);
        try_cfg(cfg, value >= 2 && value <= PORTS, $sformatf("paths %0d", value));
      end

      // Recovery timeout
      for (int i = 0; i < 3; i++) begin
        int unsigned value;
        value = (i == 0) ? 0 : (i == 1) ? 1 : 65_535;
        cfg = base;
        cfg.reset_ticks = TICKS_W'(value);
        try_cfg(cfg, value != 0, $sformatf("reset ticks %0d", value));
      end

      // Latent periods, checked only with latent detection on
      for (int i = 0; i < 6; i++) begin
        int unsigned test_ticks;
        int unsigned reset_ticks;
        test_ticks = (i == 0) ? 0 : (i == 1) ? 1 : (i == 2) ? 65_535 : (i == 3) ? 1 : 0;
        reset_ticks = (i == 0) ? 1 : (i == 1) ? 0 : (i == 2) ? 65_535 : (i == 3) ? 1 : 0;
        cfg = with_latent(base, test_ticks, reset_ticks, 32'hffff_ffff);
        if (i == 5) cfg.latent_en = 0;
        try_cfg(cfg, cfg.latent_en ? test_ticks != 0 && reset_ticks != 0 : 1,
                $sformatf("latent %0d periods %0d and %0d", cfg.latent_en, test_ticks,
                          reset_ticks));
      end

      // Mode 3, and other modes with fields out of range
      cfg = base;
      cfg.mode = MODE_RESERVED;
      try_cfg(cfg, 0, "mode 3");
      cfg = '0;
      cfg.mode = MODE_RESERVED;
      try_cfg(cfg, 0, "mode 3 with zero fields");
      cfg = make_cfg(MODE_OFF, ALG_MATCH, 0, 0, 8'h81, 8'h18, 0);
      cfg.latent_en = 1;
      try_cfg(cfg, 1, "off with fields out of range");
      cfg = make_cfg(MODE_GENERATE, ALG_VECTOR, 63, 15, 8'h7e, 8'he7, 0);
      try_cfg(cfg, 1, "generate with fields out of range");
      cfg = make_cfg(MODE_RECOVER, ALG_MATCH, 32, PORTS, 8'h5a, 8'ha5, 1);
      cfg[31:0] = cfg[31:0] | 32'hfff0_c0e0;
      try_cfg(cfg, 1, "recover with every reserved bit set");
      cfg[31:0] = 32'hffff_ffff;
      try_cfg(cfg, 0, "every bit of CFG0 set");
      apb_expect(FA_APB_ERR, FERR_RANGE, 32'hf, "APB_ERR after a range refusal");

      // Opcodes
      for (int i = 0; i < 3; i++) begin
        int unsigned opcode;
        opcode = (i == 0) ? 0 : 5 + i;
        apb_write(FA_CMD, {16'd0, 8'(stream_handle(150)), 5'd0, 3'(opcode)},
                  $sformatf("opcode %0d", opcode));
      end
      read_stream(stream_handle(150), "after refused opcodes");

      // Handles beyond the last stream, where the handle field can hold them
      if (STREAMS < 256) begin
        apb_write(FA_CMD, {16'd0, 8'(STREAMS), 5'd0, 3'(CMD_READ)},
                  $sformatf("read of handle %0d", STREAMS));
        stage_cfg(base);
        apb_write(FA_CMD, {16'd0, 8'(STREAMS), 5'd0, 3'(CMD_WRITE_CFG)},
                  $sformatf("configuration of handle %0d", STREAMS));
        apb_write(FA_CMD, {16'd0, 8'hff, 5'd0, 3'(CMD_CLEAR_CNT)}, "clear counters of handle 255");
        read_stream(stream_handle(150), "after refused handles");
      end

      // TICK_CYCLES
      apb_write(FA_TICK_CYCLES, 4095, "TICK_CYCLES 4095");
      apb_write(FA_TICK_CYCLES, 0, "TICK_CYCLES 0");
      apb_expect(FA_TICK_CYCLES, TICK_CYCLES_RESET, '1, "TICK_CYCLES after refusals");
      wait_tick_clear();
      apb_write(FA_TICK_CYCLES, TICK_CYCLES_MIN, "TICK_CYCLES 4096");
      apb_expect(FA_TICK_CYCLES, TICK_CYCLES_MIN, '1, "TICK_CYCLES");
      wait_tick_clear();
      apb_write(FA_TICK_CYCLES, 32'hffff_ffff, "TICK_CYCLES largest");
      apb_expect(FA_TICK_CYCLES, 32'hffff_ffff, '1, "TICK_CYCLES");

      // Strobes, unmapped addresses and read-only registers
      apb_pace(1, 4'h3);
      apb_write(FA_IRQ_ENABLE, 32'h7, "IRQ_ENABLE with partial strobes");
      apb_pace(1, 4'hf);
      apb_expect(FA_IRQ_ENABLE, 32'h1, 32'h7, "IRQ_ENABLE after a strobe refusal");
      apb_write(FA_ID, 0, "ID");
      apb_write(FA_STATUS, 0, "STATUS");
      apb_write(FA_UNCONF_COUNT, 0, "UNCONF_COUNT");
      apb_write(FA_RB, 0, "RB0");
      apb_write(12'h02c, 0, "unmapped 0x02c");
      apb_write(12'h050, 0, "unmapped 0x050");
      apb_read(12'h02c, data, "unmapped 0x02c");
      apb_read(12'h0c4, data, "unmapped 0x0c4");
      apb_read(12'hffc, data, "unmapped 0xffc");
      apb_access(0, FA_APB_ERR, 0, data, err, waits);
      check(data[3:0] == FERR_ADDR, "APB_ERR after an unmapped read");
      read_stream(stream_handle(150), "after refused accesses");
      irq_clear_race();
    endtask

    // Write CMD in a cycle of the given parity from the walk's end, and return the setup cycle
    task cmd_write_aligned(frer_cmd_e op, int unsigned handle, output longint setup);
      while (irq === 1'b1) wait_cycles(1);
      if ((cycle - init_done_cycle) % 2 != 0) wait_cycles(1);
      setup = cycle;
      apb_write(FA_CMD, {16'd0, 8'(handle), 5'd0, 3'(op)}, "aligned command");
    endtask

    // A CMD_DONE set in the setup cycle of a write of 1 to it stays set. The delay from the
    // CMD write to the first cycle with CMD_DONE high is measured on the idle unit first, then
    // a clearing write is placed with its setup phase in the cycle before, whose closing edge
    // sets the bit.
    task irq_clear_race();
      longint setup;
      longint delay;
      logic [31:0] status;
      bit done;
      note("CMD_DONE set in the setup cycle of its clearing write");
      cmd_write_aligned(CMD_READ, stream_handle(150), setup);
      cmd_finish(done);
      delay = cmd_done_cycle - setup;
      note($sformatf("command done %0d cycles after the setup cycle of its CMD write", delay));
      if (!done || delay < 3) begin
        fail("command delay on the idle unit not measured");
        return;
      end
      apb_pace(delay - 3, 4'hf);
      cmd_write_aligned(CMD_READ, stream_handle(150), setup);
      apb_pace(1, 4'hf);
      apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE), "IRQ_STATUS in the set cycle");
      wait_cycles(4);
      if (cmd_pending || cmd_done_cycle != setup + delay) begin
        fail($sformatf("command done at cycle %0d, expected %0d from the first command", cmd_done_cycle,
                       setup + delay));
        return;
      end
      m_irq_status[IRQ_CMD_DONE] = 1'b1;
      apb_read(FA_IRQ_STATUS, status, "IRQ_STATUS");
      check(status[IRQ_CMD_DONE], "CMD_DONE cleared by a write in the cycle in which it was set");
      apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE), "IRQ_STATUS");
      apb_expect(FA_IRQ_STATUS, 0, 32'h1, "IRQ_STATUS after the second clear");
    endtask

    // Latent error after clear

    task t_latent_after_clear();
      int unsigned next_number;
      frer_cfg_t cfg;
      frer_cfg_t other;
      bench_start("frer_latent_after_clear");
      set_ticks(8000, 1);
      cfg = with_latent(make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2), 1, 1, 10);
      other = cfg;
      set_cfg(160, cfg);
      set_cfg(161, other);
      next_number = 0;

      // Build a latent difference slowly, one path alone for 8 numbers between ticks
      for (int t = 0; t < 5; t++) begin
        wait_room(1500);
        plan_path(0, 160, 16'(next_number), 8, cycle + 5, 60.0, 0);
        plan_path(2, 161, 16'(next_number), 8, cycle + 5, 60.0, 0);
        next_number += 8;
        wait_drain();
        wait_sweep();
      end
      check(m_state[160].base_diff != 0 && m_state[161].base_diff != 0,
            "model: no latent difference built");

      // Healthy pairs, clear counters, then three paths on stream 161
      for (int t = 0; t < 9; t++) begin
        wait_room(2000);
        latent_traffic(160, 0, 1, 1, next_number, 16, cycle + 5, 60.0);
        next_number -= 16;
        if (t < 6) begin
          latent_traffic(161, 2, 3, 1, next_number, 16, cycle + 5, 60.0);
        end else begin
          plan_path(2, 161, 16'(next_number), 16, cycle + 5, 60.0, 0);
          plan_path(3, 161, 16'(next_number), 16, cycle + 5, 60.0, 13);
          plan_path(4, 161, 16'(next_number), 16, cycle + 5, 60.0, 27);
          next_number += 16;
        end
        wait_drain();
        if (t == 2) begin
          run_cmd(CMD_CLEAR_CNT, 160, "clear counters");
          run_cmd(CMD_CLEAR_CNT, 161, "clear counters");
          read_stream(160, "after clear counters");
        end
        if (t == 5) begin
          other.paths = 3;
          set_cfg(161, other);
          read_stream(161, "after the path change");
        end
        wait_sweep();
      end
      expect_count(m_latent_fails, 0, "latent errors after clear and path change");
      apb_expect(FA_IRQ_STATUS, 0, 32'h2, "IRQ_STATUS.LATENT");

      // Back to two paths, and a path count that the traffic does not match, which must be seen
      wait_room(1000);
      other.paths = 2;
      set_cfg(161, other);
      cfg.paths = 3;
      set_cfg(160, cfg);
      for (int t = 0; t < 3; t++) begin
        wait_room(2000);
        latent_traffic(160, 0, 1, 1, next_number, 16, cycle + 5, 60.0);
        next_number -= 16;
        latent_traffic(161, 2, 3, 1, next_number, 16, cycle + 5, 60.0);
        wait_drain();
        wait_sweep();
      end
      check(m_state[160].latent_error && !m_state[161].latent_error,
            "model: latent errors differ from the path counts");
      read_stream(160, "two paths configured as three");
      read_stream(161, "back to two paths");
    endtask

    // Random

    function frer_cfg_t random_cfg();
      frer_cfg_t cfg;
      int unsigned roll;
      cfg = frer_cfg_t'({$urandom, $urandom, $urandom, $urandom});
      roll = $urandom_range(99);
      cfg.mode = roll < 10 ? MODE_OFF : roll < 30 ? MODE_GENERATE : MODE_RECOVER;
      cfg.history = HIST_LEN_W'($urandom_range(HISTORY_MIN, HISTORY_MAX));
      if ($urandom_range(3) == 0) cfg.history = HIST_LEN_W'($urandom_range(2, 4));
      cfg.paths = PATHS_W'($urandom_range(2, PORTS));
      cfg.reset_ticks = TICKS_W'($urandom_range(1, 6));
      cfg.latent_en = $urandom_range(2) == 0;
      cfg.latent_test_ticks = TICKS_W'($urandom_range(1, 4));
      cfg.latent_reset_ticks = TICKS_W'($urandom_range(1, 6));
      cfg.latent_diff = $urandom_range(0, 12);
      if ($urandom_range(9) == 0) cfg.mode = MODE_RESERVED;
      if ($urandom_range(9) == 0) cfg.history = HIST_LEN_W'($urandom);
      return cfg;
    endfunction

    task t_random();
      int unsigned handles[$];
      int unsigned next_number[int];
      int unsigned rounds;
      int unsigned commands;
      bench_start($sformatf("frer_random seed %0d", seed));

      // Traffic bursts after a sweep window can hold a request back for hundreds of cycles
      quiet_lead = 1000;
      set_ticks($urandom_range(10_000, 20_000), 1);

      // Streams
      for (int i = 0; i < 16; i++) begin
        int unsigned h;
        frer_cfg_t cfg;
        h = $urandom_range(STREAMS - 1);
        if (used[h]) continue;
        handles.push_back(h);
        next_number[h] = $urandom_range(1) ? $urandom_range(65_535) : 65_535 - $urandom_range(40);
        cfg = random_cfg();
        if (cfg.mode == MODE_RESERVED) cfg.mode = MODE_RECOVER;
        if (!ref_cfg_legal(cfg, PORTS)) cfg.history = 8;
        set_cfg(h, cfg);
        note($sformatf("random: stream %0d mode %0d algorithm %0d history %0d paths %0d latent %0d",
                       h, m_cfg[h].mode, m_cfg[h].alg, m_cfg[h].history, m_cfg[h].paths,
                       m_cfg[h].latent_en));
      end

      rounds = 14;
      for (int r = 0; r < rounds; r++) begin
        int unsigned active;
        note($sformatf("random round %0d", r));
        wait_window_clear();
        active = $urandom_range(2, 6);
        for (int a = 0; a < active; a++) begin
          int unsigned h;
          int unsigned paths;
          int unsigned count;
          int unsigned base_port;
          real gap;
          longint start;
          h = handles[$urandom_range(handles.size() - 1)];
          paths = $urandom_range(1, 4);
          count = $urandom_range(20, 80);
          gap = real'($urandom_range(12 * paths, 160));
          start = cycle + $urandom_range(5, 300);
          base_port = $urandom_range(PORTS - 1);
          for (int i = 0; i < paths; i++) begin
            longint skew;
            int unsigned loss;
            int unsigned reorder;
            int unsigned dup;
            skew = longint'($urandom_range(0, (m_cfg[h].history > 2 ? m_cfg[h].history - 2 : 0)))
                * longint'(gap) + $urandom_range(7);
            loss = $urandom_range(2) == 0 ? $urandom_range(30) : 0;
            reorder = $urandom_range(2) == 0 ? $urandom_range(30) : 0;
            dup = $urandom_range(3) == 0 ? $urandom_range(15) : 0;
            plan_path((base_port + i) % PORTS, h, 16'(next_number[h]), count, start, gap, skew,
                      loss, reorder, dup);
            note($sformatf({"random: stream %0d port %0d numbers %0d to %0d, gap %0d skew %0d, ",
                            "loss %0d%% reorder %0d%% duplicates %0d%%"}, h,
                           (base_port + i) % PORTS, next_number[h],
                           16'(next_number[h] + count - 1),
                           int'(gap), skew, loss, reorder, dup));
          end
          if ($urandom_range(4) == 0)
            for (int k = 0; k < 5; k++)
              port_send($urandom_range(PORTS - 1), h, 1'b0, 16'($urandom), start + 37 * k);
          if ($urandom_range(5) == 0) next_number[h] = $urandom_range(65_535);
          else next_number[h] += count;
        end

        // Occasional babbler and frames of unused streams
        if ($urandom_range(3) == 0) begin
          int unsigned p;
          p = $urandom_range(PORTS - 1);
          port_babble(p, 1, $urandom_range(2), handles[$urandom_range(handles.size() - 1)],
                      16'($urandom), $urandom_range(1, 3000), LINE_RATE_GAP);
          wait_cycles($urandom_range(2000, 6000));
          port_babble(p, 0, 0, 0, 0, 0, LINE_RATE_GAP);
        end
        if ($urandom_range(3) == 0)
          port_send($urandom_range(PORTS - 1), $urandom_range(STREAMS - 1), 1'($urandom),
                    16'($urandom), cycle + 50);

        // Commands in traffic, or after it
        if ($urandom_range(1) == 0) wait_drain();
        else wait_cycles($urandom_range(200, 2000));
        commands = $urandom_range(1, 4);
        for (int c = 0; c < commands; c++) begin
          int unsigned h;
          int unsigned op;
          h = handles[$urandom_range(handles.size() - 1)];
          op = $urandom_range(1, 6);
          case (op)
            1: set_cfg(h, random_cfg());
            2: run_cmd(CMD_RESET_GEN, h, "reset generation");
            3: run_cmd(CMD_RESET_RCVY, h, "reset recovery");
            4: run_cmd(CMD_CLEAR_CNT, h, "clear counters");
            5: read_stream(h, "random read");
            default: begin
              frer_cfg_t cfg;
              cfg = m_cfg[h];
              cfg.split_mask = 8'($urandom);
              cfg.latent_diff = $urandom_range(20);
              set_cfg(h, cfg);
            end
          endcase
        end
        read_used($sformatf("round %0d", r));
        wait_drain();
        if ($urandom_range(2) == 0) begin
          wait_cycles($urandom_range(5000, 20_000));
        end
      end
      check(answers > 200, $sformatf("random test answered only %0d frames", answers));

      // Report what the run reached
      begin
        longint totals[COUNTERS];
        longint reasons[8];
        foreach (totals[i]) totals[i] = counter_totals[i];
        foreach (reasons[i]) reasons[i] = 0;
        for (int s = 0; s < STREAMS; s++)
          for (int r = 0; r < 8; r++) reasons[r] += reason_seen[s][r];
        note($sformatf({"random: counters passed %0d discarded %0d out of order %0d ",
                        "rogue %0d lost %0d"},
                       totals[CNT_PASSED], totals[CNT_DISCARDED], totals[CNT_OUT_OF_ORDER],
                       totals[CNT_ROGUE], totals[CNT_LOST]));
        note($sformatf("random: tagless %0d resets %0d latent resets %0d latent errors %0d",
                       totals[CNT_TAGLESS], totals[CNT_RESETS], totals[CNT_LATENT_RESETS],
                       m_latent_fails));
        note($sformatf({"random: answers off %0d generated %0d passed %0d tagless %0d/%0d ",
                        "duplicate %0d rogue %0d"},
                       reasons[RSN_OFF], reasons[RSN_GENERATED], reasons[RSN_PASSED],
                       reasons[RSN_TAGLESS_PASS], reasons[RSN_TAGLESS_DROP], reasons[RSN_DUPLICATE],
                       reasons[RSN_ROGUE]));
      end
      report_stimulus();
    endtask

    // Arbiter turn

    // Wait of a source from its first waiting cycle to its issue
    function int unsigned wait_bound();
      return 8 * (PORTS + 1) + 7;
    endfunction

    // Read commands on one stream, each written as soon as STATUS.CMD_BUSY shows the one
    // before written back, until the stop cycle, returning the issue cycles
    task command_loop(int unsigned handle, longint stop, inout longint issues[$],
                      output longint longest);
      logic [31:0] status;
      logic [31:0] word;
      logic [31:0] expected;
      longint written;
      longint issue;
      int unsigned polls;
      int unsigned waited;
      longest = 0;
      apb_pace(0, 4'hf);
      apb_write(FA_CMD, {16'd0, 8'(handle), 5'd0, 3'(CMD_READ)}, "read in traffic");
      while (cmd_pending) begin
        written = cmd_write_cycle;

        // Poll until the command has written back
        polls = 0;
        do begin
          apb_read(FA_STATUS, status, "STATUS");
          polls++;
        end while (status[1] && polls < 200);
        if (status[1]) begin
          fail($sformatf("STATUS.CMD_BUSY still set %0d polls after the CMD write", polls));
          break;
        end

        // Take the completion the monitor saw on o_irq
        waited = 0;
        while (cmd_pending && waited < 8) begin
          wait_cycles(1);
          waited++;
        end
        if (cmd_pending) begin
          fail("STATUS.CMD_BUSY clear without the CMD_DONE interrupt");
          break;
        end
        issue = cmd_done_cycle - OP_ANSWER_LAG;
        issues.push_back(issue);
        if (issue - written > longest) longest = issue - written;
        if (issue - written > wait_bound())
          fail($sformatf("command waited %0d cycles from cycle %0d, bound %0d", issue - written,
                         written, wait_bound()));
        expected = rb_expect[CFG_WORDS+2];
        if (cycle >= stop) begin
          apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE), "IRQ_STATUS");
          break;
        end

        // Write the next command, then clear the interrupt of the last one before the next
        // sets it, and check the last read's GEN_SEQ against the answers around it
        apb_write(FA_CMD, {16'd0, 8'(handle), 5'd0, 3'(CMD_READ)}, "read in traffic");
        apb_write(FA_IRQ_STATUS, 32'(1 << IRQ_CMD_DONE), "IRQ_STATUS");
        apb_read(FA_RB + 12'(4 * (CFG_WORDS + 2)), word, "RB6");
        if (word !== expected)
          fail($sformatf("read in traffic: RB6 0x%08h, model 0x%08h at the read", word, expected));
      end
      apb_pace(1, 4'hf);
    endtask

    // Back-to-back requests, channel p on streams[p], optionally with the read loop on one
    // stream, then the answer order, channel gaps and stream issue spacing of the run
    task turn_load(int unsigned streams[$], int command_stream, longint cycles, string what);
      longint start;
      longint stop;
      longint command_issues[$];
      longint command_wait;
      logic [15:0] next_seq[int];
      longint issues[int][$];
      longint last_answer[PORTS];
      longint longest_gap[PORTS];
      int unsigned channel_answers[PORTS];
      longint closest[int];
      bit order_ok[int];
      note($sformatf("%s: %0d cycles of back-to-back requests", what, cycles));

      // Set the budgets from the wait bound
      clear_tallies();
      log_answers = 1;
      latency_budget = wait_bound() + 1 + OP_ANSWER_LAG;
      ready_low_budget = wait_bound() + 1;
      max_latency = 0;
      max_ready_low = 0;
      foreach (streams[p]) next_seq[streams[p]] = m_state[streams[p]].gen_seq;
      if (command_stream >= 0) next_seq[command_stream] = m_state[command_stream].gen_seq;

      // Load the channels and the command port
      start = cycle;
      stop = cycle + cycles;
      foreach (streams[p]) port_babble(p, 1, 2, streams[p], 16'd0, 1, 1.0);
      command_wait = -1;
      if (command_stream >= 0) command_loop(command_stream, stop, command_issues, command_wait);
      else wait_cycles(cycles);
      foreach (streams[p]) port_babble(p, 0, 2, streams[p], 16'd0, 1, 1.0);
      wait_drain();
      log_answers = 0;
      latency_budget = 0;
      ready_low_budget = 0;

      // Tally the answers per channel and per stream
      for (int p = 0; p < PORTS; p++) begin
        last_answer[p] = start;
        longest_gap[p] = 0;
        channel_answers[p] = 0;
      end
      foreach (next_seq[s]) order_ok[s] = 1;
      foreach (answer_log[i]) begin
        answer_log_t entry;
        int unsigned p;
        entry = answer_log[i];
        p = entry.port;
        if (entry.at - last_answer[p] > longest_gap[p]) longest_gap[p] = entry.at - last_answer[p];
        last_answer[p] = entry.at;
        channel_answers[p]++;
        issues[entry.stream].push_back(entry.at - OP_ANSWER_LAG);
        if (!next_seq.exists(entry.stream)) continue;
        if (entry.answer.seq !== next_seq[entry.stream] && order_ok[entry.stream]) begin
          fail($sformatf("%s: stream %0d answer at cycle %0d carries %0d, expected %0d", what,
                         entry.stream, entry.at, entry.answer.seq, next_seq[entry.stream]));
          order_ok[entry.stream] = 0;
        end
        next_seq[entry.stream] = entry.answer.seq + 16'd1;
      end
      foreach (command_issues[i]) issues[command_stream].push_back(command_issues[i]);

      // Check that every loaded channel is answered at least once every LATENCY_ANY cycles
      foreach (streams[p]) begin
        check(channel_answers[p] > cycles / LATENCY_ANY,
              $sformatf("%s: channel %0d answered %0d times in %0d cycles", what, p,
                        channel_answers[p], cycles));
        check(longest_gap[p] <= LATENCY_ANY,
              $sformatf("%s: channel %0d went %0d cycles without an answer", what, p,
                        longest_gap[p]));
        note($sformatf("%s: channel %0d on stream %0d, %0d answers, longest gap %0d", what, p,
                       streams[p], channel_answers[p], longest_gap[p]));
      end

      // Check that issues on one stream are at least OP_WRITE_LAG + 1 cycles apart
      foreach (issues[s]) begin
        issues[s].sort();
        closest[s] = -1;
        for (int i = 1; i < issues[s].size(); i++) begin
          longint spacing;
          spacing = issues[s][i] - issues[s][i-1];
          if (closest[s] < 0 || spacing < closest[s]) closest[s] = spacing;
          if (spacing < OP_WRITE_LAG + 1)
            fail($sformatf("%s: stream %0d issues in cycles %0d and %0d", what, s,
                           issues[s][i-1], issues[s][i]));
        end
        note($sformatf("%s: stream %0d, %0d issues, closest %0d cycles apart, numbers in order %0d",
                       what, s, issues[s].size(), closest[s], order_ok.exists(s) && order_ok[s]));
      end
      if (command_stream >= 0) begin
        check(command_issues.size() > 2, $sformatf("%s: only %0d commands ran", what,
                                                   command_issues.size()));
        note($sformatf("%s: %0d read commands, longest wait %0d cycles", what,
                       command_issues.size(), command_wait));
      end
      note($sformatf("%s: largest latency %0d (budget %0d), longest ready low %0d (budget %0d)",
                     what, max_latency, wait_bound() + 1 + OP_ANSWER_LAG, max_ready_low,
                     wait_bound() + 1));
    endtask

    task t_arb_turn();
      int unsigned streams[$];
      bench_start("frer_arb_turn");
      quiet_enable = 0;
      if (PORTS >= 3) begin
        apb_write(FA_CTRL, 0, "CTRL");
        set_cfg(1, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'h0f, 8'h03));
        set_cfg(2, make_cfg(MODE_GENERATE, ALG_MATCH, 0, 0, 8'hf0, 8'h30));

        // Load channels 0 and 1 on one stream and channel 2 on another
        streams = '{1, 1, 2};
        turn_load(streams, -1, 3000, "two channels on one stream");

        // Load every channel and the read command on one stream
        streams.delete();
        for (int p = 0; p < PORTS; p++) streams.push_back(1);
        turn_load(streams, 1, 3000, "every channel on one stream");
        read_stream(1, "after the turn test");
        read_stream(2, "after the turn test");
      end else begin
        set_cfg(0, make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'h03, 8'h01));
        set_ticks(TICK_CYCLES_MIN, 1);

        // Load both channels and the read command on stream 0, with sweeps at the shortest period
        streams = '{0, 0};
        turn_load(streams, 0, 20_000, "both channels on one stream");
        check(sweeps_applied >= 4, $sformatf("only %0d ticks in the run", sweeps_applied));
        apb_expect(FA_STATUS, 0, 32'h8, "STATUS.OVERRUN");
        apb_expect(FA_IRQ_STATUS, 0, 32'h4, "IRQ_STATUS.OVERRUN");
        read_stream(0, "after the turn test");
      end
      report_stimulus();
    endtask

    // Latent error interrupt

    // Read IRQ_STATUS back to back from before the next tick until LATENT is set, with the
    // setup cycles of the given parity from the walk's end. Every read also checks o_irq in
    // the cycle after its setup cycle.
    task poll_latent(int parity, output longint clear_read, output longint set_read);
      logic [31:0] status;
      longint tick;
      longint setup;
      tick = tick_next;
      clear_read = -1;
      set_read = -1;
      while (cycle < tick - 24) wait_cycles(1);
      if ((cycle - init_done_cycle) % 2 != parity) wait_cycles(1);
      apb_pace(0, 4'hf);
      while (set_read < 0 && cycle < tick + SWEEP_MAX) begin
        logic expected_irq;
        setup = cycle;
        apb_read(FA_IRQ_STATUS, status, "IRQ_STATUS");
        if (status[IRQ_LATENT]) set_read = setup;
        else clear_read = setup;
        expected_irq = |(status[IRQ_BITS-1:0] & m_irq_enable[IRQ_BITS-1:0]);
        if (!irq_log.exists(setup + 1) || irq_log[setup+1] !== expected_irq)
          fail($sformatf("o_irq in cycle %0d is not IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h of %0d",
                         setup + 1, status, m_irq_enable, setup));
      end
      apb_pace(1, 4'hf);
      if (set_read < 0)
        fail($sformatf("IRQ_STATUS.LATENT not set by the tick of cycle %0d", tick));
      else if (clear_read != set_read - 2) fail("IRQ_STATUS.LATENT set before the reads began");
      else note($sformatf("IRQ_STATUS.LATENT clear at cycle %0d, set at %0d, tick at %0d",
                          clear_read, set_read, tick));
    endtask

    // Wait for the model's sweep, then check the failed streams and LATENT_STREAM
    task latent_seen(int unsigned handle);
      int unsigned sweep;
      bit found;
      sweep = sweeps_applied;
      wait_sweep();
      found = 0;
      foreach (latent_fail_sweep[i])
        if (latent_fail_sweep[i] == sweep && latent_fail_stream[i] == handle) found = 1;
      check(found, $sformatf("model: no latent error of stream %0d at sweep %0d", handle, sweep));
      apb_expect(FA_LATENT_STREAM, {24'd0, m_latent_stream}, 32'hff, "LATENT_STREAM");
      check(m_latent_stream == 8'(handle),
            $sformatf("model: LATENT_STREAM %0d, expected the last failed stream %0d",
                      m_latent_stream, handle));
    endtask

    // Write a register and check o_irq one and two cycles after the setup cycle
    task irq_write(logic [11:0] addr, logic [31:0] data, logic irq_next, logic irq_later,
                   string what);
      longint setup;
      setup = cycle;
      apb_write(addr, data, what);
      wait_cycles(2);
      if (irq_log[setup+1] !== irq_next || irq_log[setup+2] !== irq_later)
        fail($sformatf("%s with setup in cycle %0d: o_irq %b then %b, expected %b then %b",
                       what, setup, irq_log[setup+1], irq_log[setup+2], irq_next, irq_later));
      else note($sformatf("%s: o_irq %b then %b", what, irq_next, irq_later));
    endtask

    task t_latent_irq();
      frer_cfg_t cfg;
      int unsigned first;
      int unsigned last;
      longint clear_read;
      longint set_read;
      longint rise;
      int lag_low;
      int lag_high;
      bench_start("frer_latent_irq");
      first = stream_handle(5);
      last = stream_handle(9);
      set_ticks(8000, 1);

      // Configure a test at every visit, no reset soon, and a tolerance that one path exceeds
      cfg = with_latent(make_cfg(MODE_RECOVER, ALG_VECTOR, 16, 2), 1, 65_535, 4);
      set_cfg(first, cfg);
      set_cfg(last, cfg);
      irq_watch = 1;

      // Send one path alone on both streams
      wait_room(2000);
      plan_path(0, first, 16'd0, 20, cycle + 5, 60.0, 0);
      plan_path(1 % PORTS, last, 16'd0, 20, cycle + 35, 60.0, 0);
      wait_drain();

      // Check that LATENT keeps o_irq low while disabled, and that the enable raises it
      poll_latent(0, clear_read, set_read);
      latent_seen(last);
      irq_write(FA_IRQ_ENABLE, 32'((1 << IRQ_CMD_DONE) | (1 << IRQ_LATENT)), 1'b0, 1'b1,
                "IRQ_ENABLE.LATENT with LATENT set");
      irq_write(FA_IRQ_STATUS, 32'(1 << IRQ_LATENT), 1'b1, 1'b0, "IRQ_STATUS.LATENT clear");

      // o_irq rises one cycle after LATENT is set. Each poll places the set cycle in one of
      // two cycles, so the reads alternate their parity to pin the lag down.
      lag_low = -100;
      lag_high = 100;
      for (int e = 0; e < 4; e++) begin
        poll_latent(e % 2, clear_read, set_read);
        rise = -1;
        for (longint c = clear_read + 1; c <= set_read + 4 && rise < 0; c++)
          if (irq_log.exists(c) && irq_log[c] === 1'b1) rise = c;
        if (set_read < 0 || rise < 0) begin
          fail("o_irq did not rise after IRQ_STATUS.LATENT was set");
        end else begin
          if (rise - set_read > lag_low) lag_low = rise - set_read;
          if (rise - set_read + 1 < lag_high) lag_high = rise - set_read + 1;
          note($sformatf("o_irq rose in cycle %0d, LATENT set in cycle %0d or %0d", rise,
                         set_read - 1, set_read));
        end
        latent_seen(last);
        irq_write(FA_IRQ_STATUS, 32'(1 << IRQ_LATENT), 1'b1, 1'b0, "IRQ_STATUS.LATENT clear");
        apb_expect(FA_IRQ_STATUS, 0, 32'h2, "IRQ_STATUS.LATENT after the clear");
      end
      if (lag_low == 1 && lag_high == 1) note("o_irq rises exactly one cycle after LATENT");
      else fail($sformatf("o_irq rises %0d to %0d cycles after LATENT, expected exactly 1",
                          lag_low, lag_high));

      // Leave the interrupt disabled, since the stream fails at every later tick
      apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE), "IRQ_ENABLE");
      check(m_state[first].latent_error && m_state[last].latent_error,
            "model: latent errors missing");
    endtask

    // Size register

    // Give the value that the specification gives for this size
    function logic [31:0] sizes_expected();
      return {8'd32, 16'(STREAMS), 8'(PORTS)};
    endfunction

    // Read SIZES and compare it with the bench's parameters
    task sizes_read(string what, output logic [31:0] value);
      logic err;
      int unsigned waits;
      apb_access(0, FA_SIZES, 0, value, err, waits);
      if (err || waits != 0 || value !== sizes_expected())
        fail($sformatf("%s: SIZES 0x%08h error %b waits %0d, expected 0x%08h", what, value, err,
                       waits, sizes_expected()));
      else note($sformatf("%s: SIZES 0x%08h, PORTS %0d STREAMS %0d HISTORY_MAX %0d", what, value,
                          value[7:0], value[23:8], value[31:24]));
    endtask

    task t_sizes();
      logic [31:0] value;
      logic [31:0] data;
      logic err;
      int unsigned waits;
      int unsigned ports;
      int unsigned streams;
      int unsigned history;
      frer_cfg_t cfg;
      bench_start("frer_sizes");

      // Check the value of the specification's two sizes
      if (PORTS == 8 && STREAMS == 256)
        check(sizes_expected() == 32'h2001_0008, "SIZES of the full size differs from 0x2001_0008");
      if (PORTS == 2 && STREAMS == 16)
        check(sizes_expected() == 32'h2000_1002, "SIZES of 2 ports and 16 streams differs from 0x2000_1002");
      sizes_read("after the walk", value);

      // Refuse writes, ADDR with every strobe and STRB with fewer
      apb_write(FA_SIZES, ~sizes_expected(), "SIZES inverted");
      apb_write(FA_SIZES, 32'h0, "SIZES zero");
      apb_expect(FA_APB_ERR, FERR_ADDR, 32'hf, "APB_ERR after a write of SIZES");
      for (int i = 0; i < 4; i++) begin
        logic [3:0] strobe;
        strobe = (i == 0) ? 4'h1 : (i == 1) ? 4'h7 : (i == 2) ? 4'he : 4'h0;
        apb_pace(1, strobe);
        apb_write(FA_SIZES, 32'hffff_ffff, $sformatf("SIZES with strobes 0x%0h", strobe));
        apb_pace(1, 4'hf);
        apb_expect(FA_APB_ERR, FERR_STRB, 32'hf, "APB_ERR after a partial write of SIZES");
      end
      sizes_read("after the refused writes", value);
      apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE), "IRQ_ENABLE");
      apb_expect(FA_APB_ERR, FERR_STRB, 32'hf, "APB_ERR after an accepted write");

      // Configure the last handle with the largest path count and history it gives
      ports = value[7:0];
      streams = value[23:8];
      history = value[31:24];
      cfg = make_cfg(MODE_RECOVER, ALG_VECTOR, history, ports);
      set_cfg(streams - 1, cfg);
      read_stream(streams - 1, "largest sizes");
      port_send(0, streams - 1, 1'b1, 16'd7, cycle);
      port_send(ports - 1, streams - 1, 1'b1, 16'd7 + 16'(history - 1), cycle + 20);
      wait_drain();
      expect_count(reason_seen[streams-1][RSN_PASSED], 2, "frames of the last handle passed");

      // Refuse one above each size
      cfg.paths = PATHS_W'(ports + 1);
      stage_cfg(cfg);
      apb_write(FA_CMD, {16'd0, 8'(streams - 1), 5'd0, 3'(CMD_WRITE_CFG)}, "paths above PORTS");
      cfg.paths = PATHS_W'(ports);
      cfg.history = HIST_LEN_W'(history + 1);
      stage_cfg(cfg);
      apb_write(FA_CMD, {16'd0, 8'(streams - 1), 5'd0, 3'(CMD_WRITE_CFG)},
                "history above HISTORY_MAX");
      if (streams < 256)
        apb_write(FA_CMD, {16'd0, 8'(streams), 5'd0, 3'(CMD_READ)}, "read of handle STREAMS");
      read_stream(streams - 1, "after the refused commands");

      // Read it in the walk after a reset, and after the walk
      apply_reset(4, 0);
      apb_access(0, FA_SIZES, 0, data, err, waits);
      check(!init_done, "walk ended before the first read");
      check(!err && data === sizes_expected(),
            $sformatf("SIZES in the walk 0x%08h error %b, expected 0x%08h", data, err,
                      sizes_expected()));
      note($sformatf("in the walk: SIZES 0x%08h", data));
      wait_init();
      sizes_read("after a reset", value);
      apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE), "IRQ_ENABLE");
    endtask

    // Vector window edges

    // Return the directed value on seed 1 and a draw from lo to hi on any other
    function int unsigned draw(string what, int unsigned directed, int unsigned lo,
                               int unsigned hi);
      return drawn(what, seed == 1 ? directed : $urandom_range(lo, hi));
    endfunction

    // Send frames at both edges of the window of one vector stream, one port after the
    // other: the first number B, B-(H-1) unseen, B-(H-1) again, B-H, B+(H-1), B+(H-1)+H, B+(H-1)
    task edge_frames(int unsigned stream, int unsigned history, logic [15:0] first,
                     int unsigned p);
      logic [15:0] numbers[7];
      frer_reason_e reasons[7];
      numbers = '{first, first - 16'(history - 1), first - 16'(history - 1), first - 16'(history),
                  first + 16'(history - 1), first + 16'(2 * history - 1), first + 16'(history - 1)};
      reasons = '{RSN_PASSED, RSN_PASSED, RSN_DUPLICATE, RSN_ROGUE, RSN_PASSED, RSN_ROGUE,
                  RSN_DUPLICATE};
      set_cfg(stream, make_cfg(MODE_RECOVER, ALG_VECTOR, history, 2));
      clear_tallies();
      log_answers = 1;
      foreach (numbers[i]) port_send((p + i) % PORTS, stream, 1'b1, numbers[i], cycle + 5 + 30 * i);
      wait_drain();
      log_answers = 0;
      expect_count(answer_log.size(), 7, $sformatf("answers of stream %0d", stream));
      foreach (answer_log[i]) begin
        if (i >= 7) break;
        check(answer_log[i].seq == numbers[i] && answer_log[i].answer.reason == reasons[i],
              $sformatf("history %0d frame %0d number %0d: reason %0d, expected %0d", history, i,
                        answer_log[i].seq, answer_log[i].answer.reason, reasons[i]));
      end

      // Check the counts of the vector table, where no number behind the first one is lost
      expect_count(m_cnt[stream][CNT_PASSED], 3, $sformatf("history %0d passed", history));
      expect_count(m_cnt[stream][CNT_DISCARDED], 2, $sformatf("history %0d discarded", history));
      expect_count(m_cnt[stream][CNT_ROGUE], 2, $sformatf("history %0d rogue", history));
      expect_count(m_cnt[stream][CNT_OUT_OF_ORDER], history == 2 ? 1 : 2,
                   $sformatf("history %0d out of order", history));
      expect_count(m_cnt[stream][CNT_LOST], 0, $sformatf("history %0d lost", history));
      read_stream(stream, $sformatf("history %0d edges", history));
    endtask

    task t_history_edges();
      int unsigned middle;
      bench_start("frer_history_edges");
      apb_write(FA_CTRL, 0, "CTRL");

      // Run the shortest and longest history across the wrap, and one between
      edge_frames(stream_handle(170), 2, 16'(draw("short_first", 0, 0, 65_535)), 0);
      edge_frames(stream_handle(171), HISTORY_MAX,
                  16'(draw("long_first", 65_530, 0, 65_535)), 1);
      middle = draw("middle_history", 8, 3, HISTORY_MAX - 1);
      edge_frames(stream_handle(172), middle, 16'(draw("middle_first", 40_000, 0, 65_535)), 0);
    endtask

    // History read back after a write into generate mode with a shorter HISTORY
    task t_history_shrink();
      int unsigned stream;
      logic [31:0] history_word;
      longint start;
      bench_start("frer_history_shrink");
      apb_write(FA_CTRL, 0, "CTRL");
      stream = stream_handle(180);

      // Pass 40 numbers over two paths with a history of 28
      set_cfg(stream, make_cfg(MODE_RECOVER, ALG_VECTOR, 28, 2));
      start = cycle + 20;
      plan_paths(stream, '{0, 1}, '{0, 17}, 16'd1000, 40, start, 40.0);
      wait_drain();
      expect_once(stream, 16'd1000, 40, 1, "history 28");
      note($sformatf("model history after 40 numbers 0x%08h", m_state[stream].history));
      read_stream(stream, "recover mode, history 28");

      // Narrow the history in generate mode, which keeps the recovery state
      set_cfg(stream, make_cfg(MODE_GENERATE, ALG_VECTOR, 8, 2));
      history_word = ref_state_view(m_cfg[stream], m_state[stream]).history;
      note($sformatf("model RB5 with HISTORY 8 in generate mode 0x%08h", history_word));
      check(history_word == 32'h0000_00ff,
            $sformatf("model RB5 0x%08h, the eight bits below HISTORY expected", history_word));
      read_stream(stream, "generate mode, history 8");

      // Widen it again, and the kept bits read back
      set_cfg(stream, make_cfg(MODE_GENERATE, ALG_VECTOR, 28, 2));
      read_stream(stream, "generate mode, history 28");

      // Off mode with no history at all
      set_cfg(stream, make_cfg(MODE_OFF, ALG_VECTOR, 0, 2));
      read_stream(stream, "off mode, history 0");
    endtask

    // Every channel requesting in every cycle that it is ready, at the shortest tick period.
    // The sweep then waits for every channel at each of its issues, so it runs past the next
    // tick, which must be counted as an overrun and lose no request.
    task t_overrun_full_load();
      longint sweep;
      longint stop;
      longint answers_before;
      int unsigned sent_before[PORTS];
      int unsigned sent_total;
      int unsigned frames;
      logic [31:0] digest;
      logic [31:0] status;
      longint round;
      bench_start("frer_overrun_full_load");
      quiet_enable = 0;
      apb_write(FA_CTRL, 0, "CTRL");

      // One generate stream per channel, which a sweep visit leaves unchanged
      for (int p = 0; p < PORTS; p++)
        set_cfg(stream_handle(200 + p), make_cfg(MODE_GENERATE, ALG_VECTOR, 0, 0, 8'h0f, 8'h03));

      // Saturate every channel
      answers_before = answers;
      for (int p = 0; p < PORTS; p++) begin
        port_tally(p, frames, digest);
        sent_before[p] = frames;
        port_babble(p, 1, 1, stream_handle(200 + p), 16'(100 * p), 1, 1.0);
      end
      wait_cycles(200);
      apb_expect(FA_STATUS, 0, 32'h8, "STATUS.OVERRUN before the ticks");
      set_ticks(TICK_CYCLES_MIN, 1);

      // A source waits a round of every other busy source, two cycles an issue
      round = 2 * (PORTS + 1);
      note($sformatf("sweep of %0d streams needs at least %0d cycles at this load, ticks every %0d",
                     STREAMS, round * STREAMS, TICK_CYCLES_MIN));
      measure_sweep(sweep);
      if (sweep >= 0) note($sformatf("first sweep at full load took %0d cycles from its tick", sweep));
      if (round * STREAMS > TICK_CYCLES_MIN) m_overrun = 1;
      stop = tick_next + 6 * longint'(TICK_CYCLES_MIN);
      while (cycle < stop) wait_cycles(1);

      // Stop, drain and count
      for (int p = 0; p < PORTS; p++) port_babble(p, 0, 1, stream_handle(200 + p), 0, 1, 1.0);
      wait_drain();
      sent_total = 0;
      for (int p = 0; p < PORTS; p++) begin
        port_tally(p, frames, digest);
        sent_total += frames - sent_before[p];
      end
      note($sformatf("%0d requests sent, %0d answered", sent_total, answers - answers_before));
      check(answers - answers_before == longint'(sent_total),
            $sformatf("%0d requests sent, %0d answered", sent_total, answers - answers_before));
      apb_read(FA_STATUS, status, "STATUS");
      note($sformatf("STATUS 0x%08h after the load", status));
      apb_expect(FA_STATUS, {28'd0, m_overrun, 3'b000}, 32'h8, "STATUS.OVERRUN");
      apb_expect(FA_IRQ_STATUS, {29'd0, m_overrun, 2'b00}, 32'h4, "IRQ_STATUS.OVERRUN");
      m_irq_status[IRQ_OVERRUN] = m_overrun;
      set_ticks(TICK_CYCLES_RESET, 0);
      wait_cycles(SWEEP_MAX + quiet_lead);
    endtask

    // Run the test of the given name
    task dispatch(string name, output bit found);
      found = 1;
      case (name)
        "frer_generate_split": t_generate_split();
        "frer_vector_paths": t_vector_paths();
        "frer_vector_loss_reorder": t_vector_loss_reorder();
        "frer_match": t_match();
        "frer_rogue_outage": t_rogue_outage();
        "frer_tagless_unconfigured": t_tagless_unconfigured();
        "frer_same_cycle": t_same_cycle();
        "frer_babble": t_babble();
        "frer_latent_error": t_latent_error();
        "frer_cmd_midtraffic": t_cmd_midtraffic();
        "frer_reset_midtraffic": t_reset_midtraffic();
        "frer_perf": t_perf();
        "frer_first_frame": t_first_frame();
        "frer_config_ranges": t_config_ranges();
        "frer_latent_after_clear": t_latent_after_clear();
        "frer_random": t_random();
        "frer_arb_turn": t_arb_turn();
        "frer_latent_irq": t_latent_irq();
        "frer_sizes": t_sizes();
        "frer_history_edges": t_history_edges();
        "frer_history_shrink": t_history_shrink();
        "frer_overrun_full_load": t_overrun_full_load();
        default: found = 0;
      endcase
    endtask

  endclass
