module tsh_cache_assemble
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit CHROMA = 1'b0
) (
    input  logic   [  READ_ROWS-1:0][READ_ROW_BITS-1:0] rows,
    input  coord_t                                      x,
    input  coord_t                                      y,
    input  dim_t                                        width,
    input  dim_t                                        height,
    output logic   [REGION_BITS-1:0]                    data
);

  localparam int unsigned SHIFT_STAGES = $clog2(READ_SAMPLES);
  localparam int unsigned ROW_INDEX_BITS = $clog2(READ_ROWS);
  localparam int unsigned SPAN_BITS = $clog2(REGION_WIDTH + 1);

  typedef logic signed [COORD_BITS+1:0] wide_t;
  typedef sample_t [READ_SAMPLES-1:0] samples_t;
  typedef logic [SPAN_BITS-1:0] span_t;

  // one edge row serves every row outside the frame, because a frame is taller than a region
  typedef samples_t [READ_ROWS-1:0] row_set_t;

  row_set_t [ ROW_INDEX_BITS:0] rotated;
  samples_t                     edge_row;
  logic     [REGION_HEIGHT-1:0] outside;
  samples_t [REGION_HEIGHT-1:0] picked;

  assign rotated[0] = rows;

  for (genvar level = 0; level < ROW_INDEX_BITS; level++) begin : g_rotate
    localparam int unsigned STEP = 1 << (ROW_INDEX_BITS - 1 - level);
    for (genvar row = 0; row < READ_ROWS; row++) begin : g_row
      assign rotated[level+1][row] = y[ROW_INDEX_BITS-1-level] ?
          rotated[level][(row+STEP)%READ_ROWS] : rotated[level][row];
    end
  end

  assign edge_row = y[COORD_BITS-1] ? rows[0] : rows[READ_ROWS-1];

  for (genvar row = 0; row < REGION_HEIGHT; row++) begin : g_row
    wide_t source;

    assign source = wide_t'(y) + wide_t'(row);
    assign outside[row] = source < 0 || source >= wide_t'({1'b0, height});
    assign picked[row] = outside[row] ? edge_row : rotated[ROW_INDEX_BITS][row];
  end

  // columns past an edge keep their chroma parity, so Cb and Cr never mix
  span_t left_count;
  span_t right_start;
  wide_t right_edge;

  assign right_edge = wide_t'({1'b0, width}) - wide_t'(x);

  always_comb begin
    if (x >= 0) begin
      left_count = '0;
    end else if (-wide_t'(x) >= wide_t'(REGION_WIDTH)) begin
      left_count = span_t'(REGION_WIDTH);
    end else begin
      left_count = span_t'(-wide_t'(x));
    end
    if (right_edge <= 0) begin
      right_start = '0;
    end else if (right_edge >= wide_t'(REGION_WIDTH)) begin
      right_start = span_t'(REGION_WIDTH);
    end else begin
      right_start = span_t'(right_edge);
    end
  end

  logic [4:0] last_even;

  assign last_even = width[4] ? 5'd14 : 5'd30;

  for (genvar row = 0; row < REGION_HEIGHT; row++) begin : g_column
    samples_t [SHIFT_STAGES:0] stage;

    assign stage[0] = picked[row];

    // widest step first
    for (genvar level = 0; level < SHIFT_STAGES; level++) begin : g_level
      localparam int unsigned STEP = 1 << (SHIFT_STAGES - 1 - level);
      for (genvar sample = 0; sample < READ_SAMPLES; sample ++) begin : g_sample
        assign stage[level+1][sample] = x[SHIFT_STAGES-1-level] ?
            stage[level][(sample+STEP)%READ_SAMPLES] : stage[level][sample];
      end
    end

    for (genvar column = 0; column < REGION_WIDTH; column++) begin : g_out
      localparam int unsigned BIT = SAMPLE_BITS * (REGION_WIDTH * row + column);
      sample_t left_sample;
      sample_t right_sample;

      if (CHROMA) begin : g_chroma
        logic parity;
        assign parity = x[0] ^ column[0];
        assign left_sample = parity ? picked[row][1] : picked[row][0];
        assign right_sample = parity ? picked[row][last_even+5'd1] : picked[row][last_even];
      end else begin : g_luma
        assign left_sample  = picked[row][0];
        assign right_sample = picked[row][last_even+5'd1];
      end

      always_comb begin
        if (span_t'(column) < left_count) begin
          data[BIT+:SAMPLE_BITS] = left_sample;
        end else if (span_t'(column) >= right_start) begin
          data[BIT+:SAMPLE_BITS] = right_sample;
        end else begin
          data[BIT+:SAMPLE_BITS] = stage[SHIFT_STAGES][column];
        end
      end
    end
  end

endmodule
