// Tests for the synthesized netlist

  longint unsigned unknown_cycles;
  longint unsigned watched_cycles;
  string           first_unknown;

  // Name the first output of sag_top that holds X or Z, data outputs only while qualified
  function automatic string unknown_output();
    if ($isunknown(pready)) return "o_pready";
    if ($isunknown(pslverr)) return "o_pslverr";
    if ($isunknown(irq)) return "o_irq";
    if ($isunknown(gate_state)) return "o_gate_state";
    if ($isunknown(hold)) return "o_hold";
    if ($isunknown(cur_slot_valid)) return "o_cur_slot_valid";
    if ($isunknown(q_pop)) return "o_q_pop";
    if ($isunknown(tx_express)) return "o_tx_express";
    if ($isunknown(flt_req_ready)) return "o_flt_req_ready";
    if ($isunknown(flt_rsp_valid)) return "o_flt_rsp_valid";
    if (psel && penable && pready && !pwrite && $isunknown(prdata)) return "o_prdata";
    if (cur_slot_valid && $isunknown(cur_slot)) return "o_cur_slot";
    for (int p = 0; p < PORTS; p++)
      if (flt_rsp_valid[p] && $isunknown(flt_rsp[p])) return $sformatf("o_flt_rsp[%0d]", p);
    return "";
  endfunction

  // Watch every output from the first reset release on
  always @(negedge clk) begin
    string name;
    if (rst_n === 1'b1 && test_name == "reset_outputs_known") begin
      name = unknown_output();
      watched_cycles++;
      if (name != "") begin
        if (unknown_cycles == 0) begin
          first_unknown = name;
          note($sformatf("%s unknown, first time since reset", name));
        end
        unknown_cycles++;
      end
    end
  end

  // Outputs known after a reset from an unknown state, through reads and time sync
  task automatic test_reset_outputs_known();
    logic [31:0] value;
    bench_read(A_ID, value);
    check(!$isunknown(value), "ID read unknown");
    bench_read(A_STATUS, value);
    check(!$isunknown(value), "STATUS read unknown");
    bench_read(A_DESC, value);
    check(!$isunknown(value), "descriptor read unknown");
    wait_cycles(TIME_LEAD + RESYNC_CYCLES + 2_000);
    check(cur_slot_valid === 1'b1, "no valid slot after time sync");
    note($sformatf("outputs watched for %0d cycles after reset, %0d with an unknown bit",
                   watched_cycles, unknown_cycles));
    check(watched_cycles > STREAMS, "outputs not watched after reset");
    check(unknown_cycles == 0, $sformatf("%s unknown after reset", first_unknown));
  endtask

  task automatic gate_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "reset_outputs_known": test_reset_outputs_known();
      default: found = 0;
    endcase
  endtask
