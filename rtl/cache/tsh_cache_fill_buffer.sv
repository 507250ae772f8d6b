module tsh_cache_fill_buffer
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  bit          CHROMA         = 1'b0,
    parameter  int unsigned DEPTH          = 4,
    parameter  int unsigned CLASS_SET_BITS = 3,
    parameter  int unsigned WAYS           = 16,
    parameter  int unsigned ROW_PAIRS      = 4,
    localparam int unsigned BANKS          = ROW_PAIRS * COLUMN_BANKS,
    localparam int unsigned ADDR_BITS      = CLASS_SET_BITS + $clog2(WAYS)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       push,
    input  fill_row_t                                  push_row,
    input  logic        [    BANKS-1:0]                bank_busy,
    output logic                                       drain,
    output mshr_index_t                                drain_mshr,
    output logic                                       drain_pair,
    output logic        [    BANKS-1:0]                write_enable,
    output logic        [ADDR_BITS-1:0]                write_addr,
    output logic        [    BANKS-1:0][BANK_BITS-1:0] write_data,
    output logic                                       full
);

  localparam int unsigned SLOT_BITS = $clog2(DEPTH);
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned ROW_PAIR_INDEX_BITS = $clog2(ROW_PAIRS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [ROW_PAIR_INDEX_BITS-1:0] row_pair_t;

  logic [COUNT_WIDTH-1:0] count;

  function automatic row_pair_t row_pair_of(logic hr_odd, logic pair);
    row_pair_t row_pair;
    if (CHROMA) begin
      row_pair = row_pair_t'(pair);
    end else begin
      row_pair = row_pair_t'({hr_odd, pair});
    end
    return row_pair;
  endfunction

  logic      [DEPTH-1:0] valid;
  fill_row_t [DEPTH-1:0] entry;
  logic      [DEPTH-1:0] ready;
  slot_t                 drain_slot;
  logic      [DEPTH-1:0] drained;
  slot_t                 push_slot;
  fill_row_t             drain_row;

  // drain on idle column banks
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_ready
    row_pair_t row_pair;
    logic [$clog2(BANKS)-1:0] low_bank;

    assign row_pair = row_pair_of(entry[slot].hr_odd, entry[slot].pair);
    assign low_bank = {row_pair, entry[slot].tc_odd, 1'b0};
    assign ready[slot] = valid[slot] && !bank_busy[low_bank] && !bank_busy[low_bank+1'b1];
  end

  assign drain      = |ready;
  assign drain_slot = slot_t'(lowest_set(PICK_WIDTH'(ready)));
  assign drain_row  = entry[drain_slot];
  assign drain_mshr = drain_row.mshr;
  assign drain_pair = drain_row.pair;

  always_comb begin
    drained = '0;
    if (drain) begin
      drained[drain_slot] = 1'b1;
    end
  end

  // push may reuse draining slot
  logic [DEPTH-1:0] open_slots;

  assign open_slots = ~valid | drained;
  assign push_slot  = slot_t'(lowest_set(PICK_WIDTH'(open_slots)));

  // even row in low half
  row_pair_t                 drain_row_pair;
  logic      [BANK_BITS-1:0] word_low;
  logic      [BANK_BITS-1:0] word_high;

  assign drain_row_pair = row_pair_of(drain_row.hr_odd, drain_row.pair);
  assign write_addr = ADDR_BITS'(word_of_line(
      drain_row.set, drain_row.way, CLASS_SET_BITS, WAY_BITS
  ));
  assign word_low = {drain_row.data[ROW_BITS+:SEGMENT_BITS], drain_row.data[0+:SEGMENT_BITS]};
  assign word_high = {
    drain_row.data[ROW_BITS+SEGMENT_BITS+:SEGMENT_BITS], drain_row.data[SEGMENT_BITS+:SEGMENT_BITS]
  };

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int unsigned ROW_PAIR = bank / COLUMN_BANKS;
    localparam int unsigned COLUMN = bank % COLUMN_BANKS;

    assign write_enable[bank] = drain && drain_row_pair == row_pair_t'(ROW_PAIR) &&
        drain_row.tc_odd == COLUMN[1];
    assign write_data[bank] = COLUMN[0] ? word_high : word_low;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      count <= '0;
      full  <= 1'b0;
    end else begin
      valid <= (valid & ~drained) | ((push ? DEPTH'(1) : DEPTH'(0)) << push_slot);
      count <= count + COUNT_WIDTH'(push) - COUNT_WIDTH'(drain);
      full  <= count + COUNT_WIDTH'(push) - COUNT_WIDTH'(drain) == COUNT_WIDTH'(DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[push_slot] <= push_row;
    end
  end

endmodule
