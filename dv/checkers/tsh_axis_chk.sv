module tsh_axis_chk #(
    parameter bit IS_OUTPUT = 1'b1,
    parameter int MAX_LINE_WIDTH = 1920
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          tvalid,
    input logic                          tready,
    input logic [tsh_pkg::BEAT_BITS-1:0] tdata,
    input logic                          tuser,
    input logic                          tlast
);
  import tsh_pkg::*;

  localparam int unsigned MAX_BEATS = MAX_LINE_WIDTH / BEAT_PIXELS;
  localparam int unsigned MIN_BEATS = MIN_WIDTH / BEAT_PIXELS;
  localparam int unsigned BEAT_COUNT_BITS = $clog2(MAX_BEATS + 1) + 1;

  typedef logic [BEAT_COUNT_BITS-1:0] beat_count_t;

  logic fire;
  beat_count_t line_beat;
  beat_count_t line_length;
  logic length_known;
  logic framed;

  assign fire = tvalid && tready;

  // position in the line, and the length of the frame's first line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_beat <= '0;
      line_length <= '0;
      length_known <= 1'b0;
      framed <= 1'b0;
    end else if (fire) begin
      if (tuser) begin
        framed <= 1'b1;
        length_known <= 1'b0;
      end
      if (tlast) begin
        line_beat <= '0;
        if (tuser || !length_known) begin
          line_length  <= line_beat + 1'b1;
          length_known <= 1'b1;
        end
      end else begin
        line_beat <= line_beat + 1'b1;
      end
    end
  end

  hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ))
  else $error("axis: payload changed or tvalid dropped before tready");

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready}))
  else $error("axis: unknown tvalid or tready");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("axis: unknown payload");

  if (IS_OUTPUT) begin : g_output
    first_is_start :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && !framed |-> tuser)
    else $error("axis: output beat before the first start of frame");

    start_on_line :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid && tuser |-> line_beat == '0)
    else $error("axis: tuser on beat %0d of a line", line_beat);

    line_bound :
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |->
        line_beat < beat_count_t'(MAX_BEATS) && (!tlast || line_beat + 1'b1 >= MIN_BEATS))
    else
      $error("axis: line of %0d beats outside %0d to %0d", line_beat + 1'b1, MIN_BEATS, MAX_BEATS);

    line_length_same :
    assert property (@(posedge clk) disable iff (!rst_n) fire && length_known && !tuser |->
        tlast == (line_beat + 1'b1 == line_length))
    else
      $error(
          "axis: line beat %0d tlast %0d in a frame of %0d-beat lines",
          line_beat,
          tlast,
          line_length
      );

    reset_idle :
    assert property (@(posedge clk) !rst_n |=> !tvalid)
    else $error("axis: tvalid asserted in the clock after reset");
  end

endmodule
