module tsh_corr_divider #(
    parameter int unsigned VALUE_BITS    = 25,
    parameter int unsigned QUOTIENT_BITS = 3
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [   VALUE_BITS-1:0] dividend,
    input  logic [   VALUE_BITS-1:0] divisor,
    output logic                     done,
    output logic [QUOTIENT_BITS-1:0] quotient
);

  localparam int unsigned WIDE_BITS = VALUE_BITS + QUOTIENT_BITS;
  localparam int unsigned BIT_BITS = $clog2(QUOTIENT_BITS + 1);

  typedef logic [WIDE_BITS-1:0] wide_t;

  logic                   busy;
  logic  [  BIT_BITS-1:0] bit_index;
  wide_t                  remainder;
  wide_t                  trial;
  logic  [VALUE_BITS-1:0] held_divisor;

  // one quotient bit per clock
  assign trial = wide_t'(held_divisor) << (bit_index - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      bit_index <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        bit_index <= BIT_BITS'(QUOTIENT_BITS);
      end else if (busy) begin
        bit_index <= bit_index - 1'b1;
        if (bit_index == BIT_BITS'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= wide_t'(dividend);
      held_divisor <= divisor;
      quotient <= '0;
    end else if (busy) begin
      if (remainder >= trial) begin
        remainder <= remainder - trial;
        quotient[bit_index-1'b1] <= 1'b1;
      end
    end
  end

endmodule
