module tsh_cache_wait
  import tsh_cache_pkg::*;
#(
    parameter int unsigned LINES    = 6,
    parameter int unsigned SET_BITS = 5,
    parameter int unsigned WAY_BITS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  load,
    input  logic        [LINES-1:0]               load_wait,
    input  logic                                  load_errored,
    input  logic        [LINES-1:0][SET_BITS-1:0] set,
    input  logic        [LINES-1:0][WAY_BITS-1:0] way,
    // verilator lint_off UNUSEDSIGNAL
    // a completion is compared by its set and way only, at the width of the port
    input  completion_t                           complete,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [LINES-1:0]               waiting,
    output logic                                  errored
);

  logic [LINES-1:0] landed;

  // a waiting line is cleared by the completion of its set and way
  for (genvar k = 0; k < LINES; k++) begin : g_landed
    assign landed[k] = complete.valid && complete.set[SET_BITS-1:0] == set[k] &&
        complete.way[WAY_BITS-1:0] == way[k];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      errored <= 1'b0;
    end else if (load) begin
      waiting <= load_wait;
      errored <= load_errored;
    end else begin
      waiting <= waiting & ~landed;
      if (|(waiting & landed) && complete.errored) errored <= 1'b1;
    end
  end

endmodule
