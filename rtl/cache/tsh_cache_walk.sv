module tsh_cache_walk
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit          CHROMA     = 1'b0,
    parameter int unsigned SET_BITS   = 5,
    parameter int unsigned CLASS_BITS = 2,
    parameter int unsigned HISTORY    = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
           tsh_cache_pin_if.cache               pin,
    input  logic                                enable,
    input  logic                                invalidate,
    input  dim_t                                width,
    input  dim_t                                height,
    input  count_t                              oldest_count,
    input  block_seq_t                          oldest_seq,
    input  logic                                skip_all,
    input  logic                                forced_valid,
    input  pin_t                                forced_block,
    // steps to the tags
    output logic                                step_valid,
    output step_t                               step,
    output pin_t                                step_block,
    output logic                                step_empty,
    output logic                                step_last,
    output logic                  [HISTORY-1:0] seen_valid,
    output box_t                  [HISTORY-1:0] seen_box,
    input  logic                                step_take,
    input  logic                                done,
    input  logic                                abort,
    // lookup start, for the reach
    output logic                                capture,
    output pin_t                                capture_block,
    output box_t                                capture_box
);

  localparam int unsigned CLASS_SET_BITS = SET_BITS - CLASS_BITS;
  localparam int unsigned COLUMNS = step_columns(CHROMA);
  localparam int unsigned ROWS = step_rows(CHROMA, CLASS_SET_BITS);

  function automatic logic within_box(box_t inner, box_t outer);
    return inner.tc_lo >= outer.tc_lo && inner.tc_hi <= outer.tc_hi &&
        inner.hr_lo >= outer.hr_lo && inner.hr_hi <= outer.hr_hi;
  endfunction

  // even-aligned step origin
  function automatic line_t aligned(tc_t tc, hr_t hr);
    line_t start;
    start.tc = tc & ~tc_t'(1);
    start.hr = (ROWS == 2) ? hr & ~hr_t'(1) : hr;
    return start;
  endfunction

  function automatic logic final_step(line_t base, tc_t tc_hi, hr_t hr_hi);
    return {1'b0, base.tc} + (TC_BITS + 1)'(COLUMNS) > {1'b0, tc_hi} &&
        {1'b0, base.hr} + (HR_BITS + 1)'(ROWS) > {1'b0, hr_hi};
  endfunction

  // pinned lookup region
  edge_t x_first;
  edge_t x_last;
  edge_t y_first;
  edge_t y_last;
  dim_t  column_first;
  dim_t  column_last;
  dim_t  row_first;
  dim_t  row_last;
  box_t  box;
  pin_t  block;
  logic  empty;

  assign x_first = edge_t'(pin.x);
  assign x_last = edge_t'(pin.x) + edge_t'({1'b0, pin.width}) - edge_t'(1);
  assign y_first = edge_t'(pin.y);
  assign y_last = edge_t'(pin.y) + edge_t'({1'b0, pin.height}) - edge_t'(1);
  assign column_first = clamp(x_first, width);
  assign column_last = clamp(x_last, width);
  assign row_first = clamp(y_first, height);
  assign row_last = clamp(y_last, height);

  assign box.tc_lo = tc_t'(column_first >> 4);
  assign box.tc_hi = tc_t'(column_last >> 4);
  assign box.hr_lo = hr_t'(row_first >> 2);
  assign box.hr_hi = hr_t'(row_last >> 2);

  // block number from oldest
  assign block = pin_t'(oldest_count + count_t'(block_seq_t'(pin.seq - oldest_seq)));

  assign empty = pin.width == '0 || pin.height == '0 || skip_all ||
      (forced_valid && forced_block == block);

  // walk state
  logic  busy;
  logic  held_valid;
  step_t held;
  logic  held_last;
  pin_t  walk_block;
  logic  walk_empty;
  box_t  walk_box;

  assign capture       = pin.valid && enable && !busy;
  assign capture_block = block;
  assign capture_box   = box;
  assign pin.ready     = done;

  // earlier region boxes
  box_t [HISTORY-1:0] history_box;
  logic [HISTORY-1:0] history_valid;
  pin_t               history_block;
  logic               same_block;
  logic               contained;

  assign same_block = history_block == (busy ? walk_block : block);
  assign seen_valid = same_block ? history_valid : '0;
  assign seen_box   = history_box;

  always_comb begin
    contained = 1'b0;
    for (int entry = 0; entry < HISTORY; entry++) begin
      if (seen_valid[entry] && within_box(box, history_box[entry])) contained = 1'b1;
    end
  end

  // the first step goes out with the lookup, which saves a clock per region
  step_t first;
  logic  first_empty;
  logic  first_last;

  assign first.base  = aligned(box.tc_lo, box.hr_lo);
  assign first.box   = box;
  assign first_empty = empty || contained;
  assign first_last  = first_empty || final_step(first.base, box.tc_hi, box.hr_hi);

  assign step_valid  = held_valid || capture;
  assign step        = held_valid ? held : first;
  assign step_block  = held_valid ? walk_block : block;
  assign step_empty  = held_valid ? walk_empty : first_empty;
  assign step_last   = held_valid ? held_last : first_last;

  // next step, row then down
  step_t             next;
  logic  [TC_BITS:0] next_tc;

  assign next_tc = {1'b0, step.base.tc} + (TC_BITS + 1)'(COLUMNS);

  always_comb begin
    next = step;
    if (next_tc <= {1'b0, step.box.tc_hi}) begin
      next.base.tc = tc_t'(next_tc);
    end else begin
      next.base.tc = aligned(step.box.tc_lo, step.box.hr_lo).tc;
      next.base.hr = step.base.hr + hr_t'(ROWS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      busy       <= 1'b0;
      held_valid <= 1'b0;
    end else begin
      if (capture) begin
        busy <= 1'b1;
      end else if (done || abort) begin
        busy <= 1'b0;
      end
      if (abort) begin
        held_valid <= 1'b0;
      end else if (step_valid) begin
        held_valid <= !step_take || !step_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      if (step_take) begin
        held      <= next;
        held_last <= final_step(next.base, next.box.tc_hi, next.box.hr_hi);
      end else begin
        held      <= step;
        held_last <= step_last;
      end
    end
    if (capture) begin
      walk_block <= block;
      walk_empty <= first_empty;
      walk_box   <= box;
    end
  end

  // remembered boxes
  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      history_valid <= '0;
      history_block <= '0;
    end else if (capture && !same_block) begin
      history_valid <= '0;
      history_block <= block;
    end else if (done && !walk_empty) begin
      history_valid <= {history_valid[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (done && !walk_empty) begin
      history_box <= {history_box[HISTORY-2:0], walk_box};
    end
  end

endmodule
