module tsh_corr_cover (
    input logic clk,
    input logic rst_n,
    input logic written,
    input logic dropped,
    input logic four_kept,
    input logic gate_decided,
    input logic gate_in_range,
    input logic first_kept,
    input logic admitted,
    input logic request,
    input logic request_bank_live,
    input logic request_ready
);

  four_peaks_kept :
  cover property (@(posedge clk) disable iff (!rst_n) written && !dropped && four_kept);

  peak_out_of_range :
  cover property (@(posedge clk) disable iff (!rst_n) gate_decided && !gate_in_range);

  zero_test_admits :
  cover property (@(posedge clk) disable iff (!rst_n)
      written && !dropped && first_kept && admitted);

  zero_test_refuses :
  cover property (@(posedge clk) disable iff (!rst_n)
      written && !dropped && first_kept && !admitted);

  // the window's frame is correlating but has not reached the window
  late_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      request && request_bank_live && !request_ready);

endmodule
