module tsh_cache_wait
  import tsh_cache_pkg::*;
#(
    parameter int unsigned LINES    = 6,
    parameter int unsigned SET_BITS = 5,
    parameter int unsigned WAY_BITS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // tag stage
    input  logic                                  load,
    input  logic        [LINES-1:0]               line_used,
    input  logic        [LINES-1:0][SET_BITS-1:0] line_set,
    input  logic        [LINES-1:0][WAY_BITS-1:0] line_way,
    input  logic        [LINES-1:0]               line_pending,
    input  logic        [LINES-1:0]               line_errored,
    // verilator lint_off UNUSEDSIGNAL
    // a completion is compared by its set and way only, at the width of the port
    input  completion_t                           complete,
    // verilator lint_on UNUSEDSIGNAL
    // bank stage
    output logic        [LINES-1:0][SET_BITS-1:0] bank_set,
    output logic        [LINES-1:0][WAY_BITS-1:0] bank_way,
    output logic        [LINES-1:0]               waiting,
    output logic                                  errored
);

  logic [LINES-1:0] arriving;
  logic [LINES-1:0] landed;

  // a line that completes in the tag stage is not waited for
  for (genvar k = 0; k < LINES; k++) begin : g_landed
    assign arriving[k] = complete.valid && complete.set[SET_BITS-1:0] == line_set[k] &&
        complete.way[WAY_BITS-1:0] == line_way[k];
    assign landed[k] = complete.valid && complete.set[SET_BITS-1:0] == bank_set[k] &&
        complete.way[WAY_BITS-1:0] == bank_way[k];
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bank_set <= line_set;
      bank_way <= line_way;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      errored <= 1'b0;
    end else if (load) begin
      waiting <= line_used & line_pending & ~arriving;
      errored <= |(line_used & (line_errored | (arriving &{LINES{complete.errored}})));
    end else begin
      waiting <= waiting & ~landed;
      if (|(waiting & landed) && complete.errored) errored <= 1'b1;
    end
  end

endmodule
