module tsh_ram_sp #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  localparam bit USE_MACROS = 1'b1;
`elsif TSH_USE_MACROS
  localparam bit USE_MACROS = 1'b1;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_COST_BITS = 512;
  localparam int unsigned MAX_TILES = 32;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } macro_shape_t;

  // single-port macro shapes
  localparam int unsigned MACRO_COUNT = 15;
  localparam macro_shape_t MACRO_SHAPES[MACRO_COUNT] = '{
      '{128, 64},
      '{256, 32},
      '{256, 34},
      '{256, 256},
      '{64, 256},
      '{2048, 39},
      '{64, 21},
      '{64, 25},
      '{64, 28},
      '{256, 64},
      '{256, 128},
      '{512, 8},
      '{32, 46},
      '{64, 20},
      '{64, 22}
  };

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // each macro costs MACRO_COST_BITS extra, so a near tie goes to fewer macros
  function automatic int unsigned best_macro();
    int unsigned best_index = 0;
    int unsigned best_cost = 0;
    bit best_over = 1'b1;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      int unsigned tiles;
      int unsigned cost;
      bit over;
      tiles = ceil_div(DEPTH, MACRO_SHAPES[index].depth) *
          ceil_div(WIDTH, MACRO_SHAPES[index].width);
      cost = tiles * (MACRO_SHAPES[index].depth * MACRO_SHAPES[index].width + MACRO_COST_BITS);
      over = tiles > MAX_TILES;
      if (index == 0 || (best_over && !over) || (over == best_over && cost < best_cost)) begin
        best_index = index;
        best_cost  = cost;
        best_over  = over;
      end
    end
    return best_index;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned MACRO_DEPTH = MACRO_SHAPES[MACRO].depth;
  localparam int unsigned MACRO_WIDTH = MACRO_SHAPES[MACRO].width;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLUMNS = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam bit MAPPED = USE_MACROS && DEPTH * WIDTH > FLOP_MAX_BITS;

  if (MAPPED) begin : g_macro
    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [    PADDED_WIDTH-1:0] macro_wdata;
    logic [            ROWS-1:0] row_enable;
    logic [       ROW_WIDTH-1:0] row;
    logic [       ROW_WIDTH-1:0] read_row;
    // padding bits written as zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_WIDTH-1:0] row_rdata   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr  = MACRO_ADDR_WIDTH'(addr);
    assign macro_wdata = PADDED_WIDTH'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row = ROW_WIDTH'(addr >> MACRO_ADDR_WIDTH);
    end else begin : g_one_row
      assign row = '0;
    end

    // hold read data
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      localparam logic [ROW_WIDTH-1:0] ROW_INDEX = ROW_WIDTH'(row_index);

      assign row_enable[row_index] = en && (row == ROW_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        tsh_ram_sp_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .ce   (row_enable[row_index]),
            .we   (we),
            .addr (macro_addr),
            .wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end
  end

endmodule
