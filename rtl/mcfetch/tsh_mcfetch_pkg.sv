package tsh_mcfetch_pkg;

  import tsh_pkg::*;
  import tsh_job_pkg::*;

  export tsh_job_pkg::job_t;

  localparam int unsigned JOB_SLOTS = 8;
  localparam int unsigned JOB_PTR_BITS = $clog2(JOB_SLOTS);
  localparam int unsigned RESPONSE_DEPTH = 3;
  localparam int unsigned CREDIT_BITS = $clog2(RESPONSE_DEPTH + 1);
  localparam int unsigned READ_COUNT_BITS = 5;

  // prediction store, M then Z
  localparam int unsigned STORE_SLOTS = 2;
  localparam int unsigned STORE_ROWS = 2 * PRED_ROWS;
  localparam int unsigned STORE_DEPTH = STORE_SLOTS * STORE_ROWS;
  localparam int unsigned STORE_ADDR_BITS = $clog2(STORE_DEPTH);
  localparam int unsigned STORE_ROW_BITS = $clog2(STORE_ROWS);

  // interpolator sample widths
  localparam int unsigned REGION_ROW_BITS = REGION_WIDTH * SAMPLE_BITS;
  localparam int unsigned INTERPOLATED_COLUMNS = PRED_WIDTH + 1;
  localparam int unsigned SEAM_ROWS = 2;
  localparam int unsigned SEAM_COLUMNS = 2;

  localparam int unsigned LUMA_HORIZONTAL_BITS = SAMPLE_BITS + 1;
  localparam int unsigned CHROMA_HORIZONTAL_BITS = SAMPLE_BITS + 2;

  typedef logic [JOB_PTR_BITS:0] job_ptr_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;
  typedef logic [READ_COUNT_BITS-1:0] read_count_t;
  typedef logic [STORE_ADDR_BITS-1:0] store_addr_t;
  typedef logic [$clog2(STORE_SLOTS)-1:0] store_slot_t;

  // block reads in issue order
  typedef enum logic [2:0] {
    READ_SEAM  = 3'd0,
    READ_OWN0  = 3'd1,
    READ_OWN1  = 3'd2,
    READ_ZERO0 = 3'd3,
    READ_ZERO1 = 3'd4
  } read_kind_e;

  // block with complete predictions
  typedef struct packed {
    store_slot_t slot;
    block_seq_t  seq;
    logic        fallback;
  } emit_t;

  // prediction rows unless PASS
  function automatic logic has_pred(input logic reads, input block_mode_e mode);
    return reads && mode != MODE_PASS;
  endfunction

  function automatic read_kind_e first_read(input logic above_usable);
    return above_usable ? READ_SEAM : READ_OWN0;
  endfunction

  function automatic logic last_read(input block_mode_e mode, input read_kind_e kind);
    return kind == READ_ZERO1 || (kind == READ_OWN1 && mode != MODE_FALLBACK);
  endfunction

  function automatic read_kind_e next_read(input read_kind_e kind);
    read_kind_e result;
    unique case (kind)
      READ_SEAM: result = READ_OWN0;
      READ_OWN0: result = READ_OWN1;
      READ_OWN1: result = READ_ZERO0;
      default:   result = READ_ZERO1;
    endcase
    return result;
  endfunction

  // region rows per read
  function automatic logic [2:0] read_rows(input read_kind_e kind);
    logic [2:0] result;
    unique case (kind)
      READ_SEAM:  result = 3'(SEAM_ROWS + 1);
      READ_ZERO1: result = 3'(PRED_ROWS - REGION_HEIGHT);
      default:    result = 3'(REGION_HEIGHT);
    endcase
    return result;
  endfunction

  function automatic read_count_t reads_per_port(input logic above_usable, input block_mode_e mode);
    read_count_t count;
    count = read_count_t'(2);
    if (above_usable) begin
      count = count + 1'b1;
    end
    if (mode == MODE_FALLBACK) begin
      count = count + read_count_t'(2);
    end
    return count;
  endfunction

endpackage
