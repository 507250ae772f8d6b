module tsh_search_sad
  import tsh_pkg::*;
  import tsh_search_pkg::*;
#(
    parameter  int unsigned SLOTS     = 2,
    localparam int unsigned SLOT_BITS = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        sample_valid,
    input logic                        sample_second,
    input logic      [REGION_BITS-1:0] sample_data,
    input logic                        sample_error,
    input logic      [  SLOT_BITS-1:0] sample_slot,
    input mv_t                         sample_mv,
    input eval_tag_t                   sample_tag,

    input block_luma_t luma     [SLOTS],
    input lambda_t     lambda   [SLOTS],
    input mv_t         predictor[SLOTS],

    output logic                      result_valid,
    output logic      [SLOT_BITS-1:0] result_slot,
    output mv_t                       result_mv,
    output eval_tag_t                 result_tag,
    output sad_t                      result_sad,
    output cost_t                     result_cost,
    output logic                      result_error
);

  localparam int unsigned SOURCE_ROWS = HALF_ROWS + 1;
  localparam int unsigned SOURCE_COLUMNS = BLOCK_WIDTH + 1;
  localparam int unsigned HALF_SAD_BITS = SAMPLE_BITS + $clog2(HALF_PIXELS);

  typedef logic [SAMPLE_BITS:0] column_sum_t;
  typedef logic [SAMPLE_BITS+1:0] corner_sum_t;
  typedef logic [SAMPLE_BITS-1:0] prediction_t[HALF_PIXELS];

  // evaluation carried along the stages
  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    mv_t                  mv;
    eval_tag_t            tag;
    logic                 error;
    logic                 second;
  } stage_meta_t;

  stage_meta_t sample_meta;

  assign sample_meta = '{
          slot: sample_slot,
          mv: sample_mv,
          tag: sample_tag,
          error: sample_error,
          second: sample_second
      };

  // source rows, with row 4 of the first read kept for the second
  sample_t edge_row[SOURCE_COLUMNS];
  sample_t source[SOURCE_ROWS][SOURCE_COLUMNS];

  function automatic sample_t region_sample(input int column, input int row);
    return sample_data[SAMPLE_BITS*(REGION_WIDTH*row+column)+:SAMPLE_BITS];
  endfunction

  always_comb begin
    for (int row = 0; row < SOURCE_ROWS; row++) begin
      for (int column = 0; column < SOURCE_COLUMNS; column++) begin
        if (!sample_second) begin
          source[row][column] = region_sample(column, row);
        end else if (row == 0) begin
          source[row][column] = edge_row[column];
        end else begin
          source[row][column] = region_sample(column, row - 1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid && !sample_second) begin
      for (int column = 0; column < SOURCE_COLUMNS; column++) begin
        edge_row[column] <= region_sample(column, HALF_ROWS);
      end
    end
  end

  // bilinear prediction in one form: (2 - fx) R(a) + fx R(a + 1) is R(a) + R(a or a + 1),
  // and (h + 1) >> 1 equals (h + h + 2) >> 2
  logic fraction_x;
  logic fraction_y;
  column_sum_t horizontal[SOURCE_ROWS][BLOCK_WIDTH];
  prediction_t prediction_next;

  assign fraction_x = sample_mv.x[0];
  assign fraction_y = sample_mv.y[0];

  always_comb begin
    for (int row = 0; row < SOURCE_ROWS; row++) begin
      for (int column = 0; column < BLOCK_WIDTH; column++) begin
        sample_t neighbour;
        neighbour = fraction_x ? source[row][column+1] : source[row][column];
        horizontal[row][column] = column_sum_t'(source[row][column]) + column_sum_t'(neighbour);
      end
    end
    for (int row = 0; row < HALF_ROWS; row++) begin
      for (int column = 0; column < BLOCK_WIDTH; column++) begin
        column_sum_t below;
        corner_sum_t total;
        below = fraction_y ? horizontal[row+1][column] : horizontal[row][column];
        total = corner_sum_t'(horizontal[row][column]) + corner_sum_t'(below) + corner_sum_t'(2);
        prediction_next[BLOCK_WIDTH*row+column] = SAMPLE_BITS'(total >> 2);
      end
    end
  end

  // penalty distance
  distance_t distance_next;

  always_comb begin
    logic signed [MV_BITS:0] dx;
    logic signed [MV_BITS:0] dy;
    logic [MV_BITS-1:0] magnitude_x;
    logic [MV_BITS-1:0] magnitude_y;
    dx = $signed({sample_mv.x[MV_BITS-1], sample_mv.x}) -
        $signed({predictor[sample_slot].x[MV_BITS-1], predictor[sample_slot].x});
    dy = $signed({sample_mv.y[MV_BITS-1], sample_mv.y}) -
        $signed({predictor[sample_slot].y[MV_BITS-1], predictor[sample_slot].y});
    magnitude_x = dx[MV_BITS] ? MV_BITS'(-dx) : dx[MV_BITS-1:0];
    magnitude_y = dy[MV_BITS] ? MV_BITS'(-dy) : dy[MV_BITS-1:0];
    distance_next = distance_t'(magnitude_x) + distance_t'(magnitude_y);
  end

  // prediction stage
  logic        prediction_valid;
  stage_meta_t prediction_meta;
  prediction_t prediction;
  distance_t   prediction_distance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prediction_valid <= 1'b0;
    end else begin
      prediction_valid <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      prediction_meta     <= sample_meta;
      prediction          <= prediction_next;
      prediction_distance <= distance_next;
    end
  end

  // absolute differences as ones' complement, with each sign entering a later adder as
  // carry to save the increments
  logic [HALF_LUMA_BITS-1:0] current;
  logic [SAMPLE_BITS-1:0] magnitude[HALF_PIXELS];
  logic [HALF_PIXELS-1:0] sign;
  logic [SAMPLE_BITS:0] level1[HALF_PIXELS/2];
  logic [SAMPLE_BITS+1:0] level2_next[HALF_PIXELS/4];

  assign current = luma[prediction_meta.slot][HALF_LUMA_BITS*prediction_meta.second+:HALF_LUMA_BITS];

  always_comb begin
    for (int pixel = 0; pixel < HALF_PIXELS; pixel++) begin
      logic [SAMPLE_BITS:0] difference;
      difference = {1'b0, current[SAMPLE_BITS*pixel+:SAMPLE_BITS]} - {1'b0, prediction[pixel]};
      magnitude[pixel] = difference[SAMPLE_BITS-1:0] ^ {SAMPLE_BITS{difference[SAMPLE_BITS]}};
      sign[pixel] = difference[SAMPLE_BITS];
    end
    for (int k = 0; k < HALF_PIXELS / 2; k++) begin
      level1[k] = (SAMPLE_BITS + 1)'(magnitude[2*k]) + (SAMPLE_BITS + 1)'(magnitude[2*k+1]) +
          (SAMPLE_BITS + 1)'(sign[k]);
    end
    for (int k = 0; k < HALF_PIXELS / 4; k++) begin
      level2_next[k] = (SAMPLE_BITS + 2)'(level1[2*k]) + (SAMPLE_BITS + 2)'(level1[2*k+1]) +
          (SAMPLE_BITS + 2)'(sign[HALF_PIXELS/2+k]);
    end
  end

  logic                            difference_valid;
  stage_meta_t                     difference_meta;
  logic        [  SAMPLE_BITS+1:0] level2             [HALF_PIXELS/4];
  logic        [HALF_PIXELS/4-1:0] carry2;
  penalty_t                        difference_penalty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      difference_valid <= 1'b0;
    end else begin
      difference_valid <= prediction_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (prediction_valid) begin
      difference_meta <= prediction_meta;
      level2 <= level2_next;
      carry2 <= sign[HALF_PIXELS-1:HALF_PIXELS-HALF_PIXELS/4];
      difference_penalty <= penalty_t'(lambda[prediction_meta.slot]) * penalty_t'(prediction_distance);
    end
  end

  // adder levels 3 to 5
  logic [SAMPLE_BITS+2:0] level3[HALF_PIXELS/8];
  logic [SAMPLE_BITS+3:0] level4[HALF_PIXELS/16];
  logic [SAMPLE_BITS+4:0] level5_next[HALF_PIXELS/32];

  always_comb begin
    for (int k = 0; k < HALF_PIXELS / 8; k++) begin
      level3[k] = (SAMPLE_BITS + 3)'(level2[2*k]) + (SAMPLE_BITS + 3)'(level2[2*k+1]) +
          (SAMPLE_BITS + 3)'(carry2[k]);
    end
    for (int k = 0; k < HALF_PIXELS / 16; k++) begin
      level4[k] = (SAMPLE_BITS + 4)'(level3[2*k]) + (SAMPLE_BITS + 4)'(level3[2*k+1]) +
          (SAMPLE_BITS + 4)'(carry2[HALF_PIXELS/8+k]);
    end
    for (int k = 0; k < HALF_PIXELS / 32; k++) begin
      level5_next[k] = (SAMPLE_BITS + 5)'(level4[2*k]) + (SAMPLE_BITS + 5)'(level4[2*k+1]) +
          (SAMPLE_BITS + 5)'(carry2[HALF_PIXELS/8+HALF_PIXELS/16+k]);
    end
  end

  logic                             sum_valid;
  stage_meta_t                      sum_meta;
  logic        [   SAMPLE_BITS+4:0] level5      [HALF_PIXELS/32];
  logic        [HALF_PIXELS/32-1:0] carry5;
  penalty_t                         sum_penalty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= difference_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (difference_valid) begin
      sum_meta    <= difference_meta;
      level5      <= level5_next;
      carry5      <= carry2[HALF_PIXELS/4-1:HALF_PIXELS/4-HALF_PIXELS/32];
      sum_penalty <= difference_penalty;
    end
  end

  // last level, evaluation halves
  logic  [HALF_SAD_BITS-1:0] half_sum;
  sad_t                      held_sad;
  cost_t                     held_cost;
  logic                      held_error;

  assign half_sum = HALF_SAD_BITS'(level5[0]) + HALF_SAD_BITS'(level5[1]) + HALF_SAD_BITS'(carry5[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= sum_valid && sum_meta.second;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid && !sum_meta.second) begin
      held_sad   <= sad_t'(half_sum) + sad_t'(carry5[1]);
      held_cost  <= cost_t'(half_sum) + cost_t'(sum_penalty) + cost_t'(carry5[1]);
      held_error <= sum_meta.error;
    end
    if (sum_valid && sum_meta.second) begin
      result_slot  <= sum_meta.slot;
      result_mv    <= sum_meta.mv;
      result_tag   <= sum_meta.tag;
      result_sad   <= held_sad + sad_t'(half_sum) + sad_t'(carry5[1]);
      result_cost  <= held_cost + cost_t'(half_sum) + cost_t'(carry5[1]);
      result_error <= held_error || sum_meta.error;
    end
  end

endmodule
