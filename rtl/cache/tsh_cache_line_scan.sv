module tsh_cache_line_scan
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned SETS     = 32,
    parameter  int unsigned WAYS     = 16,
    parameter  int unsigned LINES    = 6,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
    input  logic        [LINES-1:0]               present,
    input  logic        [LINES-1:0][SET_BITS-1:0] set,
    input  logic        [LINES-1:0][WAY_BITS-1:0] way,
    input  line_state_e [ SETS-1:0][    WAYS-1:0] line_state,
    input  logic        [ SETS-1:0][    WAYS-1:0] line_errored,
    output logic                                  pending,
    output logic                                  errored
);

  always_comb begin
    pending = 1'b0;
    errored = 1'b0;
    for (int k = 0; k < LINES; k++) begin
      if (present[k]) begin
        case (line_state[set[k]][way[k]])
          LINE_PENDING: pending = 1'b1;
          LINE_VALID:   if (line_errored[set[k]][way[k]]) errored = 1'b1;
          default:      errored = 1'b1;
        endcase
      end
    end
  end

endmodule
