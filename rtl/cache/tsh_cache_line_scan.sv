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

  // The lines are decoded onto the entries. Only the OR over the lines is
  // needed, and that is cheaper than a multiplexer for every line.
  logic [SETS-1:0][WAYS-1:0] selected;
  logic [SETS-1:0][WAYS-1:0] filling;
  logic [SETS-1:0][WAYS-1:0] unusable;

  always_comb begin
    selected = '0;
    for (int k = 0; k < LINES; k++) begin
      if (present[k]) selected[set[k]][way[k]] = 1'b1;
    end
  end

  for (genvar s = 0; s < SETS; s++) begin : g_set
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign filling[s][w] = selected[s][w] && line_state[s][w] == LINE_PENDING;
      assign unusable[s][w] = selected[s][w] && (line_state[s][w] == LINE_INVALID ||
          (line_state[s][w] == LINE_VALID && line_errored[s][w]));
    end
  end

  assign pending = |filling;
  assign errored = |unusable;

endmodule
