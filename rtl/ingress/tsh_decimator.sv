module tsh_decimator
  import tsh_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH  = 1920,
    localparam int unsigned BEAT_INDEX_BITS = $clog2(MAX_LINE_WIDTH / BEAT_PIXELS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              beat_valid,
    input  logic                              beat_first,
    input  logic      [        BEAT_BITS-1:0] beat_data,
    input  logic      [  BEAT_INDEX_BITS-1:0] beat_index,
    input  dim_t                              beat_y,
    input  logic                              frame_en,
    input  ctx_tag_t                          frame_tag,
    input  logic      [WINDOW_COUNT_BITS-1:0] frame_columns,
    input  logic      [WINDOW_COUNT_BITS-1:0] frame_rows,
    input  addr_t                             frame_dec_base,
    output logic                              sample_push,
    output axi_data_t                         sample_data,
    output logic                              burst_push,
    output addr_t                             burst_addr,
    output logic                              burst_row_final,
    output ctx_tag_t                          burst_tag,
    output logic      [  WINDOW_ROW_BITS-1:0] burst_row,
    output logic      [WINDOW_COUNT_BITS-1:0] burst_columns,
    output logic                              burst_last_row
);

  localparam int unsigned ACCUMULATOR_WORDS = MAX_LINE_WIDTH / LB_WORD_PIXELS;
  localparam int unsigned ACCUMULATOR_ADDR_BITS = $clog2(ACCUMULATOR_WORDS);
  localparam int unsigned LANES = LB_WORD_PIXELS / DECIMATION;
  localparam int unsigned LANE_BITS = $clog2(LANES);
  localparam int unsigned ACCUMULATOR_BITS = LANES * DEC_SAMPLE_BITS;
  localparam int unsigned HORIZONTAL_SUM_BITS = SAMPLE_BITS + $clog2(DECIMATION);
  localparam int unsigned PHASE_BITS = $clog2(DECIMATION);
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW_PIXELS);
  localparam int unsigned WORDS_PER_WINDOW = WINDOW_PIXELS / LB_WORD_PIXELS;
  localparam int unsigned WORD_IN_WINDOW_BITS = $clog2(WORDS_PER_WINDOW);
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_BITS / ACCUMULATOR_BITS;
  localparam int unsigned WORD_IN_BEAT_BITS = $clog2(WORDS_PER_BEAT);
  localparam int unsigned ROW_BYTE_SHIFT = $clog2(DEC_ROW_BYTES);
  localparam logic [PHASE_BITS-1:0] FIRST_PHASE = '0;
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(DECIMATION - 1);
  localparam logic [LANE_BITS-1:0] LAST_LANE = LANE_BITS'(LANES - 1);
  localparam logic [WINDOW_ROW_BITS-1:0] LAST_WINDOW_LINE = WINDOW_ROW_BITS'(WINDOW_SIZE - 1);

  typedef logic [ACCUMULATOR_ADDR_BITS-1:0] accumulator_addr_t;
  typedef logic [DEC_SAMPLE_BITS-1:0] dec_sample_t;
  typedef logic [WINDOW_COUNT_BITS-1:0] window_count_t;

  // per-beat pipeline token
  typedef struct packed {
    logic first;
    logic [LANE_BITS-1:0] lane;
    lb_col_t col;
    logic [PHASE_BITS-1:0] phase;
    logic in_window;
    logic store;
    logic row_final;
    logic last_row;
    logic [WINDOW_ROW_BITS-1:0] line;
    logic [WINDOW_COL_BITS-1:0] column;
    logic [WINDOW_ROW_BITS-1:0] row;
  } token_t;

  logic                                    input_valid;
  logic                                    input_first;
  sample_t       [              LANES-1:0] input_luma;
  logic          [    BEAT_INDEX_BITS-1:0] input_index;
  dim_t                                    input_y;

  logic                                    position_valid;
  token_t                                  position;
  logic          [HORIZONTAL_SUM_BITS-1:0] position_sum;
  window_count_t                           window_row;
  lb_col_t                                 input_col;
  logic          [    WINDOW_COL_BITS-1:0] input_column;
  logic          [    WINDOW_ROW_BITS-1:0] input_row;
  logic                                    in_window;

  logic                                    sum_valid;
  token_t                                  sum_token;
  logic          [HORIZONTAL_SUM_BITS-1:0] sum;

  logic                                    accumulator_valid;
  token_t                                  accumulator_token;
  dec_sample_t   [              LANES-1:0] accumulator;
  dec_sample_t   [              LANES-1:0] accumulator_base;
  dec_sample_t   [              LANES-1:0] accumulator_next;
  logic                                    word_done;

  logic                                    ram_re;
  logic                                    ram_we;
  logic          [   ACCUMULATOR_BITS-1:0] ram_rdata;

  logic          [   ACCUMULATOR_BITS-1:0] beat_words        [WORDS_PER_BEAT-1];
  logic          [  WORD_IN_BEAT_BITS-1:0] word_in_beat;
  logic                                    beat_complete;
  addr_t                                   base;
  ctx_tag_t                                tag;
  window_count_t                           columns;

  // input beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
    end else begin
      input_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      input_first <= beat_first;
      input_index <= beat_index;
      input_y <= beat_y;
      for (int unsigned pixel = 0; pixel < BEAT_PIXELS; pixel++) begin
        input_luma[pixel] <= beat_data[pixel*PIXEL_BITS+:SAMPLE_BITS];
      end
    end
  end

  // Frame fields are read one clock after the beat left the framer, which is
  // the first clock in which the framer holds the context of that beat.
  assign window_row = input_y[DIM_BITS-1:WINDOW_SHIFT];
  assign input_col = lb_col_t'(input_index >> LANE_BITS);
  assign input_column = input_col[LB_COL_BITS-1:WORD_IN_WINDOW_BITS];
  assign input_row = input_y[WINDOW_SHIFT+WINDOW_ROW_BITS-1:WINDOW_SHIFT];
  assign in_window = window_count_t'(input_column) < frame_columns && window_row < frame_rows;

  assign position_valid = input_valid && frame_en;
  assign position.first = input_first;
  assign position.lane = input_index[LANE_BITS-1:0];
  assign position.col = input_col;
  assign position.phase = input_y[PHASE_BITS-1:0];
  assign position.in_window = in_window;
  assign position.store = in_window && input_y[PHASE_BITS-1:0] == LAST_PHASE;
  assign position.row_final = input_y[WINDOW_SHIFT-1:PHASE_BITS] == LAST_WINDOW_LINE &&
      window_count_t'(input_column) == frame_columns - 1'b1;
  assign position.last_row = window_row == frame_rows - 1'b1;
  assign position.line = input_y[WINDOW_SHIFT-1:PHASE_BITS];
  assign position.column = input_column;
  assign position.row = input_row;

  always_comb begin
    position_sum = '0;
    for (int unsigned pixel = 0; pixel < BEAT_PIXELS; pixel++) begin
      position_sum = position_sum + HORIZONTAL_SUM_BITS'(input_luma[pixel]);
    end
  end

  // The first line of a group needs no read, because its sums replace the row.
  // Samples outside whole windows are never stored, so they skip the RAM.
  assign ram_re = position_valid && position.in_window && position.lane == '0 &&
      position.phase != FIRST_PHASE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= position_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (position_valid) begin
      sum_token <= position;
      sum <= position_sum;
    end
  end

  // vertical accumulation
  always_comb begin
    if (sum_token.lane != '0) begin
      accumulator_base = accumulator;
    end else if (sum_token.phase == FIRST_PHASE) begin
      accumulator_base = '0;
    end else begin
      accumulator_base = ram_rdata;
    end
    accumulator_next = accumulator_base;
    accumulator_next[sum_token.lane] = accumulator_base[sum_token.lane] + DEC_SAMPLE_BITS'(sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulator_valid <= 1'b0;
    end else begin
      accumulator_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      accumulator_token <= sum_token;
      accumulator <= accumulator_next;
    end
  end

  assign word_done = accumulator_valid && accumulator_token.lane == LAST_LANE;
  assign ram_we = word_done && accumulator_token.in_window && accumulator_token.phase != LAST_PHASE;

  tsh_ram_1r1w #(
      .DEPTH(ACCUMULATOR_WORDS),
      .WIDTH(ACCUMULATOR_BITS)
  ) u_accumulators (
      .clk  (clk),
      .re   (ram_re),
      .raddr(accumulator_addr_t'(position.col)),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(accumulator_addr_t'(accumulator_token.col)),
      .wdata(accumulator)
  );

  // The burst fields of a frame are taken over when its first beat reaches
  // this stage, because the framer already holds the next frame's context
  // while the last words of the previous one drain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base <= '0;
      tag <= '0;
      columns <= '0;
    end else if (accumulator_valid && accumulator_token.first) begin
      base <= frame_dec_base;
      tag <= frame_tag;
      columns <= frame_columns;
    end
  end

  // beat packing
  assign word_in_beat  = accumulator_token.col[WORD_IN_BEAT_BITS-1:0];
  assign beat_complete = word_in_beat == WORD_IN_BEAT_BITS'(WORDS_PER_BEAT - 1);

  always_ff @(posedge clk) begin
    if (word_done && accumulator_token.store && !beat_complete) begin
      beat_words[word_in_beat] <= accumulator;
    end
  end

  assign sample_push = word_done && accumulator_token.store && beat_complete;

  always_comb begin
    for (int unsigned word = 0; word < WORDS_PER_BEAT - 1; word++) begin
      sample_data[word*ACCUMULATOR_BITS+:ACCUMULATOR_BITS] = beat_words[word];
    end
    sample_data[(WORDS_PER_BEAT-1)*ACCUMULATOR_BITS+:ACCUMULATOR_BITS] = accumulator;
  end

  // burst address
  assign burst_push = sample_push &&
      accumulator_token.col[WORD_IN_WINDOW_BITS-1:0] == WORD_IN_WINDOW_BITS'(WORDS_PER_WINDOW - 1);
  assign burst_addr = base + addr_t'({accumulator_token.row, accumulator_token.column, accumulator_token.line,
                                      ROW_BYTE_SHIFT'(0)});
  assign burst_row_final = accumulator_token.row_final;
  assign burst_tag = tag;
  assign burst_row = accumulator_token.row;
  assign burst_columns = columns;
  assign burst_last_row = accumulator_token.last_row;

endmodule
