module tsh_filter_lane
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
(
    input logic clk,

    input pixel_t cur,
    input pixel_t own,
    input pixel_t zero,
    input error_t smooth,
    input error_t smooth_zero,
    input signed_error_t smooth_signed,
    input rho_t rho,
    input coring_t coring,

    // block parameters per stage
    input logic        fallback_s2,
    input logic        half_s2,
    input gain_t       span_s3,
    input gain_t       low_s4,
    input logic  [7:0] confidence_s5,
    input logic  [7:0] zero_confidence_s5,
    input logic        fallback_s6,
    input gain_t       chroma_gain_s7,

    output pixel_t out
);

  localparam int unsigned PRODUCT_BITS = ERROR_BITS + RHO_BITS;
  localparam int unsigned SPAN_BITS = 10;
  localparam int unsigned DIFF_BITS = SAMPLE_BITS + 1;
  localparam int unsigned WEIGHTED_BITS = DIFF_BITS + GAIN_BITS + 1;
  localparam logic [NORM_BITS-1:0] NORM_MAX = '1;
  localparam logic [NORM_BITS-1:0] NORM_KNEE = 12'd256;
  localparam logic [NORM_BITS-1:0] NORM_HIGH = 12'd768;
  localparam logic [SPAN_BITS-1:0] SPAN_MAX = 10'd512;

  typedef logic signed [DIFF_BITS-1:0] diff_t;
  typedef logic signed [WEIGHTED_BITS-1:0] weighted_t;

  // min(4095, product >> 8)
  function automatic logic [NORM_BITS-1:0] normalize(input logic [PRODUCT_BITS-9:0] scaled);
    return (scaled > (PRODUCT_BITS - 8)'(NORM_MAX)) ? NORM_MAX : NORM_BITS'(scaled);
  endfunction

  function automatic sample_t apply_gain(input sample_t base, input weighted_t weighted);
    weighted_t rounded;
    rounded = (weighted + weighted_t'(64)) >>> 7;
    return sample_t'(WEIGHTED_BITS'(base) + rounded);
  endfunction

  // stage 1
  pixel_t s1_cur;
  pixel_t s1_own;
  pixel_t s1_zero;
  error_t s1_smooth;
  error_t s1_smooth_zero;
  signed_error_t s1_smooth_signed;
  rho_t s1_rho;
  coring_t s1_coring;

  always_ff @(posedge clk) begin
    s1_cur           <= cur;
    s1_own           <= own;
    s1_zero          <= zero;
    s1_smooth        <= smooth;
    s1_smooth_zero   <= smooth_zero;
    s1_smooth_signed <= smooth_signed;
    s1_rho           <= rho;
    s1_coring        <= coring;
  end

  // stage 2: unscaled t
  logic [PRODUCT_BITS-9:0] s2_scaled;
  logic [PRODUCT_BITS-9:0] s2_scaled_zero;
  logic s2_zero_lower;
  pixel_t s2_cur;
  pixel_t s2_own;
  pixel_t s2_zero;
  diff_t s2_own_diff;
  signed_error_t s2_smooth_signed;
  signed_error_t coring_signed;
  signed_error_t cored;

  // the smoothed signed error moves towards zero by half of sigma
  assign coring_signed = signed_error_t'({1'b0, s1_coring});

  always_comb begin
    if (s1_smooth_signed > coring_signed) begin
      cored = s1_smooth_signed - coring_signed;
    end else if (s1_smooth_signed < -coring_signed) begin
      cored = s1_smooth_signed + coring_signed;
    end else begin
      cored = '0;
    end
  end

  always_ff @(posedge clk) begin
    s2_scaled <= (PRODUCT_BITS - 8)'((PRODUCT_BITS'(s1_smooth) * PRODUCT_BITS'(s1_rho)) >> 8);
    s2_scaled_zero  <= (PRODUCT_BITS - 8)'((PRODUCT_BITS'(s1_smooth_zero) * PRODUCT_BITS'(s1_rho))
        >> 8);
    s2_zero_lower <= s1_smooth_zero < s1_smooth;
    s2_cur <= s1_cur;
    s2_own <= s1_own;
    s2_zero <= s1_zero;
    s2_own_diff <= diff_t'({1'b0, s1_cur.y}) - diff_t'({1'b0, s1_own.y});
    s2_smooth_signed <= cored;
  end

  // stage 3: t, fallback, prediction
  logic [NORM_BITS-1:0] norm;
  logic [NORM_BITS-1:0] norm_zero;
  logic [NORM_BITS-1:0] norm_used;
  logic use_zero;
  logic both_high;
  pixel_t predicted;
  logic [SPAN_BITS-1:0] s3_over;
  logic s3_both_high;
  logic s3_use_zero;
  pixel_t s3_pred;
  diff_t s3_diff_y;
  diff_t s3_diff_c;
  diff_t correction;
  diff_t s3_correction;

  assign norm = normalize(s2_scaled);
  assign norm_zero = normalize(s2_scaled_zero);
  // the prediction follows s0 < s even where k is only forced to 1, which the chroma sees
  // when CHROMA_GAIN is below 64
  assign both_high = norm >= NORM_HIGH && norm_zero >= NORM_HIGH;
  assign use_zero = fallback_s2 && s2_zero_lower;
  assign norm_used = use_zero ? norm_zero : norm;
  assign predicted = use_zero ? s2_zero : s2_own;

  // half-pel correction between 0 and cur - M, never with the zero prediction
  always_comb begin
    correction = '0;
    if (half_s2 && !fallback_s2) begin
      if (!s2_own_diff[DIFF_BITS-1]) begin
        if (s2_smooth_signed > s2_own_diff) begin
          correction = s2_own_diff;
        end else if (!s2_smooth_signed[SIGNED_BITS-1]) begin
          correction = s2_smooth_signed;
        end
      end else begin
        if (s2_smooth_signed < s2_own_diff) begin
          correction = s2_own_diff;
        end else if (s2_smooth_signed[SIGNED_BITS-1]) begin
          correction = s2_smooth_signed;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (norm_used <= NORM_KNEE) begin
      s3_over <= '0;
    end else if (norm_used - NORM_KNEE >= NORM_BITS'(SPAN_MAX)) begin
      s3_over <= SPAN_MAX;
    end else begin
      s3_over <= SPAN_BITS'(norm_used - NORM_KNEE);
    end
    s3_both_high  <= both_high;
    s3_use_zero   <= use_zero;
    s3_pred       <= predicted;
    s3_diff_y     <= diff_t'({1'b0, s2_cur.y}) - diff_t'({1'b0, predicted.y});
    s3_diff_c     <= diff_t'({1'b0, s2_cur.c}) - diff_t'({1'b0, predicted.c});
    s3_correction <= correction;
  end

  // stage 4: k span, corrected luma prediction
  logic [GAIN_BITS+SPAN_BITS-1:0] s4_ramp;
  logic s4_both_high;
  logic s4_use_zero;
  pixel_t s4_pred;
  diff_t s4_diff_y;
  diff_t s4_diff_c;

  always_ff @(posedge clk) begin
    s4_ramp      <= (GAIN_BITS + SPAN_BITS)'(span_s3) * (GAIN_BITS + SPAN_BITS)'(s3_over);
    s4_both_high <= s3_both_high;
    s4_use_zero  <= s3_use_zero;
    s4_pred.y    <= sample_t'(diff_t'({1'b0, s3_pred.y}) + s3_correction);
    s4_pred.c    <= s3_pred.c;
    s4_diff_y    <= s3_diff_y - s3_correction;
    s4_diff_c    <= s3_diff_c;
  end

  // stage 5: k(t)
  gain_t  s5_gain;
  gain_t  s5_headroom;
  logic   s5_both_high;
  logic   s5_use_zero;
  pixel_t s5_pred;
  diff_t  s5_diff_y;
  diff_t  s5_diff_c;
  gain_t  ramp_gain;

  assign ramp_gain = low_s4 + gain_t'(s4_ramp >> 9);

  always_ff @(posedge clk) begin
    s5_gain      <= ramp_gain;
    s5_headroom  <= GAIN_ONE - ramp_gain;
    s5_both_high <= s4_both_high;
    s5_use_zero  <= s4_use_zero;
    s5_pred      <= s4_pred;
    s5_diff_y    <= s4_diff_y;
    s5_diff_c    <= s4_diff_c;
  end

  // stage 6: gating product with the confidence of the chosen prediction
  logic [2*GAIN_BITS-1:0] s6_gate;
  logic [7:0] gate_confidence;
  gain_t s6_gain;
  logic s6_both_high;
  pixel_t s6_pred;
  diff_t s6_diff_y;
  diff_t s6_diff_c;

  assign gate_confidence = s5_use_zero ? zero_confidence_s5 : confidence_s5;

  always_ff @(posedge clk) begin
    s6_gate      <= (2 * GAIN_BITS)'(s5_headroom) * (2 * GAIN_BITS)'(8'd255 - gate_confidence);
    s6_gain      <= s5_gain;
    s6_both_high <= s5_both_high;
    s6_pred      <= s5_pred;
    s6_diff_y    <= s5_diff_y;
    s6_diff_c    <= s5_diff_c;
  end

  // stage 7: mode luma gain
  gain_t  s7_gain;
  pixel_t s7_pred;
  diff_t  s7_diff_y;
  diff_t  s7_diff_c;

  always_ff @(posedge clk) begin
    if (fallback_s6 && s6_both_high) begin
      s7_gain <= GAIN_ONE;
    end else begin
      s7_gain <= s6_gain + gain_t'(s6_gate >> 8);
    end
    s7_pred   <= s6_pred;
    s7_diff_y <= s6_diff_y;
    s7_diff_c <= s6_diff_c;
  end

  // stage 8: luma product
  weighted_t s8_weighted_y;
  logic [2*GAIN_BITS-1:0] s8_chroma_product;
  pixel_t s8_pred;
  diff_t s8_diff_c;

  always_ff @(posedge clk) begin
    s8_weighted_y     <= weighted_t'($signed({1'b0, s7_gain})) * weighted_t'(s7_diff_y);
    s8_chroma_product <= (2 * GAIN_BITS)'(s7_gain) * (2 * GAIN_BITS)'(chroma_gain_s7);
    s8_pred           <= s7_pred;
    s8_diff_c         <= s7_diff_c;
  end

  // stage 9: luma output
  gain_t chroma_k;
  sample_t s9_y;
  weighted_t s9_weighted_c;
  sample_t s9_pred_c;

  assign chroma_k = (s8_chroma_product >> 6) > (2 * GAIN_BITS)'(GAIN_ONE) ? GAIN_ONE
      : gain_t'(s8_chroma_product >> 6);

  always_ff @(posedge clk) begin
    s9_y          <= apply_gain(s8_pred.y, s8_weighted_y);
    s9_weighted_c <= weighted_t'($signed({1'b0, chroma_k})) * weighted_t'(s8_diff_c);
    s9_pred_c     <= s8_pred.c;
  end

  // stage 10: chroma output
  always_ff @(posedge clk) begin
    out.y <= s9_y;
    out.c <= apply_gain(s9_pred_c, s9_weighted_c);
  end

endmodule
