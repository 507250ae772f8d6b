package tsh_corr_pkg;
  import tsh_pkg::*;

  localparam int unsigned WINDOW_POINTS = FFT_POINTS * FFT_POINTS;
  localparam int unsigned POINT_BITS = FFT_INDEX_BITS;
  localparam int unsigned SPEC_PART_BITS = 16;
  localparam int unsigned SPEC_WORD_BITS = 2 * SPEC_PART_BITS;
  localparam int unsigned SPEC_FRACTION = 14;
  localparam int unsigned PRODUCT_FRACTION = 17;
  localparam int unsigned PLANE_BITS = FFT_SAMPLE_BITS;
  localparam int unsigned STAGE_WORDS = WINDOW_POINTS * SPEC_WORD_BITS / AXI_DATA_BITS;
  localparam int unsigned STAGE_ADDR_BITS = $clog2(STAGE_WORDS);

  typedef logic [WINDOW_ROW_BITS-1:0] window_row_t;
  typedef logic [WINDOW_COL_BITS-1:0] window_col_t;
  typedef logic signed [SPEC_PART_BITS-1:0] spec_part_t;
  typedef logic signed [PLANE_BITS-1:0] plane_t;

  // window in flight
  typedef struct packed {
    ctx_tag_t    tag;
    window_row_t row;
    window_col_t col;
    logic        correlate;
    logic        bank;
    logic        parity;
  } corr_job_t;

  typedef struct packed {
    corr_job_t job;
    addr_t     addr;
  } corr_read_job_t;

  typedef struct packed {
    corr_job_t  job;
    logic [7:0] peak_frac;
  } corr_result_job_t;

  // local maximum and neighbours
  typedef struct packed {
    logic                  valid;
    plane_t                value;
    logic [POINT_BITS-1:0] index;
    plane_t                left;
    plane_t                right;
    plane_t                above;
    plane_t                below;
  } corr_candidate_t;

  typedef struct packed {
    logic admit;
    peak_t [PEAKS_PER_WINDOW-1:0] peaks;
  } corr_entry_t;

endpackage
