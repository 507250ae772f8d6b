module tsh_corr_norm
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
  import tsh_corr_tables_pkg::*;
#(
    parameter int unsigned CARRY_BITS = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              move,
    input  logic                              in_valid,
    input  logic signed [FFT_SAMPLE_BITS-1:0] in_re,
    input  logic signed [FFT_SAMPLE_BITS-1:0] in_im,
    input  logic        [     CARRY_BITS-1:0] in_carry,
    output logic                              out_valid,
    output spec_part_t                        out_re,
    output spec_part_t                        out_im,
    output logic        [     CARRY_BITS-1:0] out_carry
);

  localparam int unsigned STAGES = 13;
  localparam int unsigned VALUE_BITS = FFT_SAMPLE_BITS;
  localparam int unsigned SQUARE_BITS = 2 * VALUE_BITS;
  localparam int unsigned POWER_BITS = SQUARE_BITS;
  localparam int unsigned HALF_BITS = $clog2(POWER_BITS);
  localparam int unsigned MANTISSA_BITS = 16;
  localparam int unsigned MANTISSA_FRACTION = 14;
  localparam int unsigned SEED_BITS = 16;
  localparam int unsigned SEED_SHIFT = 9;
  localparam int unsigned SEED_FIRST = 32;
  localparam int unsigned ROOT_BITS = SEED_BITS + 1;
  localparam int unsigned STEP_BITS = SEED_BITS + 2;
  localparam int unsigned SCALED_BITS = VALUE_BITS + ROOT_BITS;
  localparam logic [STEP_BITS-1:0] THREE = STEP_BITS'(3 << SEED_BITS);

  typedef logic signed [VALUE_BITS-1:0] value_t;
  typedef logic [POWER_BITS-1:0] power_t;
  typedef logic signed [SCALED_BITS-1:0] scaled_t;

  typedef struct packed {
    value_t re;
    value_t im;
    logic zero;
    logic [CARRY_BITS-1:0] carry;
  } point_t;

  logic        [                 STAGES-1:0] valid;
  point_t                                    point               [STAGES];
  logic signed [            SQUARE_BITS-1:0] re_square;
  logic signed [            SQUARE_BITS-1:0] im_square;
  logic        [                        6:0] seed_index;
  power_t                                    power;
  logic        [              HALF_BITS-1:0] half_log;
  logic        [              HALF_BITS-1:0] half                [STAGES];
  logic        [          MANTISSA_BITS-1:0] mantissa            [STAGES];
  logic        [              SEED_BITS-1:0] seed                [STAGES];
  logic        [            2*SEED_BITS-1:0] seed_square;
  logic        [              SEED_BITS-1:0] seed_square_rounded;
  logic        [MANTISSA_BITS+SEED_BITS-1:0] error_product;
  logic        [              STEP_BITS-1:0] step;
  logic        [    SEED_BITS+STEP_BITS-1:0] root_product;
  logic        [              ROOT_BITS-1:0] root;
  scaled_t                                   re_scaled;
  scaled_t                                   im_scaled;
  scaled_t                                   rounding;
  logic        [              HALF_BITS-1:0] mantissa_shift;
  logic                                      mantissa_left;
  power_t                                    mantissa_full;

  // stage 0: squares
  always_ff @(posedge clk) begin
    if (move) begin
      point[0]  <= '{re: in_re, im: in_im, zero: in_re == '0 && in_im == '0, carry: in_carry};
      re_square <= in_re * in_re;
      im_square <= in_im * in_im;
    end
  end

  // stage 1: power
  always_ff @(posedge clk) begin
    if (move) begin
      point[1] <= point[0];
      power <= power_t'(re_square) + power_t'(im_square);
    end
  end

  // stage 2: even exponent
  always_comb begin
    half_log = '0;
    for (int i = 0; i < POWER_BITS; i++) begin
      if (power[i]) begin
        half_log = HALF_BITS'(i >> 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      point[2] <= point[1];
      half[2] <= half_log;
      mantissa_full <= power;
    end
  end

  // stage 3: mantissa
  assign mantissa_left = half[2] <= HALF_BITS'(MANTISSA_FRACTION / 2);
  assign mantissa_shift = mantissa_left ? HALF_BITS'(MANTISSA_FRACTION / 2) - half[2] :
      half[2] - HALF_BITS'(MANTISSA_FRACTION / 2);

  always_ff @(posedge clk) begin
    if (move) begin
      point[3] <= point[2];
      half[3] <= half[2];
      mantissa[3] <= mantissa_left ? MANTISSA_BITS'(mantissa_full << {mantissa_shift, 1'b0}) :
          MANTISSA_BITS'(mantissa_full >> {mantissa_shift, 1'b0});
    end
  end

  // stage 4: seed index
  assign seed_index = point[3].zero ? '0 : 7'(mantissa[3] >> SEED_SHIFT) - 7'(SEED_FIRST);

  always_ff @(posedge clk) begin
    if (move) begin
      point[4] <= point[3];
      half[4] <= half[3];
      mantissa[4] <= mantissa[3];
      seed[4] <= RSQRT_SEED[seed_index];
    end
  end

  // stage 5: seed squared
  always_ff @(posedge clk) begin
    if (move) begin
      point[5] <= point[4];
      half[5] <= half[4];
      mantissa[5] <= mantissa[4];
      seed[5] <= seed[4];
      seed_square <= seed[4] * seed[4];
    end
  end

  // stage 6: rounded square
  always_ff @(posedge clk) begin
    if (move) begin
      point[6] <= point[5];
      half[6] <= half[5];
      mantissa[6] <= mantissa[5];
      seed[6] <= seed[5];
      seed_square_rounded <=
          SEED_BITS'((seed_square + (2 * SEED_BITS)'(1 << (SEED_BITS - 1))) >> SEED_BITS);
    end
  end

  // stage 7: mantissa times square
  always_ff @(posedge clk) begin
    if (move) begin
      point[7] <= point[6];
      half[7] <= half[6];
      seed[7] <= seed[6];
      error_product <= mantissa[6] * seed_square_rounded;
    end
  end

  // stage 8: Newton factor
  always_ff @(posedge clk) begin
    if (move) begin
      point[8] <= point[7];
      half[8] <= half[7];
      seed[8] <= seed[7];
      step <= THREE - STEP_BITS'((error_product +
          (MANTISSA_BITS + SEED_BITS)'(1 << (MANTISSA_FRACTION - 1))) >> MANTISSA_FRACTION);
    end
  end

  // stage 9: refined root
  always_ff @(posedge clk) begin
    if (move) begin
      point[9] <= point[8];
      half[9] <= half[8];
      root_product <= seed[8] * step;
    end
  end

  // stage 10: rounded root
  always_ff @(posedge clk) begin
    if (move) begin
      point[10] <= point[9];
      half[10] <= half[9];
      root <= ROOT_BITS'((root_product + (SEED_BITS + STEP_BITS)'(1 << SEED_BITS)) >>
                         (SEED_BITS + 1));
    end
  end

  // stage 11: scaled parts
  always_ff @(posedge clk) begin
    if (move) begin
      point[11] <= point[10];
      half[11]  <= half[10];
      re_scaled <= point[10].re * $signed({1'b0, root});
      im_scaled <= point[10].im * $signed({1'b0, root});
    end
  end

  // stage 12: final rounding
  assign rounding = scaled_t'(1) <<< (half[11] + 1'b1);

  always_ff @(posedge clk) begin
    if (move) begin
      point[12] <= point[11];
      out_re <= point[11].zero ? '0 : spec_part_t'((re_scaled + rounding) >>> (half[11] + HALF_BITS'(2)));
      out_im <= point[11].zero ? '0 : spec_part_t'((im_scaled + rounding) >>> (half[11] + HALF_BITS'(2)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (move) begin
      valid <= {valid[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid[STAGES-1];
  assign out_carry = point[STAGES-1].carry;

endmodule
