// The flow maps every flip-flop to DFFHQx4, which dff.v of the platform does
// not model, and Verilator cannot run the sequential table of the library's
// own model, so the same function is given here.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;

  always @(posedge CLK) begin
    Q <= D;
  end
endmodule
