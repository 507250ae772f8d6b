module tsh_fft_cover (
    input logic clk,
    input logic rst_n,
    input logic window_shifted,
    input logic column_shifted,
    input logic row_shifted,
    input logic forward_then_inverse,
    input logic inverse_then_forward
);

  // block floating point shifts, the window load and the two scaled passes
  shift_at_window_load :
  cover property (@(posedge clk) disable iff (!rst_n) window_shifted);

  shift_before_forward_columns :
  cover property (@(posedge clk) disable iff (!rst_n) column_shifted);

  shift_before_inverse_rows :
  cover property (@(posedge clk) disable iff (!rst_n) row_shifted);

  // Transform directions back to back. The next window is taken only from idle, one clock
  // after the inverse row pass, so its samples loading during that pass mark the overlap.
  forward_then_inverse_transform :
  cover property (@(posedge clk) disable iff (!rst_n) forward_then_inverse);

  inverse_then_forward_transform :
  cover property (@(posedge clk) disable iff (!rst_n) inverse_then_forward);

endmodule
