module tsh_ctrl_cover
  import tsh_ctrl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       commit,
    input logic       write,
    input logic       in_frame,
    input logic       restart,
    input logic       bypass,
    input logic       base_write,
    input logic       base_high,
    input logic [2:0] base_index
);

  // bases whose low word waits for its high word
  logic [BASE_COUNT-1:0] low_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_only <= '0;
    end else if (base_write) begin
      low_only[base_index] <= !base_high;
    end
  end

  write_mid_frame :
  cover property (@(posedge clk) disable iff (!rst_n) write && in_frame);

  restart_committed :
  cover property (@(posedge clk) disable iff (!rst_n) commit && restart);

  bypass_committed :
  cover property (@(posedge clk) disable iff (!rst_n) commit && bypass);

  base_pair_torn :
  cover property (@(posedge clk) disable iff (!rst_n) commit && low_only != '0);

endmodule
