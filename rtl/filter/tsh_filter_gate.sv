module tsh_filter_gate
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_ctx_t ctx[CTX_DEPTH],
    input logic [CTX_DEPTH-1:0] table_ready,

    tsh_job_if.sink jobs,

    input line_seq_t  written,
    input line_meta_t meta   [LB_LINES],

    output logic   block_valid,
    input  logic   block_pop,
    output block_t block,

    tsh_record_if.source records
);

  localparam int unsigned RECORD_DEPTH = 4;
  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned BLOCK_DEPTH = 2;

  typedef struct packed {
    block_seq_t    seq;
    block_mode_e   mode;
    block_record_t record;
    logic [3:0]    lines;
    logic          last_row;
    logic          row_end;
    logic          frame_end;
    logic          reads;
  } gate_job_t;

  // incoming jobs
  gate_job_t job_in;
  gate_job_t head;
  logic head_empty;
  logic head_pop;
  logic input_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(INPUT_DEPTH + 1)-1:0] input_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_in = '{
          seq: jobs.seq,
          mode: jobs.mode,
          record: jobs.record,
          lines: jobs.lines,
          last_row: jobs.last_row,
          row_end: jobs.row_end,
          frame_end: jobs.frame_end,
          reads: jobs.reads
      };
  assign jobs.ready = !input_full;

  tsh_fifo #(
      .DEPTH(INPUT_DEPTH),
      .WIDTH($bits(gate_job_t))
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (jobs.valid && !input_full),
      .push_data(job_in),
      .full     (input_full),
      .pop      (head_pop),
      .pop_data (head),
      .empty    (head_empty),
      .count    (input_count)
  );

  // head row line and slot
  line_seq_t row_base;
  lb_slot_t row_slot;
  line_seq_t available;
  lb_slot_t last_slot;
  lb_slot_t next_slot;
  logic last_eof;
  ctx_tag_t next_tag;
  dim_t next_y;
  logic have_lines;
  logic have_next;
  logic next_in_frame;
  logic no_row8;
  logic row8_known;

  assign available = written - row_base;
  assign have_lines = available >= line_seq_t'(head.lines);
  assign have_next = available > line_seq_t'(head.lines);
  assign last_slot = slot_add(row_slot, head.lines - 1'b1);
  assign next_slot = slot_add(row_slot, head.lines);
  assign last_eof = meta[last_slot].eof;
  assign next_tag = meta[next_slot].tag;
  assign next_y = meta[next_slot].y;
  assign next_in_frame = next_tag == head.record.tag && next_y != '0;
  assign no_row8 = head.last_row || last_eof || (have_next && !next_in_frame);
  assign row8_known = no_row8 || have_next;

  // filter condition
  logic frame_en;
  logic filterable;
  logic drain;
  logic record_full;
  logic record_push;
  logic start;
  logic block_full;

  assign frame_en = ctx[head.record.tag].en;
  assign drain = head.reads && head.mode != MODE_PASS;
  assign filterable = drain && frame_en && !ctx[head.record.tag].restart
      && !ctx[head.record.tag].bypass && head.lines == 4'(BLOCK_HEIGHT);
  assign start = !head_empty && have_lines && !block_full && !(frame_en && record_full)
      && (!filterable || (row8_known && table_ready[head.record.tag]));
  assign head_pop = start;
  assign record_push = start && frame_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_base <= '0;
      row_slot <= '0;
    end else if (start && head.row_end) begin
      row_base <= row_base + line_seq_t'(head.lines);
      row_slot <= next_slot;
    end
  end

  // a confidence of 255 leaves k unraised, the plain gain of a FALLBACK block in a
  // window that passed the zero test
  logic plain_fallback;
  logic [7:0] own_confidence;
  logic [7:0] zero_confidence;

  assign plain_fallback  = head.mode == MODE_FALLBACK && head.record.zero_test;
  assign own_confidence  = plain_fallback ? 8'd255 : head.record.gain_confidence;
  assign zero_confidence = plain_fallback ? 8'd255 : head.record.zero_gain_confidence;

  block_t block_in;
  logic block_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BLOCK_DEPTH + 1)-1:0] block_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign block_in = '{
          seq: head.seq,
          tag: head.record.tag,
          col: head.record.col,
          base_slot: row_slot,
          lines: head.lines,
          filterable: filterable,
          drain: drain,
          fallback: head.mode == MODE_FALLBACK,
          half: head.mode == MODE_FILTER && (head.record.mv.x[0] || head.record.mv.y[0]),
          has_row8: !no_row8,
          top: head.record.row == '0,
          left_edge: head.record.col == '0,
          row_end: head.row_end,
          frame_end: head.frame_end,
          confidence: own_confidence,
          zero_confidence: zero_confidence,
          drop: 1'b0
      };

  tsh_fifo #(
      .DEPTH(BLOCK_DEPTH),
      .WIDTH($bits(block_t))
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (start),
      .push_data(block_in),
      .full     (block_full),
      .pop      (block_pop),
      .pop_data (block),
      .empty    (block_empty),
      .count    (block_count)
  );

  assign block_valid = !block_empty;

  // records to writer in order
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RECORD_DEPTH + 1)-1:0] record_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic record_empty;

  tsh_fifo #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH($bits(block_record_t))
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (record_push),
      .push_data(head.record),
      .full     (record_full),
      .pop      (records.valid && records.ready),
      .pop_data (records.record),
      .empty    (record_empty),
      .count    (record_count)
  );

  assign records.valid = !record_empty;

endmodule
