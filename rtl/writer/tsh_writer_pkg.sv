package tsh_writer_pkg;

  import tsh_pkg::*;

  localparam int unsigned ROW_LINE_BITS = 4;
  localparam int unsigned BURST_COUNT_BITS = 16;
  localparam int unsigned JOB_DEPTH = 8;

  typedef logic [ROW_LINE_BITS-1:0] row_lines_t;
  typedef logic [BURST_COUNT_BITS-1:0] burst_count_t;

  // block row or frame end
  typedef struct packed {
    logic frame_end;
    ctx_tag_t tag;
    logic en;
    logic complete;
    block_row_t row;
    row_lines_t lines;
  } row_job_t;

endpackage
