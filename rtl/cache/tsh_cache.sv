module tsh_cache
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter int unsigned CACHE_KB = 64,
    parameter int unsigned MAX_OUTSTANDING_READS = 24
) (
    input logic clk,
    input logic rst_n,
    tsh_ctx_if.unit ctx,
    tsh_rotate_if.cache rotate,
    tsh_cache_pin_if.cache pin_luma,
    tsh_cache_pin_if.cache pin_chroma,
    tsh_cache_read_if.cache read_match,
    tsh_cache_read_if.cache read_mc,
    tsh_cache_read_if.cache read_chroma,
    tsh_axi_rd_if.client fill,
    output logic ref_read_error
);

  localparam int unsigned LUMA_SETS = CACHE_KB / 2;
  localparam int unsigned LUMA_WAYS = 16;
  localparam int unsigned CHROMA_WAYS = (CACHE_KB <= 32) ? 16 : 8;
  localparam int unsigned CHROMA_SETS = 2 * CACHE_KB / CHROMA_WAYS;
  localparam int unsigned LUMA_CLASS_SET_BITS = $clog2(LUMA_SETS) - 2;
  localparam int unsigned CHROMA_CLASS_SET_BITS = $clog2(CHROMA_SETS) - 1;
  localparam int unsigned LUMA_DEPTH = (LUMA_SETS / 4) * LUMA_WAYS;
  localparam int unsigned CHROMA_DEPTH = (CHROMA_SETS / 2) * CHROMA_WAYS;
  localparam int unsigned LUMA_ROW_PAIRS = 4;
  localparam int unsigned CHROMA_ROW_PAIRS = 2;
  localparam int unsigned LUMA_BANKS = LUMA_ROW_PAIRS * COLUMN_BANKS;
  localparam int unsigned CHROMA_BANKS = CHROMA_ROW_PAIRS * COLUMN_BANKS;
  localparam int unsigned LUMA_ADDR_BITS = $clog2(LUMA_DEPTH);
  localparam int unsigned CHROMA_ADDR_BITS = $clog2(CHROMA_DEPTH);
  localparam int unsigned MSHRS = MAX_OUTSTANDING_READS;
  localparam int unsigned READ_LIMIT = MAX_OUTSTANDING_READS - NONPIXEL_READ_IDS;
  localparam int unsigned LUMA_FILL_DEPTH = 4;
  localparam int unsigned CHROMA_FILL_DEPTH = 2;
  localparam int unsigned LUMA_HISTORY = 8;
  localparam int unsigned CHROMA_HISTORY = 2;
  localparam int unsigned LUMA_PROBES = 8;
  localparam int unsigned CHROMA_PROBES = 4;

  if (CACHE_KB < 16 || CACHE_KB > 128 || (CACHE_KB & (CACHE_KB - 1)) != 0) begin : g_bad_size
    $error("CACHE_KB must be a power of two from 16 to 128");
  end

  if (MAX_OUTSTANDING_READS < 8 || MAX_OUTSTANDING_READS > 32) begin : g_bad_reads
    $error("MAX_OUTSTANDING_READS must be from 8 to 32");
  end

  // rotation
  typedef enum logic [1:0] {
    ROTATE_IDLE = 2'd0,
    ROTATE_WAIT = 2'd1,
    ROTATE_DONE = 2'd2
  } rotate_state_e;

  rotate_state_e rotate_state;
  logic          quiet;
  logic          invalidate;
  logic          lookups_open;
  logic          mshr_idle;
  logic          luma_busy;
  logic          chroma_busy;
  logic          luma_port_idle;
  logic          chroma_port_idle;

  assign quiet = mshr_idle && !luma_busy && !chroma_busy && luma_port_idle && chroma_port_idle;
  assign invalidate = rotate_state == ROTATE_WAIT && rotate.oldest == rotate.first_seq && quiet;
  assign lookups_open = rotate_state == ROTATE_IDLE && !rotate.request;
  assign rotate.done = rotate_state == ROTATE_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotate_state <= ROTATE_IDLE;
    end else begin
      unique case (rotate_state)
        ROTATE_IDLE: if (rotate.request) rotate_state <= ROTATE_WAIT;
        ROTATE_WAIT: if (invalidate) rotate_state <= ROTATE_DONE;
        default:     rotate_state <= ROTATE_IDLE;
      endcase
    end
  end

  // frame served since rotation
  dim_t                        width;
  dim_t                        height;
  addr_t                       base;
  logic  [TILE_PITCH_BITS-1:0] pitch_log2;
  logic  [          TC_BITS:0] row_tiles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width      <= dim_t'(MIN_WIDTH);
      height     <= dim_t'(MIN_HEIGHT);
      base       <= '0;
      pitch_log2 <= '0;
    end else if (invalidate) begin
      width      <= ctx.ctx[rotate.tag].width;
      height     <= ctx.ctx[rotate.tag].height;
      base       <= ctx.ctx[rotate.tag].ref_rd_base;
      pitch_log2 <= ctx.ctx[rotate.tag].tile_pitch_log2;
    end
  end

  assign row_tiles = (TC_BITS + 1)'(width >> 4);

  // oldest block count
  count_t     oldest_count;
  block_seq_t oldest_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest_count <= '0;
      oldest_seq   <= '0;
    end else if (invalidate) begin
      oldest_count <= '0;
      oldest_seq   <= rotate.first_seq;
    end else begin
      oldest_count <= oldest_count + count_t'(block_seq_t'(rotate.oldest - oldest_seq));
      oldest_seq   <= rotate.oldest;
    end
  end

  // unplaced footprints
  logic forced_valid;
  pin_t forced_block;
  logic luma_forced;
  pin_t luma_forced_block;
  logic chroma_forced;
  pin_t chroma_forced_block;

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      forced_valid <= 1'b0;
    end else if (luma_forced || chroma_forced) begin
      forced_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (luma_forced) begin
      forced_block <= luma_forced_block;
    end else if (chroma_forced) begin
      forced_block <= chroma_forced_block;
    end
  end

  // errored lines
  error_entry_t [ERROR_ENTRIES-1:0] error_entries;
  logic                             pass_through;
  completion_t                      luma_complete;
  completion_t                      chroma_complete;

  tsh_cache_error_table #(
      .LUMA_CLASS_SET_BITS  (LUMA_CLASS_SET_BITS),
      .CHROMA_CLASS_SET_BITS(CHROMA_CLASS_SET_BITS)
  ) u_error_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (invalidate),
      .luma_error  (luma_complete.valid && luma_complete.errored),
      .luma_line   (luma_complete.line),
      .chroma_error(chroma_complete.valid && chroma_complete.errored),
      .chroma_line (chroma_complete.line),
      .entries     (error_entries),
      .pass_through(pass_through)
  );

  assign rotate.error_table_full = pass_through;

  // error pulses are queued a clock apart, because two lines can complete in one clock
  logic [5:0] error_backlog;
  logic [1:0] error_new;
  logic [6:0] error_total;

  assign error_new = 2'(luma_complete.valid && luma_complete.errored) +
      2'(chroma_complete.valid && chroma_complete.errored);
  assign error_total = {1'b0, error_backlog} + 7'(error_new);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_backlog  <= '0;
      ref_read_error <= 1'b0;
    end else begin
      ref_read_error <= error_total != '0 && !ref_read_error;
      if (error_total != '0 && !ref_read_error) begin
        error_backlog <= 6'(error_total - 7'd1);
      end else begin
        error_backlog <= 6'(error_total);
      end
    end
  end

  // luma lookups
  logic                          luma_step_valid;
  step_t                         luma_step;
  pin_t                          luma_step_block;
  logic                          luma_step_empty;
  logic                          luma_step_last;
  logic                          luma_step_take;
  logic                          luma_done;
  logic                          luma_abort;
  logic                          luma_capture;
  pin_t                          luma_capture_block;
  box_t                          luma_capture_box;
  reach_t                        luma_reach;
  logic       [LUMA_HISTORY-1:0] luma_seen_valid;
  box_t       [LUMA_HISTORY-1:0] luma_seen_box;
  logic                          luma_want;
  logic                          luma_grant;
  logic                          luma_alloc;
  logic                          luma_alloc_pair;
  line_t                         luma_alloc_line;
  set_index_t                    luma_alloc_set;
  way_index_t                    luma_alloc_way;
  set_index_t                    luma_partner_set;
  way_index_t                    luma_partner_way;
  logic                          mshr_one;
  logic                          mshr_two;

  tsh_cache_walk #(
      .CHROMA    (1'b0),
      .SET_BITS  ($clog2(LUMA_SETS)),
      .CLASS_BITS(2),
      .HISTORY   (LUMA_HISTORY)
  ) u_luma_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .pin          (pin_luma),
      .enable       (lookups_open),
      .invalidate   (invalidate),
      .width        (width),
      .height       (height),
      .oldest_count (oldest_count),
      .oldest_seq   (oldest_seq),
      .skip_all     (pass_through),
      .forced_valid (forced_valid),
      .forced_block (forced_block),
      .step_valid   (luma_step_valid),
      .step         (luma_step),
      .step_block   (luma_step_block),
      .step_empty   (luma_step_empty),
      .step_last    (luma_step_last),
      .seen_valid   (luma_seen_valid),
      .seen_box     (luma_seen_box),
      .step_take    (luma_step_take),
      .done         (luma_done),
      .abort        (luma_abort),
      .capture      (luma_capture),
      .capture_block(luma_capture_block),
      .capture_box  (luma_capture_box)
  );

  tsh_cache_reach u_luma_reach (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (invalidate),
      .row_tiles    (row_tiles),
      .capture      (luma_capture),
      .capture_block(luma_capture_block),
      .capture_box  (luma_capture_box),
      .reach        (luma_reach)
  );

  line_t      [LUMA_PROBES-1:0] luma_probe_line;
  logic       [LUMA_PROBES-1:0] luma_probe_hit;
  way_index_t [LUMA_PROBES-1:0] luma_probe_way;
  logic       [LUMA_PROBES-1:0] luma_probe_pending;
  logic       [LUMA_PROBES-1:0] luma_probe_errored;

  tsh_cache_tags #(
      .CHROMA (1'b0),
      .SETS   (LUMA_SETS),
      .WAYS   (LUMA_WAYS),
      .HISTORY(LUMA_HISTORY),
      .PROBES (LUMA_PROBES)
  ) u_luma_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .invalidate       (invalidate),
      .oldest_count     (oldest_count),
      .skip_all         (pass_through),
      .forced_valid     (forced_valid),
      .forced_block     (forced_block),
      .reach            (luma_reach),
      .step_valid       (luma_step_valid),
      .step             (luma_step),
      .step_block       (luma_step_block),
      .step_empty       (luma_step_empty),
      .step_last        (luma_step_last),
      .seen_valid       (luma_seen_valid),
      .seen_box         (luma_seen_box),
      .step_take        (luma_step_take),
      .done             (luma_done),
      .abort            (luma_abort),
      .forced           (luma_forced),
      .forced_seen      (luma_forced_block),
      .busy             (luma_busy),
      .error_entries    (error_entries),
      .want             (luma_want),
      .grant            (luma_grant),
      .mshr_one         (mshr_one),
      .mshr_two         (mshr_two),
      .alloc            (luma_alloc),
      .alloc_pair       (luma_alloc_pair),
      .alloc_line       (luma_alloc_line),
      .alloc_set        (luma_alloc_set),
      .alloc_way        (luma_alloc_way),
      .alloc_partner_set(luma_partner_set),
      .alloc_partner_way(luma_partner_way),
      .complete         (luma_complete.valid),
      .complete_set     (luma_complete.set),
      .complete_way     (luma_complete.way),
      .complete_errored (luma_complete.errored),
      .probe_line       (luma_probe_line),
      .probe_hit        (luma_probe_hit),
      .probe_way        (luma_probe_way),
      .probe_pending    (luma_probe_pending),
      .probe_errored    (luma_probe_errored)
  );

  // chroma lookups
  logic                            chroma_step_valid;
  step_t                           chroma_step;
  pin_t                            chroma_step_block;
  logic                            chroma_step_empty;
  logic                            chroma_step_last;
  logic                            chroma_step_take;
  logic                            chroma_done;
  logic                            chroma_abort;
  logic                            chroma_capture;
  pin_t                            chroma_capture_block;
  box_t                            chroma_capture_box;
  reach_t                          chroma_reach;
  logic       [CHROMA_HISTORY-1:0] chroma_seen_valid;
  box_t       [CHROMA_HISTORY-1:0] chroma_seen_box;
  logic                            chroma_want;
  logic                            chroma_grant;
  logic                            chroma_alloc;
  logic                            chroma_alloc_pair;
  line_t                           chroma_alloc_line;
  set_index_t                      chroma_alloc_set;
  way_index_t                      chroma_alloc_way;
  set_index_t                      chroma_partner_set;
  way_index_t                      chroma_partner_way;

  tsh_cache_walk #(
      .CHROMA    (1'b1),
      .SET_BITS  ($clog2(CHROMA_SETS)),
      .CLASS_BITS(1),
      .HISTORY   (CHROMA_HISTORY)
  ) u_chroma_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .pin          (pin_chroma),
      .enable       (lookups_open),
      .invalidate   (invalidate),
      .width        (width),
      .height       (height),
      .oldest_count (oldest_count),
      .oldest_seq   (oldest_seq),
      .skip_all     (pass_through),
      .forced_valid (forced_valid),
      .forced_block (forced_block),
      .step_valid   (chroma_step_valid),
      .step         (chroma_step),
      .step_block   (chroma_step_block),
      .step_empty   (chroma_step_empty),
      .step_last    (chroma_step_last),
      .seen_valid   (chroma_seen_valid),
      .seen_box     (chroma_seen_box),
      .step_take    (chroma_step_take),
      .done         (chroma_done),
      .abort        (chroma_abort),
      .capture      (chroma_capture),
      .capture_block(chroma_capture_block),
      .capture_box  (chroma_capture_box)
  );

  tsh_cache_reach u_chroma_reach (
      .clk          (clk),
      .rst_n        (rst_n),
      .restart      (invalidate),
      .row_tiles    (row_tiles),
      .capture      (chroma_capture),
      .capture_block(chroma_capture_block),
      .capture_box  (chroma_capture_box),
      .reach        (chroma_reach)
  );

  line_t      [CHROMA_PROBES-1:0] chroma_probe_line;
  logic       [CHROMA_PROBES-1:0] chroma_probe_hit;
  way_index_t [CHROMA_PROBES-1:0] chroma_probe_way;
  logic       [CHROMA_PROBES-1:0] chroma_probe_pending;
  logic       [CHROMA_PROBES-1:0] chroma_probe_errored;

  tsh_cache_tags #(
      .CHROMA (1'b1),
      .SETS   (CHROMA_SETS),
      .WAYS   (CHROMA_WAYS),
      .HISTORY(CHROMA_HISTORY),
      .PROBES (CHROMA_PROBES)
  ) u_chroma_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .invalidate       (invalidate),
      .oldest_count     (oldest_count),
      .skip_all         (pass_through),
      .forced_valid     (forced_valid),
      .forced_block     (forced_block),
      .reach            (chroma_reach),
      .step_valid       (chroma_step_valid),
      .step             (chroma_step),
      .step_block       (chroma_step_block),
      .step_empty       (chroma_step_empty),
      .step_last        (chroma_step_last),
      .seen_valid       (chroma_seen_valid),
      .seen_box         (chroma_seen_box),
      .step_take        (chroma_step_take),
      .done             (chroma_done),
      .abort            (chroma_abort),
      .forced           (chroma_forced),
      .forced_seen      (chroma_forced_block),
      .busy             (chroma_busy),
      .error_entries    (error_entries),
      .want             (chroma_want),
      .grant            (chroma_grant),
      .mshr_one         (mshr_one),
      .mshr_two         (mshr_two),
      .alloc            (chroma_alloc),
      .alloc_pair       (chroma_alloc_pair),
      .alloc_line       (chroma_alloc_line),
      .alloc_set        (chroma_alloc_set),
      .alloc_way        (chroma_alloc_way),
      .alloc_partner_set(chroma_partner_set),
      .alloc_partner_way(chroma_partner_way),
      .complete         (chroma_complete.valid),
      .complete_set     (chroma_complete.set),
      .complete_way     (chroma_complete.way),
      .complete_errored (chroma_complete.errored),
      .probe_line       (chroma_probe_line),
      .probe_hit        (chroma_probe_hit),
      .probe_way        (chroma_probe_way),
      .probe_pending    (chroma_probe_pending),
      .probe_errored    (chroma_probe_errored)
  );

  // misses and fills
  logic        luma_push;
  logic        chroma_push;
  fill_row_t   push_row;
  logic        luma_drain;
  mshr_index_t luma_drain_mshr;
  logic        luma_drain_pair;
  logic        chroma_drain;
  mshr_index_t chroma_drain_mshr;
  logic        chroma_drain_pair;

  tsh_cache_mshr #(
      .MSHRS     (MSHRS),
      .READ_LIMIT(READ_LIMIT)
  ) u_mshr (
      .clk               (clk),
      .rst_n             (rst_n),
      .base              (base),
      .pitch_log2        (pitch_log2),
      .luma_want         (luma_want),
      .chroma_want       (chroma_want),
      .luma_grant        (luma_grant),
      .chroma_grant      (chroma_grant),
      .mshr_one          (mshr_one),
      .mshr_two          (mshr_two),
      .luma_alloc        (luma_alloc),
      .luma_alloc_pair   (luma_alloc_pair),
      .luma_alloc_line   (luma_alloc_line),
      .luma_alloc_set    (luma_alloc_set),
      .luma_alloc_way    (luma_alloc_way),
      .luma_partner_set  (luma_partner_set),
      .luma_partner_way  (luma_partner_way),
      .chroma_alloc      (chroma_alloc),
      .chroma_alloc_pair (chroma_alloc_pair),
      .chroma_alloc_line (chroma_alloc_line),
      .chroma_alloc_set  (chroma_alloc_set),
      .chroma_alloc_way  (chroma_alloc_way),
      .chroma_partner_set(chroma_partner_set),
      .chroma_partner_way(chroma_partner_way),
      .fill              (fill),
      .luma_push         (luma_push),
      .chroma_push       (chroma_push),
      .push_row          (push_row),
      .luma_drain        (luma_drain),
      .luma_drain_mshr   (luma_drain_mshr),
      .luma_drain_pair   (luma_drain_pair),
      .chroma_drain      (chroma_drain),
      .chroma_drain_mshr (chroma_drain_mshr),
      .chroma_drain_pair (chroma_drain_pair),
      .luma_complete     (luma_complete),
      .chroma_complete   (chroma_complete),
      .idle              (mshr_idle)
  );

  // luma data
  logic [    LUMA_BANKS-1:0]                     luma_bank_read;
  logic [    LUMA_BANKS-1:0][LUMA_ADDR_BITS-1:0] luma_bank_addr;
  logic [    LUMA_BANKS-1:0][     BANK_BITS-1:0] luma_bank_data;
  logic [    LUMA_BANKS-1:0]                     luma_bank_write;
  logic [LUMA_ADDR_BITS-1:0]                     luma_write_addr;
  logic [    LUMA_BANKS-1:0][     BANK_BITS-1:0] luma_write_data;
  logic                                          luma_fill_full;

  tsh_cache_fill_buffer #(
      .CHROMA        (1'b0),
      .DEPTH         (LUMA_FILL_DEPTH),
      .CLASS_SET_BITS(LUMA_CLASS_SET_BITS),
      .WAYS          (LUMA_WAYS),
      .ROW_PAIRS     (LUMA_ROW_PAIRS)
  ) u_luma_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (luma_push),
      .push_row    (push_row),
      .bank_busy   (luma_bank_read),
      .drain       (luma_drain),
      .drain_mshr  (luma_drain_mshr),
      .drain_pair  (luma_drain_pair),
      .write_enable(luma_bank_write),
      .write_addr  (luma_write_addr),
      .write_data  (luma_write_data),
      .full        (luma_fill_full)
  );

  tsh_cache_banks #(
      .CHROMA   (1'b0),
      .DEPTH    (LUMA_DEPTH),
      .ROW_PAIRS(LUMA_ROW_PAIRS)
  ) u_luma_banks (
      .clk         (clk),
      .read_enable (luma_bank_read),
      .read_addr   (luma_bank_addr),
      .read_data   (luma_bank_data),
      .write_enable(luma_bank_write),
      .write_addr  (luma_write_addr),
      .write_data  (luma_write_data)
  );


  tsh_cache_luma_port #(
      .SETS(LUMA_SETS),
      .WAYS(LUMA_WAYS)
  ) u_luma_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_mc      (read_mc),
      .read_match   (read_match),
      .width        (width),
      .height       (height),
      .oldest_count (oldest_count),
      .oldest_seq   (oldest_seq),
      .skip_all     (pass_through),
      .forced_valid (forced_valid),
      .forced_block (forced_block),
      .error_entries(error_entries),
      .probe_line   (luma_probe_line),
      .probe_hit    (luma_probe_hit),
      .probe_way    (luma_probe_way),
      .probe_pending(luma_probe_pending),
      .probe_errored(luma_probe_errored),
      .complete     (luma_complete),
      .fill_full    (luma_fill_full),
      .bank_read    (luma_bank_read),
      .bank_addr    (luma_bank_addr),
      .bank_data    (luma_bank_data),
      .idle         (luma_port_idle)
  );

  // chroma data
  logic [    CHROMA_BANKS-1:0]                       chroma_bank_read;
  logic [    CHROMA_BANKS-1:0][CHROMA_ADDR_BITS-1:0] chroma_bank_addr;
  logic [    CHROMA_BANKS-1:0][       BANK_BITS-1:0] chroma_bank_data;
  logic [    CHROMA_BANKS-1:0]                       chroma_bank_write;
  logic [CHROMA_ADDR_BITS-1:0]                       chroma_write_addr;
  logic [    CHROMA_BANKS-1:0][       BANK_BITS-1:0] chroma_write_data;
  logic                                              chroma_fill_full;

  tsh_cache_fill_buffer #(
      .CHROMA        (1'b1),
      .DEPTH         (CHROMA_FILL_DEPTH),
      .CLASS_SET_BITS(CHROMA_CLASS_SET_BITS),
      .WAYS          (CHROMA_WAYS),
      .ROW_PAIRS     (CHROMA_ROW_PAIRS)
  ) u_chroma_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (chroma_push),
      .push_row    (push_row),
      .bank_busy   ('0),
      .drain       (chroma_drain),
      .drain_mshr  (chroma_drain_mshr),
      .drain_pair  (chroma_drain_pair),
      .write_enable(chroma_bank_write),
      .write_addr  (chroma_write_addr),
      .write_data  (chroma_write_data),
      .full        (chroma_fill_full)
  );

  tsh_cache_banks #(
      .CHROMA   (1'b1),
      .DEPTH    (CHROMA_DEPTH),
      .ROW_PAIRS(CHROMA_ROW_PAIRS)
  ) u_chroma_banks (
      .clk         (clk),
      .read_enable (chroma_bank_read),
      .read_addr   (chroma_bank_addr),
      .read_data   (chroma_bank_data),
      .write_enable(chroma_bank_write),
      .write_addr  (chroma_write_addr),
      .write_data  (chroma_write_data)
  );


  tsh_cache_chroma_port #(
      .SETS(CHROMA_SETS),
      .WAYS(CHROMA_WAYS)
  ) u_chroma_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .read_chroma  (read_chroma),
      .width        (width),
      .height       (height),
      .oldest_count (oldest_count),
      .oldest_seq   (oldest_seq),
      .skip_all     (pass_through),
      .forced_valid (forced_valid),
      .forced_block (forced_block),
      .error_entries(error_entries),
      .probe_line   (chroma_probe_line),
      .probe_hit    (chroma_probe_hit),
      .probe_way    (chroma_probe_way),
      .probe_pending(chroma_probe_pending),
      .probe_errored(chroma_probe_errored),
      .complete     (chroma_complete),
      .fill_full    (chroma_fill_full),
      .bank_read    (chroma_bank_read),
      .bank_addr    (chroma_bank_addr),
      .bank_data    (chroma_bank_data),
      .idle         (chroma_port_idle)
  );

endmodule
