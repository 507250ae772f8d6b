module tsh_filter_lane_formal
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
(
    input logic clk,

    input pixel_t              cur,
    input pixel_t              own,
    input pixel_t              zero,
    input error_t              smooth,
    input error_t              smooth_zero,
    input signed_error_t       smooth_signed,
    input rho_t                rho,
    input coring_t             coring,
    input logic                fallback,
    input logic                half,
    input gain_t               low,
    input gain_t               span,
    input logic          [7:0] confidence,
    input logic          [7:0] zero_confidence,
    input gain_t               chroma_gain
);

  localparam int unsigned STAGES = 10;
  localparam int unsigned FILL_BITS = $clog2(STAGES + 1);
  localparam int unsigned DIFF_BITS = SAMPLE_BITS + 1;

  typedef struct packed {
    pixel_t     cur;
    pixel_t     mc;
    logic       fallback;
    logic       half;
    gain_t      low;
    gain_t      span;
    logic [7:0] confidence;
    logic [7:0] zero_confidence;
    gain_t      chroma_gain;
  } entry_t;

  function automatic logic between(input sample_t value, input sample_t first,
                                   input sample_t second);
    return (first <= second) ? (value >= first && value <= second)
        : (value >= second && value <= first);
  endfunction

  // the block gains are clamped by the output stage before they reach the lane
  always_comb begin
    assume (low <= GAIN_ONE && span <= GAIN_ONE - low);
  end

  // a fallback block is predicted from the zero vector where its error is lower
  entry_t entry;

  assign entry.cur = cur;
  assign entry.mc = (fallback && smooth_zero < smooth) ? zero : own;
  assign entry.fallback = fallback;
  assign entry.half = half;
  assign entry.low = low;
  assign entry.span = span;
  assign entry.confidence = confidence;
  assign entry.zero_confidence = zero_confidence;
  assign entry.chroma_gain = chroma_gain;

  // block parameters follow their pixel through the stages
  entry_t pipe[STAGES+1];

  assign pipe[0] = entry;

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= STAGES; stage++) begin
      pipe[stage] <= pipe[stage-1];
    end
  end

  pixel_t own_pipe[STAGES+1];

  assign own_pipe[0] = own;

  always_ff @(posedge clk) begin
    for (int stage = 1; stage <= STAGES; stage++) begin
      own_pipe[stage] <= own_pipe[stage-1];
    end
  end

  pixel_t out;

  tsh_filter_lane u_lane (
      .clk               (clk),
      .cur               (cur),
      .own               (own),
      .zero              (zero),
      .smooth            (smooth),
      .smooth_zero       (smooth_zero),
      .smooth_signed     (smooth_signed),
      .rho               (rho),
      .coring            (coring),
      .fallback_s2       (pipe[2].fallback),
      .half_s2           (pipe[2].half),
      .span_s3           (pipe[3].span),
      .low_s4            (pipe[4].low),
      .confidence_s5     (pipe[5].confidence),
      .zero_confidence_s5(pipe[5].zero_confidence),
      .fallback_s6       (pipe[6].fallback),
      .chroma_gain_s7    (pipe[7].chroma_gain),
      .out               (out)
  );

  // the lane has no reset, so the check starts once the pipeline is full
  logic [FILL_BITS-1:0] filled;

  initial filled = '0;

  always_ff @(posedge clk) begin
    if (filled != FILL_BITS'(STAGES)) filled <= filled + 1'b1;
  end

  // the correction lies between 0 and cur - M, and only a half-pel FILTER pixel has one
  logic signed [DIFF_BITS-1:0] correction;
  logic signed [DIFF_BITS-1:0] own_error;

  assign correction = u_lane.s3_correction;
  assign own_error  = $signed({1'b0, pipe[3].cur.y}) - $signed({1'b0, own_pipe[3].y});

  always_comb begin
    if (filled >= FILL_BITS'(3)) begin
      correction_range :
      assert ((own_error >= 0 ? (correction >= 0 && correction <= own_error)
          : (correction <= 0 && correction >= own_error))
          && ((pipe[3].half && !pipe[3].fallback) || correction == '0));
    end
  end

  always_comb begin
    if (filled == FILL_BITS'(STAGES)) begin
      output_convex :
      assert (between(
          out.y, pipe[STAGES].cur.y, pipe[STAGES].mc.y
      ) && between(
          out.c, pipe[STAGES].cur.c, pipe[STAGES].mc.c
      ));
    end
  end

endmodule
