module tsh_row_scan
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input line_seq_t  written,
    input line_meta_t meta   [ LB_LINES],
    input frame_ctx_t ctx    [CTX_DEPTH],

    output logic     tile_job_valid,
    output row_job_t tile_job,
    input  logic     tile_job_pop,
    output logic     vec_job_valid,
    output row_job_t vec_job,
    input  logic     vec_job_pop
);

  localparam int unsigned JOB_INDEX_BITS = $clog2(JOB_DEPTH);
  localparam int unsigned JOB_PTR_BITS = JOB_INDEX_BITS + 1;
  localparam int unsigned ROW_SHIFT = $clog2(BLOCK_HEIGHT);
  localparam logic [ROW_SHIFT-1:0] ROW_LAST = ROW_SHIFT'(BLOCK_HEIGHT - 1);

  typedef logic [JOB_PTR_BITS-1:0] job_ptr_t;

  // job ring, two readers
  row_job_t jobs[JOB_DEPTH];
  job_ptr_t write_ptr;
  job_ptr_t tile_ptr;
  job_ptr_t vec_ptr;
  logic ring_full;
  logic push;
  row_job_t push_job;

  assign ring_full = (write_ptr - tile_ptr) == job_ptr_t'(JOB_DEPTH) ||
      (write_ptr - vec_ptr) == job_ptr_t'(JOB_DEPTH);

  assign tile_job_valid = tile_ptr != write_ptr;
  assign tile_job = jobs[tile_ptr[JOB_INDEX_BITS-1:0]];
  assign vec_job_valid = vec_ptr != write_ptr;
  assign vec_job = jobs[vec_ptr[JOB_INDEX_BITS-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      tile_ptr  <= '0;
      vec_ptr   <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (tile_job_pop) begin
        tile_ptr <= tile_ptr + 1'b1;
      end
      if (vec_job_pop) begin
        vec_ptr <= vec_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      jobs[write_ptr[JOB_INDEX_BITS-1:0]] <= push_job;
    end
  end

  // scan state
  line_seq_t scan_seq;
  lb_slot_t scan_slot;
  lb_slot_t last_slot;
  logic frame_active;
  ctx_tag_t frame_tag;
  logic end_pending;
  logic row_open;
  ctx_tag_t row_tag;
  logic row_en;
  block_row_t row_index;
  row_lines_t row_lines;

  line_meta_t line;
  logic line_en;
  logic line_present;
  logic row_first;
  logic row_last;
  logic last_eof;
  row_lines_t line_count;

  assign line = meta[scan_slot];
  assign line_en = ctx[line.tag].en;
  assign line_present = scan_seq != written;
  assign row_first = line.y[ROW_SHIFT-1:0] == '0;
  assign row_last = line.y[ROW_SHIFT-1:0] == ROW_LAST;
  assign last_eof = meta[last_slot].eof;
  assign line_count = row_first ? row_lines_t'(1) : row_lines + 1'b1;

  // A frame ended early gets its eof mark after its last line was scanned. The mark closes
  // an open row at once, because a next frame in another layout cannot be written while
  // the row holds its lines. Line 0 of the next frame ends the frame otherwise.
  logic step;
  logic close_row;
  logic close_frame;
  logic take_line;

  assign step = !ring_full;
  assign close_row = step && !end_pending && frame_active && row_open &&
      (last_eof || (line_present && line.y == '0));
  assign close_frame = step && (end_pending ||
      (line_present && frame_active && line.y == '0 && !row_open));
  assign take_line = step && !end_pending && !close_row && line_present &&
      !(frame_active && line.y == '0);

  always_comb begin
    push = 1'b0;
    push_job = '0;
    if (close_row) begin
      push              = 1'b1;
      push_job.tag      = row_tag;
      push_job.en       = row_en;
      push_job.complete = 1'b0;
      push_job.row      = row_index;
      push_job.lines    = row_lines;
    end else if (close_frame) begin
      push               = 1'b1;
      push_job.frame_end = 1'b1;
      push_job.tag       = frame_tag;
    end else if (take_line && (row_last || line.eof)) begin
      push              = 1'b1;
      push_job.tag      = line.tag;
      push_job.en       = line_en;
      push_job.complete = row_last;
      push_job.row      = block_row_t'(line.y >> ROW_SHIFT);
      push_job.lines    = line_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_seq     <= '0;
      scan_slot    <= '0;
      last_slot    <= '0;
      frame_active <= 1'b0;
      frame_tag    <= '0;
      end_pending  <= 1'b0;
      row_open     <= 1'b0;
      row_tag      <= '0;
      row_en       <= 1'b0;
      row_index    <= '0;
      row_lines    <= '0;
    end else begin
      if (close_row) begin
        row_open    <= 1'b0;
        end_pending <= 1'b1;
      end

      if (close_frame) begin
        frame_active <= 1'b0;
        end_pending  <= 1'b0;
      end

      if (take_line) begin
        scan_seq  <= scan_seq + 1'b1;
        scan_slot <= lb_next_slot(scan_slot);
        last_slot <= scan_slot;
        if (!frame_active) begin
          frame_active <= 1'b1;
          frame_tag    <= line.tag;
        end
        end_pending <= line.eof;
        row_open    <= !(row_last || line.eof);
        row_tag     <= line.tag;
        row_en      <= line_en;
        row_index   <= block_row_t'(line.y >> ROW_SHIFT);
        row_lines   <= line_count;
      end
    end
  end

endmodule
