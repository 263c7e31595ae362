// Two-port RAM wrapper, one read and one write port

module sag_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned BITS = DEPTH * WIDTH;

  if (BITS <= 4096) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write and read in the same cycle, read returns the old word
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .wclk     (i_clk),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in ({WIDTH{1'b1}}),
        .rclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata)
    );
  end else begin : g_unsupported
    $error("sag_ram_1r1w: no macro for this shape");
  end

endmodule
