package tsh_cache_pkg;
  import tsh_pkg::*;

  // line row and column
  localparam int unsigned HR_BITS = 10;
  localparam int unsigned TC_BITS = 8;

  // block number since rotation
  localparam int unsigned PIN_BITS = 17;
  localparam int unsigned COUNT_BITS = PIN_BITS + 1;

  // widest set and way indices
  localparam int unsigned SET_INDEX_BITS = 6;
  localparam int unsigned WAY_INDEX_BITS = 4;
  localparam int unsigned MSHR_INDEX_BITS = 6;

  // data banks
  localparam int unsigned COLUMN_BANKS = 4;
  localparam int unsigned GROUP_SAMPLES = 8;
  localparam int unsigned ROW_SAMPLES = 16;
  localparam int unsigned LINE_ROWS = 4;
  localparam int unsigned READ_ROWS = 8;
  localparam int unsigned READ_SAMPLES = COLUMN_BANKS * GROUP_SAMPLES;
  localparam int unsigned SEGMENT_BITS = GROUP_SAMPLES * SAMPLE_BITS;
  localparam int unsigned BANK_BITS = 2 * SEGMENT_BITS;
  localparam int unsigned ROW_BITS = ROW_SAMPLES * SAMPLE_BITS;
  localparam int unsigned ROW_PAIR_BITS = 2 * ROW_BITS;
  localparam int unsigned READ_ROW_BITS = READ_SAMPLES * SAMPLE_BITS;

  // victim ranks, largest evicted first
  localparam int unsigned RANK_BITS = 3;
  localparam logic [RANK_BITS-1:0] RANK_INVALID = 3'd7;
  localparam logic [RANK_BITS-1:0] RANK_DEAD = 3'd6;
  localparam logic [RANK_BITS-1:0] RANK_BELOW = 3'd4;
  localparam logic [RANK_BITS-1:0] RANK_NEXT = 3'd2;
  localparam logic [RANK_BITS-1:0] RANK_CURRENT = 3'd0;

  localparam int unsigned ERROR_ENTRIES = 16;
  localparam int unsigned ERROR_COUNT_BITS = 5;

  // signed half-tile row
  localparam int unsigned REACH_BITS = HR_BITS + 2;

  typedef logic [HR_BITS-1:0] hr_t;
  typedef logic [TC_BITS-1:0] tc_t;
  typedef logic [PIN_BITS-1:0] pin_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [SET_INDEX_BITS-1:0] set_index_t;
  typedef logic [WAY_INDEX_BITS-1:0] way_index_t;
  typedef logic [MSHR_INDEX_BITS-1:0] mshr_index_t;
  typedef logic signed [REACH_BITS-1:0] reach_row_t;

  // signed coordinate before clamping
  typedef logic signed [COORD_BITS+1:0] edge_t;

  localparam int unsigned PICK_WIDTH = 64;
  typedef logic [$clog2(PICK_WIDTH)-1:0] pick_t;

  typedef enum logic [1:0] {
    LINE_INVALID = 2'd0,
    LINE_PENDING = 2'd1,
    LINE_VALID   = 2'd2
  } line_state_e;

  typedef struct packed {
    hr_t hr;
    tc_t tc;
  } line_t;

  // a computed line may lie one step past the largest frame
  typedef struct packed {
    logic [HR_BITS:0] hr;
    logic [TC_BITS:0] tc;
  } wide_line_t;

  typedef struct packed {
    tc_t tc_lo;
    tc_t tc_hi;
    hr_t hr_lo;
    hr_t hr_hi;
  } box_t;

  // lookup walk step
  typedef struct packed {
    line_t base;
    box_t  box;
  } step_t;

  typedef struct packed {
    logic       valid;
    logic       chroma;
    line_t      line;
    set_index_t set;
  } error_entry_t;

  // fill row pair
  typedef struct packed {
    logic [MSHR_INDEX_BITS-1:0] mshr;
    set_index_t                 set;
    way_index_t                 way;
    logic                       hr_odd;
    logic                       tc_odd;
    logic                       pair;
    logic [ROW_PAIR_BITS-1:0]   data;
  } fill_row_t;

  typedef struct packed {
    logic       valid;
    set_index_t set;
    way_index_t way;
    logic       errored;
    line_t      line;
  } completion_t;

  // victim rank inputs
  typedef struct packed {
    reach_row_t current_top;
    reach_row_t current_bottom;
    reach_row_t next_top;
    reach_row_t next_bottom;
    tc_t future_left;
    logic [TC_BITS:0] far_current;
    logic [TC_BITS:0] far_other;
  } reach_t;

  // two chroma rows of a step fall 4 sets apart, which needs 8 sets
  function automatic int unsigned step_columns(bit chroma);
    return chroma ? 2 : 4;
  endfunction

  function automatic int unsigned step_rows(bit chroma, int unsigned class_set_bits);
    return (!chroma || class_set_bits >= 3) ? 2 : 1;
  endfunction

  function automatic set_index_t set_of(line_t line, bit chroma, int unsigned class_set_bits);
    set_index_t row_key;
    set_index_t index;
    set_index_t mask;
    mask    = set_index_t'((1 << class_set_bits) - 1);
    row_key = chroma ? set_index_t'(line.hr) : set_index_t'(line.hr >> 1);
    index   = (set_index_t'(line.tc >> 1) + (row_key << 2)) & mask;
    if (chroma) begin
      index = index | (set_index_t'(line.tc[0]) << class_set_bits);
    end else begin
      index = index | (set_index_t'({line.hr[0], line.tc[0]}) << class_set_bits);
    end
    return index;
  endfunction

  function automatic wide_line_t widen(line_t line);
    return '{hr: {1'b0, line.hr}, tc: {1'b0, line.tc}};
  endfunction

  function automatic line_t narrow(wide_line_t line);
    return '{hr: line.hr[HR_BITS-1:0], tc: line.tc[TC_BITS-1:0]};
  endfunction

  // line word per bank
  function automatic logic [SET_INDEX_BITS+WAY_INDEX_BITS-1:0] word_of_line(
      set_index_t set, way_index_t way, int unsigned class_set_bits, int unsigned way_bits);
    logic [SET_INDEX_BITS+WAY_INDEX_BITS-1:0] index;
    logic [SET_INDEX_BITS+WAY_INDEX_BITS-1:0] ways;
    index = (SET_INDEX_BITS + WAY_INDEX_BITS)'(set) & ((1 << class_set_bits) - 1);
    ways  = (SET_INDEX_BITS + WAY_INDEX_BITS)'(way) & ((1 << way_bits) - 1);
    return (index << way_bits) | ways;
  endfunction

  function automatic logic in_box(wide_line_t line, box_t box);
    return line.tc >= {1'b0, box.tc_lo} && line.tc <= {1'b0, box.tc_hi} &&
        line.hr >= {1'b0, box.hr_lo} && line.hr <= {1'b0, box.hr_hi};
  endfunction

  // stored tag bits
  function automatic line_t tag_of(line_t line, bit chroma);
    line_t tag;
    tag.tc = line.tc >> 1;
    tag.hr = chroma ? line.hr : line.hr >> 1;
    return tag;
  endfunction

  function automatic line_t line_of_tag(line_t tag, set_index_t set, bit chroma,
                                        int unsigned class_set_bits);
    line_t line;
    line.tc = {tag.tc[TC_BITS-2:0], set[class_set_bits]};
    line.hr = chroma ? tag.hr : {tag.hr[HR_BITS-2:0], set[class_set_bits+1]};
    return line;
  endfunction

  function automatic logic [RANK_BITS-1:0] rank_of(line_t line, reach_t reach);
    reach_row_t row;
    logic [TC_BITS:0] twice_tc;
    logic current;
    logic next;
    logic below;
    logic [RANK_BITS-1:0] rank;
    row = reach_row_t'({2'b00, line.hr});
    twice_tc = {line.tc, 1'b0};
    current  = row >= reach.current_top && row <= reach.current_bottom &&
        line.tc >= reach.future_left;
    next = row >= reach.next_top && row <= reach.next_bottom;
    below = row > reach.next_bottom;
    if (current) begin
      rank = RANK_CURRENT | RANK_BITS'(twice_tc >= reach.far_current);
    end else if (next) begin
      rank = RANK_NEXT | RANK_BITS'(twice_tc >= reach.far_other);
    end else if (below) begin
      rank = RANK_BELOW | RANK_BITS'(twice_tc >= reach.far_other);
    end else begin
      rank = RANK_DEAD;
    end
    return rank;
  endfunction

  function automatic dim_t clamp(edge_t value, dim_t size);
    dim_t clamped;
    if (value < 0) begin
      clamped = '0;
    end else if (value >= edge_t'({1'b0, size})) begin
      clamped = size - 1'b1;
    end else begin
      clamped = dim_t'(value);
    end
    return clamped;
  endfunction

  // priority encoders, masks zero-extended to PICK_WIDTH
  function automatic pick_t lowest_set(logic [PICK_WIDTH-1:0] mask);
    pick_t index;
    index = '0;
    for (int position = PICK_WIDTH - 1; position >= 0; position--) begin
      if (mask[position]) index = pick_t'(position);
    end
    return index;
  endfunction

  function automatic pick_t highest_set(logic [PICK_WIDTH-1:0] mask);
    pick_t index;
    index = '0;
    for (int position = 0; position < PICK_WIDTH; position++) begin
      if (mask[position]) index = pick_t'(position);
    end
    return index;
  endfunction

endpackage
