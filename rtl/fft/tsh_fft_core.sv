module tsh_fft_core
  import tsh_pkg::*;
#(
    parameter  int unsigned TAG_BITS      = 3,
    localparam int unsigned POSITION_BITS = 5,
    localparam int unsigned IO_BITS       = FFT_SAMPLE_BITS,
    localparam int unsigned GUARD         = 4,
    localparam int unsigned DATA_BITS     = FFT_SAMPLE_BITS + GUARD
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic signed [ IO_BITS-1:0] in_re,
    input  logic signed [ IO_BITS-1:0] in_im,
    input  logic        [TAG_BITS-1:0] in_tag,
    output logic signed [ IO_BITS-1:0] out_re,
    output logic signed [ IO_BITS-1:0] out_im,
    output logic        [TAG_BITS-1:0] out_tag
);

  localparam int unsigned STAGES = 8;

  typedef logic signed [DATA_BITS-1:0] data_t;
  typedef logic signed [DATA_BITS:0] wide_t;

  localparam wide_t ROUNDING = wide_t'(1) <<< (GUARD - 1);

  data_t                           re          [STAGES];
  data_t                           im          [STAGES];
  logic        [POSITION_BITS-1:0] position    [STAGES];
  logic        [     TAG_BITS-1:0] tag         [STAGES];
  logic        [POSITION_BITS-1:0] in_position;
  logic signed [      IO_BITS-1:0] round_re;
  logic signed [      IO_BITS-1:0] round_im;

  // input register with guard bits
  always_ff @(posedge clk) begin
    if (advance) begin
      re[0] <= data_t'(in_re) <<< GUARD;
      im[0] <= data_t'(in_im) <<< GUARD;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_position <= '0;
      position[0] <= '0;
      tag[0] <= '0;
    end else if (advance) begin
      in_position <= in_position + 1'b1;
      position[0] <= in_position;
      tag[0] <= in_tag;
    end
  end

  // radix-2^2 stages
  tsh_fft_stage #(
      .SPAN     (16),
      .ROTATE   (1'b1),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_span16 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[0]),
      .in_im       (im[0]),
      .in_position (position[0]),
      .in_tag      (tag[0]),
      .out_re      (re[1]),
      .out_im      (im[1]),
      .out_position(position[1]),
      .out_tag     (tag[1])
  );

  tsh_fft_stage #(
      .SPAN     (8),
      .ROTATE   (1'b0),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_span8 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[1]),
      .in_im       (im[1]),
      .in_position (position[1]),
      .in_tag      (tag[1]),
      .out_re      (re[2]),
      .out_im      (im[2]),
      .out_position(position[2]),
      .out_tag     (tag[2])
  );

  tsh_fft_twiddle #(
      .SECOND   (1'b0),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_twiddle1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[2]),
      .in_im       (im[2]),
      .in_position (position[2]),
      .in_tag      (tag[2]),
      .out_re      (re[3]),
      .out_im      (im[3]),
      .out_position(position[3]),
      .out_tag     (tag[3])
  );

  tsh_fft_stage #(
      .SPAN     (4),
      .ROTATE   (1'b1),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_span4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[3]),
      .in_im       (im[3]),
      .in_position (position[3]),
      .in_tag      (tag[3]),
      .out_re      (re[4]),
      .out_im      (im[4]),
      .out_position(position[4]),
      .out_tag     (tag[4])
  );

  tsh_fft_stage #(
      .SPAN     (2),
      .ROTATE   (1'b0),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_span2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[4]),
      .in_im       (im[4]),
      .in_position (position[4]),
      .in_tag      (tag[4]),
      .out_re      (re[5]),
      .out_im      (im[5]),
      .out_position(position[5]),
      .out_tag     (tag[5])
  );

  tsh_fft_twiddle #(
      .SECOND   (1'b1),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_twiddle2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[5]),
      .in_im       (im[5]),
      .in_position (position[5]),
      .in_tag      (tag[5]),
      .out_re      (re[6]),
      .out_im      (im[6]),
      .out_position(position[6]),
      .out_tag     (tag[6])
  );

  tsh_fft_stage #(
      .SPAN     (1),
      .ROTATE   (1'b0),
      .DATA_BITS(DATA_BITS),
      .TAG_BITS (TAG_BITS)
  ) u_span1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (advance),
      .in_re       (re[6]),
      .in_im       (im[6]),
      .in_position (position[6]),
      .in_tag      (tag[6]),
      .out_re      (re[7]),
      .out_im      (im[7]),
      .out_position(position[7]),
      .out_tag     (tag[7])
  );

  // drop the guard bits
  assign round_re = IO_BITS'((wide_t'(re[7]) + ROUNDING) >>> GUARD);
  assign round_im = IO_BITS'((wide_t'(im[7]) + ROUNDING) >>> GUARD);

  always_ff @(posedge clk) begin
    if (advance) begin
      out_re <= round_re;
      out_im <= round_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_tag <= '0;
    end else if (advance) begin
      out_tag <= tag[7];
    end
  end

endmodule
