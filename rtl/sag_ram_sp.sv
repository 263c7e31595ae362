// Single-port RAM wrapper

module sag_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write or read one word
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    logic [ 1:0] ce;
    logic [63:0] rd    [2];
    logic        sel_r;

    assign ce[0] = i_en && !i_addr[8];
    assign ce[1] = i_en && i_addr[8];

    for (genvar b = 0; b < 2; b++) begin : g_half
      fakeram_256x64 u_macro (
          .clk    (i_clk),
          .ce_in  (ce[b]),
          .we_in  (i_we),
          .addr_in(i_addr[7:0]),
          .wd_in  (i_wdata),
          .rd_out (rd[b])
      );
    end

    // Track which half answers the read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        sel_r <= i_addr[8];
      end
    end

    assign o_rdata = sel_r ? rd[1] : rd[0];
  end else if (DEPTH == 4096 && WIDTH <= 39) begin : g_4096
    logic [ 1:0] ce;
    logic [38:0] rd    [2];
    logic [38:0] wd;
    logic        sel_r;

    assign ce[0] = i_en && !i_addr[11];
    assign ce[1] = i_en && i_addr[11];
    assign wd = 39'(i_wdata);

    for (genvar b = 0; b < 2; b++) begin : g_half
      fakeram7_2048x39 u_macro (
          .clk    (i_clk),
          .ce_in  (ce[b]),
          .we_in  (i_we),
          .addr_in(i_addr[10:0]),
          .wd_in  (wd),
          .rd_out (rd[b])
      );
    end

    // Track which half answers the read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        sel_r <= i_addr[11];
      end
    end

    assign o_rdata = WIDTH'(sel_r ? rd[1] : rd[0]);
  end else if (DEPTH == 256 && WIDTH <= 32) begin : g_256x32
    logic [31:0] rd;

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (32'(i_wdata)),
        .rd_out (rd)
    );

    assign o_rdata = WIDTH'(rd);
  end else if (DEPTH == 256 && WIDTH <= 256) begin : g_256x256
    logic [255:0] rd;

    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (256'(i_wdata)),
        .rd_out (rd)
    );

    assign o_rdata = WIDTH'(rd);
  end else if (DEPTH == 64 && WIDTH <= 256) begin : g_64x256
    logic [255:0] rd;

    fakeram7_64x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (256'(i_wdata)),
        .rd_out (rd)
    );

    assign o_rdata = WIDTH'(rd);
  end else begin : g_unsupported
    $error("sag_ram_sp: no macro for this shape");
  end

endmodule
