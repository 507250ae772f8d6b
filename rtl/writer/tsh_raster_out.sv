module tsh_raster_out
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    input line_seq_t  processed,
    input line_meta_t meta     [ LB_LINES],
    input frame_ctx_t ctx      [CTX_DEPTH],

    tsh_lb_port_if.client raster,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tuser,
    output logic                 m_axis_tlast,

    output line_seq_t emitted,
    output logic      line_leaving,
    output logic      frame_entering
);

  localparam int unsigned MAX_COLS = MAX_LINE_WIDTH / LB_WORD_PIXELS;
  localparam int unsigned COL_BITS = $clog2(MAX_COLS);
  localparam int unsigned FIFO_WORDS = 2;
  localparam int unsigned CREDIT_BITS = $clog2(FIFO_WORDS + 1);
  localparam int unsigned WORD_BEATS = LB_WORD_PIXELS / BEAT_PIXELS;
  localparam int unsigned BEAT_INDEX_BITS = $clog2(WORD_BEATS);
  localparam int unsigned WORD_SHIFT = $clog2(LB_WORD_PIXELS);

  typedef logic [COL_BITS-1:0] col_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;
  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;

  typedef struct packed {
    lb_slot_t slot;
    col_t     last_col;
    logic     first;
  } line_desc_t;

  typedef struct packed {
    logic sof;
    logic eol;
  } word_flags_t;

  typedef struct packed {
    word_flags_t flags;
    lb_word_t    data;
  } word_entry_t;

  typedef struct packed {
    logic                 tuser;
    logic                 tlast;
    logic [BEAT_BITS-1:0] tdata;
  } beat_t;

  // line lookahead
  line_seq_t fetch_seq;
  lb_slot_t fetch_slot;
  ctx_tag_t fetch_tag;
  dim_t fetch_y;
  dim_t fetch_width;
  logic fetch;

  logic next_valid;
  line_desc_t next_line;
  logic line_valid;
  line_desc_t line;
  col_t col;

  logic read_take;
  logic line_end;
  logic advance;

  assign fetch_tag = meta[fetch_slot].tag;
  assign fetch_y = meta[fetch_slot].y;
  assign fetch_width = ctx[fetch_tag].width;

  assign read_take = raster.req_valid && raster.req_ready;
  assign line_end = read_take && col == line.last_col;
  assign advance = !line_valid || line_end;
  assign fetch = (!next_valid || advance) && fetch_seq != processed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_seq  <= '0;
      fetch_slot <= '0;
      next_valid <= 1'b0;
      line_valid <= 1'b0;
      col        <= '0;
    end else begin
      if (fetch) begin
        fetch_seq  <= fetch_seq + 1'b1;
        fetch_slot <= lb_next_slot(fetch_slot);
      end

      if (fetch) begin
        next_valid <= 1'b1;
      end else if (advance) begin
        next_valid <= 1'b0;
      end

      if (advance) begin
        line_valid <= next_valid;
        col        <= '0;
      end else if (read_take) begin
        col <= col + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      next_line.slot     <= fetch_slot;
      next_line.last_col <= col_t'((fetch_width >> WORD_SHIFT) - 1'b1);
      next_line.first    <= fetch_y == '0;
    end

    if (advance) begin
      line <= next_line;
    end
  end

  // read requests
  credit_t reserved;
  logic word_pop;

  assign raster.req_valid = line_valid && reserved < credit_t'(FIFO_WORDS);
  assign raster.req_write = 1'b0;
  assign raster.req_slot  = line.slot;
  assign raster.req_col   = lb_col_t'(col);
  assign raster.req_wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (read_take && !word_pop) begin
      reserved <= reserved + 1'b1;
    end else if (!read_take && word_pop) begin
      reserved <= reserved - 1'b1;
    end
  end

  // flags follow the read latency
  word_flags_t flags_pipe[LB_READ_LATENCY];

  always_ff @(posedge clk) begin
    flags_pipe[0].sof <= line.first && col == '0;
    flags_pipe[0].eol <= col == line.last_col;
    for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
      flags_pipe[stage] <= flags_pipe[stage-1];
    end
  end

  // prefetch fifo
  word_entry_t push_word;
  word_entry_t head;
  logic words_empty;

  // full and count for checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic words_full;
  logic [$clog2(FIFO_WORDS+1)-1:0] words_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_word.flags = flags_pipe[LB_READ_LATENCY-1];
  assign push_word.data  = raster.rsp_data;

  tsh_fifo #(
      .DEPTH(FIFO_WORDS),
      .WIDTH($bits(word_entry_t))
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (raster.rsp_valid),
      .push_data(push_word),
      .full     (words_full),
      .pop      (word_pop),
      .pop_data (head),
      .empty    (words_empty),
      .count    (words_count)
  );

  // beat selection
  beat_index_t beat;
  beat_t beat_out;
  beat_t axis_out;
  logic beat_ready;
  logic beat_take;

  assign beat_out.tdata = head.data[beat*BEAT_BITS+:BEAT_BITS];
  assign beat_out.tuser = head.flags.sof && beat == '0;
  assign beat_out.tlast = head.flags.eol && beat == beat_index_t'(WORD_BEATS - 1);
  assign beat_take = !words_empty && beat_ready;
  assign word_pop = beat_take && beat == beat_index_t'(WORD_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (beat_take) begin
      beat <= beat + 1'b1;
    end
  end

  tsh_skid #(
      .WIDTH($bits(beat_t))
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (!words_empty),
      .in_ready (beat_ready),
      .in_data  (beat_out),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (axis_out)
  );

  // flags are qualified with valid, because the skid data register has no reset
  assign m_axis_tdata   = axis_out.tdata;
  assign m_axis_tuser   = m_axis_tvalid && axis_out.tuser;
  assign m_axis_tlast   = m_axis_tvalid && axis_out.tlast;

  // output line count
  assign line_leaving   = m_axis_tvalid && m_axis_tready && m_axis_tlast;
  assign frame_entering = m_axis_tvalid && m_axis_tready && m_axis_tuser;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted <= '0;
    end else if (line_leaving) begin
      emitted <= emitted + 1'b1;
    end
  end

endmodule
