module tsh_ingress_cover
  import tsh_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input events_t events
);

  short_line :
  cover property (@(posedge clk) disable iff (!rst_n) events.short_line);

  long_line :
  cover property (@(posedge clk) disable iff (!rst_n) events.long_line);

  short_frame :
  cover property (@(posedge clk) disable iff (!rst_n) events.short_frame);

  long_frame :
  cover property (@(posedge clk) disable iff (!rst_n) events.long_frame);

endmodule
