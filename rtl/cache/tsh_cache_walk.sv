module tsh_cache_walk
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit          CHROMA     = 1'b0,
    parameter int unsigned SET_BITS   = 5,
    parameter int unsigned CLASS_BITS = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
           tsh_cache_pin_if.cache pin,
    input  logic                  enable,
    input  dim_t                  width,
    input  dim_t                  height,
    input  count_t                oldest_count,
    input  block_seq_t            oldest_seq,
    input  logic                  skip_all,
    input  logic                  forced_valid,
    input  pin_t                  forced_block,
    // window stream to the tags
    output logic                  chunk_valid,
    output window_t               chunk,
    output pin_t                  chunk_block,
    output logic                  chunk_empty,
    output logic                  chunk_last,
    input  logic                  chunk_take,
    input  logic                  done,
    input  logic                  abort,
    // lookup start, for the reach
    output logic                  capture,
    output pin_t                  capture_block,
    output box_t                  capture_box
);

  localparam int unsigned QB = SET_BITS - CLASS_BITS;
  localparam int unsigned COLUMN_STEP = window_columns(QB);
  localparam int unsigned ROW_STEP = window_rows(CHROMA, QB);
  localparam bit ALIGN_ROWS = !CHROMA || window_row_bits(QB) > 0;

  typedef logic signed [COORD_BITS+1:0] edge_t;

  // clamp a span of samples to the frame and return its first and last index
  function automatic dim_t clamp(edge_t value, dim_t size);
    if (value < 0) begin
      return '0;
    end
    if (value >= edge_t'({1'b0, size})) begin
      return size - 1'b1;
    end
    return dim_t'(value);
  endfunction

  edge_t x_first;
  edge_t x_last;
  edge_t y_first;
  edge_t y_last;
  dim_t  column_first;
  dim_t  column_last;
  dim_t  row_first;
  dim_t  row_last;
  box_t  box;
  pin_t  block;
  logic  empty;

  assign x_first = edge_t'(pin.x);
  assign x_last = edge_t'(pin.x) + edge_t'({1'b0, pin.width}) - edge_t'(1);
  assign y_first = edge_t'(pin.y);
  assign y_last = edge_t'(pin.y) + edge_t'({1'b0, pin.height}) - edge_t'(1);
  assign column_first = clamp(x_first, width);
  assign column_last = clamp(x_last, width);
  assign row_first = clamp(y_first, height);
  assign row_last = clamp(y_last, height);

  assign box.tc_lo = tc_t'(column_first >> 4);
  assign box.tc_hi = tc_t'(column_last >> 4);
  assign box.hr_lo = hr_t'(row_first >> 2);
  assign box.hr_hi = hr_t'(row_last >> 2);

  // the 8-bit number is taken forward from the oldest block in flight
  assign block = pin_t'(oldest_count + count_t'(block_seq_t'(pin.seq - oldest_seq)));

  assign empty = pin.width == '0 || pin.height == '0 || skip_all ||
      (forced_valid && forced_block == block);

  // walk state
  logic busy;
  tc_t walk_left;
  tc_t walk_right;
  hr_t walk_bottom;
  pin_t walk_block;
  logic walk_empty;
  tc_t next_tc;
  hr_t next_hr;
  logic next_valid;
  logic next_last;
  logic [TC_BITS:0] step_tc;

  assign capture       = pin.valid && enable && !busy;
  assign capture_block = block;
  assign capture_box   = box;
  assign pin.ready     = done;

  // next window after the one being handed over
  always_comb begin
    step_tc    = {1'b0, chunk.base.tc} + (TC_BITS + 1)'(COLUMN_STEP);
    next_valid = !chunk_last;
    if (step_tc <= {1'b0, walk_right}) begin
      next_tc = tc_t'(step_tc);
      next_hr = chunk.base.hr;
    end else begin
      next_tc = walk_left;
      next_hr = chunk.base.hr + hr_t'(ROW_STEP);
    end
    next_last = {1'b0, next_tc} + (TC_BITS + 1)'(COLUMN_STEP) > {1'b0, walk_right} &&
        {1'b0, next_hr} + (HR_BITS + 1)'(ROW_STEP) > {1'b0, walk_bottom};
  end

  // first window of a lookup
  hr_t  first_hr;
  logic first_last;

  assign first_hr = ALIGN_ROWS ? {box.hr_lo[HR_BITS-1:1], 1'b0} : box.hr_lo;
  assign first_last = empty || ({1'b0, box.tc_lo} + (TC_BITS + 1)'(COLUMN_STEP) > {1'b0, box.tc_hi} &&
      {1'b0, first_hr} + (HR_BITS + 1)'(ROW_STEP) > {1'b0, box.hr_hi});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      chunk_valid <= 1'b0;
    end else begin
      if (capture) begin
        busy        <= 1'b1;
        chunk_valid <= 1'b1;
      end else begin
        if (done || abort) begin
          busy <= 1'b0;
        end
        if (abort) begin
          chunk_valid <= 1'b0;
        end else if (chunk_valid && chunk_take) begin
          chunk_valid <= next_valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      walk_left     <= box.tc_lo;
      walk_right    <= box.tc_hi;
      walk_bottom   <= box.hr_hi;
      walk_block    <= block;
      walk_empty    <= empty;
      chunk.box     <= box;
      chunk.base.tc <= box.tc_lo;
      chunk.base.hr <= first_hr;
      chunk_last    <= first_last;
    end else if (chunk_valid && chunk_take && next_valid) begin
      chunk.base.tc <= next_tc;
      chunk.base.hr <= next_hr;
      chunk_last    <= next_last;
    end
  end

  assign chunk_block = walk_block;
  assign chunk_empty = walk_empty;

endmodule
