module tsh_ram_sp_macro #(
    parameter  int unsigned DEPTH      = 128,
    parameter  int unsigned WIDTH      = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  if (DEPTH == 128 && WIDTH == 64) begin : g_fakeram7_128x64
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 32) begin : g_fakeram7_256x32
    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_fakeram7_256x34
    fakeram7_256x34 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 256) begin : g_fakeram7_256x256
    fakeram7_256x256 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_fakeram7_64x256
    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 2048 && WIDTH == 39) begin : g_fakeram7_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 21) begin : g_fakeram7_64x21
    fakeram7_64x21 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 25) begin : g_fakeram7_64x25
    fakeram7_64x25 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_fakeram7_64x28
    fakeram7_64x28 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 64) begin : g_fakeram_256x64
    fakeram_256x64 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 256 && WIDTH == 128) begin : g_fakeram_256x128
    fakeram_256x128 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 512 && WIDTH == 8) begin : g_fakeram_512x8
    fakeram_512x8 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_fakeram_32x46
    fakeram_32x46 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 20) begin : g_fakeram_64x20
    fakeram_64x20 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 22) begin : g_fakeram_64x22
    fakeram_64x22 u_macro (
        .clk(clk),
        .ce_in(ce),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else begin : g_unknown
    $error("no single-port macro is %0d x %0d", DEPTH, WIDTH);
  end

endmodule
