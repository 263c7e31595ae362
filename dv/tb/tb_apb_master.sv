// APB4 master model

`timescale 1ps/1ps

module tb_apb_master (
  input  logic        i_clk,
  output logic        o_psel,
  output logic        o_penable,
  output logic        o_pwrite,
  output logic [15:0] o_paddr,
  output logic [31:0] o_pwdata,
  output logic [3:0]  o_pstrb,
  output logic [2:0]  o_pprot,
  input  logic        i_pready,
  input  logic [31:0] i_prdata,
  input  logic        i_pslverr
);

  // Idle cycles after each access, 0 runs accesses back to back
  int unsigned idle_cycles = 1;
  logic [3:0]  write_strobe = 4'hf;
  int unsigned wait_limit = 200;
  int unsigned last_waits;
  int unsigned max_waits;
  int unsigned timeouts;

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // Run one transfer, starting in the current cycle
  task automatic transfer(input logic is_write, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic err);
    int unsigned waits = 0;
    o_psel = 1;
    o_penable = 0;
    o_pwrite = is_write;
    o_paddr = addr;
    o_pwdata = is_write ? wdata : 32'hDEAD_BEEF;
    o_pstrb = is_write ? write_strobe : 4'h0;
    @(negedge i_clk);
    o_penable = 1;
    forever begin
      @(posedge i_clk);
      if (i_pready) break;
      waits++;
      if (waits > wait_limit) begin
        timeouts++;
        $error("apb: no PREADY after %0d cycles at 0x%04h", waits, addr);
        break;
      end
    end
    rdata = i_prdata;
    err = i_pslverr;
    last_waits = waits;
    if (waits > max_waits) max_waits = waits;
    @(negedge i_clk);
    o_psel = 0;
    o_penable = 0;
    repeat (idle_cycles) @(negedge i_clk);
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, err);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    transfer(1'b0, addr, 32'd0, data, err);
  endtask

endmodule
