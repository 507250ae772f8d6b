module tsh_frame_scan
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input line_seq_t  written,
    input line_meta_t meta   [LB_LINES],

    output logic      frame_open,
    output ctx_tag_t  frame_open_tag,
    output logic      frame_close,
    output ctx_tag_t  frame_close_tag,
    output line_seq_t frame_close_last
);

  // scan position
  line_seq_t frame_seq;
  lb_slot_t frame_slot;
  line_meta_t line;
  logic take;
  logic first_line;

  assign line = meta[frame_slot];
  assign take = frame_seq != written;
  assign first_line = line.y == '0;

  // open frame
  logic frame_active;
  ctx_tag_t frame_tag;
  line_seq_t last_line;
  logic last_eof;

  // The scanner takes every line in the clock after it is written, before a late eof mark
  // can reach it, so a frame ended early is closed by the next frame's line 0.
  assign frame_close = frame_active && (last_eof || (take && first_line));
  assign frame_close_tag = frame_tag;
  assign frame_close_last = last_line;

  assign frame_open = take && first_line;
  assign frame_open_tag = line.tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_seq    <= '0;
      frame_slot   <= '0;
      frame_active <= 1'b0;
      frame_tag    <= '0;
      last_line    <= '0;
      last_eof     <= 1'b0;
    end else begin
      if (frame_close) begin
        frame_active <= 1'b0;
      end

      if (take) begin
        frame_seq  <= frame_seq + 1'b1;
        frame_slot <= lb_next_slot(frame_slot);
        last_line  <= frame_seq;
        last_eof   <= line.eof;
        if (first_line) begin
          frame_active <= 1'b1;
          frame_tag    <= line.tag;
        end
      end
    end
  end

endmodule
