module tsh_matcher_rows
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input line_seq_t  written,
    input line_meta_t meta   [LB_LINES],

    output logic      row_valid,
    output row_desc_t row,
    input  logic      row_pop,

    output logic close_valid,
    output logic close_frame_end,
    input  logic close_pop
);

  localparam int unsigned PHASE_BITS = $clog2(BLOCK_HEIGHT);
  localparam logic [PHASE_BITS-1:0] LAST_PHASE = PHASE_BITS'(BLOCK_HEIGHT - 1);

  // scan position
  line_seq_t scan_seq;
  lb_slot_t scan_slot;
  dim_t line_y;
  ctx_tag_t line_tag;
  logic line_present;

  assign line_y = meta[scan_slot].y;
  assign line_tag = meta[scan_slot].tag;
  assign line_present = scan_seq != written;

  // open and pending rows
  logic row_open;
  ctx_tag_t row_tag;
  block_row_t row_index;
  lb_slot_t row_slot;
  logic [PHASE_BITS-1:0] last_phase;
  lb_slot_t last_slot;
  logic end_pending;
  lb_slot_t pending_slot;
  logic last_eof;
  logic pending_eof;

  assign last_eof = meta[last_slot].eof;
  assign pending_eof = meta[pending_slot].eof;

  // queues
  logic row_full;
  logic row_empty;
  logic close_full;
  logic close_empty;
  logic row_push;
  row_desc_t row_push_data;
  logic close_push;
  logic close_push_end;

  // the frame end of a row follows through its own queue, because it is known only from the
  // next line or a late eof mark
  logic step;
  logic close_row;
  logic cut_row;
  logic resolve;
  logic take_line;
  logic row_complete;

  assign step = !row_full && !close_full;
  assign row_complete = last_phase == LAST_PHASE;
  assign close_row = step && row_open && (row_complete || last_eof);
  assign cut_row = step && row_open && !close_row && line_present && line_y == '0;
  assign resolve = step && !row_open && end_pending && (pending_eof || line_present);
  assign take_line = step && line_present && !end_pending && !close_row && !cut_row;

  always_comb begin
    row_push_data          = '0;
    row_push_data.tag      = row_tag;
    row_push_data.row      = row_index;
    row_push_data.slot     = row_slot;
    row_push_data.lines    = row_lines_t'(last_phase) + 1'b1;
    row_push_data.complete = close_row && row_complete;
  end

  assign row_push = close_row || cut_row;
  assign close_push = (close_row && (!row_complete || last_eof)) || cut_row || resolve;
  assign close_push_end = !resolve || pending_eof || line_y == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_seq     <= '0;
      scan_slot    <= '0;
      row_open     <= 1'b0;
      row_tag      <= '0;
      row_index    <= '0;
      row_slot     <= '0;
      last_phase   <= '0;
      last_slot    <= '0;
      end_pending  <= 1'b0;
      pending_slot <= '0;
    end else begin
      if (close_row || cut_row) begin
        row_open <= 1'b0;
      end
      if (close_row && row_complete && !last_eof) begin
        end_pending  <= 1'b1;
        pending_slot <= last_slot;
      end
      if (resolve) begin
        end_pending <= 1'b0;
      end

      if (take_line) begin
        scan_seq  <= scan_seq + 1'b1;
        scan_slot <= lb_next_slot(scan_slot);
        if (line_y[PHASE_BITS-1:0] == '0) begin
          row_open  <= 1'b1;
          row_tag   <= line_tag;
          row_index <= block_row_t'(line_y >> PHASE_BITS);
          row_slot  <= scan_slot;
        end
        last_phase <= line_y[PHASE_BITS-1:0];
        last_slot  <= scan_slot;
      end
    end
  end

  tsh_fifo #(
      .DEPTH(ROW_QUEUE_DEPTH),
      .WIDTH($bits(row_desc_t))
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (row_push),
      .push_data(row_push_data),
      .full     (row_full),
      .pop      (row_pop),
      .pop_data (row),
      .empty    (row_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  tsh_fifo #(
      .DEPTH(CLOSE_QUEUE_DEPTH),
      .WIDTH(1)
  ) u_closes (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (close_push),
      .push_data(close_push_end),
      .full     (close_full),
      .pop      (close_pop),
      .pop_data (close_frame_end),
      .empty    (close_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign row_valid   = !row_empty;
  assign close_valid = !close_empty;

endmodule
