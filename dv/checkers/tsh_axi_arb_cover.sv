module tsh_axi_arb_cover
  import tsh_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       ids_busy,
    input logic       read_wait_expired,
    input logic       write_wait_expired,
    input logic       r_beat,
    input logic [1:0] r_resp,
    input logic       b_beat,
    input logic [1:0] b_resp
);

  all_ids_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ids_busy);

  // the other class wins because the pixel class has had its turns
  read_wait_expired_grant :
  cover property (@(posedge clk) disable iff (!rst_n) read_wait_expired);

  write_wait_expired_grant :
  cover property (@(posedge clk) disable iff (!rst_n) write_wait_expired);

  read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) r_beat && r_resp == AXI_RESP_SLVERR);

  read_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) r_beat && r_resp == AXI_RESP_DECERR);

  write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) b_beat && b_resp == AXI_RESP_SLVERR);

  write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) b_beat && b_resp == AXI_RESP_DECERR);

endmodule
