package tsh_pkg;

  // video format
  localparam int unsigned SAMPLE_BITS = 12;
  localparam int unsigned PIXEL_BITS = 2 * SAMPLE_BITS;
  localparam int unsigned BEAT_PIXELS = 4;
  localparam int unsigned BEAT_BITS = BEAT_PIXELS * PIXEL_BITS;
  localparam int unsigned DIM_BITS = 13;
  localparam int unsigned MIN_WIDTH = 128;
  localparam int unsigned MIN_HEIGHT = 128;
  localparam int unsigned MAX_HEIGHT = 4096;

  typedef logic [SAMPLE_BITS-1:0] sample_t;
  typedef logic [DIM_BITS-1:0] dim_t;

  typedef struct packed {
    sample_t c;
    sample_t y;
  } pixel_t;

  // blocks, tiles and windows
  localparam int unsigned BLOCK_WIDTH = 16;
  localparam int unsigned BLOCK_HEIGHT = 8;
  localparam int unsigned HALF_TILE_ROWS = 4;
  localparam int unsigned BLOCK_COL_BITS = 8;
  localparam int unsigned BLOCK_ROW_BITS = 9;
  localparam int unsigned DECIMATION = 4;
  localparam int unsigned WINDOW_SIZE = 32;
  localparam int unsigned WINDOW_PIXELS = DECIMATION * WINDOW_SIZE;
  localparam int unsigned WINDOW_COL_BITS = 5;
  localparam int unsigned WINDOW_ROW_BITS = 5;
  localparam int unsigned WINDOW_INDEX_BITS = WINDOW_COL_BITS + WINDOW_ROW_BITS;
  localparam int unsigned WINDOW_COUNT_BITS = DIM_BITS - $clog2(WINDOW_PIXELS);
  localparam int unsigned DEC_SAMPLE_BITS = 16;

  typedef logic [BLOCK_COL_BITS-1:0] block_col_t;
  typedef logic [BLOCK_ROW_BITS-1:0] block_row_t;

  // line buffer
  localparam int unsigned LB_BANKS = 20;
  localparam int unsigned LB_BANK_BITS = 5;
  localparam int unsigned LB_BANK_LINES = 4;
  localparam int unsigned LB_LINES = LB_BANKS * LB_BANK_LINES;
  localparam int unsigned LB_SLOT_BITS = 7;
  localparam int unsigned LB_WORD_PIXELS = 16;
  localparam int unsigned LB_WORD_BITS = LB_WORD_PIXELS * PIXEL_BITS;
  localparam int unsigned LB_COL_BITS = 8;
  localparam int unsigned LB_READ_LATENCY = 2;
  localparam int unsigned LINE_SEQ_BITS = 16;

  typedef logic [LB_SLOT_BITS-1:0] lb_slot_t;

  function automatic lb_slot_t lb_next_slot(input lb_slot_t slot);
    return (slot == lb_slot_t'(LB_LINES - 1)) ? '0 : slot + 1'b1;
  endfunction
  typedef logic [LB_COL_BITS-1:0] lb_col_t;
  typedef logic [LB_WORD_BITS-1:0] lb_word_t;
  typedef logic [LINE_SEQ_BITS-1:0] line_seq_t;
  typedef logic [LB_BANK_BITS-1:0] lb_bank_t;

  // lines per bank by width
  typedef enum logic [1:0] {
    LB_LAYOUT_FULL = 2'd0,
    LB_LAYOUT_HALF = 2'd1,
    LB_LAYOUT_QUARTER = 2'd2
  } lb_layout_e;

  // frame contexts
  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_TAG_BITS = 2;
  localparam int unsigned FRAME_NUM_BITS = 16;
  localparam int unsigned REF_BUFFERS = 3;

  typedef logic [CTX_TAG_BITS-1:0] ctx_tag_t;

  typedef struct packed {
    ctx_tag_t tag;
    dim_t y;
    logic eof;
  } line_meta_t;

  // axi master
  localparam int unsigned AXI_ADDR_BITS = 40;
  localparam int unsigned AXI_DATA_BITS = 256;
  localparam int unsigned AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_ID_BITS = 5;
  localparam int unsigned AXI_LEN_BITS = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_MAX_BURST = 16;
  localparam int unsigned REF_READ_LINES = 8;
  localparam int unsigned AXI_MAX_READ_BURST = 3 * REF_READ_LINES;
  localparam int unsigned RD_TAG_BITS = 6;
  localparam int unsigned NONPIXEL_READ_IDS = 2;
  localparam int unsigned ARB_WAIT_LIMIT = 4;

  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef logic [AXI_ADDR_BITS-1:0] addr_t;
  typedef logic [AXI_DATA_BITS-1:0] axi_data_t;
  typedef logic [AXI_STRB_BITS-1:0] axi_strb_t;
  typedef logic [AXI_LEN_BITS-1:0] axi_len_t;
  typedef logic [RD_TAG_BITS-1:0] rd_tag_t;

  // memory layout
  localparam int unsigned BASE_ALIGN_BITS = 12;
  localparam int unsigned TILE_PLANE_BYTES = 192;
  localparam int unsigned TILE_BYTES = 512;
  localparam int unsigned TILE_PAGE_BYTES = 4096;
  localparam int unsigned TILE_PAGE_TILES = 8;
  localparam int unsigned TILE_CHROMA_OFFSET = 2048;
  localparam int unsigned TILE_BEATS = 6;
  localparam int unsigned HALF_TILE_BEATS = 3;
  localparam int unsigned TILE_PITCH_BITS = 4;
  localparam int unsigned DEC_WINDOW_BYTES = 2048;
  localparam int unsigned DEC_ROW_BYTES = 64;
  localparam int unsigned DEC_WINDOW_ROW_PITCH = 65536;
  localparam int unsigned SPEC_WINDOW_BYTES = 4096;
  localparam int unsigned SPEC_WINDOW_ROW_PITCH = 131072;
  localparam int unsigned VEC_ROW_BYTES = 1024;
  localparam int unsigned VEC_RECORD_BYTES = 4;
  localparam addr_t DEC_SLOT_BYTES = 40'h00_0020_0000;
  localparam addr_t SPEC_SLOT_BYTES = 40'h00_0040_0000;
  localparam addr_t VEC_SLOT_BYTES = 40'h00_0008_0000;

  // motion vectors in half-pel units
  localparam int unsigned MV_BITS = 8;
  localparam int MV_X_LIMIT = 96;
  localparam int MV_Y_LIMIT = 48;
  localparam int unsigned PEAKS_PER_WINDOW = 4;
  localparam int unsigned PEAK_HEIGHT_BITS = 16;
  localparam int unsigned BLOCK_SEQ_BITS = 8;

  typedef struct packed {
    logic signed [MV_BITS-1:0] y;
    logic signed [MV_BITS-1:0] x;
  } mv_t;

  typedef logic [BLOCK_SEQ_BITS-1:0] block_seq_t;

  // search
  localparam int unsigned MAX_CANDIDATES = 8;
  localparam int unsigned CANDIDATE_BITS = 3;
  localparam int unsigned MAX_EVALUATIONS = 14;
  localparam int unsigned PREFETCH_BLOCKS = 5;
  localparam int unsigned SAD_BITS = 19;
  localparam int unsigned COST_BITS = 20;
  localparam int unsigned BLOCK_PIXELS = BLOCK_WIDTH * BLOCK_HEIGHT;
  localparam int unsigned BLOCK_LUMA_BITS = BLOCK_PIXELS * SAMPLE_BITS;
  localparam int unsigned REFINE_REACH = 3;

  typedef logic [SAD_BITS-1:0] sad_t;
  typedef logic [COST_BITS-1:0] cost_t;
  typedef logic [BLOCK_LUMA_BITS-1:0] block_luma_t;

  // filter block modes
  typedef enum logic [1:0] {
    MODE_PASS = 2'd0,
    MODE_FILTER = 2'd1,
    MODE_FALLBACK = 2'd2
  } block_mode_e;

  // prediction rows, 17 columns
  localparam int unsigned PRED_WIDTH = BLOCK_WIDTH + 1;
  localparam int unsigned PRED_ROWS = BLOCK_HEIGHT + 1;
  localparam int unsigned PRED_ROW_BITS = PRED_WIDTH * PIXEL_BITS;

  typedef logic [PRED_ROW_BITS-1:0] pred_row_t;

  typedef struct packed {
    logic valid;
    logic [PEAK_HEIGHT_BITS-1:0] height;
    mv_t mv;
  } peak_t;

  // vector field record in memory
  typedef struct packed {
    logic [7:0] confidence;
    logic [5:0] reserved;
    logic error;
    logic valid;
    mv_t mv;
  } vec_record_t;

  // per-block record from the matcher
  typedef struct packed {
    ctx_tag_t tag;
    block_row_t row;
    block_col_t col;
    mv_t mv;
    logic valid;
    logic error;
    logic fallback;
    logic [7:0] confidence;
    logic [7:0] gain_confidence;
    logic [7:0] zero_gain_confidence;
    cost_t cost;
    sad_t sad;
    sad_t zero_sad;
    logic zero_sad_valid;
    logic zero_test;
    sample_t mean_luma;
    logic [15:0] activity;
  } block_record_t;

  // events reported to control
  typedef struct packed {
    logic frame_done;
    logic scene_cut;
    logic error_table_full;
    logic peak_late;
    logic write_error;
    logic aux_read_error;
    logic ref_read_error;
    logic long_frame;
    logic short_frame;
    logic long_line;
    logic short_line;
  } events_t;

  localparam int unsigned EVENT_BITS = $bits(events_t);

  // per-frame configuration
  typedef struct packed {
    logic [FRAME_NUM_BITS-1:0] number;
    logic en;
    logic bypass;
    logic restart;
    dim_t width;
    dim_t height;
    logic [TILE_PITCH_BITS-1:0] tile_pitch_log2;
    logic [7:0] k_min;
    logic [7:0] k_max;
    logic [7:0] chroma_gain;
    logic [7:0] peak_frac;
    logic [7:0] lambda;
    logic [7:0] conf_gain;
    logic [7:0] cut_frac;
    logic [1:0] ref_wr_index;
    logic [1:0] ref_rd_index;
    addr_t ref_wr_base;
    addr_t ref_rd_base;
    addr_t dec_wr_base;
    addr_t dec_rd_base;
    addr_t spec_wr_base;
    addr_t spec_rd_base;
    addr_t vec_wr_base;
    addr_t vec_rd_base;
  } frame_ctx_t;

  // fft samples
  localparam int unsigned FFT_POINTS = 32;
  localparam int unsigned FFT_SAMPLE_BITS = 20;
  localparam int unsigned FFT_EXP_BITS = 7;
  localparam int unsigned FFT_INDEX_BITS = 10;

  typedef enum logic [1:0] {
    FFT_FORWARD_ROWS = 2'd0,
    FFT_FORWARD_COLUMNS = 2'd1,
    FFT_INVERSE_COLUMNS = 2'd2,
    FFT_INVERSE_ROWS = 2'd3
  } fft_pass_e;

  // cache regions
  localparam int unsigned REGION_WIDTH = 20;
  localparam int unsigned REGION_HEIGHT = 5;
  localparam int unsigned REGION_BITS = REGION_WIDTH * REGION_HEIGHT * SAMPLE_BITS;
  localparam int unsigned COORD_BITS = 14;

  typedef logic signed [COORD_BITS-1:0] coord_t;

  // register map
  localparam int unsigned APB_ADDR_BITS = 12;
  localparam logic [31:0] ID_VALUE = 32'h7453_0100;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_FMT = 12'h008;
  localparam logic [11:0] REG_STRENGTH = 12'h00C;
  localparam logic [11:0] REG_MOTION = 12'h010;
  localparam logic [11:0] REG_SCENE = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h020;
  localparam logic [11:0] REG_ERROR = 12'h024;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h028;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h02C;
  localparam logic [11:0] REG_FRAME_IN = 12'h030;
  localparam logic [11:0] REG_FRAME_OUT = 12'h034;
  localparam logic [11:0] REG_SCENE_CUTS = 12'h038;
  localparam logic [11:0] REG_CONFIDENCE = 12'h03C;
  localparam logic [11:0] REG_PEAK_LATE = 12'h040;
  localparam logic [11:0] REG_REF_BASE0_LO = 12'h080;
  localparam logic [11:0] REG_REF_BASE0_HI = 12'h084;
  localparam logic [11:0] REG_REF_BASE1_LO = 12'h088;
  localparam logic [11:0] REG_REF_BASE1_HI = 12'h08C;
  localparam logic [11:0] REG_REF_BASE2_LO = 12'h090;
  localparam logic [11:0] REG_REF_BASE2_HI = 12'h094;
  localparam logic [11:0] REG_DEC_BASE_LO = 12'h098;
  localparam logic [11:0] REG_DEC_BASE_HI = 12'h09C;
  localparam logic [11:0] REG_SPEC_BASE_LO = 12'h0A0;
  localparam logic [11:0] REG_SPEC_BASE_HI = 12'h0A4;
  localparam logic [11:0] REG_VEC_BASE_LO = 12'h0A8;
  localparam logic [11:0] REG_VEC_BASE_HI = 12'h0AC;
  localparam logic [11:0] REG_NOISE_LUT = 12'h100;
  localparam logic [11:0] REG_HIST = 12'h200;

  localparam int unsigned NOISE_LUT_ENTRIES = 64;
  localparam int unsigned NOISE_SIGMA_BITS = 12;
  localparam int unsigned HIST_LUMA_BINS = 16;
  localparam int unsigned HIST_DIFF_BINS = 16;

  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_BYPASS = 1;
  localparam int unsigned CTRL_RESTART = 2;

  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_INPUT_ERROR = 1;
  localparam int unsigned IRQ_MEMORY_ERROR = 2;
  localparam int unsigned IRQ_SCENE_CUT = 3;
  localparam int unsigned IRQ_BITS = 4;

endpackage
