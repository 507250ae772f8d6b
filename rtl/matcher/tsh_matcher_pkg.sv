package tsh_matcher_pkg;

  import tsh_pkg::*;

  localparam int unsigned BLOCK_INDEX_BITS = 16;
  localparam int unsigned ROW_LINE_BITS = 4;
  localparam int unsigned ROW_QUEUE_DEPTH = 4;
  localparam int unsigned CLOSE_QUEUE_DEPTH = 4;
  localparam int unsigned BLOCK_QUEUE_DEPTH = 2;
  localparam int unsigned WINDOW_REQUESTS = 3;
  localparam int unsigned PEAK_QUEUE_DEPTH = 2 * WINDOW_REQUESTS;
  localparam int unsigned DECIDE_QUEUE_DEPTH = 4;
  localparam int unsigned RESULT_QUEUE_DEPTH = 2;
  localparam int unsigned JOB_QUEUE_DEPTH = 2;
  localparam int unsigned LUMA_REGIONS = MAX_CANDIDATES + 1;
  localparam int unsigned CHROMA_REGIONS = 3;
  localparam int unsigned RECORD_LANES = AXI_DATA_BITS / $bits(vec_record_t);
  localparam int unsigned PEAK_WEAK_HEIGHT = 8192;
  localparam int unsigned REST_REACH = 2;
  localparam int unsigned CONFIDENT = 128;

  localparam logic signed [MV_BITS-1:0] MV_X_MAX = MV_BITS'(MV_X_LIMIT);
  localparam logic signed [MV_BITS-1:0] MV_X_MIN = MV_BITS'(-MV_X_LIMIT);
  localparam logic signed [MV_BITS-1:0] MV_Y_MAX = MV_BITS'(MV_Y_LIMIT);
  localparam logic signed [MV_BITS-1:0] MV_Y_MIN = MV_BITS'(-MV_Y_LIMIT);

  // weight of the step excess against a half-pel excess, in sixteenths
  localparam int unsigned STEP_EXCESS_FACTOR = 6;

  // detail term of a half-pel excess: noise in sigmas, weight and gate in 32nds
  localparam int unsigned DETAIL_NOISE_SIGMAS = 16;
  localparam int unsigned DETAIL_FACTOR = 13;
  localparam int unsigned DETAIL_GATE = 29;
  localparam int unsigned ACTIVITY_SUM_BITS = 20;

  typedef logic [BLOCK_INDEX_BITS-1:0] block_index_t;
  typedef logic [ROW_LINE_BITS-1:0] row_lines_t;
  typedef logic [WINDOW_COL_BITS-1:0] window_col_t;
  typedef logic [WINDOW_ROW_BITS-1:0] window_row_t;
  typedef logic signed [MV_BITS-1:0] mv_part_t;

  // frame settings per tag
  typedef struct packed {
    logic en;
    logic searched;
    block_col_t last_col;
    block_row_t last_row;
    window_col_t window_last_col;
    window_row_t window_last_row;
    logic [7:0] peak_frac;
    logic [7:0] lambda;
    logic [7:0] conf_gain;
    addr_t vec_base;
  } frame_cfg_t;

  // closed block row
  typedef struct packed {
    ctx_tag_t tag;
    block_row_t row;
    lb_slot_t slot;
    row_lines_t lines;
    logic complete;
  } row_desc_t;

  // block state across stages
  typedef struct packed {
    block_index_t index;
    ctx_tag_t tag;
    block_row_t row;
    block_col_t col;
    block_col_t last_col;
    lb_slot_t slot;
    row_lines_t lines;
    logic en;
    logic frame_searched;
    logic searched;
    logic frame_first;
    logic row_end;
    logic last_row;
    logic gave_peak;
    logic late_window;
  } block_info_t;

  typedef struct packed {
    logic [MAX_CANDIDATES-1:0] keep;
    mv_t [MAX_CANDIDATES-1:0] list;
    logic zero_admit;
    logic zero_test;
  } candidates_t;

  typedef struct packed {
    mv_t  predictor;
    mv_t  above_mv;
    logic above_usable;
  } neighbours_t;

  // final record, row above
  typedef struct packed {
    mv_t  mv;
    logic valid;
    logic usable;
  } final_entry_t;

  // previous-frame record of one block, vector clamped
  typedef struct packed {
    logic usable;
    logic confident;
    mv_t  mv;
  } temporal_t;

  typedef struct packed {
    coord_t x;
    coord_t y;
    logic [6:0] width;
    logic [4:0] height;
  } region_t;

  typedef struct packed {
    block_info_t info;
    candidates_t candidates;
    neighbours_t neighbours;
  } prefetch_entry_t;

  typedef struct packed {
    block_info_t info;
    logic failed;
    logic zero_admit;
    logic zero_test;
    mv_t above_mv;
    logic above_usable;
    sample_t mean_luma;
    logic [15:0] activity;
    logic [ACTIVITY_SUM_BITS-1:0] activity_sum;
    logic [NOISE_SIGMA_BITS-1:0] sigma;
  } decide_entry_t;

  typedef struct packed {
    block_seq_t seq;
    block_mode_e mode;
    block_record_t record;
    row_lines_t lines;
    logic last_row;
    logic row_end;
    logic frame_end;
    logic reads;
    mv_t mv_above;
    logic above_usable;
    logic left_usable;
    logic gave_peak;
  } job_t;

  function automatic mv_t clamp_mv(input mv_t mv);
    mv_t result;
    result.x = (mv.x > MV_X_MAX) ? MV_X_MAX : (mv.x < MV_X_MIN) ? MV_X_MIN : mv.x;
    result.y = (mv.y > MV_Y_MAX) ? MV_Y_MAX : (mv.y < MV_Y_MIN) ? MV_Y_MIN : mv.y;
    return result;
  endfunction

  function automatic mv_part_t median3(input mv_part_t a, input mv_part_t b, input mv_part_t c);
    mv_part_t low;
    mv_part_t high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return (c < low) ? low : (c > high) ? high : c;
  endfunction

  // both components within REST_REACH of zero
  function automatic logic mv_at_rest(input mv_t mv);
    localparam logic signed [MV_BITS-1:0] REACH = MV_BITS'(REST_REACH);
    return mv.x <= REACH && mv.x >= -REACH && mv.y <= REACH && mv.y >= -REACH;
  endfunction

  function automatic coord_t block_x(input block_col_t col);
    return coord_t'({col, 4'b0000});
  endfunction

  function automatic coord_t block_y(input block_row_t row);
    return coord_t'({row, 3'b000});
  endfunction

endpackage
