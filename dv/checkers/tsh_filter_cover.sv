module tsh_filter_cover
  import tsh_filter_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    zero_valid,
    input logic                    zero_fallback,
    input logic                    zero_chosen,
    input logic                    ramp_valid,
    input gain_t                   ramp_low,
    input gain_t                   ramp_span,
    input gain_t                   ramp_gain,
    input logic                    gate_valid,
    input logic                    gate_fallback,
    input logic  [2*GAIN_BITS-1:0] gate_product
);

  // lane 0 of the output stage stands for all four
  fallback_zero_prediction :
  cover property (@(posedge clk) disable iff (!rst_n) zero_valid && zero_fallback && zero_chosen);

  k_at_k_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      ramp_valid && ramp_span != '0 && ramp_gain == ramp_low);

  k_at_k_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      ramp_valid && ramp_span != '0 && ramp_gain == ramp_low + ramp_span);

  confidence_gates_k :
  cover property (@(posedge clk) disable iff (!rst_n)
      gate_valid && !gate_fallback && (gate_product >> 8) != '0);

endmodule
