module tsh_stats_divider #(
    parameter int unsigned DIVIDEND_BITS = 25,
    parameter int unsigned DIVISOR_BITS  = 18,
    parameter int unsigned QUOTIENT_BITS = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [DIVIDEND_BITS-1:0] dividend,
    input  logic [ DIVISOR_BITS-1:0] divisor,
    output logic                     done,
    output logic [QUOTIENT_BITS-1:0] quotient
);

  localparam int unsigned STEP_BITS = $clog2(QUOTIENT_BITS + 1);
  localparam int unsigned SHIFTED_BITS = DIVISOR_BITS + QUOTIENT_BITS - 1;
  localparam int unsigned WORK_BITS = (SHIFTED_BITS > DIVIDEND_BITS) ? SHIFTED_BITS : DIVIDEND_BITS;

  typedef logic [WORK_BITS-1:0] work_t;

  // the last quotient bit comes combinationally with done, so a new division can start
  // in that clock
  work_t remainder;
  work_t shifted;
  logic [STEP_BITS-1:0] steps_left;
  logic [QUOTIENT_BITS-2:0] bits;
  logic busy;
  logic take;

  assign take = remainder >= shifted;
  assign done = busy && steps_left == STEP_BITS'(1);
  assign quotient = {bits, take};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      steps_left <= '0;
      remainder  <= '0;
      shifted    <= '0;
      bits       <= '0;
    end else if (start) begin
      busy       <= 1'b1;
      steps_left <= STEP_BITS'(QUOTIENT_BITS);
      remainder  <= work_t'(dividend);
      shifted    <= work_t'(divisor) << (QUOTIENT_BITS - 1);
      bits       <= '0;
    end else if (busy) begin
      if (take) begin
        remainder <= remainder - shifted;
      end
      shifted    <= shifted >> 1;
      bits       <= quotient[QUOTIENT_BITS-2:0];
      steps_left <= steps_left - 1'b1;
      busy       <= !done;
    end
  end

endmodule
