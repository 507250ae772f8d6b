module tsh_raster_out_formal
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 64,
    parameter int unsigned FRAME_LINES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] process_step,
    input dim_t       width_in     [CTX_DEPTH],
    input logic       lb_ready,
    input logic       m_axis_tready
);

  localparam int unsigned WORD_BEATS = LB_WORD_PIXELS / BEAT_PIXELS;
  localparam int unsigned FRAME_BITS = $clog2(LB_LINES / FRAME_LINES);

  typedef struct packed {
    lb_slot_t slot;
    dim_t     y;
    dim_t     x;
  } pixel_id_t;

  `include "tsh_formal_frame.svh"

  // frames of FRAME_LINES lines fill the ring in turn, each frame with the
  // next context
  line_meta_t meta[ LB_LINES];
  frame_ctx_t ctx [CTX_DEPTH];

  always_comb begin
    for (int unsigned slot = 0; slot < LB_LINES; slot++) begin
      meta[slot].tag = ctx_tag_t'((slot / FRAME_LINES) % CTX_DEPTH);
      meta[slot].y   = dim_t'(slot % FRAME_LINES);
      meta[slot].eof = slot % FRAME_LINES == FRAME_LINES - 1;
    end
    for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
      ctx[tag]       = '0;
      ctx[tag].width = width_in[tag];
    end
  end

  // processed lines, at most a ring ahead of the output
  line_seq_t processed;
  line_seq_t out_seq;
  line_seq_t ahead;

  assign ahead = processed - out_seq;

  always_comb begin
    if (rst_n) assume (32'(ahead) + 32'(process_step) <= LB_LINES);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      processed <= '0;
    end else begin
      processed <= processed + line_seq_t'(process_step);
    end
  end

  // line buffer port with any stall and a fixed latency, each word naming its
  // pixels
  tsh_lb_port_if raster ();

  logic     [LB_READ_LATENCY-1:0] read_pipe;
  lb_slot_t                       slot_pipe [LB_READ_LATENCY];
  lb_col_t                        col_pipe  [LB_READ_LATENCY];

  assign raster.req_ready = raster.req_valid && lb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[LB_READ_LATENCY-2:0], raster.req_valid && raster.req_ready};
    end
    slot_pipe[0] <= raster.req_slot;
    col_pipe[0]  <= raster.req_col;
    for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
      slot_pipe[stage] <= slot_pipe[stage-1];
      col_pipe[stage]  <= col_pipe[stage-1];
    end
  end

  always_comb begin
    lb_slot_t slot;
    lb_col_t  col;
    slot = slot_pipe[LB_READ_LATENCY-1];
    col = col_pipe[LB_READ_LATENCY-1];
    raster.rsp_valid = read_pipe[LB_READ_LATENCY-1];
    raster.rsp_data = '0;
    for (int unsigned beat = 0; beat < WORD_BEATS; beat++) begin
      raster.rsp_data[beat*BEAT_BITS+:$bits(pixel_id_t)] = pixel_id_t'{
          slot: slot, y: meta[slot].y, x: dim_t'(32'(col) * LB_WORD_PIXELS + beat * BEAT_PIXELS)};
    end
  end

  logic                      m_axis_tvalid;
  logic      [BEAT_BITS-1:0] m_axis_tdata;
  logic                      m_axis_tuser;
  logic                      m_axis_tlast;
  line_seq_t                 emitted;
  logic                      line_leaving;
  logic                      frame_entering;

  tsh_raster_out #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_raster (
      .clk           (clk),
      .rst_n         (rst_n),
      .processed     (processed),
      .meta          (meta),
      .ctx           (ctx),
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

  // expected pixel of the next beat
  lb_slot_t  out_slot;
  dim_t      out_x;
  pixel_id_t out_pixel;
  logic      out_take;
  logic      out_line_end;
  dim_t      out_width;

  assign out_take = m_axis_tvalid && m_axis_tready;
  assign out_width = width_in[meta[out_slot].tag];
  assign out_line_end = out_x == out_width - dim_t'(BEAT_PIXELS);
  assign out_pixel = pixel_id_t'{slot: out_slot, y: meta[out_slot].y, x: out_x};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_seq  <= '0;
      out_slot <= '0;
      out_x    <= '0;
    end else if (out_take) begin
      if (out_line_end) begin
        out_seq  <= out_seq + 1'b1;
        out_slot <= (out_slot == lb_slot_t'(LB_LINES - 1)) ? '0 : out_slot + 1'b1;
        out_x    <= '0;
      end else begin
        out_x <= out_x + dim_t'(BEAT_PIXELS);
      end
    end
  end

  // a held beat stays as it was
  logic                 held;
  logic [BEAT_BITS-1:0] held_tdata;
  logic                 held_tuser;
  logic                 held_tlast;

  always_ff @(posedge clk) begin
    held       <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_tdata <= m_axis_tdata;
    held_tuser <= m_axis_tuser;
    held_tlast <= m_axis_tlast;
  end

  // properties
  always_comb begin
    if (rst_n) begin
      beat_in_raster_order : assert (!out_take || m_axis_tdata == BEAT_BITS'(out_pixel));
      tuser_at_frame_start :
      assert (!out_take || m_axis_tuser == (meta[out_slot].y == '0 && out_x == '0));
      tlast_at_line_end : assert (!out_take || m_axis_tlast == out_line_end);
      line_processed : assert (!out_take || ahead != '0);
      emitted_counts_lines : assert (emitted == out_seq);
      beat_held :
      assert (!held || (m_axis_tvalid && m_axis_tdata == held_tdata
          && m_axis_tuser == held_tuser && m_axis_tlast == held_tlast));
    end
  end

  // a frame leaves and the next one starts
  always_comb begin
    if (rst_n) begin
      second_frame : cover (out_take && out_slot == lb_slot_t'(FRAME_LINES) && out_x == '0);
    end
  end

endmodule
