package tsh_ctrl_pkg;
  import tsh_pkg::AXI_ADDR_BITS;
  import tsh_pkg::BASE_ALIGN_BITS;
  import tsh_pkg::HIST_LUMA_BINS;
  import tsh_pkg::HIST_DIFF_BINS;
  import tsh_pkg::NOISE_LUT_ENTRIES;
  import tsh_pkg::NOISE_SIGMA_BITS;
  import tsh_pkg::dim_t;

  localparam int unsigned BASE_BITS = AXI_ADDR_BITS - BASE_ALIGN_BITS;
  localparam int unsigned BASE_LO_BITS = 32 - BASE_ALIGN_BITS;
  localparam int unsigned BASE_HI_BITS = AXI_ADDR_BITS - 32;
  localparam int unsigned FRAMES_BITS = 3;
  localparam int unsigned COUNTER_BITS = 16;
  localparam int unsigned ERROR_BITS = 9;
  localparam int unsigned INPUT_ERROR_BITS = 4;
  localparam int unsigned HIST_INDEX_BITS = $clog2(HIST_LUMA_BINS * HIST_DIFF_BINS);
  localparam int unsigned LUT_INDEX_BITS = $clog2(NOISE_LUT_ENTRIES);

  typedef logic [BASE_BITS-1:0] base_t;
  typedef logic [BASE_LO_BITS-1:0] base_lo_t;
  typedef logic [BASE_HI_BITS-1:0] base_hi_t;
  typedef logic [NOISE_SIGMA_BITS-1:0] sigma_t;
  typedef sigma_t [NOISE_LUT_ENTRIES-1:0] noise_lut_t;

  // base registers, map order
  typedef enum logic [2:0] {
    BASE_REF0 = 3'd0,
    BASE_REF1 = 3'd1,
    BASE_REF2 = 3'd2,
    BASE_DEC  = 3'd3,
    BASE_SPEC = 3'd4,
    BASE_VEC  = 3'd5
  } base_index_e;

  localparam int unsigned BASE_COUNT = 6;

  // shadow copy for commit
  typedef struct packed {
    logic en;
    logic bypass;
    logic restart;
    dim_t width;
    dim_t height;
    logic [7:0] k_min;
    logic [7:0] k_max;
    logic [7:0] chroma_gain;
    logic [7:0] peak_frac;
    logic [7:0] lambda;
    logic [7:0] conf_gain;
    logic [7:0] cut_frac;
    base_t [BASE_COUNT-1:0] base;
  } shadow_t;

  // newest committed frame status
  typedef struct packed {
    logic restarted;
    logic en;
    logic bypass;
    logic [FRAMES_BITS-1:0] frames;
  } ctx_status_t;

endpackage
