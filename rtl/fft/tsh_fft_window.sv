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
  localparam int unsigned WEIGHT_BITS = 2 * COEF_BITS;
  localparam int unsigned PARTIAL_BITS = DIFF_BITS + COEF_BITS;
  localparam int unsigned PRODUCT_BITS = DIFF_BITS + WEIGHT_BITS;
  localparam int unsigned GUARDED_BITS = FFT_SAMPLE_BITS + 1;
  localparam int unsigned FULL_SHIFT = 32;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [PARTIAL_BITS-1:0] partial_t;
  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [PRODUCT_BITS:0] doubled_t;
  typedef logic signed [GUARDED_BITS-1:0] guarded_t;

  logic     [     STAGES-1:0] valid;
  logic     [  HALF_BITS-1:0] fold_x;
  logic     [  HALF_BITS-1:0] fold_y;
  diff_t                      diff;
  logic     [WEIGHT_BITS-1:0] weight;
  partial_t                   partial_low;
  partial_t                   partial_high;
  product_t                   product;
  logic     [ SHIFT_BITS-1:0] right_shift;
  doubled_t                   doubled;
  guarded_t                   guarded;

  assign fold_x = in_index[HALF_BITS] ? ~in_index[HALF_BITS-1:0] : in_index[HALF_BITS-1:0];
  assign fold_y = in_index[INDEX_BITS/2+HALF_BITS] ? ~in_index[INDEX_BITS/2+:HALF_BITS] :
      in_index[INDEX_BITS/2+:HALF_BITS];

  // mean removal and window product
  always_ff @(posedge clk) begin
    diff   <= diff_t'({1'b0, in_sample}) - diff_t'({1'b0, mean});
    weight <= WINDOW[fold_x] * WINDOW[fold_y];
  end

  // the 17 x 32 product is split into two 17 x 16 multiplies, with the sum in its own stage
  always_ff @(posedge clk) begin
    partial_low  <= partial_t'(diff) * partial_t'({1'b0, weight[COEF_BITS-1:0]});
    partial_high <= partial_t'(diff) * partial_t'({1'b0, weight[WEIGHT_BITS-1:COEF_BITS]});
  end

  always_ff @(posedge clk) begin
    product <= (product_t'(partial_high) <<< COEF_BITS) + product_t'(partial_low);
  end

  // round on the narrow result with one guard bit, which equals adding 2^31 before the shift
  assign right_shift = SHIFT_BITS'(FULL_SHIFT) - shift;
  assign doubled = {product, 1'b0};

  always_ff @(posedge clk) begin
    guarded <= GUARDED_BITS'(doubled >>> right_shift);
  end

  always_ff @(posedge clk) begin
    out_re <= FFT_SAMPLE_BITS'((guarded + guarded_t'(1)) >>> 1);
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
