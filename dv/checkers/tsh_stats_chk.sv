module tsh_stats_chk
  import tsh_pkg::*;
  import tsh_job_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_ctx_t ctx[CTX_DEPTH],

    input logic                in_valid,
    input logic                in_ready,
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

    input logic                out_valid,
    input logic                out_ready,
    input block_seq_t          out_seq,
    input block_mode_e         out_mode,
    input block_record_t       out_record,
    input logic          [3:0] out_lines,
    input logic                out_last_row,
    input logic                out_row_end,
    input logic                out_frame_end,
    input logic                out_reads,
    input mv_t                 out_mv_above,
    input logic                out_above_usable,
    input logic                out_left_usable,

    input logic                 final_valid,
    input logic                 final_ready,
    input block_mode_e          final_mode,
    input block_record_t        final_record,
    input logic          [ 3:0] final_lines,
    input logic                 final_frame_end,
    input logic          [11:0] sigma,

    input logic     frame_has_peaks,
    input ctx_tag_t peaks_tag,
    input logic     scene_cut,
    input logic     restart_next,
    input ctx_tag_t restart_tag,

    input logic [ 7:0] confidence_mean,
    input logic [15:0] confidence_low,
    input logic [15:0] peak_late_count,

    input logic [ 7:0] hist_index,
    input logic [15:0] hist_count,

    input logic [17:0] stage_low,
    input logic [17:0] low_count,
    input logic [17:0] block_count,
    input logic [25:0] confidence_sum,

    input logic        divider_busy,
    input logic        divider_start,
    input logic [25:0] divider_dividend,
    input logic [17:0] divider_divisor,
    input logic        divider_done,
    input logic [ 7:0] divider_quotient,

    input logic        queue_push,
    input logic        queue_full,
    input logic [ 4:0] backlog,
    input logic [ 4:0] pending_jobs,
    input logic        update_write,
    input logic [ 7:0] write_index,
    input logic [15:0] write_value,
    input logic        end_taken,
    input logic        end_publish,
    input logic        published
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned ENTRIES = 256;

  logic running;

  always_ff @(posedge clk) running <= rst_n;

  job_t in_job;
  job_t out_job;
  logic in_fire;
  logic out_fire;
  logic final_fire;

  assign in_job = '{
          seq: in_seq,
          mode: in_mode,
          record: in_record,
          lines: in_lines,
          last_row: in_last_row,
          row_end: in_row_end,
          frame_end: in_frame_end,
          reads: in_reads,
          mv_above: in_mv_above,
          above_usable: in_above_usable,
          left_usable: in_left_usable
      };
  assign out_job = '{
          seq: out_seq,
          mode: out_mode,
          record: out_record,
          lines: out_lines,
          last_row: out_last_row,
          row_end: out_row_end,
          frame_end: out_frame_end,
          reads: out_reads,
          mv_above: out_mv_above,
          above_usable: out_above_usable,
          left_usable: out_left_usable
      };
  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign final_fire = final_valid && final_ready;

  // reference of the cut rule at the stage input
  ctx_tag_t in_tag;
  logic model_marked;
  logic model_searched;
  logic model_counted;
  logic model_low;
  logic model_cut_now;
  int model_low_count;
  logic model_cut;
  logic model_restart;
  ctx_tag_t model_restart_tag;
  int threshold;
  job_t expected;

  assign in_tag = in_record.tag;
  assign model_marked = model_restart && model_restart_tag == in_tag;
  assign model_searched = ctx[in_tag].en && !ctx[in_tag].restart && !model_marked;
  assign model_counted = model_searched && in_lines == 4'd8;
  assign model_low = in_record.error || in_record.confidence < 8'd128;
  assign threshold = (int'(ctx[in_tag].cut_frac) * (int'(ctx[in_tag].width) / 16) *
                      (int'(ctx[in_tag].height) / 8)) / 256;
  assign model_cut_now = model_counted && !model_cut && ctx[in_tag].cut_frac != 0 &&
      frame_has_peaks && peaks_tag == in_tag &&
      model_low_count + int'(model_low) >= threshold;

  always_comb begin
    expected = in_job;
    if (model_cut || model_marked) begin
      expected = '0;
      expected.seq = in_seq;
      expected.mode = MODE_PASS;
      expected.record.tag = in_record.tag;
      expected.record.row = in_record.row;
      expected.record.col = in_record.col;
      expected.lines = in_lines;
      expected.last_row = in_last_row;
      expected.row_end = in_row_end;
      expected.frame_end = in_frame_end;
    end
  end

  // jobs in flight through the stage, as they must leave
  job_t flight[$];
  block_seq_t cut_seqs[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_low_count <= 0;
      model_cut <= 1'b0;
      model_restart <= 1'b0;
      model_restart_tag <= '0;
      flight.delete();
    end else begin
      if (out_fire) begin
        if (flight.size() == 0) begin
          $error("stats: job %0d left the stage without entering it", out_seq);
        end else begin
          if (out_job != flight[0]) begin
            $error("stats: job %0d left as mode %0d seq %0d, expected mode %0d seq %0d",
                   flight[0].seq, out_mode, out_seq, flight[0].mode, flight[0].seq);
          end
          void'(flight.pop_front());
        end
      end
      if (in_fire) begin
        flight.push_back(expected);
        if (in_frame_end) begin
          model_low_count <= 0;
          model_cut <= 1'b0;
        end else begin
          model_low_count <= model_low_count + int'(model_counted && model_low);
          model_cut <= model_cut || model_cut_now;
        end
        if (model_cut_now) begin
          model_restart <= 1'b1;
          model_restart_tag <= in_tag + 1'b1;
        end else if (model_marked && in_frame_end) begin
          model_restart <= 1'b0;
        end
      end
    end
  end

  stage_depth :
  assert property (flight.size() <= 2)
  else $error("stats: %0d jobs inside the stage", flight.size());

  cut_declared :
  assert property (running |-> scene_cut == $past(in_fire && model_cut_now))
  else $error("stats: scene_cut %0d, expected %0d", scene_cut, $past(in_fire && model_cut_now));

  restart_request :
  assert property (restart_next == model_restart &&
      (!model_restart || restart_tag == model_restart_tag))
  else
    $error(
        "stats: restart_next %0d for tag %0d, expected %0d for tag %0d",
        restart_next,
        restart_tag,
        model_restart,
        model_restart_tag
    );

  // every job after the cut job of a frame leaves as a pass job
  logic out_after_cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_after_cut <= 1'b0;
    end else if (out_fire) begin
      out_after_cut <= !out_frame_end && (out_after_cut || cut_seqs.size() > 0 &&
          cut_seqs[0] == out_seq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_seqs.delete();
    end else begin
      if (out_fire && cut_seqs.size() > 0 && cut_seqs[0] == out_seq) begin
        void'(cut_seqs.pop_front());
      end
      if (in_fire && model_cut_now) begin
        cut_seqs.push_back(in_seq);
      end
    end
  end

  after_cut_pass :
  assert property (out_valid && out_after_cut |-> out_mode == MODE_PASS && !out_reads &&
      !out_record.valid && out_record.mv == '0 && out_record.confidence == '0)
  else $error("stats: job %0d after a cut left as mode %0d", out_seq, out_mode);

  // counts of the frame only grow until its end
  stage_count_grows :
  assert property (running && !$past(in_fire && in_frame_end) |-> stage_low >= $past(stage_low))
  else $error("stats: the low-confidence count of the stage decreased");

  stage_count_clear :
  assert property (in_fire && in_frame_end |=> stage_low == '0)
  else $error("stats: stage count not cleared at the frame end");

  counts_grow :
  assert property (running && !$past(
      final_fire && final_frame_end
  ) |-> low_count >= $past(
      low_count
  ) && block_count >= $past(
      block_count
  ) && confidence_sum >= $past(
      confidence_sum
  ))
  else $error("stats: a confidence count of the frame decreased");

  counts_clear :
  assert property (final_fire && final_frame_end |=> low_count == '0 && block_count == '0 &&
      confidence_sum == '0)
  else $error("stats: confidence counts not cleared at the frame end");

  // the divider returns floor(sum / blocks) and is free by its last step
  int unsigned divide_sum;
  int unsigned divide_blocks;

  always_ff @(posedge clk) begin
    if (divider_start) begin
      divide_sum <= int'(divider_dividend);
      divide_blocks <= int'(divider_divisor);
    end
  end

  mean_exact :
  assert property (divider_done |-> divide_blocks != 0 &&
      int'(divider_quotient) == divide_sum / divide_blocks)
  else $error("stats: mean %0d for %0d / %0d", divider_quotient, divide_sum, divide_blocks);

  divider_free :
  assert property (divider_start |-> !divider_busy || divider_done)
  else $error("stats: division started while the divider was busy");

  mean_fits :
  assert property (divider_start |-> divider_dividend < 26'(divider_divisor) * 26'd256)
  else $error("stats: sum %0d of %0d blocks", divider_dividend, divider_divisor);

  // histogram increments, recomputed from the monitored jobs
  logic seen_valid;
  logic seen_end;
  logic seen_still;
  int seen_index;
  int seen_activity;
  int seen_excess;
  int pending[$];
  int unsigned working[ENTRIES];
  int unsigned shown[ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid <= 1'b0;
      pending.delete();
      for (int entry = 0; entry < ENTRIES; entry++) begin
        working[entry] <= 0;
        shown[entry]   <= 0;
      end
    end else begin
      seen_valid <= final_fire;
      seen_end <= final_frame_end;
      seen_still <= final_mode == MODE_FILTER && final_record.zero_sad_valid && final_lines == 4'd8;
      seen_excess <= int'(final_record.zero_sad) - int'(final_record.sad);
      seen_index <= 16 * int'(final_record.mean_luma >> 8) +
          ((int'(final_record.zero_sad >> 9) > 15) ? 15 : int'(final_record.zero_sad >> 9));
      seen_activity <= int'(final_record.activity);

      if (seen_valid && seen_still && seen_activity <= 24 * int'(sigma) &&
          seen_excess <= 5 * int'(sigma)) begin
        pending.push_back(seen_index);
      end
      if (seen_valid && seen_end) begin
        pending.push_back(-1);
      end

      if (update_write) begin
        if (pending.size() == 0 || pending[0] < 0) begin
          $error("stats: histogram entry %0d counted for no flat, still block", write_index);
        end else begin
          if (int'(write_index) != pending[0]) begin
            $error("stats: histogram entry %0d counted, expected %0d", write_index, pending[0]);
          end
          void'(pending.pop_front());
        end
        if (int'(write_value) != ((working[write_index] == 65535) ? 65535 :
                                  working[write_index] + 1)) begin
          $error("stats: histogram entry %0d written as %0d after %0d", write_index, write_value,
                 working[write_index]);
        end
        working[write_index] <= int'(write_value);
      end

      if (end_taken) begin
        if (pending.size() == 0 || pending[0] >= 0) begin
          $error("stats: frame end taken with increments of the frame outstanding");
        end else begin
          void'(pending.pop_front());
        end
        if (end_publish) begin
          for (int entry = 0; entry < ENTRIES; entry++) begin
            shown[entry]   <= working[entry];
            working[entry] <= 0;
          end
        end
      end
    end
  end

  // the register view is the published copy, the new one from the clock after publication
  int unsigned read_expect;

  always_ff @(posedge clk) begin
    read_expect <= (end_taken && end_publish) ? working[hist_index] : shown[hist_index];
  end

  hist_read_value :
  assert property (running |-> int'(hist_count) == read_expect)
  else
    $error("stats: HIST %0d shows %0d, expected %0d", $past(hist_index), hist_count, read_expect);

  // every job not yet past the monitor keeps a place in the queue
  queue_reserved :
  assert property (int'(backlog) + int'(pending_jobs) <= 16)
  else $error("stats: %0d queued and %0d jobs in flight", backlog, pending_jobs);

  published_after_writes :
  assert property (end_taken |-> !update_write)
  else $error("stats: frame end taken in the clock of a count write");

  queue_never_full :
  assert property (!(queue_push && queue_full))
  else $error("stats: histogram queue overflow");

  // publication changes every published value in one clock
  logic publish;

  assign publish = end_taken && end_publish;

  publication_atomic :
  assert property (running && (confidence_mean != $past(
      confidence_mean
  ) || confidence_low != $past(
      confidence_low
  ) || peak_late_count != $past(
      peak_late_count
  ) || published != $past(
      published
  )) |-> $past(
      publish
  ))
  else $error("stats: a published value changed outside a publication");

  publication_swaps :
  assert property (publish |=> published != $past(published))
  else $error("stats: publication without a bank swap");

  outputs_known :
  assert property (!$isunknown(
      {
        in_ready,
        out_valid,
        scene_cut,
        restart_next,
        confidence_mean,
        confidence_low,
        peak_late_count
      }
  ))
  else $error("stats: unknown output");

endmodule
