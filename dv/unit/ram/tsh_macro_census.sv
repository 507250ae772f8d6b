module tsh_macro_census
  import tsh_macro_census_pkg::*;
#(
    parameter macro_e KIND = NO_MACRO
) ();

  initial record($sformatf("%m"), KIND);

endmodule
