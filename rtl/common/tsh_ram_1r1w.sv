module tsh_ram_1r1w #(
    parameter  int unsigned DEPTH      = 256,
    parameter  int unsigned WIDTH      = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata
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
  localparam int unsigned MAX_FOLD_BITS = 6;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } macro_shape_t;

  typedef struct packed {
    int unsigned macro;
    int unsigned fold_bits;
  } mapping_t;

  // register-file macro shapes
  localparam int unsigned MACRO_COUNT = 3;
  localparam macro_shape_t MACRO_SHAPES[MACRO_COUNT] = '{'{128, 64}, '{64, 64}, '{32, 46}};

  function automatic int unsigned ceil_div(int unsigned numerator, int unsigned denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // narrow words fold 2^fold_bits to a macro row, which the bit write mask allows
  function automatic mapping_t best_mapping();
    mapping_t best = '0;
    int unsigned best_cost = 0;
    bit best_over = 1'b1;
    bit first = 1'b1;
    for (int unsigned index = 0; index < MACRO_COUNT; index++) begin
      for (int unsigned fold_bits = 0; fold_bits <= MAX_FOLD_BITS; fold_bits++) begin
        int unsigned tiles;
        int unsigned cost;
        bit over;
        if (fold_bits == 0 || (WIDTH << fold_bits) <= MACRO_SHAPES[index].width) begin
          tiles = ceil_div(DEPTH, MACRO_SHAPES[index].depth << fold_bits) *
              ceil_div(WIDTH << fold_bits, MACRO_SHAPES[index].width);
          cost = tiles * (MACRO_SHAPES[index].depth * MACRO_SHAPES[index].width + MACRO_COST_BITS);
          over = tiles > MAX_TILES;
          if (first || (best_over && !over) || (over == best_over && cost < best_cost)) begin
            best.macro = index;
            best.fold_bits = fold_bits;
            best_cost = cost;
            best_over = over;
            first = 1'b0;
          end
        end
      end
    end
    return best;
  endfunction

  localparam mapping_t MAPPING = best_mapping();
  localparam int unsigned MACRO_DEPTH = MACRO_SHAPES[MAPPING.macro].depth;
  localparam int unsigned MACRO_WIDTH = MACRO_SHAPES[MAPPING.macro].width;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned FOLD_BITS = MAPPING.fold_bits;
  localparam int unsigned FOLD = 1 << FOLD_BITS;
  localparam int unsigned LANE_WIDTH = (FOLD_BITS > 0) ? FOLD_BITS : 1;
  localparam int unsigned ROWS = ceil_div(DEPTH, MACRO_DEPTH << FOLD_BITS);
  localparam int unsigned COLUMNS = ceil_div(WIDTH << FOLD_BITS, MACRO_WIDTH);
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam bit MAPPED = USE_MACROS && DEPTH * WIDTH > FLOP_MAX_BITS;

  if (MAPPED) begin : g_macro
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [    PADDED_WIDTH-1:0] macro_wdata;
    logic [    PADDED_WIDTH-1:0] macro_wmask;
    logic [            ROWS-1:0] row_read;
    logic [            ROWS-1:0] row_write;
    logic [       ROW_WIDTH-1:0] read_row;
    logic [       ROW_WIDTH-1:0] write_row;
    logic [      LANE_WIDTH-1:0] read_lane;
    logic [      LANE_WIDTH-1:0] write_lane;
    logic [       ROW_WIDTH-1:0] data_row;
    logic [      LANE_WIDTH-1:0] data_lane;
    logic [           WIDTH-1:0] lane_rdata  [FOLD];
    // padding bits masked
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_WIDTH-1:0] row_rdata   [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    // address split
    assign macro_raddr = MACRO_ADDR_WIDTH'(raddr >> FOLD_BITS);
    assign macro_waddr = MACRO_ADDR_WIDTH'(waddr >> FOLD_BITS);

    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_WIDTH'(raddr >> (FOLD_BITS + MACRO_ADDR_WIDTH));
      assign write_row = ROW_WIDTH'(waddr >> (FOLD_BITS + MACRO_ADDR_WIDTH));
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    if (FOLD_BITS > 0) begin : g_lanes
      assign read_lane  = raddr[FOLD_BITS-1:0];
      assign write_lane = waddr[FOLD_BITS-1:0];
    end else begin : g_one_lane
      assign read_lane  = '0;
      assign write_lane = '0;
    end

    // lane data and mask
    for (genvar lane = 0; lane < FOLD; lane++) begin : g_lane
      localparam logic [LANE_WIDTH-1:0] LANE_INDEX = LANE_WIDTH'(lane);

      assign macro_wdata[lane*WIDTH+:WIDTH] = wdata;
      assign macro_wmask[lane*WIDTH+:WIDTH] = {WIDTH{write_lane == LANE_INDEX}};
    end

    if (PADDED_WIDTH > FOLD * WIDTH) begin : g_padding
      assign macro_wdata[PADDED_WIDTH-1:FOLD*WIDTH] = '0;
      assign macro_wmask[PADDED_WIDTH-1:FOLD*WIDTH] = '0;
    end

    // hold read data
    always_ff @(posedge clk) begin
      if (re) begin
        data_row  <= read_row;
        data_lane <= read_lane;
      end
    end

    for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
      localparam logic [ROW_WIDTH-1:0] ROW_INDEX = ROW_WIDTH'(row_index);

      assign row_read[row_index]  = re && (read_row == ROW_INDEX);
      assign row_write[row_index] = we && (write_row == ROW_INDEX);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        tsh_ram_1r1w_macro #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk  (clk),
            .re   (row_read[row_index]),
            .raddr(macro_raddr),
            .rdata(row_rdata[row_index][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .we   (row_write[row_index]),
            .waddr(macro_waddr),
            .wdata(macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask(macro_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    for (genvar lane = 0; lane < FOLD; lane++) begin : g_read_lane
      assign lane_rdata[lane] = row_rdata[data_row][lane*WIDTH+:WIDTH];
    end

    assign rdata = lane_rdata[data_lane];
  end else begin : g_array
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        memory[waddr] <= wdata;
      end
      if (re) begin
        rdata <= memory[raddr];
      end
    end
  end

endmodule
