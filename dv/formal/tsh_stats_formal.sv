module tsh_stats_formal
  import tsh_pkg::*;
#(
    localparam int unsigned HIST_INDEX_BITS = $clog2(HIST_LUMA_BINS * HIST_DIFF_BINS)
) (
    input logic clk,
    input logic rst_n,

    input frame_ctx_t [CTX_DEPTH-1:0] ctx_in,
    input logic       [CTX_DEPTH-1:0] live_in,

    input logic                in_valid,
    input block_seq_t          in_seq,
    input block_mode_e         in_mode,
    input block_record_t       in_record,
    input logic          [3:0] in_lines,
    input logic                in_last_row,
    input logic                in_row_end,
    input logic                in_frame_end,
    input logic                in_reads,
    input mv_t                 in_mv_above,
    input logic                in_above_usable,
    input logic                in_left_usable,
    input logic                out_ready,

    input logic                final_valid,
    input logic                final_ready,
    input block_seq_t          final_seq,
    input block_mode_e         final_mode,
    input block_record_t       final_record,
    input logic          [3:0] final_lines,
    input logic                final_last_row,
    input logic                final_row_end,
    input logic                final_frame_end,
    input logic                final_reads,

    input logic [NOISE_SIGMA_BITS-1:0] lut_sigma,

    input logic     frame_has_peaks,
    input ctx_tag_t peaks_tag,
    input logic     peak_late,
    input ctx_tag_t peak_late_tag,

    input logic [HIST_INDEX_BITS-1:0] hist_index
);

  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned FLIGHT_BITS = 6;

  tsh_ctx_if ctx ();
  tsh_job_if jobs_in ();
  tsh_job_if jobs_out ();
  tsh_job_if final_jobs ();
  tsh_lut_if lut ();

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_ctx
    assign ctx.ctx[tag] = ctx_in[tag];
  end
  assign ctx.live = live_in;
  assign ctx.start = 1'b0;
  assign ctx.input_error = 1'b0;
  assign ctx.full = 1'b0;
  assign ctx.start_tag = '0;
  assign ctx.next = '0;
  assign ctx.retire = 1'b0;
  assign ctx.retire_tag = '0;

  assign jobs_in.valid = in_valid;
  assign jobs_in.seq = in_seq;
  assign jobs_in.mode = in_mode;
  assign jobs_in.record = in_record;
  assign jobs_in.lines = in_lines;
  assign jobs_in.last_row = in_last_row;
  assign jobs_in.row_end = in_row_end;
  assign jobs_in.frame_end = in_frame_end;
  assign jobs_in.reads = in_reads;
  assign jobs_in.mv_above = in_mv_above;
  assign jobs_in.above_usable = in_above_usable;
  assign jobs_in.left_usable = in_left_usable;
  assign jobs_out.ready = out_ready;

  assign final_jobs.valid = final_valid;
  assign final_jobs.ready = final_ready;
  assign final_jobs.seq = final_seq;
  assign final_jobs.mode = final_mode;
  assign final_jobs.record = final_record;
  assign final_jobs.lines = final_lines;
  assign final_jobs.last_row = final_last_row;
  assign final_jobs.row_end = final_row_end;
  assign final_jobs.frame_end = final_frame_end;
  assign final_jobs.reads = final_reads;
  assign final_jobs.mv_above = '0;
  assign final_jobs.above_usable = 1'b0;
  assign final_jobs.left_usable = 1'b0;

  assign lut.sigma = lut_sigma;

  logic scene_cut;
  logic restart_next;
  ctx_tag_t restart_tag;
  logic [7:0] confidence_mean;
  logic [15:0] confidence_low;
  logic [15:0] peak_late_count;
  logic [15:0] hist_count;

  tsh_stats u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx            (ctx.unit),
      .jobs_in        (jobs_in.sink),
      .jobs_out       (jobs_out.source),
      .final_jobs     (final_jobs.monitor),
      .lut            (lut.reader),
      .frame_has_peaks(frame_has_peaks),
      .peaks_tag      (peaks_tag),
      .peak_late      (peak_late),
      .peak_late_tag  (peak_late_tag),
      .scene_cut      (scene_cut),
      .restart_next   (restart_next),
      .restart_tag    (restart_tag),
      .confidence_mean(confidence_mean),
      .confidence_low (confidence_low),
      .peak_late_count(peak_late_count),
      .hist_index     (hist_index),
      .hist_count     (hist_count)
  );

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // The MC fetch holds any number of jobs and hands them on in any clock,
  // but a job reaches the watched interface only after it left the stage.
  logic [FLIGHT_BITS-1:0] downstream;
  logic out_taken;
  logic final_taken;

  assign out_taken   = jobs_out.valid && out_ready;
  assign final_taken = final_valid && final_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) downstream <= '0;
    else downstream <= downstream + FLIGHT_BITS'(out_taken) - FLIGHT_BITS'(final_taken);
  end

  always_comb begin
    if (rst_n && downstream == '0) assume (!final_taken);
  end

  // queue bound
  always_comb begin
    if (rst_n) begin
      assert (!(u_stats.u_hist.push && u_stats.u_hist.queue_full));
      assert (32'(u_stats.backlog) + 32'(u_stats.pending_jobs) <= QUEUE_DEPTH);
    end
  end

  // Induction needs the job count and the queue flags tied to the state
  // they summarize, because an unreachable start state breaks the bound.
  logic [1:0] stage_jobs;

  assign stage_jobs = 2'(u_stats.u_stage.u_skid.out_valid) +
      2'(u_stats.u_stage.u_skid.skid_valid);

  always_comb begin
    if (rst_n) begin
      assert (32'(u_stats.pending_jobs) == 32'(downstream) + 32'(stage_jobs));
      assert (!u_stats.u_stage.u_skid.skid_valid || u_stats.u_stage.u_skid.out_valid);
      assert (32'(u_stats.u_hist.queue_count) <= QUEUE_DEPTH);
      assert (u_stats.u_hist.queue_full == (32'(u_stats.u_hist.queue_count) == QUEUE_DEPTH));
    end
  end

  // a full queue is reachable
  always_comb begin
    if (rst_n) cover (u_stats.u_hist.queue_full);
  end
endmodule
