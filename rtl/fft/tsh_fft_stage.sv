module tsh_fft_stage #(
    parameter  int unsigned SPAN          = 16,
    parameter  bit          ROTATE        = 1'b0,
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

  localparam int unsigned SPAN_BIT = $clog2(SPAN);

  typedef logic signed [DATA_BITS-1:0] data_t;
  typedef logic signed [DATA_BITS:0] wide_t;

  data_t                head_re;
  data_t                head_im;
  logic  [TAG_BITS-1:0] head_tag;
  data_t                delay_re    [SPAN];
  data_t                delay_im    [SPAN];
  logic  [TAG_BITS-1:0] delay_tag   [SPAN];
  logic                 second_half;
  logic                 rotate_now;
  data_t                sum_re;
  data_t                sum_im;
  data_t                diff_re;
  data_t                diff_im;
  data_t                turn_re;
  data_t                turn_im;
  data_t                push_re;
  data_t                push_im;

  assign head_re = delay_re[SPAN-1];
  assign head_im = delay_im[SPAN-1];
  assign head_tag = delay_tag[SPAN-1];
  assign second_half = in_position[SPAN_BIT];

  // the -j rotation of radix-2^2 lands on the last quarter of each 2*SPAN block
  if (ROTATE) begin : g_rotate
    assign rotate_now = second_half && in_position[SPAN_BIT-1];
  end else begin : g_plain
    assign rotate_now = 1'b0;
  end

  // butterfly
  assign sum_re  = data_t'((wide_t'(head_re) + wide_t'(in_re) + 1'b1) >>> 1);
  assign sum_im  = data_t'((wide_t'(head_im) + wide_t'(in_im) + 1'b1) >>> 1);
  assign diff_re = data_t'((wide_t'(head_re) - wide_t'(in_re) + 1'b1) >>> 1);
  assign diff_im = data_t'((wide_t'(head_im) - wide_t'(in_im) + 1'b1) >>> 1);

  // -j times the difference, rounded exactly as the unrotated one
  assign turn_re = diff_im;
  assign turn_im = data_t'((wide_t'(in_re) - wide_t'(head_re)) >>> 1);

  always_comb begin
    push_re = in_re;
    push_im = in_im;
    if (second_half) begin
      push_re = rotate_now ? turn_re : diff_re;
      push_im = rotate_now ? turn_im : diff_im;
    end
  end

  // feedback delay
  always_ff @(posedge clk) begin
    if (advance) begin
      delay_re[0] <= push_re;
      delay_im[0] <= push_im;
      for (int i = 1; i < SPAN; i++) begin
        delay_re[i] <= delay_re[i-1];
        delay_im[i] <= delay_im[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SPAN; i++) begin
        delay_tag[i] <= '0;
      end
    end else if (advance) begin
      delay_tag[0] <= in_tag;
      for (int i = 1; i < SPAN; i++) begin
        delay_tag[i] <= delay_tag[i-1];
      end
    end
  end

  // output register
  always_ff @(posedge clk) begin
    if (advance) begin
      out_re <= second_half ? sum_re : head_re;
      out_im <= second_half ? sum_im : head_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_position <= '0;
      out_tag <= '0;
    end else if (advance) begin
      out_position <= in_position - POSITION_BITS'(SPAN);
      out_tag <= head_tag;
    end
  end

endmodule
