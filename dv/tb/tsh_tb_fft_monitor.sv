module tsh_tb_fft_monitor (
    input logic clk,
    input logic rst_n,
    input logic sample_valid,
    input logic sample_ready,
    input logic sample_last,
    input logic product_valid,
    input logic product_ready,
    input logic out_valid,
    input logic out_ready,
    input tsh_pkg::fft_pass_e out_pass,
    input logic out_last
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  bit loading = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading = 1'b0;

      // a window cut by reset never finishes
      while (fft_window_first.size() > fft_window_done.size()) void'(fft_window_first.pop_back());
    end else begin
      if (sample_valid && sample_ready) begin
        if (!loading) fft_window_first.push_back(longint'(cycle));
        loading = !sample_last;
      end
      if (out_valid && !out_ready) fft_out_held++;
      if (product_valid && product_ready) fft_products++;
      if (out_valid && out_ready && out_last && out_pass == FFT_INVERSE_ROWS) begin
        fft_window_done.push_back(longint'(cycle));
      end
    end
  end

endmodule

bind tsh_fft tsh_tb_fft_monitor u_fft_monitor (
    .clk          (clk),
    .rst_n        (rst_n),
    .sample_valid (fft.sample_valid),
    .sample_ready (fft.sample_ready),
    .sample_last  (fft.sample_last),
    .product_valid(fft.product_valid),
    .product_ready(fft.product_ready),
    .out_valid    (fft.out_valid),
    .out_ready    (fft.out_ready),
    .out_pass     (fft.out_pass),
    .out_last     (fft.out_last)
);
