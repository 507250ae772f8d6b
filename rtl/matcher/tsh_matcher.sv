module tsh_matcher
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,
    tsh_ctx_if.unit ctx,
    tsh_lb_status_if.monitor lb_status,
    tsh_lb_port_if.client lb,
    tsh_lut_if.reader lut,
    tsh_peak_if.matcher peaks,
    tsh_axi_rd_if.client vec_rd,
    tsh_cache_pin_if.matcher pin_luma,
    tsh_cache_pin_if.matcher pin_chroma,
    tsh_rotate_if.requester rotate,
    tsh_search_if.control search,
    tsh_job_if.source jobs,
    tsh_job_if.monitor final_jobs,
    input logic ref_done,
    input ctx_tag_t ref_done_tag,
    input logic restart_next,
    input ctx_tag_t restart_tag,
    output logic aux_read_error,
    output logic peak_late,
    output ctx_tag_t peak_late_tag,
    output logic frame_has_peaks,
    output ctx_tag_t peaks_tag
);

  localparam int unsigned COL_SHIFT = $clog2(BLOCK_WIDTH);
  localparam int unsigned ROW_SHIFT = $clog2(BLOCK_HEIGHT);
  localparam int unsigned WINDOW_SHIFT = $clog2(WINDOW_PIXELS);

  // frame settings by tag
  frame_cfg_t cfg[CTX_DEPTH];

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_cfg
    assign cfg[tag] = '{
            en: ctx.ctx[tag].en,
            searched: ctx.ctx[tag].en && !ctx.ctx[tag].restart,
            last_col: block_col_t'((ctx.ctx[tag].width >> COL_SHIFT) - 1'b1),
            last_row: block_row_t'((ctx.ctx[tag].height >> ROW_SHIFT) - 1'b1),
            window_last_col: window_col_t'((ctx.ctx[tag].width >> WINDOW_SHIFT) - 1'b1),
            window_last_row: window_row_t'((ctx.ctx[tag].height >> WINDOW_SHIFT) - 1'b1),
            peak_frac: ctx.ctx[tag].peak_frac,
            lambda: ctx.ctx[tag].lambda,
            conf_gain: ctx.ctx[tag].conf_gain,
            vec_base: ctx.ctx[tag].vec_rd_base
        };
  end

  // block rows from the line buffer
  logic row_valid;
  row_desc_t row;
  logic row_pop;
  logic close_valid;
  logic close_frame_end;
  logic close_pop;

  tsh_matcher_rows u_rows (
      .clk            (clk),
      .rst_n          (rst_n),
      .written        (lb_status.written),
      .meta           (lb_status.meta),
      .row_valid      (row_valid),
      .row            (row),
      .row_pop        (row_pop),
      .close_valid    (close_valid),
      .close_frame_end(close_frame_end),
      .close_pop      (close_pop)
  );

  // previous-frame vector records
  logic fetch_valid;
  block_row_t fetch_row;
  addr_t fetch_base;
  block_col_t fetch_last_col;
  logic fetch_ready;
  logic [1:0] slot_idle;
  logic temporal_read;
  logic temporal_slot;
  block_col_t temporal_col;
  temporal_t temporal;

  tsh_matcher_vec #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_vec (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_valid   (fetch_valid),
      .fetch_row     (fetch_row),
      .fetch_base    (fetch_base),
      .fetch_last_col(fetch_last_col),
      .fetch_ready   (fetch_ready),
      .slot_idle     (slot_idle),
      .read_en       (temporal_read),
      .read_slot     (temporal_slot),
      .read_col      (temporal_col),
      .read_data     (temporal),
      .vec_rd        (vec_rd),
      .aux_read_error(aux_read_error)
  );

  // candidates
  logic gather_valid;
  logic gather_ready;
  block_info_t gather_info;
  candidates_t gather_candidates;

  tsh_matcher_gather u_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .row_valid     (row_valid),
      .row           (row),
      .row_pop       (row_pop),
      .peaks         (peaks),
      .ref_done      (ref_done),
      .restart_next  (restart_next),
      .restart_tag   (restart_tag),
      .fetch_valid   (fetch_valid),
      .fetch_row     (fetch_row),
      .fetch_base    (fetch_base),
      .fetch_last_col(fetch_last_col),
      .fetch_ready   (fetch_ready),
      .slot_idle     (slot_idle),
      .temporal_read (temporal_read),
      .temporal_slot (temporal_slot),
      .temporal_col  (temporal_col),
      .temporal      (temporal),
      .out_valid     (gather_valid),
      .out_ready     (gather_ready),
      .out_info      (gather_info),
      .out_candidates(gather_candidates)
  );

  // neighbours in the row above
  logic above_valid;
  logic above_ready;
  block_info_t above_info;
  candidates_t above_candidates;
  neighbours_t above_neighbours;

  tsh_matcher_above #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_above (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (gather_valid),
      .in_ready      (gather_ready),
      .in_info       (gather_info),
      .in_candidates (gather_candidates),
      .final_jobs    (final_jobs),
      .out_valid     (above_valid),
      .out_ready     (above_ready),
      .out_info      (above_info),
      .out_candidates(above_candidates),
      .out_neighbours(above_neighbours)
  );

  // luma footprints and rotation
  logic prefetch_valid;
  logic prefetch_pop;
  prefetch_entry_t prefetch_entry;

  tsh_matcher_prefetch u_prefetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (above_valid),
      .in_ready     (above_ready),
      .in_info      (above_info),
      .in_candidates(above_candidates),
      .in_neighbours(above_neighbours),
      .pin_luma     (pin_luma),
      .rotate       (rotate),
      .ref_done     (ref_done),
      .peak_late    (peak_late),
      .peak_late_tag(peak_late_tag),
      .out_valid    (prefetch_valid),
      .out_pop      (prefetch_pop),
      .out_entry    (prefetch_entry)
  );

  // ref_done count only
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_tag_t unused_ref_tag;
  assign unused_ref_tag = ref_done_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // search requests
  logic decide_push;
  decide_entry_t decide_entry;
  logic decide_full;

  tsh_matcher_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .in_valid          (prefetch_valid),
      .in_pop            (prefetch_pop),
      .in_entry          (prefetch_entry),
      .lb                (lb),
      .lut               (lut),
      .request_valid     (search.req_valid),
      .request_ready     (search.req_ready),
      .request_seq       (search.req_seq),
      .request_x         (search.req_x),
      .request_y         (search.req_y),
      .request_lambda    (search.req_lambda),
      .request_keep      (search.req_keep),
      .request_candidates(search.req_candidates),
      .request_predictor (search.req_predictor),
      .request_luma      (search.req_luma),
      .table_full        (rotate.error_table_full),
      .out_push          (decide_push),
      .out_entry         (decide_entry),
      .out_full          (decide_full)
  );

  // decisions, chroma lookups and jobs
  logic rsp_ready;

  tsh_matcher_decide u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .in_push        (decide_push),
      .in_entry       (decide_entry),
      .in_full        (decide_full),
      .rsp_valid      (search.rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_mv         (search.rsp_mv),
      .rsp_cost       (search.rsp_cost),
      .rsp_reference  (search.rsp_reference),
      .rsp_step_sad   (search.rsp_step_sad),
      .rsp_sad        (search.rsp_sad),
      .rsp_zero_sad   (search.rsp_zero_sad),
      .rsp_zero_valid (search.rsp_zero_valid),
      .rsp_error      (search.rsp_error),
      .close_valid    (close_valid),
      .close_frame_end(close_frame_end),
      .close_pop      (close_pop),
      .pin_chroma     (pin_chroma),
      .jobs           (jobs),
      .frame_has_peaks(frame_has_peaks),
      .peaks_tag      (peaks_tag)
  );

  assign search.rsp_ready = rsp_ready;

  // evaluation count for measurement
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_SEQ_BITS+3:0] unused_result;
  assign unused_result = {search.rsp_seq, search.rsp_evaluations};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
