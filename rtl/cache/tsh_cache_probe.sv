module tsh_cache_probe
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  bit          CHROMA         = 1'b0,
    parameter  int unsigned DEPTH          = 8,
    parameter  int unsigned WAYS           = 16,
    localparam int unsigned TAG_BITS       = (CHROMA ? HR_BITS : HR_BITS - 1) + TC_BITS - 1,
    localparam int unsigned CLASS_SET_BITS = $clog2(DEPTH)
) (
    input  line_state_e [DEPTH-1:0][WAYS-1:0]               state,
    input  logic        [DEPTH-1:0][WAYS-1:0]               errored,
    input  logic        [DEPTH-1:0][WAYS-1:0][TAG_BITS-1:0] tag,
    // verilator lint_off UNUSEDSIGNAL
    // class bits select the bank
    input  line_t                                           line,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                            hit,
    output way_index_t                                      way,
    output logic                                            pending,
    output logic                                            bad
);

  localparam int unsigned TAG_HR_BITS = CHROMA ? HR_BITS : HR_BITS - 1;
  localparam int unsigned TAG_TC_BITS = TC_BITS - 1;

  logic        [    WAYS-1:0]               match;
  line_state_e [    WAYS-1:0]               row_state;
  logic        [    WAYS-1:0]               row_errored;
  logic        [    WAYS-1:0][TAG_BITS-1:0] row_tag;
  logic        [TAG_BITS-1:0]               wanted;
  line_t                                    key;
  int unsigned                              index;
  int unsigned                              found;

  assign key         = tag_of(line, CHROMA);
  assign wanted      = {key.hr[TAG_HR_BITS-1:0], key.tc[TAG_TC_BITS-1:0]};
  assign index       = 32'(set_of(line, CHROMA, CLASS_SET_BITS)) & (DEPTH - 1);

  // set within class bank
  assign row_state   = state[index];
  assign row_errored = errored[index];
  assign row_tag     = tag[index];

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    assign match[w] = row_state[w] != LINE_INVALID && row_tag[w] == wanted;
  end

  assign found   = 32'(lowest_set(PICK_WIDTH'(match)));
  assign hit     = |match;
  assign way     = way_index_t'(found);
  assign pending = hit && row_state[found] == LINE_PENDING;
  assign bad     = hit && row_state[found] == LINE_VALID && row_errored[found];

endmodule
