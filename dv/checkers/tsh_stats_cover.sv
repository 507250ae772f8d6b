module tsh_stats_cover
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cut,
    input logic cut_first_row,
    input logic cut_last_row,
    input logic publication,
    input logic read,
    input logic [APB_ADDR_BITS-1:0] address
);

  localparam logic [APB_ADDR_BITS-1:0] HIST_END =
      REG_HIST + APB_ADDR_BITS'(4 * HIST_LUMA_BINS * HIST_DIFF_BINS);

  logic hist_read;

  assign hist_read = read && address[1:0] == 2'b00 && address >= REG_HIST && address < HIST_END;

  scene_cut_first_row :
  cover property (@(posedge clk) disable iff (!rst_n) cut && cut_first_row);

  scene_cut_last_row :
  cover property (@(posedge clk) disable iff (!rst_n) cut && cut_last_row);

  hist_read_at_publication :
  cover property (@(posedge clk) disable iff (!rst_n) publication && hist_read);

endmodule
