module tsh_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // input side
  input_held_until_ready :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("input dropped or changed before it was taken");

  // output side
  output_held_until_ready :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("output dropped or changed before it was taken");

  skid_only_behind_output :
  assert property (!in_ready |-> out_valid)
  else $error("second entry held while the output is empty");

endmodule
