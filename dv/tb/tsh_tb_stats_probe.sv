module tsh_tb_stats_probe (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] confidence_mean,
    input logic [15:0] confidence_low,
    input logic [15:0] peak_late_count
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  localparam logic [11:0] HIST_FIRST = 12'h200;
  localparam logic [11:0] HIST_END = 12'h600;

  longint edges = 0;
  logic [39:0] shown;
  bit shown_known = 1'b0;

  // The published outputs and the APB port are sampled in one process, so that the clock of a
  // publication and the clock of a read are counted alike.
  always @(posedge clk) begin
    edges++;
    if (!rst_n) begin
      shown_known = 1'b0;
    end else begin
      if (shown_known && {confidence_mean, confidence_low, peak_late_count} != shown)
        publication_clocks.push_back(edges);
      shown = {confidence_mean, confidence_low, peak_late_count};
      shown_known = 1'b1;
      if (tsh_tb_top.psel && tsh_tb_top.penable && tsh_tb_top.pready && !tsh_tb_top.pwrite &&
          tsh_tb_top.paddr >= HIST_FIRST && tsh_tb_top.paddr < HIST_END) begin
        hist_read_clocks.push_back(edges);
        hist_read_addrs.push_back(tsh_tb_top.paddr);
        hist_read_values.push_back(tsh_tb_top.prdata);
      end
    end
  end

endmodule

bind tsh_stats tsh_tb_stats_probe u_tb_stats_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .confidence_mean(confidence_mean),
    .confidence_low (confidence_low),
    .peak_late_count(peak_late_count)
);
