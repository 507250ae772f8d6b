module tsh_writer
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tuser,
    output logic                 m_axis_tlast,

    tsh_ctx_if.writer       ctx,
    tsh_lb_status_if.writer lb_status,
    tsh_lb_port_if.client   raster,
    tsh_lb_port_if.client   tile,
    tsh_record_if.sink      records,
    tsh_axi_wr_if.client    tile_wr,
    tsh_axi_wr_if.client    vec_wr,

    output events_t  events,
    output logic     output_active,
    output logic     ref_done,
    output ctx_tag_t ref_done_tag
);

  // raster output
  line_seq_t emitted;
  logic line_leaving;
  logic frame_entering;

  tsh_raster_out #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_raster (
      .clk           (clk),
      .rst_n         (rst_n),
      .processed     (lb_status.processed),
      .meta          (lb_status.meta),
      .ctx           (ctx.ctx),
      .raster        (raster),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .emitted       (emitted),
      .line_leaving  (line_leaving),
      .frame_entering(frame_entering)
  );

  // block rows and frame end jobs
  logic tile_job_valid;
  row_job_t tile_job;
  logic tile_job_pop;
  logic vec_job_valid;
  row_job_t vec_job;
  logic vec_job_pop;

  tsh_row_scan u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .written       (lb_status.written),
      .meta          (lb_status.meta),
      .ctx           (ctx.ctx),
      .tile_job_valid(tile_job_valid),
      .tile_job      (tile_job),
      .tile_job_pop  (tile_job_pop),
      .vec_job_valid (vec_job_valid),
      .vec_job       (vec_job),
      .vec_job_pop   (vec_job_pop)
  );

  // frame order, apart from the job ring
  logic frame_open;
  ctx_tag_t frame_open_tag;
  logic frame_close;
  ctx_tag_t frame_close_tag;
  line_seq_t frame_close_last;

  tsh_frame_scan u_frames (
      .clk             (clk),
      .rst_n           (rst_n),
      .written         (lb_status.written),
      .meta            (lb_status.meta),
      .frame_open      (frame_open),
      .frame_open_tag  (frame_open_tag),
      .frame_close     (frame_close),
      .frame_close_tag (frame_close_tag),
      .frame_close_last(frame_close_last)
  );

  // reference tiles
  line_seq_t tile_free;
  logic tile_end;
  ctx_tag_t tile_end_tag;
  burst_count_t tile_end_target;
  burst_count_t tile_responses;

  tsh_tile_writer #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_tiles (
      .clk             (clk),
      .rst_n           (rst_n),
      .processed       (lb_status.processed),
      .processed_cols  (lb_status.processed_cols),
      .ctx             (ctx.ctx),
      .job_valid       (tile_job_valid),
      .job             (tile_job),
      .job_pop         (tile_job_pop),
      .tile            (tile),
      .tile_wr         (tile_wr),
      .tile_free       (tile_free),
      .frame_end       (tile_end),
      .frame_end_tag   (tile_end_tag),
      .frame_end_target(tile_end_target),
      .response_count  (tile_responses)
  );

  // vector field
  logic vec_end;
  ctx_tag_t vec_end_tag;
  burst_count_t vec_end_target;
  burst_count_t vec_responses;

  tsh_vec_writer #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_vectors (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx             (ctx.ctx),
      .job_valid       (vec_job_valid),
      .job             (vec_job),
      .job_pop         (vec_job_pop),
      .records         (records),
      .vec_wr          (vec_wr),
      .frame_end       (vec_end),
      .frame_end_tag   (vec_end_tag),
      .frame_end_target(vec_end_target),
      .response_count  (vec_responses)
  );

  // frame done and retire
  logic frame_done;
  logic [CTX_DEPTH-1:0] frame_en;

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_frame_en
    assign frame_en[tag] = ctx.ctx[tag].en;
  end

  tsh_frame_retire u_retire (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_open      (frame_open),
      .frame_open_tag  (frame_open_tag),
      .frame_close     (frame_close),
      .frame_close_tag (frame_close_tag),
      .frame_close_last(frame_close_last),
      .emitted         (emitted),
      .line_leaving    (line_leaving),
      .frame_entering  (frame_entering),
      .tile_end        (tile_end),
      .tile_end_tag    (tile_end_tag),
      .tile_end_target (tile_end_target),
      .tile_responses  (tile_responses),
      .vec_end         (vec_end),
      .vec_end_tag     (vec_end_tag),
      .vec_end_target  (vec_end_target),
      .vec_responses   (vec_responses),
      .frame_en        (frame_en),
      .frame_done      (frame_done),
      .retire          (ctx.retire),
      .retire_tag      (ctx.retire_tag),
      .output_active   (output_active),
      .ref_done        (ref_done),
      .ref_done_tag    (ref_done_tag)
  );

  // line release
  line_seq_t release_seq;
  logic release_now;

  assign release_now = release_seq != emitted && release_seq != tile_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_seq            <= '0;
      lb_status.release_line <= 1'b0;
    end else begin
      lb_status.release_line <= release_now;
      if (release_now) begin
        release_seq <= release_seq + 1'b1;
      end
    end
  end

  // events
  logic write_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error <= 1'b0;
    end else begin
      write_error <= (tile_wr.b_valid && tile_wr.b_resp != AXI_RESP_OKAY) ||
          (vec_wr.b_valid && vec_wr.b_resp != AXI_RESP_OKAY);
    end
  end

  always_comb begin
    events             = '0;
    events.frame_done  = frame_done;
    events.write_error = write_error;
  end

endmodule
