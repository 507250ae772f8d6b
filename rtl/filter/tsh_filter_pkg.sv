package tsh_filter_pkg;

  import tsh_pkg::*;

  // errors, 4095 for PASS
  localparam int unsigned ERROR_BITS = SAMPLE_BITS;
  localparam logic [ERROR_BITS-1:0] ERROR_PASS = '1;
  localparam int unsigned ERROR_COLUMNS = BLOCK_WIDTH + 2;
  localparam int unsigned VSUM_BITS = ERROR_BITS + 2;
  localparam int unsigned HSUM_BITS = VSUM_BITS + 2;

  // signed errors of half-pel blocks
  localparam int unsigned SIGNED_BITS = SAMPLE_BITS + 1;
  localparam int unsigned SIGNED_VSUM_BITS = SIGNED_BITS + 2;
  localparam int unsigned SIGNED_HSUM_BITS = SIGNED_VSUM_BITS + 2;
  localparam int unsigned CORING_SHIFT = 5;
  localparam int unsigned CORING_BITS = NOISE_SIGMA_BITS - CORING_SHIFT;

  // error row words
  localparam int unsigned ERROR_WORD_ENTRIES = 4;
  localparam int unsigned ERROR_WORD_BITS = ERROR_WORD_ENTRIES * ERROR_BITS;
  localparam int unsigned ERROR_BLOCK_WORDS = BLOCK_WIDTH / ERROR_WORD_ENTRIES;

  // noise scale and gains
  localparam int unsigned RHO_BITS = 16;
  localparam int unsigned RHO_ENTRIES = NOISE_LUT_ENTRIES;
  localparam int unsigned RHO_INDEX_BITS = $clog2(RHO_ENTRIES);
  localparam int unsigned RHO_TABLES = 2;
  localparam int unsigned NORM_BITS = SAMPLE_BITS;
  localparam int unsigned GAIN_BITS = 8;
  localparam logic [GAIN_BITS-1:0] GAIN_ONE = 8'd128;

  // four lanes of four pixels
  localparam int unsigned LANES = 4;
  localparam int unsigned GROUPS = BLOCK_WIDTH / LANES;
  localparam int unsigned GROUP_BITS = $clog2(GROUPS);

  // buffers between the stages
  localparam int unsigned WORD_BUFFERS = 3;
  localparam int unsigned RING_ROWS = 12;
  localparam int unsigned ZERO_ROWS = 4;
  localparam int unsigned CUR_WORDS = 3;
  localparam int unsigned WRITE_WORDS = 4;

  localparam int unsigned ROW_INDEX_BITS = 4;
  localparam int unsigned PORT_TAG_BITS = 6;

  typedef logic [ERROR_BITS-1:0] error_t;
  // index 0 is column -1
  typedef error_t [ERROR_COLUMNS-1:0] error_row_t;
  typedef error_t [BLOCK_WIDTH-1:0] smooth_row_t;
  typedef logic signed [SIGNED_BITS-1:0] signed_error_t;
  typedef signed_error_t [ERROR_COLUMNS-1:0] signed_row_t;
  typedef signed_error_t [BLOCK_WIDTH-1:0] signed_smooth_row_t;
  typedef sample_t [BLOCK_WIDTH-1:0] luma_row_t;
  typedef pixel_t [BLOCK_WIDTH-1:0] pixel_row_t;
  typedef logic [RHO_BITS-1:0] rho_t;
  typedef logic [CORING_BITS-1:0] coring_t;
  typedef logic [GAIN_BITS-1:0] gain_t;
  typedef logic [PORT_TAG_BITS-1:0] port_tag_t;

  // block between stages
  typedef struct packed {
    block_seq_t seq;
    ctx_tag_t   tag;
    block_col_t col;
    lb_slot_t   base_slot;
    logic [3:0] lines;
    logic       filterable;
    logic       drain;
    logic       fallback;
    logic       half;
    logic       has_row8;
    logic       top;
    logic       left_edge;
    logic       row_end;
    logic       frame_end;
    logic [7:0] confidence;
    logic [7:0] zero_confidence;
    logic       drop;
  } block_t;

  // prediction row and error
  typedef struct packed {
    smooth_row_t smooth;
    pixel_row_t  pixels;
  } pred_entry_t;

  // ring row, with the smoothed signed error
  typedef struct packed {
    smooth_row_t        smooth;
    signed_smooth_row_t smooth_signed;
    pixel_row_t         pixels;
  } ring_entry_t;

  function automatic lb_slot_t slot_add(input lb_slot_t slot, input logic [3:0] lines);
    logic [LB_SLOT_BITS:0] sum;
    sum = (LB_SLOT_BITS + 1)'(slot) + (LB_SLOT_BITS + 1)'(lines);
    return (sum >= (LB_SLOT_BITS + 1)'(LB_LINES)) ? lb_slot_t'(sum - (LB_SLOT_BITS + 1)'(LB_LINES))
        : lb_slot_t'(sum);
  endfunction

endpackage
