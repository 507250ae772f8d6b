module tsh_cache_banks
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  bit          CHROMA    = 1'b0,
    parameter  int unsigned DEPTH     = 128,
    parameter  int unsigned ROW_PAIRS = 4,
    localparam int unsigned BANKS     = ROW_PAIRS * COLUMN_BANKS,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                                clk,
    input  logic [    BANKS-1:0]                read_enable,
    input  logic [    BANKS-1:0][ADDR_BITS-1:0] read_addr,
    output logic [    BANKS-1:0][BANK_BITS-1:0] read_data,
    input  logic [    BANKS-1:0]                write_enable,
    input  logic [ADDR_BITS-1:0]                write_addr,
    input  logic [    BANKS-1:0][BANK_BITS-1:0] write_data
);

  // luma fills take only the banks that the read leaves idle, because luma banks are single-port
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    if (CHROMA) begin : g_1r1w
      tsh_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(BANK_BITS)
      ) u_ram (
          .clk  (clk),
          .re   (read_enable[bank]),
          .raddr(read_addr[bank]),
          .rdata(read_data[bank]),
          .we   (write_enable[bank]),
          .waddr(write_addr),
          .wdata(write_data[bank])
      );
    end else begin : g_sp
      tsh_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(BANK_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (read_enable[bank] || write_enable[bank]),
          .we   (write_enable[bank]),
          .addr (write_enable[bank] ? write_addr : read_addr[bank]),
          .wdata(write_data[bank]),
          .rdata(read_data[bank])
      );
    end
  end

endmodule
