module tsh_ingress
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    input  logic                 [BEAT_BITS-1:0] s_axis_tdata,
    input  logic                                 s_axis_tuser,
    input  logic                                 s_axis_tlast,
           tsh_ctx_if.ingress                    ctx,
           tsh_lb_wr_if.ingress                  lb,
           tsh_axi_wr_if.client                  dec_wr,
           tsh_window_if.ingress                 window,
    output events_t                              events,
    output logic                                 dec_write_error,
    output logic                                 input_active
);

  localparam int unsigned BEAT_INDEX_BITS = $clog2(MAX_LINE_WIDTH / BEAT_PIXELS);

  logic                              dec_ready;
  logic                              start_room;

  logic                              beat_valid;
  logic                              beat_first;
  logic      [        BEAT_BITS-1:0] beat_data;
  logic      [  BEAT_INDEX_BITS-1:0] beat_index;
  dim_t                              beat_y;
  logic                              frame_en;
  ctx_tag_t                          frame_tag;
  logic      [WINDOW_COUNT_BITS-1:0] frame_columns;
  logic      [WINDOW_COUNT_BITS-1:0] frame_rows;
  addr_t                             frame_dec_base;

  logic                              sample_push;
  axi_data_t                         sample_data;
  logic                              burst_push;
  addr_t                             burst_addr;
  logic                              burst_row_final;
  ctx_tag_t                          burst_tag;
  logic      [  WINDOW_ROW_BITS-1:0] burst_row;
  logic      [WINDOW_COUNT_BITS-1:0] burst_columns;
  logic                              burst_last_row;
  logic                              frame_end;
  ctx_tag_t                          frame_end_tag;

  // The framer works on the port beat itself, without a register slice,
  // because a start of frame is committed in the clock that accepts its beat.
  tsh_ingress_framer #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_framer (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_valid    (s_axis_tvalid),
      .head_ready    (s_axis_tready),
      .head_data     (s_axis_tdata),
      .head_user     (s_axis_tuser),
      .head_last     (s_axis_tlast),
      .ctx           (ctx),
      .lb            (lb),
      .dec_ready     (dec_ready),
      .start_room    (start_room),
      .beat_valid    (beat_valid),
      .beat_first    (beat_first),
      .beat_data     (beat_data),
      .beat_index    (beat_index),
      .beat_y        (beat_y),
      .frame_en      (frame_en),
      .frame_tag     (frame_tag),
      .frame_columns (frame_columns),
      .frame_rows    (frame_rows),
      .frame_dec_base(frame_dec_base),
      .frame_end     (frame_end),
      .frame_end_tag (frame_end_tag),
      .events        (events),
      .input_active  (input_active)
  );

  // decimated luma
  tsh_decimator #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_decimator (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid),
      .beat_first     (beat_first),
      .beat_data      (beat_data),
      .beat_index     (beat_index),
      .beat_y         (beat_y),
      .frame_en       (frame_en),
      .frame_tag      (frame_tag),
      .frame_columns  (frame_columns),
      .frame_rows     (frame_rows),
      .frame_dec_base (frame_dec_base),
      .sample_push    (sample_push),
      .sample_data    (sample_data),
      .burst_push     (burst_push),
      .burst_addr     (burst_addr),
      .burst_row_final(burst_row_final),
      .burst_tag      (burst_tag),
      .burst_row      (burst_row),
      .burst_columns  (burst_columns),
      .burst_last_row (burst_last_row)
  );

  tsh_dec_writer u_dec_writer (
      .clk            (clk),
      .rst_n          (rst_n),
      .sample_push    (sample_push),
      .sample_data    (sample_data),
      .burst_push     (burst_push),
      .burst_addr     (burst_addr),
      .burst_row_final(burst_row_final),
      .burst_tag      (burst_tag),
      .burst_row      (burst_row),
      .burst_columns  (burst_columns),
      .burst_last_row (burst_last_row),
      .frame_end      (frame_end),
      .frame_end_tag  (frame_end_tag),
      .frame_start    (beat_first),
      .frame_start_tag(ctx.start_tag),
      .frame_start_en (ctx.next.en),
      .room           (dec_ready),
      .start_room     (start_room),
      .dec_wr         (dec_wr),
      .window         (window),
      .write_error    (dec_write_error)
  );

endmodule
