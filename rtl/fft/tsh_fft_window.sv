module tsh_fft_window
  import tsh_pkg::*;
  import tsh_fft_tables_pkg::*;
#(
    localparam int unsigned INDEX_BITS = FFT_INDEX_BITS,
    localparam int unsigned SHIFT_BITS = 6
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic        [DEC_SAMPLE_BITS-1:0] in_sample,
    input  logic        [     INDEX_BITS-1:0] in_index,
    input  logic        [DEC_SAMPLE_BITS-1:0] mean,
    input  logic        [     SHIFT_BITS-1:0] shift,
    output logic                              out_valid,
    output logic signed [FFT_SAMPLE_BITS-1:0] out_re
);

  localparam int unsigned COEF_BITS = 16;
  localparam int unsigned HALF_BITS = 4;
  localparam int unsigned STAGES = 5;
  localparam int unsigned DIFF_BITS = DEC_SAMPLE_BITS + 1;
  localparam int unsigned PRODUCT_BITS = DIFF_BITS + COEF_BITS + 1;
  localparam int unsigned ROUND_BITS = PRODUCT_BITS + 1;
  localparam int unsigned UNITY_SHIFT = 16;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [ROUND_BITS-1:0] round_t;

  logic     [     STAGES-1:0] valid;
  logic     [  HALF_BITS-1:0] fold_x;
  logic     [  HALF_BITS-1:0] fold_y;
  diff_t                      diff1;
  diff_t                      diff2;
  logic     [2*COEF_BITS-1:0] square;
  logic     [  COEF_BITS-1:0] coef;
  product_t                   product;
  round_t                     rounded;
  logic                       left;
  logic     [ SHIFT_BITS-1:0] left_shift;
  logic     [ SHIFT_BITS-1:0] right_shift;
  round_t                     rounding;

  assign fold_x = in_index[HALF_BITS] ? ~in_index[HALF_BITS-1:0] : in_index[HALF_BITS-1:0];
  assign fold_y = in_index[INDEX_BITS/2+HALF_BITS] ? ~in_index[INDEX_BITS/2+:HALF_BITS] :
      in_index[INDEX_BITS/2+:HALF_BITS];

  // mean removal and window product
  always_ff @(posedge clk) begin
    diff1  <= diff_t'({1'b0, in_sample}) - diff_t'({1'b0, mean});
    square <= WINDOW[fold_x] * WINDOW[fold_y];
  end

  // coefficient
  always_ff @(posedge clk) begin
    diff2 <= diff1;
    coef  <= COEF_BITS'((square + (2 * COEF_BITS)'(1 << (COEF_BITS - 1))) >> COEF_BITS);
  end

  // sample times coefficient
  always_ff @(posedge clk) begin
    product <= product_t'(diff2) * product_t'({1'b0, coef});
  end

  // scale and round
  assign left = shift >= SHIFT_BITS'(UNITY_SHIFT);
  assign left_shift = shift - SHIFT_BITS'(UNITY_SHIFT);
  assign right_shift = SHIFT_BITS'(UNITY_SHIFT) - shift;
  assign rounding = left ? '0 : round_t'(1) <<< (right_shift - 1'b1);

  always_ff @(posedge clk) begin
    rounded <= round_t'(product) + rounding;
  end

  always_ff @(posedge clk) begin
    out_re <= left ? FFT_SAMPLE_BITS'(rounded <<< left_shift) : FFT_SAMPLE_BITS'(rounded >>> right_shift);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid[STAGES-1];

endmodule
