// Frames across a switch

// Test code computes in 32-bit integers and passes narrow constants to wide arguments.
/* verilator lint_off WIDTHEXPAND */

  // Compare the counters and the state word of a stream with the monitor's count
  task automatic expect_stream_counters(int unsigned i, string what);
    bench_write(A_RB_ADDR, {4'(RB_COUNTERS), 4'd0, 12'd0, 12'(i)});
    for (int k = 0; k < 7; k++)
      bench_expect(A_RB_DATA + 16'(4 * k), counters[i][k], '1,
                   $sformatf("%s: stream %0d counter %0d", what, i, k));
    bench_expect(A_RB_DATA + 16'd28,
                 {12'd0, 11'(counters[i][7]), blocked[i], 8'(violations[i] > 255 ? 255 : violations[i])},
                 32'h000F_FFFF, $sformatf("%s: stream %0d state", what, i));
  endtask

  // Wrapping window of A given to B by the new list, and a wrapping window of C removed by it
  task automatic test_frame_across_boundary();
    int unsigned blocker_bytes = 1522;
    int unsigned bytes_a;
    int unsigned bytes_b;
    int unsigned bytes_c;
    int unsigned blocker_slot;
    int unsigned slot_a;
    int unsigned slot_c;
    int unsigned slot_b_new;
    int unsigned slot_a_new;
    int unsigned hold_advance;
    int unsigned margin;
    longint skew[3];
    logic [127:0] boundary;
    bench_start(300_000);
    configure_ports();

    // Draw the frames, the blocker and the registers. E must cover the earliest slots of A and
    // C and wrap far enough that B, placed exactly at the old slot of A, releases in the new
    // hypercycle. C is no longer than A, so its slack is no smaller and A is placed first. The
    // margin keeps A and C in the decided stretch and after the step.
    bytes_a = draw("A bytes", 64, 64, 96);
    bytes_b = draw("B bytes", 64, 64, 96);
    bytes_c = draw("C bytes", 64, 64, bytes_a);
    blocker_slot = draw("E slot", 31_219, 31_212, 31_220);
    skew[0] = draw_skew(" of A");
    skew[1] = draw_skew(" of B");
    skew[2] = draw_skew(" of C");
    hold_advance = draw("HOLD_ADVANCE", 1024, 1280, 8192);
    margin = draw("SWITCH_MARGIN", 65_536, 16_384, 90_000);
    if (hold_advance != 1024) bench_write(A_HOLD_ADVANCE, hold_advance);
    if (margin != 65_536) bench_write(A_SWITCH_MARGIN, margin);
    slot_a = blocker_slot + window_len(blocker_bytes, 32'(model.cfg.start_guard)) - SLOTS;
    slot_c = slot_a + window_len(bytes_a, 32'(model.cfg.start_guard));
    slot_b_new = slot_a;
    slot_a_new = slot_a + window_len(bytes_b, 32'(model.cfg.start_guard));

    // Old list on port 2: blocker E over the boundary, A and C wrap behind it
    load_stream(0, 16'h0B00, 8'h04, 0, 7, 8000, bytes_a, 1, 7_990_000, 20_000);
    load_stream(2, 16'h0B02, 8'h04, 0, 6, 8000, bytes_c, 1, 7_991_000, 20_000);
    load_stream(3, 16'h0B03, 8'h04, 0, 7, 8000, blocker_bytes, 3,
                offset_for_slot(blocker_slot, blocker_bytes), bound_for(blocker_bytes, 0));
    commit_full(boundary_after(u_ptp.cycle, 250_000));
    wait_switch();
    note($sformatf("old list: E at slot %0d, A at slot %0d, C at slot %0d", model.rec_active[2][48],
                   model.rec_active[2][0], model.rec_active[2][32]));
    check(model.rec_active[2][48] == blocker_slot && model.rec_active[2][0] == slot_a
          && model.rec_active[2][32] == slot_c, "old windows not where the test placed them");

    // New list: B of class 7 takes the old slot of A ahead of it, C is removed
    load_stream(1, 16'h0B01, 8'h04, 0, 7, 8000, bytes_b, 2, offset_for_slot(slot_b_new, bytes_b),
                bound_for(bytes_b, 0));
    drop_stream(2);
    boundary = switch_ns + 128'(CYCLE_NS);
    commit_full(boundary);
    check(!switch_late, "switch expected late");
    note($sformatf("new list: E at slot %0d, B at slot %0d, A at slot %0d", model.rec_shadow[2][48],
                   model.rec_shadow[2][16], model.rec_shadow[2][0]));
    check(model.rec_shadow[2][16] == slot_b_new && model.rec_shadow[2][0] == slot_a_new,
          "new windows not where the test placed them");

    // Send A and C in the decided stretch under full preemptable queues, then B after the boundary
    step_to_position(7_900_000);
    note($sformatf("every preemptable queue kept full of %s frames", flood_text(flood_drawn(1522))));
    send_frame(0, 0, 7, bytes_a, boundary - 128'd10_000, skew[0]);
    send_frame(0, 2, 6, bytes_c, boundary - 128'd9_000, skew[2]);
    send_frame(0, 1, 7, bytes_b, boundary + 128'(offset_for_slot(slot_b_new, bytes_b)), skew[1]);
    wait_until_ns(boundary - 128'd1_000);
    check(switch_pending, "switch taken before the boundary");
    check(responses == 2, $sformatf("%0d responses before the boundary, expected 2", responses));
    wait_switch();
    wait_until_ns(boundary + 128'd20_000);

    // A and B each in their own window, C dropped as switched
    note($sformatf("A: %0d passed, C: %0d switched, B: %0d passed", counters[0][0], counters[2][7],
                   counters[1][0]));
    check(counters[0][0] == 1, "A did not pass");
    check(counters[1][0] == 1, "B did not pass");
    check(counters[2][7] == 1 && counters[2][0] == 0, "C not dropped as switched");
    check(stream_pops_port2(0, switch_cycle) == 1, "A did not start after the switch");
    check(stream_pops_port2(1, switch_cycle) == 1, "B did not start after the switch");
    check(stream_pops_port2(2, 0) == 0, "C started");
    note($sformatf("port 2: %0d pops, %0d discards, %0d late", g_port[PORT_ARM[2]].u_qm.pops,
                   g_port[PORT_ARM[2]].u_qm.discards, g_port[PORT_ARM[2]].u_qm.late_frames));
    expect_starts(2, "A and B");
    for (int i = 0; i < 3; i++) expect_stream_counters(i, "after the switch");
  endtask

  task automatic switch_frame_dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "switch_frame_across_boundary": test_frame_across_boundary();
      default: found = 0;
    endcase
  endtask
