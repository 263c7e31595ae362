// FRER reset values test

  // Register reset values of the specification
  localparam logic [31:0] SPEC_ID = 32'h4652_0100;
  localparam logic [31:0] SPEC_CTRL = 32'h1;
  localparam logic [31:0] SPEC_TICK_CYCLES = 32'd533_333;
  localparam logic [31:0] SPEC_STATUS_INIT_DONE = 32'h1;
  localparam logic [31:0] SPEC_SIZES = {8'd32, 16'(STREAMS), 8'(PORTS)};

  int unsigned reset_edges = 0;
  bit          unknown_before_reset = 0;
  int unsigned reset_errors = 0;
  int unsigned unknown_cycles = 0;
  longint      watched_cycles = 0;
  string       first_reset_error = "";
  string       first_unknown = "";

  // Name the first output with an unknown bit
  function automatic string unknown_output();
    if ($isunknown(pready)) return "o_pready";
    if ($isunknown(pslverr)) return "o_pslverr";
    if ($isunknown(prdata)) return "o_prdata";
    if ($isunknown(irq)) return "o_irq";
    if ($isunknown(req_ready)) return "o_req_ready";
    if ($isunknown(rsp_valid)) return "o_rsp_valid";
    if ($isunknown(rsp_tag)) return "o_rsp_tag";
    if ($isunknown(rsp_pass)) return "o_rsp_pass";
    if ($isunknown(rsp_edit)) return "o_rsp_edit";
    if ($isunknown(rsp_seq)) return "o_rsp_seq";
    if ($isunknown(rsp_split)) return "o_rsp_split";
    if ($isunknown(rsp_rtag)) return "o_rsp_rtag";
    if ($isunknown(rsp_reason)) return "o_rsp_reason";
    return "";
  endfunction

  // Name the first output off its value in reset
  function automatic string reset_mismatch();
    string name;
    if (pready !== 1'b0) return "o_pready high";
    if (pslverr !== 1'b0) return "o_pslverr high";
    if (irq !== 1'b0) return "o_irq high";
    if (req_ready !== '0) return "o_req_ready not low";
    if (rsp_valid !== '0) return "o_rsp_valid not low";
    name = unknown_output();
    if (name != "") return {name, " unknown"};
    return "";
  endfunction

  // Count the clock edges in reset, for the test below only, and note whether the outputs
  // started unknown
  always @(posedge clk) begin
    if (test_name == "frer_reset_outputs_known" && rst_n === 1'b0) begin
      if (reset_edges == 0) unknown_before_reset = unknown_output() != "";
      reset_edges++;
    end
  end

  // Check the outputs from the first edge in reset on, and every output known after it
  always @(negedge clk) begin
    string name;
    if (test_name == "frer_reset_outputs_known") begin
      if (rst_n === 1'b0 && reset_edges > 0) begin
        name = reset_mismatch();
        if (name != "") begin
          if (reset_errors == 0) first_reset_error = name;
          reset_errors++;
        end
      end else if (rst_n === 1'b1 && reset_edges > 0) begin
        watched_cycles++;
        name = unknown_output();
        if (name != "") begin
          if (unknown_cycles == 0) begin
            first_unknown = name;
            note($sformatf("%s unknown, first time since reset", name));
          end
          unknown_cycles++;
        end
      end
    end
  end

  // Leave reset from an unknown state with every register and stream at its reset value
  task automatic t_reset_outputs_known();
    note("frer_reset_outputs_known: registers after reset");
    suite.apb_expect(FA_ID, SPEC_ID, '1, "ID");
    suite.apb_expect(FA_CTRL, SPEC_CTRL, '1, "CTRL");
    suite.apb_expect(FA_STATUS, SPEC_STATUS_INIT_DONE, '1, "STATUS");
    suite.apb_expect(FA_TICK_CYCLES, SPEC_TICK_CYCLES, '1, "TICK_CYCLES");
    suite.apb_expect(FA_CMD, '0, '1, "CMD");
    suite.apb_expect(FA_APB_ERR, '0, '1, "APB_ERR");
    suite.apb_expect(FA_IRQ_STATUS, '0, '1, "IRQ_STATUS");
    suite.apb_expect(FA_IRQ_ENABLE, '0, '1, "IRQ_ENABLE");
    suite.apb_expect(FA_UNCONF_COUNT, '0, '1, "UNCONF_COUNT");
    suite.apb_expect(FA_LATENT_STREAM, '0, '1, "LATENT_STREAM");
    suite.apb_expect(FA_SIZES, SPEC_SIZES, '1, "SIZES");
    for (int w = 0; w < CFG_WORDS; w++)
      suite.apb_expect(FA_CFG + 12'(4 * w), '0, '1, $sformatf("CFG%0d", w));
    for (int w = 0; w < RB_WORDS; w++)
      suite.apb_expect(FA_RB + 12'(4 * w), '0, '1, $sformatf("RB%0d", w));

    // Read the first and the last stream as the walk left them
    note("frer_reset_outputs_known: streams after the walk");
    suite.apb_write(FA_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE), "IRQ_ENABLE");
    suite.read_stream(0, "first stream after reset");
    suite.read_stream(STREAMS - 1, "last stream after reset");
    wait_cycles(2 * STREAMS);

    note($sformatf("outputs %s before the first edge in reset",
                   unknown_before_reset ? "unknown" : "known"));
    note($sformatf("%0d edges in reset, outputs watched for %0d cycles after it, %0d with an unknown bit",
                   reset_edges, watched_cycles, unknown_cycles));
    check(reset_edges > 0, "no clock edge in reset");
    check(reset_errors == 0, $sformatf("in reset: %s", first_reset_error));
    check(watched_cycles > STREAMS, "outputs not watched after reset");
    check(unknown_cycles == 0, $sformatf("%s unknown after reset", first_unknown));
  endtask

  task automatic reset_dispatch(string name, output bit found);
    found = 1;
    case (name)
      "frer_reset_outputs_known": t_reset_outputs_known();
      default: found = 0;
    endcase
  endtask
