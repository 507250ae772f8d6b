module tsh_frame_retire
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      frame_open,
    input ctx_tag_t  frame_open_tag,
    input logic      frame_close,
    input ctx_tag_t  frame_close_tag,
    input line_seq_t frame_close_last,

    input line_seq_t emitted,
    input logic      line_leaving,
    input logic      frame_entering,

    input logic         tile_end,
    input ctx_tag_t     tile_end_tag,
    input burst_count_t tile_end_target,
    input burst_count_t tile_responses,
    input logic         vec_end,
    input ctx_tag_t     vec_end_tag,
    input burst_count_t vec_end_target,
    input burst_count_t vec_responses,

    input logic [CTX_DEPTH-1:0] frame_en,

    output logic     frame_done,
    output logic     retire,
    output ctx_tag_t retire_tag,
    output logic     output_active,
    output logic     ref_done,
    output ctx_tag_t ref_done_tag
);

  localparam int unsigned ORDER_BITS = CTX_TAG_BITS + 1;

  typedef logic [ORDER_BITS-1:0] order_ptr_t;

  // frames in output order
  ctx_tag_t order[CTX_DEPTH];
  order_ptr_t open_ptr;
  order_ptr_t done_ptr;
  order_ptr_t retire_ptr;

  // per-tag state
  logic [CTX_DEPTH-1:0] closed;
  logic [CTX_DEPTH-1:0] tile_seen;
  logic [CTX_DEPTH-1:0] vec_seen;
  line_seq_t last_line[CTX_DEPTH];
  burst_count_t tile_target[CTX_DEPTH];
  burst_count_t vec_target[CTX_DEPTH];

  // frame done
  ctx_tag_t done_tag;
  line_seq_t line_gap;
  logic lines_left;
  logic done_now;

  assign done_tag = order[done_ptr[CTX_TAG_BITS-1:0]];
  assign line_gap = emitted - last_line[done_tag];
  assign lines_left = (line_gap != '0 && !line_gap[LINE_SEQ_BITS-1]) ||
      (line_leaving && line_gap == '0);
  assign done_now = done_ptr != open_ptr && closed[done_tag] && lines_left;

  // retire
  ctx_tag_t oldest_tag;
  burst_count_t tile_gap;
  burst_count_t vec_gap;
  logic retire_now;

  assign oldest_tag = order[retire_ptr[CTX_TAG_BITS-1:0]];
  assign tile_gap = tile_responses - tile_target[oldest_tag];
  assign vec_gap = vec_responses - vec_target[oldest_tag];
  assign retire_now = retire_ptr != done_ptr && tile_seen[oldest_tag] && vec_seen[oldest_tag] &&
      !tile_gap[BURST_COUNT_BITS-1] && !vec_gap[BURST_COUNT_BITS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_ptr   <= '0;
      done_ptr   <= '0;
      retire_ptr <= '0;
      closed     <= '0;
      tile_seen  <= '0;
      vec_seen   <= '0;
      frame_done <= 1'b0;
      retire     <= 1'b0;
      retire_tag <= '0;
    end else begin
      if (frame_open) begin
        open_ptr <= open_ptr + 1'b1;
      end

      if (frame_close) begin
        closed[frame_close_tag] <= 1'b1;
      end
      if (tile_end) begin
        tile_seen[tile_end_tag] <= 1'b1;
      end
      if (vec_end) begin
        vec_seen[vec_end_tag] <= 1'b1;
      end

      frame_done <= done_now;
      if (done_now) begin
        done_ptr <= done_ptr + 1'b1;
      end

      retire <= retire_now;
      if (retire_now) begin
        retire_ptr            <= retire_ptr + 1'b1;
        retire_tag            <= oldest_tag;
        closed[oldest_tag]    <= 1'b0;
        tile_seen[oldest_tag] <= 1'b0;
        vec_seen[oldest_tag]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_open) begin
      order[open_ptr[CTX_TAG_BITS-1:0]] <= frame_open_tag;
    end
    if (frame_close) begin
      last_line[frame_close_tag] <= frame_close_last;
    end
    if (tile_end) begin
      tile_target[tile_end_tag] <= tile_end_target;
    end
    if (vec_end) begin
      vec_target[vec_end_tag] <= vec_end_target;
    end
  end

  // reference written, in open order
  order_ptr_t ref_ptr;
  ctx_tag_t ref_tag;
  burst_count_t ref_gap;
  logic ref_now;

  assign ref_tag = order[ref_ptr[CTX_TAG_BITS-1:0]];
  assign ref_gap = tile_responses - tile_target[ref_tag];
  assign ref_now = ref_ptr != open_ptr && tile_seen[ref_tag] && !ref_gap[BURST_COUNT_BITS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_ptr      <= '0;
      ref_done     <= 1'b0;
      ref_done_tag <= '0;
    end else begin
      ref_done <= ref_now && frame_en[ref_tag];
      if (ref_now) begin
        ref_ptr      <= ref_ptr + 1'b1;
        ref_done_tag <= ref_tag;
      end
    end
  end

  // output frames in flight
  order_ptr_t started;
  order_ptr_t finished;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started  <= '0;
      finished <= '0;
    end else begin
      if (frame_entering) begin
        started <= started + 1'b1;
      end
      if (done_now) begin
        finished <= finished + 1'b1;
      end
    end
  end

  assign output_active = started != finished;

endmodule
