module tsh_top_cover
  import tsh_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             scene_cut,
    input logic             frame_start,
    input logic             short_frame,
    input logic             long_frame,
    input logic             job_accept,
    input logic             job_reads,
    input block_col_t       job_col,
    input block_row_t       job_row,
    input mv_t              job_mv,
    input dim_t             job_width,
    input dim_t             job_height,
    input logic             fill_request,
    input logic             fill_beat,
    input logic             fill_last,
    input logic       [1:0] fill_resp,
    input logic             register_write,
    input logic             in_frame,
    input logic             output_held
);

  typedef logic signed [COORD_BITS:0] edge_t;

  // a short frame ends at the start of the next, so a long frame must follow within one start
  logic after_short;
  logic [1:0] starts_since_short;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_short <= 1'b0;
      starts_since_short <= '0;
    end else if (short_frame) begin
      after_short <= 1'b1;
      starts_since_short <= '0;
    end else if (frame_start && after_short) begin
      after_short <= starts_since_short == '0;
      starts_since_short <= starts_since_short + 1'b1;
    end
  end

  // displaced block against the frame of its job
  edge_t block_left;
  edge_t block_top;
  logic  off_edge;

  assign block_left = edge_t'({job_col, 4'b0000}) + (edge_t'(job_mv.x) >>> 1);
  assign block_top = edge_t'({job_row, 3'b000}) + (edge_t'(job_mv.y) >>> 1);
  assign off_edge = block_left < 0 || block_top < 0 ||
      block_left + edge_t'(BLOCK_WIDTH) > edge_t'({1'b0, job_width}) ||
      block_top + edge_t'(BLOCK_HEIGHT) > edge_t'({1'b0, job_height});

  // cache fills in flight, counted at the fill port
  logic [7:0] fills;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills <= '0;
    end else begin
      fills <= fills + 8'(fill_request) - 8'(fill_last);
    end
  end

  scene_cut_mid_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) scene_cut);

  truncated_then_long :
  cover property (@(posedge clk) disable iff (!rst_n) long_frame && after_short);

  vector_off_frame_edge :
  cover property (@(posedge clk) disable iff (!rst_n) job_accept && job_reads && off_edge);

  slverr_on_reference_read :
  cover property (@(posedge clk) disable iff (!rst_n) fill_beat && fill_resp == AXI_RESP_SLVERR);

  write_mid_frame_held_with_misses :
  cover property (@(posedge clk) disable iff (!rst_n)
      register_write && in_frame && output_held && fills != '0);

endmodule
