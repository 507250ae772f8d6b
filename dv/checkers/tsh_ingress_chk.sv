module tsh_ingress_chk
  import tsh_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH  = 1920,
    localparam int unsigned BEAT_INDEX_BITS = $clog2(MAX_LINE_WIDTH / BEAT_PIXELS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_axis_tvalid,
    input logic                               s_axis_tready,
    input logic       [        BEAT_BITS-1:0] s_axis_tdata,
    input logic                               s_axis_tuser,
    input logic                               s_axis_tlast,
    input logic                               ctx_start,
    input logic                               ctx_input_error,
    input logic                               ctx_full,
    input logic                               ctx_en,
    input ctx_tag_t                           ctx_start_tag,
    input dim_t                               ctx_width,
    input dim_t                               ctx_height,
    input addr_t                              ctx_dec_base,
    input logic                               lb_valid,
    input logic                               lb_ready,
    input lb_word_t                           lb_data,
    input lb_col_t                            lb_col,
    input logic                               lb_last,
    input line_meta_t                         lb_meta,
    input logic                               lb_mark_eof,
    input logic                               aw_valid,
    input logic                               aw_ready,
    input addr_t                              aw_addr,
    input axi_len_t                           aw_len,
    input ctx_tag_t                           aw_tag,
    input logic                               w_valid,
    input logic                               w_ready,
    input axi_data_t                          w_data,
    input axi_strb_t                          w_strb,
    input logic                               w_last,
    input logic                               b_valid,
    input logic                               row_ready,
    input ctx_tag_t                           row_tag,
    input logic       [  WINDOW_ROW_BITS-1:0] row,
    input logic       [WINDOW_COUNT_BITS-1:0] row_columns,
    input logic                               row_last,
    input logic                               window_end,
    input events_t                            events,
    input logic                               dec_write_error,
    input logic                               input_active,
    input logic                               beat_valid,
    input logic                               beat_first,
    input logic       [  BEAT_INDEX_BITS-1:0] beat_index,
    input dim_t                               beat_y,
    input logic       [                  3:0] owed_0,
    input logic       [                  3:0] owed_1,
    input logic       [                  3:0] owed_ends,
    input logic                               next_slot
);

  localparam int unsigned WORD_COUNT_BITS = LB_COL_BITS + 1;
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW_PIXELS);
  localparam int unsigned COUNT_BITS = 16;
  localparam axi_len_t DEC_BURST_LEN = axi_len_t'(DEC_ROW_BYTES / AXI_BEAT_BYTES - 1);
  localparam int unsigned DEC_ALIGN_BITS = $clog2(DEC_ROW_BYTES);

  typedef logic [COUNT_BITS-1:0] count_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // frame format by tag
  dim_t       width_of    [CTX_DEPTH];
  dim_t       height_of   [CTX_DEPTH];
  addr_t      base_of     [CTX_DEPTH];
  logic       lb_fire;
  logic       aw_fire;
  logic       w_fire;
  logic       line_open;
  lb_col_t    next_col;
  line_meta_t line_meta;
  logic       seen_line;
  ctx_tag_t   prev_tag;
  dim_t       prev_y;
  dim_t       word_width;
  dim_t       word_height;
  count_t     bursts;
  count_t     answers;
  count_t     w_owed;
  logic       w_second;
  events_t    event_mask;

  assign lb_fire = lb_valid && lb_ready;
  assign aw_fire = aw_valid && aw_ready;
  assign w_fire = w_valid && w_ready;
  assign word_width = width_of[lb_meta.tag];
  assign word_height = height_of[lb_meta.tag];

  always_ff @(posedge clk) begin
    if (ctx_start) begin
      width_of[ctx_start_tag]  <= ctx_width;
      height_of[ctx_start_tag] <= ctx_height;
      base_of[ctx_start_tag]   <= ctx_dec_base;
    end
  end

  // reference counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_open <= 1'b0;
      next_col <= '0;
      line_meta <= '0;
      seen_line <= 1'b0;
      prev_tag <= '0;
      prev_y <= '0;
      bursts <= '0;
      answers <= '0;
      w_owed <= '0;
      w_second <= 1'b0;
    end else begin
      if (lb_fire) begin
        line_open <= !lb_last;
        next_col  <= lb_last ? '0 : next_col + 1'b1;
        if (!line_open) begin
          line_meta <= lb_meta;
        end
        if (lb_last) begin
          seen_line <= 1'b1;
          prev_tag  <= lb_meta.tag;
          prev_y    <= lb_meta.y;
        end
      end
      if (aw_fire) begin
        bursts <= bursts + 1'b1;
      end
      if (b_valid) begin
        answers <= answers + 1'b1;
      end
      w_owed <= w_owed + (aw_fire ? count_t'(DEC_BURST_LEN) + 1'b1 : '0) - count_t'(w_fire);
      if (w_fire) begin
        w_second <= !w_second;
      end
    end
  end

  // correlation hold-off
  no_beat_at_hold :
  assert property (beat_valid |-> 32'(owed_0) + 32'(owed_1) + 32'(owed_ends) < 3)
  else $error("beat emitted with %0d events owed", 32'(owed_0) + 32'(owed_1) + 32'(owed_ends));

  no_start_into_owed_slot :
  assert property (beat_first |-> (next_slot ? owed_1 : owed_0) == '0)
  else $error("frame started into a DEC slot that still owes an event");

  // video input
  input_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      {s_axis_tuser, s_axis_tlast, s_axis_tdata}
  ))
  else $error("input beat changed while held off");

  known_controls :
  assert property (!$isunknown(
      {
        s_axis_tready,
        lb_valid,
        lb_mark_eof,
        aw_valid,
        w_valid,
        ctx_start,
        row_ready,
        events,
        dec_write_error,
        input_active
      }
  ))
  else $error("control output unknown");

  // frame starts
  start_not_full :
  assert property (ctx_start |-> !ctx_full)
  else $error("start of frame accepted while the contexts are full");

  start_format :
  assert property (ctx_start |->
      32'(ctx_width) >= MIN_WIDTH && 32'(ctx_width) <= MAX_LINE_WIDTH && ctx_width[3:0] == '0 &&
      32'(ctx_height) >= MIN_HEIGHT && 32'(ctx_height) <= MAX_HEIGHT && ctx_height[2:0] == '0)
  else $error("frame format %0d x %0d outside the supported range", ctx_width, ctx_height);

  start_at_handshake :
  assert property (ctx_start == (s_axis_tvalid && s_axis_tready && s_axis_tuser))
  else $error("start of frame outside the clock that accepts its beat");

  start_error_known :
  assert property (ctx_start |-> !$isunknown(ctx_input_error))
  else $error("input_error unknown at a start");

  // line buffer words
  lb_held :
  assert property (lb_valid && !lb_ready |=> lb_valid && $stable(
      lb_data
  ) && $stable(
      lb_col
  ) && $stable(
      lb_last
  ) && $stable(
      lb_meta
  ))
  else $error("line buffer word changed while held off");

  lb_column_order :
  assert property (lb_valid |-> lb_col == next_col)
  else $error("line buffer column %0d, expected %0d", lb_col, next_col);

  lb_line_length :
  assert property (lb_valid |->
      lb_last == (WORD_COUNT_BITS'(lb_col) + 1'b1 == WORD_COUNT_BITS'(word_width >> 4)))
  else $error("line of tag %0d ends at word %0d, width %0d", lb_meta.tag, lb_col, word_width);

  lb_meta_held :
  assert property (lb_valid && line_open |-> lb_meta == line_meta)
  else $error("line meta changed within a line");

  lb_line_sequence :
  assert property (lb_valid && !line_open && seen_line |->
      (lb_meta.y == '0 && lb_meta.tag == prev_tag + 1'b1) ||
      (lb_meta.tag == prev_tag && lb_meta.y == prev_y + 1'b1))
  else
    $error(
        "line %0d of tag %0d follows line %0d of tag %0d", lb_meta.y, lb_meta.tag, prev_y, prev_tag
    );

  lb_eof_flag :
  assert property (lb_valid |-> lb_meta.eof == (lb_meta.y == word_height - 1'b1))
  else $error("eof flag wrong on line %0d", lb_meta.y);

  mark_eof_apart :
  assert property (lb_mark_eof |-> !(lb_valid && lb_last))
  else $error("mark_eof in the clock of a last word");

  mark_eof_pulse :
  assert property (lb_mark_eof |=> !lb_mark_eof)
  else $error("mark_eof held for more than one clock");

  mark_eof_after_line :
  assert property (lb_mark_eof |-> seen_line && !line_open)
  else $error("mark_eof with a line open");

  // decimated luma writes
  aw_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr) && $stable(aw_len))
  else $error("write address changed while held off");

  aw_burst_shape :
  assert property (aw_valid |-> aw_len == DEC_BURST_LEN && aw_addr[DEC_ALIGN_BITS-1:0] == '0)
  else $error("decimated luma burst of length %0d at 0x%010h", aw_len, aw_addr);

  aw_in_slot :
  assert property (aw_valid |-> aw_addr - base_of[aw_tag] < DEC_SLOT_BYTES)
  else
    $error("decimated luma address 0x%010h outside the slot at 0x%010h", aw_addr, base_of[aw_tag]);

  w_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable(
      w_data
  ) && $stable(
      w_strb
  ) && $stable(
      w_last
  ))
  else $error("write data changed while held off");

  w_after_aw :
  assert property (w_valid |-> w_owed != '0)
  else $error("write data ahead of its address");

  w_last_on_second :
  assert property (w_valid |-> w_last == w_second && w_strb == '1)
  else $error("write beat framing wrong");

  b_not_ahead :
  assert property (b_valid |-> count_t'(bursts - answers) != '0)
  else $error("write response without an outstanding write");

  // window rows
  row_fields :
  assert property (row_ready |->
      row_columns == WINDOW_COUNT_BITS'(width_of[row_tag] >> WINDOW_SHIFT) &&
      row_last == (DIM_BITS'(row) + 1'b1 == height_of[row_tag] >> WINDOW_SHIFT))
  else $error("window row %0d of tag %0d has wrong fields", row, row_tag);

  row_after_response :
  assert property (row_ready |-> $past(b_valid))
  else $error("window row reported without a write response");

  write_error_after_response :
  assert property (dec_write_error |-> $past(b_valid))
  else $error("write error reported without a write response");

  // window events expected from the emitted lines and the early ends
  localparam int unsigned EXPECT_DEPTH = 8;
  localparam int unsigned EXPECT_BITS = $clog2(EXPECT_DEPTH);
  localparam int unsigned WINDOW_LINES = WINDOW_PIXELS;
  localparam addr_t LAST_DEC_ROW_OFFSET = addr_t'((WINDOW_SIZE - 1) * DEC_ROW_BYTES);

  typedef struct packed {
    logic end_only;
    ctx_tag_t tag;
    logic [WINDOW_ROW_BITS-1:0] row;
    logic [WINDOW_COUNT_BITS-1:0] columns;
    logic last_row;
    addr_t final_addr;
  } expect_t;

  typedef logic [EXPECT_BITS-1:0] expect_index_t;

  logic                          en_of        [   CTX_DEPTH];
  ctx_tag_t                      open_tag;
  ctx_tag_t                      ended_tag;
  ctx_tag_t                      beat_tag;
  dim_t                          beat_width;
  dim_t                          beat_height;
  logic                          row_complete;
  logic                          expect_push;
  logic                          expect_pop;
  expect_t                       expect_in;
  expect_t                       expect_queue [EXPECT_DEPTH];
  logic                          written      [EXPECT_DEPTH];
  count_t                        marker       [EXPECT_DEPTH];
  expect_index_t                 expect_write;
  expect_index_t                 expect_read;
  expect_index_t                 expect_match;
  logic          [EXPECT_BITS:0] expect_count;
  logic          [EXPECT_BITS:0] unmatched;
  expect_t                       expect_head;
  expect_t                       match_head;
  count_t                        since_marker;

  always_ff @(posedge clk) begin
    if (ctx_start) begin
      en_of[ctx_start_tag] <= ctx_en;
    end
  end

  assign beat_tag = open_tag;
  assign beat_width = width_of[beat_tag];
  assign beat_height = height_of[beat_tag];

  // The beat at the right edge of the last window column of line 128r + 127
  // completes window row r, and a frame with EN set that ends early owes a
  // frame end.
  assign row_complete = beat_valid && !beat_first && en_of[beat_tag] &&
      32'(beat_index) + 1 == 32'(beat_width >> WINDOW_SHIFT) * WINDOW_PIXELS / BEAT_PIXELS &&
      (32'(beat_y) + 1) % WINDOW_LINES == 0 &&
      (32'(beat_y) + 1) / WINDOW_LINES <= 32'(beat_height) / WINDOW_LINES;

  always_comb begin
    expect_in = '0;
    if (events.short_frame) begin
      expect_in.end_only = 1'b1;
      expect_in.tag = ended_tag;
    end else begin
      expect_in.tag = beat_tag;
      expect_in.row = WINDOW_ROW_BITS'(32'(beat_y) / WINDOW_LINES);
      expect_in.columns = WINDOW_COUNT_BITS'(beat_width >> WINDOW_SHIFT);
      expect_in.last_row = (32'(beat_y) + 1) / WINDOW_LINES == 32'(beat_height) / WINDOW_LINES;
      expect_in.final_addr = base_of[beat_tag] +
          addr_t'(32'(expect_in.row) * DEC_WINDOW_ROW_PITCH) +
          addr_t'((32'(expect_in.columns) - 1) * DEC_WINDOW_BYTES) + LAST_DEC_ROW_OFFSET;
    end
  end

  assign expect_push  = (events.short_frame && en_of[ended_tag]) || row_complete;
  assign expect_pop   = (row_ready || window_end) && expect_count != '0;
  assign expect_head  = expect_queue[expect_read];
  assign match_head   = expect_queue[expect_match];
  assign since_marker = answers - marker[expect_read];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_tag <= '0;
      ended_tag <= '0;
      expect_write <= '0;
      expect_read <= '0;
      expect_match <= '0;
      expect_count <= '0;
      unmatched <= '0;
    end else begin
      if (ctx_start) begin
        open_tag <= ctx_start_tag;
      end
      ended_tag <= open_tag;

      if (expect_push) begin
        expect_queue[expect_write] <= expect_in;
        written[expect_write] <= 1'b0;
        expect_write <= expect_write + 1'b1;
      end
      if (expect_pop) begin
        expect_read <= expect_read + 1'b1;
      end
      expect_count <= expect_count + (EXPECT_BITS + 1)'(expect_push) -
          (EXPECT_BITS + 1)'(expect_pop);

      // The burst that ends a window row is the one at its last decimated row
      // and window column. Frame ends have no burst and are passed over.
      if (unmatched != '0 && match_head.end_only) begin
        expect_match <= expect_match + 1'b1;
      end else if (unmatched != '0 && aw_fire && aw_addr == match_head.final_addr) begin
        written[expect_match] <= 1'b1;
        marker[expect_match] <= bursts + 1'b1;
        expect_match <= expect_match + 1'b1;
      end
      unmatched <= unmatched + (EXPECT_BITS + 1)'(expect_push) -
          (EXPECT_BITS + 1)'(unmatched != '0 &&
          (match_head.end_only || (aw_fire && aw_addr == match_head.final_addr)));
    end
  end

  expect_room :
  assert property (expect_push |-> 32'(expect_count) < EXPECT_DEPTH || expect_pop)
  else $error("more than %0d window events expected at once", EXPECT_DEPTH);

  row_event_expected :
  assert property (row_ready |-> expect_count != '0 && !expect_head.end_only &&
      row_tag == expect_head.tag && row == expect_head.row &&
      row_columns == expect_head.columns && row_last == expect_head.last_row)
  else
    $error(
        "window row %0d of tag %0d (%0d columns, last %0b), expected %s %0d of tag %0d",
        row,
        row_tag,
        row_columns,
        row_last,
        expect_head.end_only ? "the frame end" : "row",
        expect_head.row,
        expect_head.tag
    );

  row_event_answered :
  assert property (row_ready && expect_count != '0 && !expect_head.end_only |->
      written[expect_read] && !since_marker[COUNT_BITS-1])
  else
    $error(
        "window row %0d of tag %0d reported before its last burst has its response", row, row_tag
    );

  frame_end_expected :
  assert property (window_end |-> expect_count != '0 && expect_head.end_only &&
      row_tag == expect_head.tag)
  else
    $error(
        "frame end of tag %0d, expected %s of tag %0d",
        row_tag,
        expect_head.end_only ? "the frame end" : "a window row",
        expect_head.tag
    );

  frame_end_without_response :
  cover property (window_end && !$past(b_valid));


  // events
  always_comb begin
    event_mask = '0;
    event_mask.short_line = 1'b1;
    event_mask.long_line = 1'b1;
    event_mask.short_frame = 1'b1;
    event_mask.long_frame = 1'b1;
  end

  events_own_fields :
  assert property ((events & ~event_mask) == '0)
  else $error("ingress drives an event it does not own");

  events_pulse :
  assert property ((events & $past(events)) == '0)
  else $error("input event held for more than one clock");

endmodule
