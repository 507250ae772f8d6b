module tsh_stats
  import tsh_pkg::*;
#(
    localparam int unsigned HIST_INDEX_BITS = $clog2(HIST_LUMA_BINS * HIST_DIFF_BINS)
) (
    input logic clk,
    input logic rst_n,

    tsh_ctx_if.unit    ctx,
    tsh_job_if.sink    jobs_in,
    tsh_job_if.source  jobs_out,
    tsh_job_if.monitor final_jobs,
    tsh_lut_if.reader  lut,

    input logic     frame_has_peaks,
    input ctx_tag_t peaks_tag,
    input logic     peak_late,
    input ctx_tag_t peak_late_tag,

    output logic     scene_cut,
    output logic     restart_next,
    output ctx_tag_t restart_tag,

    output logic [ 7:0] confidence_mean,
    output logic [15:0] confidence_low,
    output logic [15:0] peak_late_count,

    input  logic [HIST_INDEX_BITS-1:0] hist_index,
    output logic [               15:0] hist_count
);

  localparam int unsigned COUNT_BITS = BLOCK_COL_BITS + BLOCK_ROW_BITS + 1;
  localparam int unsigned SUM_BITS = COUNT_BITS + 8;
  localparam int unsigned LATE_BITS = 2 * WINDOW_COUNT_BITS - 1;
  localparam int unsigned COL_SHIFT = $clog2(BLOCK_WIDTH);
  localparam int unsigned ROW_SHIFT = $clog2(BLOCK_HEIGHT);
  localparam logic [15:0] REPORT_MAX = 16'hFFFF;
  localparam logic [7:0] LOW_CONFIDENCE = 8'd128;
  localparam logic [3:0] FULL_ROW = 4'(BLOCK_HEIGHT);
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned LEVEL_BITS = $clog2(QUEUE_DEPTH + 1);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [SUM_BITS-1:0] sum_t;
  typedef logic [LATE_BITS-1:0] late_t;

  // frame settings by tag
  logic cfg_en[CTX_DEPTH];
  logic cfg_restart[CTX_DEPTH];
  logic [BLOCK_COL_BITS:0] cfg_cols[CTX_DEPTH];
  logic [BLOCK_ROW_BITS:0] cfg_rows[CTX_DEPTH];
  logic [7:0] cfg_cut_frac[CTX_DEPTH];

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_cfg
    assign cfg_en[tag] = ctx.ctx[tag].en;
    assign cfg_restart[tag] = ctx.ctx[tag].restart;
    assign cfg_cols[tag] = (BLOCK_COL_BITS + 1)'(ctx.ctx[tag].width >> COL_SHIFT);
    assign cfg_rows[tag] = (BLOCK_ROW_BITS + 1)'(ctx.ctx[tag].height >> ROW_SHIFT);
    assign cfg_cut_frac[tag] = ctx.ctx[tag].cut_frac;
  end

  // job path
  logic hold;
  logic [CTX_DEPTH-1:0] searched_tags;

  tsh_stats_stage u_stage (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_live       (ctx.live),
      .cfg_en         (cfg_en),
      .cfg_restart    (cfg_restart),
      .cfg_cols       (cfg_cols),
      .cfg_rows       (cfg_rows),
      .cfg_cut_frac   (cfg_cut_frac),
      .jobs_in        (jobs_in),
      .jobs_out       (jobs_out),
      .hold           (hold),
      .frame_has_peaks(frame_has_peaks),
      .peaks_tag      (peaks_tag),
      .scene_cut      (scene_cut),
      .restart_next   (restart_next),
      .restart_tag    (restart_tag),
      .searched_tags  (searched_tags)
  );

  // histogram
  logic [LEVEL_BITS-1:0] backlog;
  ctx_tag_t end_tag;
  logic end_ready;
  logic end_publish;
  logic end_taken;

  tsh_stats_hist #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .final_jobs (final_jobs),
      .lut        (lut),
      .hist_index (hist_index),
      .hist_count (hist_count),
      .backlog    (backlog),
      .end_tag    (end_tag),
      .end_ready  (end_ready),
      .end_publish(end_publish),
      .end_taken  (end_taken)
  );

  // new jobs are held while the jobs in flight and the queued entries could fill the
  // histogram queue
  logic [LEVEL_BITS-1:0] pending_jobs;
  logic [  LEVEL_BITS:0] committed;

  assign committed = {1'b0, backlog} + {1'b0, pending_jobs};
  assign hold = committed >= (LEVEL_BITS + 1)'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_jobs <= '0;
    end else begin
      pending_jobs <= pending_jobs + LEVEL_BITS'(jobs_in.valid && jobs_in.ready) -
          LEVEL_BITS'(final_jobs.valid && final_jobs.ready);
    end
  end

  // confidence, errored counts 0
  logic final_taken;
  ctx_tag_t final_tag;
  logic final_counted;
  logic [7:0] final_confidence;
  logic final_low;
  count_t low_count;
  count_t block_count;
  sum_t confidence_sum;
  count_t low_next;
  count_t block_next;
  sum_t sum_next;

  assign final_taken = final_jobs.valid && final_jobs.ready;
  assign final_tag = final_jobs.record.tag;
  assign final_counted = searched_tags[final_tag] && final_jobs.lines == FULL_ROW;
  assign final_confidence = final_jobs.record.error ? 8'd0 : final_jobs.record.confidence;
  assign final_low = final_confidence < LOW_CONFIDENCE;
  assign low_next = low_count + count_t'(final_counted && final_low);
  assign block_next = block_count + count_t'(final_counted);
  assign sum_next = confidence_sum + (final_counted ? sum_t'(final_confidence) : '0);

  logic frame_done;
  ctx_tag_t frame_tag;
  logic frame_en;
  logic frame_searched;
  logic [15:0] frame_low;
  sum_t frame_sum;
  count_t frame_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_count      <= '0;
      block_count    <= '0;
      confidence_sum <= '0;
      frame_done     <= 1'b0;
      frame_tag      <= '0;
      frame_en       <= 1'b0;
      frame_searched <= 1'b0;
      frame_low      <= '0;
      frame_sum      <= '0;
      frame_blocks   <= '0;
    end else begin
      frame_done <= final_taken && final_jobs.frame_end;
      if (final_taken) begin
        low_count      <= final_jobs.frame_end ? '0 : low_next;
        block_count    <= final_jobs.frame_end ? '0 : block_next;
        confidence_sum <= final_jobs.frame_end ? '0 : sum_next;
      end
      if (final_taken && final_jobs.frame_end) begin
        frame_tag      <= final_tag;
        frame_en       <= cfg_en[final_tag];
        frame_searched <= searched_tags[final_tag];
        frame_low      <= (low_next > count_t'(REPORT_MAX)) ? REPORT_MAX : low_next[15:0];
        frame_sum      <= sum_next;
        frame_blocks   <= block_next;
      end
    end
  end

  // mean confidence. a counted frame has at least eight blocks, so its end finds the
  // divider in its last step at the latest
  logic divide;
  logic divider_done;
  logic [7:0] mean;
  ctx_tag_t divide_tag;
  logic divide_en;
  logic divide_searched;
  logic [15:0] divide_low;

  assign divide = frame_done && frame_blocks != '0;

  tsh_stats_divider #(
      .DIVIDEND_BITS(SUM_BITS),
      .DIVISOR_BITS (COUNT_BITS),
      .QUOTIENT_BITS(8)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (divide),
      .dividend(frame_sum),
      .divisor (frame_blocks),
      .done    (divider_done),
      .quotient(mean)
  );

  // frame results by tag
  logic [CTX_DEPTH-1:0] result_ready;
  logic [CTX_DEPTH-1:0] result_publish;
  logic [CTX_DEPTH-1:0] result_searched;
  logic [7:0] result_mean[CTX_DEPTH];
  logic [15:0] result_low[CTX_DEPTH];
  late_t late_count[CTX_DEPTH];

  assign end_ready   = result_ready[end_tag];
  assign end_publish = result_publish[end_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      divide_tag      <= '0;
      divide_en       <= 1'b0;
      divide_searched <= 1'b0;
      divide_low      <= '0;
      result_ready    <= '0;
      result_publish  <= '0;
      result_searched <= '0;
      for (int tag = 0; tag < CTX_DEPTH; tag++) begin
        result_mean[tag] <= '0;
        result_low[tag]  <= '0;
        late_count[tag]  <= '0;
      end
    end else begin
      if (divide) begin
        divide_tag      <= frame_tag;
        divide_en       <= frame_en;
        divide_searched <= frame_searched;
        divide_low      <= frame_low;
      end

      if (divider_done) begin
        result_ready[divide_tag]    <= 1'b1;
        result_publish[divide_tag]  <= divide_en;
        result_searched[divide_tag] <= divide_searched;
        result_mean[divide_tag]     <= mean;
        result_low[divide_tag]      <= divide_low;
      end

      if (frame_done && !divide) begin
        result_ready[frame_tag]    <= 1'b1;
        result_publish[frame_tag]  <= frame_en;
        result_searched[frame_tag] <= frame_searched;
        result_mean[frame_tag]     <= '0;
        result_low[frame_tag]      <= frame_low;
      end

      if (peak_late && !(&late_count[peak_late_tag])) begin
        late_count[peak_late_tag] <= late_count[peak_late_tag] + 1'b1;
      end

      if (end_taken) begin
        result_ready[end_tag] <= 1'b0;
        late_count[end_tag]   <= '0;
      end
    end
  end

  // published values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      confidence_mean <= '0;
      confidence_low  <= '0;
      peak_late_count <= '0;
    end else if (end_taken && end_publish) begin
      confidence_mean <= result_mean[end_tag];
      confidence_low  <= result_low[end_tag];
      peak_late_count <= result_searched[end_tag] ? 16'(late_count[end_tag]) : '0;
    end
  end

endmodule
