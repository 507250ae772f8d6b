module tsh_fft_twiddle
  import tsh_fft_tables_pkg::*;
#(
    parameter  bit          SECOND        = 1'b0,
    parameter  int unsigned DATA_BITS     = 24,
    parameter  int unsigned TAG_BITS      = 3,
    localparam int unsigned POSITION_BITS = 5
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            advance,
    input  logic signed [    DATA_BITS-1:0] in_re,
    input  logic signed [    DATA_BITS-1:0] in_im,
    input  logic        [POSITION_BITS-1:0] in_position,
    input  logic        [     TAG_BITS-1:0] in_tag,
    output logic signed [    DATA_BITS-1:0] out_re,
    output logic signed [    DATA_BITS-1:0] out_im,
    output logic        [POSITION_BITS-1:0] out_position,
    output logic        [     TAG_BITS-1:0] out_tag
);

  localparam int unsigned COEF_BITS = 16;
  localparam int unsigned COEF_FRACTION = 14;
  localparam int unsigned PRODUCT_BITS = DATA_BITS + COEF_BITS;
  localparam int unsigned EXPONENT_BITS = 5;

  typedef logic signed [PRODUCT_BITS-1:0] product_t;
  typedef logic signed [PRODUCT_BITS:0] sum_t;
  typedef logic signed [COEF_BITS-1:0] coef_t;

  localparam sum_t ROUNDING = sum_t'(1) <<< (COEF_FRACTION - 1);

  logic     [EXPONENT_BITS-1:0] exponent;
  logic     [              1:0] quadrant;
  coef_t                        coef_re;
  coef_t                        coef_im;
  product_t                     re_by_re;
  product_t                     im_by_im;
  product_t                     re_by_im;
  product_t                     im_by_re;
  logic     [POSITION_BITS-1:0] product_position;
  logic     [     TAG_BITS-1:0] product_tag;
  sum_t                         sum_re;
  sum_t                         sum_im;

  // exponent from frame position
  if (SECOND) begin : g_second
    assign quadrant = {in_position[1], in_position[2]};
    assign exponent = in_position[0] ? EXPONENT_BITS'({quadrant, 2'b00}) : '0;
  end else begin : g_first
    assign quadrant = {in_position[3], in_position[4]};
    assign exponent = EXPONENT_BITS'(in_position[2:0]) * EXPONENT_BITS'(quadrant);
  end

  assign coef_re = TWIDDLE_RE[exponent];
  assign coef_im = TWIDDLE_IM[exponent];

  // products
  always_ff @(posedge clk) begin
    if (advance) begin
      re_by_re <= in_re * coef_re;
      im_by_im <= in_im * coef_im;
      re_by_im <= in_re * coef_im;
      im_by_re <= in_im * coef_re;
    end
  end

  // sums
  assign sum_re = sum_t'(re_by_re) - sum_t'(im_by_im) + ROUNDING;
  assign sum_im = sum_t'(re_by_im) + sum_t'(im_by_re) + ROUNDING;

  always_ff @(posedge clk) begin
    if (advance) begin
      out_re <= DATA_BITS'(sum_re >>> COEF_FRACTION);
      out_im <= DATA_BITS'(sum_im >>> COEF_FRACTION);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_position <= '0;
      product_tag <= '0;
      out_position <= '0;
      out_tag <= '0;
    end else if (advance) begin
      product_position <= in_position;
      product_tag <= in_tag;
      out_position <= product_position;
      out_tag <= product_tag;
    end
  end

endmodule
