module tsh_mcfetch_cover
  import tsh_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   load,
    input dim_t   load_width,
    input dim_t   load_height,
    input logic   request,
    input coord_t request_x,
    input coord_t request_y,
    input logic   job_accept,
    input logic   job_reads,
    input logic   job_above_usable,
    input mv_t    job_mv,
    input mv_t    job_mv_above
);

  typedef logic signed [COORD_BITS:0] edge_t;

  // frame size of the job behind the request register
  dim_t  frame_width;
  dim_t  frame_height;
  edge_t region_right;
  edge_t region_bottom;

  always_ff @(posedge clk) begin
    if (load) begin
      frame_width  <= load_width;
      frame_height <= load_height;
    end
  end

  assign region_right  = edge_t'(request_x) + edge_t'(REGION_WIDTH);
  assign region_bottom = edge_t'(request_y) + edge_t'(REGION_HEIGHT);

  // luma regions clamped by the cache
  clamp_left :
  cover property (@(posedge clk) disable iff (!rst_n) request && request_x < 0);

  clamp_right :
  cover property (@(posedge clk) disable iff (!rst_n)
      request && region_right > edge_t'({1'b0, frame_width}));

  clamp_top :
  cover property (@(posedge clk) disable iff (!rst_n) request && request_y < 0);

  clamp_bottom :
  cover property (@(posedge clk) disable iff (!rst_n)
      request && region_bottom > edge_t'({1'b0, frame_height}));

  seam_between_vectors :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_accept && job_reads && job_above_usable && job_mv_above != job_mv);

endmodule
