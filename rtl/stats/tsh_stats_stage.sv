module tsh_stats_stage
  import tsh_pkg::*;
  import tsh_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   CTX_DEPTH-1:0] cfg_live,
    input logic                    cfg_en      [CTX_DEPTH],
    input logic                    cfg_restart [CTX_DEPTH],
    input logic [BLOCK_COL_BITS:0] cfg_cols    [CTX_DEPTH],
    input logic [BLOCK_ROW_BITS:0] cfg_rows    [CTX_DEPTH],
    input logic [             7:0] cfg_cut_frac[CTX_DEPTH],

          tsh_job_if.sink   jobs_in,
          tsh_job_if.source jobs_out,
    input logic             hold,

    input logic     frame_has_peaks,
    input ctx_tag_t peaks_tag,

    output logic     scene_cut,
    output logic     restart_next,
    output ctx_tag_t restart_tag,

    output logic [CTX_DEPTH-1:0] searched_tags
);

  localparam int unsigned COUNT_BITS = BLOCK_COL_BITS + BLOCK_ROW_BITS + 1;
  localparam int unsigned PRODUCT_BITS = COUNT_BITS + 8;
  localparam logic [7:0] LOW_CONFIDENCE = 8'd128;
  localparam logic [3:0] FULL_ROW = 4'(BLOCK_HEIGHT);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [PRODUCT_BITS-1:0] product_t;

  // cut thresholds by tag, one refreshed each clock, so the input is held for five clocks
  // after a tag goes live
  localparam logic [2:0] REFRESH_CLOCKS = 3'd4;

  logic     [CTX_DEPTH-1:0] live_seen;
  logic     [          2:0] refresh_wait;
  logic                     refreshing;
  ctx_tag_t                 refresh_tag;
  ctx_tag_t                 product_tag;
  count_t                   product_blocks;
  logic     [          7:0] product_frac;
  count_t                   threshold      [CTX_DEPTH];

  assign refreshing = (cfg_live & ~live_seen) != '0 || refresh_wait != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_seen      <= '0;
      refresh_wait   <= '0;
      refresh_tag    <= '0;
      product_tag    <= '0;
      product_blocks <= '0;
      product_frac   <= '0;
      for (int tag = 0; tag < CTX_DEPTH; tag++) begin
        threshold[tag] <= '0;
      end
    end else begin
      live_seen <= cfg_live;
      if ((cfg_live & ~live_seen) != '0) begin
        refresh_wait <= REFRESH_CLOCKS;
      end else if (refresh_wait != '0) begin
        refresh_wait <= refresh_wait - 1'b1;
      end
      refresh_tag <= refresh_tag + 1'b1;
      product_tag <= refresh_tag;
      product_blocks <= count_t'(cfg_cols[refresh_tag]) * count_t'(cfg_rows[refresh_tag]);
      product_frac <= cfg_cut_frac[refresh_tag];
      threshold[product_tag] <=
          count_t'((product_t'(product_blocks) * product_t'(product_frac)) >> 8);
    end
  end

  // classify the incoming job
  job_t     job;
  ctx_tag_t tag;
  logic     marked;
  logic     searched;
  logic     counted;
  logic     low;
  logic     has_peaks;

  assign job = '{
          seq: jobs_in.seq,
          mode: jobs_in.mode,
          record: jobs_in.record,
          lines: jobs_in.lines,
          last_row: jobs_in.last_row,
          row_end: jobs_in.row_end,
          frame_end: jobs_in.frame_end,
          reads: jobs_in.reads,
          mv_above: jobs_in.mv_above,
          above_usable: jobs_in.above_usable,
          left_usable: jobs_in.left_usable
      };

  assign tag = job.record.tag;
  assign marked = restart_next && restart_tag == tag;
  assign searched = cfg_en[tag] && !cfg_restart[tag] && !marked;
  assign counted = searched && job.lines == FULL_ROW;
  assign low = job.record.error || job.record.confidence < LOW_CONFIDENCE;
  assign has_peaks = frame_has_peaks && peaks_tag == tag;

  // low-confidence count and cut
  logic   cut_active;
  count_t low_count;
  count_t low_next;
  logic   cut_now;

  assign low_next = low_count + count_t'(counted && low);
  assign cut_now = counted && !cut_active && has_peaks && cfg_cut_frac[tag] != '0 &&
      low_next >= threshold[tag];

  // pass jobs after a cut
  job_t passed;
  job_t job_out;

  always_comb begin
    passed            = '0;
    passed.seq        = job.seq;
    passed.mode       = MODE_PASS;
    passed.record.tag = job.record.tag;
    passed.record.row = job.record.row;
    passed.record.col = job.record.col;
    passed.lines      = job.lines;
    passed.last_row   = job.last_row;
    passed.row_end    = job.row_end;
    passed.frame_end  = job.frame_end;
    job_out           = (cut_active || marked) ? passed : job;
  end

  // stage register
  logic skid_ready;
  logic accept;
  job_t stage_out;

  assign jobs_in.ready = skid_ready && !hold && !refreshing;
  assign accept = jobs_in.valid && jobs_in.ready;

  tsh_skid #(
      .WIDTH($bits(job_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (skid_ready),
      .in_data  (job_out),
      .out_valid(jobs_out.valid),
      .out_ready(jobs_out.ready),
      .out_data (stage_out)
  );

  assign jobs_out.seq          = stage_out.seq;
  assign jobs_out.mode         = stage_out.mode;
  assign jobs_out.record       = stage_out.record;
  assign jobs_out.lines        = stage_out.lines;
  assign jobs_out.last_row     = stage_out.last_row;
  assign jobs_out.row_end      = stage_out.row_end;
  assign jobs_out.frame_end    = stage_out.frame_end;
  assign jobs_out.reads        = stage_out.reads;
  assign jobs_out.mv_above     = stage_out.mv_above;
  assign jobs_out.above_usable = stage_out.above_usable;
  assign jobs_out.left_usable  = stage_out.left_usable;

  // count, cut and restart request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_active    <= 1'b0;
      low_count     <= '0;
      scene_cut     <= 1'b0;
      restart_next  <= 1'b0;
      restart_tag   <= '0;
      searched_tags <= '0;
    end else begin
      scene_cut <= accept && cut_now;

      if (accept) begin
        low_count          <= job.frame_end ? '0 : low_next;
        cut_active         <= (cut_active || cut_now) && !job.frame_end;
        searched_tags[tag] <= searched;

        if (cut_now) begin
          restart_next <= 1'b1;
          restart_tag  <= tag + 1'b1;
        end else if (marked && job.frame_end) begin
          restart_next <= 1'b0;
        end
      end
    end
  end

endmodule
