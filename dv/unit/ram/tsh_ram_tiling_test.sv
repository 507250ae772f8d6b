module tsh_ram_tiling_test
  import tsh_macro_census_pkg::*;
#(
    parameter int unsigned DEPTH    = 64,
    parameter int unsigned WIDTH    = 8,
    parameter macro_e      SP_MACRO = NO_MACRO,
    parameter int unsigned SP_TILES = 0,
    parameter macro_e      RF_MACRO = NO_MACRO,
    parameter int unsigned RF_TILES = 0
) ();

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                   clk;
  logic  [ADDR_WIDTH-1:0] addr;
  logic  [     WIDTH-1:0] wdata;
  logic  [     WIDTH-1:0] sp_rdata;
  logic  [     WIDTH-1:0] rf_rdata;
  string                  here;

  assign clk   = 1'b0;
  assign addr  = '0;
  assign wdata = '0;

  tsh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk  (clk),
      .en   (1'b0),
      .we   (1'b0),
      .addr (addr),
      .wdata(wdata),
      .rdata(sp_rdata)
  );

  tsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_1r1w (
      .clk  (clk),
      .re   (1'b0),
      .raddr(addr),
      .rdata(rf_rdata),
      .we   (1'b0),
      .waddr(addr),
      .wdata(wdata)
  );

  function automatic string tiling(int unsigned tiles, macro_e kind);
    return tiles == 0 ? "flip-flops" : $sformatf("%0d %s", tiles, kind.name().tolower());
  endfunction

  // a wrapper must hold exactly the tiles of its row in the shape table
  function automatic void check(string scope, string wrapper, macro_e kind, int unsigned tiles);
    int unsigned matching;
    int unsigned total;
    matching = kind == NO_MACRO ? 0 : count(scope, kind);
    total = count(scope, NO_MACRO);
    if (matching == tiles && total == tiles) begin
      $display("PASS tiling %s %0dx%0d: %s", wrapper, DEPTH, WIDTH, tiling(tiles, kind));
    end else begin
      $display("FAIL tiling %s %0dx%0d: %0d macros, %0d of them %s, expected %s", wrapper, DEPTH,
               WIDTH, total, matching, kind.name().tolower(), tiling(tiles, kind));
    end
  endfunction

  // the census entries are recorded at time 0
  initial begin
    here = $sformatf("%m");
    #1;
    check({here, ".u_sp"}, "sp", SP_MACRO, SP_TILES);
    check({here, ".u_1r1w"}, "1r1w", RF_MACRO, RF_TILES);
  end

endmodule
