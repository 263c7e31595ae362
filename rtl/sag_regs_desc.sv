// Descriptor store

module sag_regs_desc
  import sag_pkg::*;
#(
    parameter int unsigned STREAMS = 256,
    parameter int unsigned IDX_W   = $clog2(STREAMS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register side, read then merge one word
    input  logic             i_apb_read,
    input  logic             i_apb_write,
    input  logic [IDX_W-1:0] i_apb_idx,
    input  logic [      1:0] i_apb_word,
    input  logic [     31:0] i_apb_wdata,
    output logic [     31:0] o_apb_rdata,

    // Commit engine read port
    input  logic              i_eng_en,
    input  logic  [IDX_W-1:0] i_eng_idx,
    output desc_t             o_eng_data,

    // Entry tracking
    input  logic               i_clear_modified,
    output logic [STREAMS-1:0] o_written,
    output logic [STREAMS-1:0] o_open,
    output logic [STREAMS-1:0] o_modified
);

  localparam int unsigned DESC_W = $bits(desc_t);

  logic               ram_en;
  logic               ram_we;
  logic [  IDX_W-1:0] ram_addr;
  logic [ DESC_W-1:0] ram_wdata;
  logic [ DESC_W-1:0] ram_rdata;
  logic [ DESC_W-1:0] entry;
  logic               rd_written_r;
  logic [STREAMS-1:0] written_r;
  logic [STREAMS-1:0] open_r;
  logic [STREAMS-1:0] modified_r;
  logic [STREAMS-1:0] hit;

  // Share the port, the engine first
  assign ram_en   = i_eng_en || i_apb_read || i_apb_write;
  assign ram_we   = !i_eng_en && i_apb_write;
  assign ram_addr = i_eng_en ? i_eng_idx : i_apb_idx;

  sag_ram_sp #(
      .DEPTH(STREAMS),
      .WIDTH(DESC_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Track whether the last read hit a written entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_written_r <= 1'b0;
    end else if (ram_en && !ram_we) begin
      rd_written_r <= written_r[ram_addr];
    end
  end

  // Mask entries never written since reset
  assign entry       = rd_written_r ? ram_rdata : '0;
  assign o_eng_data  = desc_t'(entry);

  // Select the word of the last read
  assign o_apb_rdata = entry[32*i_apb_word+:32];

  // Merge the new word into the entry read in the previous cycle
  always_comb begin
    ram_wdata = entry;
    ram_wdata[32*i_apb_word+:32] = i_apb_wdata;
  end

  // Update entry tracking on a write
  assign hit = STREAMS'(1) << i_apb_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r  <= '0;
      open_r     <= '0;
      modified_r <= '0;
    end else begin
      if (i_clear_modified) begin
        modified_r <= '0;
      end
      if (ram_we) begin
        written_r  <= written_r | hit;
        modified_r <= (i_clear_modified ? '0 : modified_r) | hit;
        if (i_apb_word == 2'd3) begin
          open_r <= open_r & ~hit;
        end else begin
          open_r <= open_r | hit;
        end
      end
    end
  end

  assign o_written  = written_r;
  assign o_open     = open_r;
  assign o_modified = modified_r;

`ifndef SYNTHESIS
  a_no_port_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_eng_en |-> !i_apb_read && !i_apb_write);
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_write |-> $past(
      i_apb_read
  ) && $stable(
      i_apb_idx
  ));
`endif

endmodule
