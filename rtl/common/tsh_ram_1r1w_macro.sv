module tsh_ram_1r1w_macro #(
    parameter  int unsigned DEPTH      = 128,
    parameter  int unsigned WIDTH      = 64,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic [     WIDTH-1:0] wmask
);

  if (DEPTH == 128 && WIDTH == 64) begin : g_fakeregfile_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(wmask)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_fakeregfile_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(wmask)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_fakeregfile_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(wmask)
    );
  end else begin : g_unknown
    $error("no register-file macro is %0d x %0d", DEPTH, WIDTH);
  end

endmodule
