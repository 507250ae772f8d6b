module tsh_matcher_decide
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_cfg_t cfg[CTX_DEPTH],

    input  logic          in_push,
    input  decide_entry_t in_entry,
    output logic          in_full,

    input  logic  rsp_valid,
    output logic  rsp_ready,
    input  mv_t   rsp_mv,
    input  cost_t rsp_cost,
    input  sad_t  rsp_reference,
    input  sad_t  rsp_step_sad,
    input  sad_t  rsp_sad,
    input  sad_t  rsp_zero_sad,
    input  logic  rsp_zero_valid,
    input  logic  rsp_error,

    input  logic close_valid,
    input  logic close_frame_end,
    output logic close_pop,

    tsh_cache_pin_if.matcher pin_chroma,
    tsh_job_if.source jobs,
    output logic frame_has_peaks,
    output ctx_tag_t peaks_tag
);

  localparam int unsigned EXPECTED_BITS = NOISE_SIGMA_BITS + 4;
  localparam int unsigned PRODUCT_BITS = SAD_BITS + 8;
  localparam int unsigned REFERENCE_BITS = SAD_BITS + 4;
  localparam int unsigned STEP_BITS = SAD_BITS + $clog2(STEP_EXCESS_FACTOR + 1);
  localparam int unsigned DETAIL_BITS = ACTIVITY_SUM_BITS + $clog2(DETAIL_FACTOR + 1);
  localparam int unsigned DETAIL_SHIFT = 5;
  localparam int unsigned GATE_SHIFT = 5;
  localparam int unsigned GATE_BITS = SAD_BITS + $clog2(DETAIL_GATE + 1);
  localparam int unsigned CONFIDENCE_SHIFT = 10;
  localparam logic [7:0] CONFIDENCE_LOW = 8'd128;
  localparam int unsigned REGION_INDEX_BITS = $clog2(CHROMA_REGIONS);
  localparam int unsigned MC_REGION = 0;
  localparam int unsigned SEAM_REGION = 1;
  localparam int unsigned ZERO_REGION = 2;

  // chroma regions start on an even column so that Cb and Cr stay in place
  function automatic region_t chroma_region(input mv_t mv, input coord_t x0, input coord_t y0,
                                            input logic [4:0] rows);
    region_t region;
    region.x = x0 + ((coord_t'(mv.x) >>> 2) <<< 1);
    region.y = y0 + (coord_t'(mv.y) >>> 1);
    region.width = 7'(REGION_WIDTH);
    region.height = rows;
    return region;
  endfunction

  typedef enum logic [3:0] {
    DECIDE_IDLE,
    DECIDE_RESPONSE,
    DECIDE_EXCESS,
    DECIDE_GAIN_SCALE,
    DECIDE_HALF_EXCESS,
    DECIDE_LIMIT,
    DECIDE_SCALE,
    DECIDE_CONFIDENCE,
    DECIDE_MODE,
    DECIDE_CHROMA,
    DECIDE_PUSH
  } decide_state_e;

  decide_state_e state;
  decide_entry_t head;
  decide_entry_t held;
  logic queue_empty;
  logic entry_pop;

  assign entry_pop = state == DECIDE_IDLE && !queue_empty;

  tsh_fifo #(
      .DEPTH(DECIDE_QUEUE_DEPTH),
      .WIDTH($bits(decide_entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in_push),
      .push_data(in_entry),
      .full     (in_full),
      .pop      (entry_pop),
      .pop_data (head),
      .empty    (queue_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // search result and confidence
  mv_t result_mv;
  cost_t result_cost;
  sad_t result_reference;
  sad_t result_step_sad;
  sad_t result_sad;
  sad_t result_zero_sad;
  logic result_zero_sad_valid;
  logic result_error;
  sad_t excess;
  sad_t reference_excess;
  sad_t step_excess;
  sad_t zero_excess;
  logic [ACTIVITY_SUM_BITS-1:0] noise_activity;
  logic [ACTIVITY_SUM_BITS-1:0] detail;
  logic [REFERENCE_BITS-1:0] reference_scaled;
  logic [STEP_BITS-1:0] step_scaled;
  logic [DETAIL_BITS-1:0] detail_scaled;
  logic [GATE_BITS-1:0] gate_scaled;
  sad_t half_excess;
  sad_t step_half_excess;
  sad_t detail_half_excess;
  logic reference_limits;
  logic step_limits;
  logic detail_limits;
  logic step_below;
  logic detail_below;
  logic detail_below_step;
  sad_t limited_excess;
  sad_t scale_operand;
  logic [PRODUCT_BITS-CONFIDENCE_SHIFT-1:0] scaled;
  logic [PRODUCT_BITS-CONFIDENCE_SHIFT-1:0] gain_penalty;
  logic [PRODUCT_BITS-CONFIDENCE_SHIFT-1:0] zero_penalty;
  logic [PRODUCT_BITS-CONFIDENCE_SHIFT-1:0] penalty;
  logic [7:0] gain_confidence;
  logic [7:0] zero_gain_confidence;
  logic [7:0] confidence;
  logic half_pel;

  logic [EXPECTED_BITS-1:0] expected;

  // result queue
  typedef struct packed {
    mv_t   mv;
    cost_t cost;
    sad_t  reference_sad;
    sad_t  step_sad;
    sad_t  sad;
    sad_t  zero_sad;
    logic  zero_sad_valid;
    logic  error;
  } result_t;

  result_t result_in;
  result_t result_head;
  logic result_full;
  logic result_empty;
  logic result_pop;

  assign result_in = '{
          mv: rsp_mv,
          cost: rsp_cost,
          reference_sad: rsp_reference,
          step_sad: rsp_step_sad,
          sad: rsp_sad,
          zero_sad: rsp_zero_sad,
          zero_sad_valid: rsp_zero_valid,
          error: rsp_error
      };
  assign rsp_ready = !result_full;
  assign result_pop = state == DECIDE_RESPONSE && !result_empty;

  tsh_fifo #(
      .DEPTH(RESULT_QUEUE_DEPTH),
      .WIDTH($bits(result_t))
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rsp_valid && !result_full),
      .push_data(result_in),
      .full     (result_full),
      .pop      (result_pop),
      .pop_data (result_head),
      .empty    (result_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );
  assign expected = (EXPECTED_BITS'(held.sigma) << 3) + EXPECTED_BITS'(held.sigma);
  assign noise_activity = ACTIVITY_SUM_BITS'(held.sigma) * ACTIVITY_SUM_BITS'(DETAIL_NOISE_SIGMAS);
  assign half_pel = result_mv.x[0] || result_mv.y[0];

  // smallest of x, 4u, 4w and 4v, where w and v count only for a block given a valid peak,
  // and v only where x is at most 29/32 of g
  assign reference_limits = {half_excess, 2'b00} < (SAD_BITS + 2)'(excess);
  assign step_limits = held.info.gave_peak && {step_half_excess, 2'b00} < (SAD_BITS + 2)'(excess);
  assign detail_limits = held.info.gave_peak && GATE_BITS'(excess) <= (gate_scaled >> GATE_SHIFT) &&
      {detail_half_excess, 2'b00} < (SAD_BITS + 2)'(excess);
  assign step_below = step_half_excess < half_excess;
  assign detail_below = detail_half_excess < half_excess;
  assign detail_below_step = detail_half_excess < step_half_excess;

  // one multiplier scales the plain excess, the zero excess, then the limited one
  always_comb begin
    case (state)
      DECIDE_GAIN_SCALE: scale_operand = excess;
      DECIDE_HALF_EXCESS: scale_operand = zero_excess;
      default: scale_operand = limited_excess;
    endcase
  end
  assign scaled = (PRODUCT_BITS-CONFIDENCE_SHIFT)'((PRODUCT_BITS'(scale_operand) *
      PRODUCT_BITS'(cfg[held.info.tag].conf_gain)) >> CONFIDENCE_SHIFT);

  always_ff @(posedge clk) begin
    if (entry_pop) begin
      held <= head;
    end
    if (result_pop) begin
      result_mv <= result_head.mv;
      result_cost <= result_head.cost;
      result_reference <= result_head.reference_sad;
      result_step_sad <= result_head.step_sad;
      result_sad <= result_head.sad;
      result_zero_sad <= result_head.zero_sad;
      result_zero_sad_valid <= result_head.zero_sad_valid;
      result_error <= result_head.error;
    end
    if (state == DECIDE_EXCESS) begin
      excess <= (result_sad > SAD_BITS'(expected)) ? result_sad - SAD_BITS'(expected) : '0;
      reference_excess <= (result_reference > SAD_BITS'(expected)) ?
          result_reference - SAD_BITS'(expected) : '0;
      step_excess <= (result_step_sad > SAD_BITS'(expected)) ?
          result_step_sad - SAD_BITS'(expected) : '0;
      zero_excess <= (result_zero_sad > SAD_BITS'(expected)) ?
          result_zero_sad - SAD_BITS'(expected) : '0;
      detail <= (held.activity_sum > noise_activity) ? held.activity_sum - noise_activity : '0;
    end
    if (state == DECIDE_GAIN_SCALE) begin
      gain_penalty <= scaled;
      reference_scaled <= (REFERENCE_BITS'(reference_excess) << 3) +
          REFERENCE_BITS'(reference_excess);
      step_scaled <= STEP_BITS'(step_excess) * STEP_BITS'(STEP_EXCESS_FACTOR);
      detail_scaled <= DETAIL_BITS'(detail) * DETAIL_BITS'(DETAIL_FACTOR);
      gate_scaled <= GATE_BITS'(step_excess) * GATE_BITS'(DETAIL_GATE);
    end
    if (state == DECIDE_HALF_EXCESS) begin
      half_excess <= (REFERENCE_BITS'(excess) > (reference_scaled >> 4)) ?
          SAD_BITS'(REFERENCE_BITS'(excess) - (reference_scaled >> 4)) : '0;
      step_half_excess <= (STEP_BITS'(excess) > (step_scaled >> 4)) ?
          SAD_BITS'(STEP_BITS'(excess) - (step_scaled >> 4)) : '0;
      detail_half_excess <= (DETAIL_BITS'(excess) > (detail_scaled >> DETAIL_SHIFT)) ?
          SAD_BITS'(DETAIL_BITS'(excess) - (detail_scaled >> DETAIL_SHIFT)) : '0;
      gain_confidence <= 8'd255 - ((gain_penalty > 255) ? 8'd255 : gain_penalty[7:0]);
      zero_penalty <= scaled;
    end
    if (state == DECIDE_LIMIT) begin
      // an unknown zero SAD is never trusted
      zero_gain_confidence <= !result_zero_sad_valid ? '0 :
          8'd255 - ((zero_penalty > 255) ? 8'd255 : zero_penalty[7:0]);
      if (!half_pel) begin
        limited_excess <= excess;
      end else if (detail_limits && (detail_below || !reference_limits) &&
                   (detail_below_step || !step_limits)) begin
        limited_excess <= SAD_BITS'({detail_half_excess, 2'b00});
      end else if (step_limits && (step_below || !reference_limits)) begin
        limited_excess <= SAD_BITS'({step_half_excess, 2'b00});
      end else if (reference_limits) begin
        limited_excess <= SAD_BITS'({half_excess, 2'b00});
      end else begin
        limited_excess <= excess;
      end
    end
    if (state == DECIDE_SCALE) begin
      penalty <= scaled;
    end
    if (state == DECIDE_CONFIDENCE) begin
      confidence <= 8'd255 - ((penalty > 255) ? 8'd255 : penalty[7:0]);
    end
  end

  // mode and record
  block_mode_e mode;
  block_record_t record;
  logic low_confidence;
  logic moved;
  logic searched_clean;

  assign low_confidence = confidence < CONFIDENCE_LOW;
  assign moved = result_mv != '0;
  assign searched_clean = held.info.searched && !result_error;

  always_comb begin
    record = '0;
    record.tag = held.info.tag;
    record.row = held.info.row;
    record.col = held.info.col;
    record.error = held.failed || (held.info.searched && result_error);
    if (searched_clean) begin
      record.mv = result_mv;
      record.valid = 1'b1;
      record.fallback = mode == MODE_FALLBACK;
      record.confidence = confidence;
      record.gain_confidence = gain_confidence;
      record.zero_gain_confidence = zero_gain_confidence;
      record.cost = result_cost;
      record.sad = result_sad;
      record.zero_sad = result_zero_sad;
      record.zero_sad_valid = result_zero_sad_valid;
      record.zero_test = held.zero_test;
      record.mean_luma = held.mean_luma;
      record.activity = held.activity;
    end
  end

  always_comb begin
    if (!searched_clean) begin
      mode = MODE_PASS;
    end else if (low_confidence && moved && held.zero_admit) begin
      mode = MODE_FALLBACK;
    end else if (low_confidence) begin
      mode = MODE_PASS;
    end else begin
      mode = MODE_FILTER;
    end
  end

  // jobs and left seam block
  job_t job;
  logic job_full;
  logic job_empty;
  job_t job_head;
  logic left_usable;
  logic frame_end_wait;
  logic [CHROMA_REGIONS-1:0] remaining;
  region_t regions[CHROMA_REGIONS];
  logic [CHROMA_REGIONS-1:0] next_region;
  logic [REGION_INDEX_BITS-1:0] next_index;

  assign frame_end_wait = held.info.row_end && !close_valid;
  assign close_pop = state == DECIDE_MODE && held.info.row_end && close_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DECIDE_IDLE;
      left_usable <= 1'b0;
      remaining <= '0;
      pin_chroma.valid <= 1'b0;
    end else begin
      case (state)
        DECIDE_IDLE: begin
          if (entry_pop) begin
            state <= head.info.searched ? DECIDE_RESPONSE : DECIDE_MODE;
          end
        end
        DECIDE_RESPONSE: begin
          if (result_pop) begin
            state <= DECIDE_EXCESS;
          end
        end
        DECIDE_EXCESS: state <= DECIDE_GAIN_SCALE;
        DECIDE_GAIN_SCALE: state <= DECIDE_HALF_EXCESS;
        DECIDE_HALF_EXCESS: state <= DECIDE_LIMIT;
        DECIDE_LIMIT: state <= DECIDE_SCALE;
        DECIDE_SCALE: state <= DECIDE_CONFIDENCE;
        DECIDE_CONFIDENCE: state <= DECIDE_MODE;
        DECIDE_MODE: begin
          if (!frame_end_wait) begin
            state <= DECIDE_CHROMA;
            remaining[MC_REGION] <= mode != MODE_PASS;
            remaining[SEAM_REGION] <= mode != MODE_PASS && held.above_usable;
            remaining[ZERO_REGION] <= mode == MODE_FALLBACK;
          end
        end
        DECIDE_CHROMA: begin
          if (!pin_chroma.valid || pin_chroma.ready) begin
            pin_chroma.valid <= remaining != '0;
            remaining <= remaining & ~next_region;
            if (remaining == '0) begin
              state <= DECIDE_PUSH;
            end
          end
        end
        DECIDE_PUSH: begin
          if (!job_full) begin
            state <= DECIDE_IDLE;
            left_usable <= job.mode != MODE_PASS;
          end
        end
        default: state <= DECIDE_IDLE;
      endcase
    end
  end

  // lookups: mc, seam, zero

  always_comb begin
    next_region = '0;
    next_index  = '0;
    for (int k = CHROMA_REGIONS - 1; k >= 0; k--) begin
      if (remaining[k]) begin
        next_index = REGION_INDEX_BITS'(k);
      end
    end
    next_region[next_index] = remaining[next_index];
  end

  always_ff @(posedge clk) begin
    if (state == DECIDE_MODE && !frame_end_wait) begin
      regions[MC_REGION] <= chroma_region(
          record.mv, block_x(held.info.col), block_y(held.info.row), 5'(2 * REGION_HEIGHT)
      );
      regions[SEAM_REGION] <= chroma_region(
          held.above_mv, block_x(held.info.col), block_y(held.info.row), 5'(REGION_HEIGHT)
      );
      regions[ZERO_REGION] <= chroma_region(
          '0, block_x(held.info.col), block_y(held.info.row), 5'(2 * REGION_HEIGHT)
      );
      job <= '{
          seq: held.info.index[BLOCK_SEQ_BITS-1:0],
          mode: mode,
          record: record,
          lines: held.info.lines,
          last_row: held.info.last_row,
          row_end: held.info.row_end,
          frame_end: held.info.row_end && close_frame_end,
          reads: mode != MODE_PASS,
          mv_above: held.above_mv,
          above_usable: held.above_usable,
          left_usable: held.info.col != '0 && left_usable,
          gave_peak: held.info.gave_peak
      };
    end
    if (state == DECIDE_CHROMA && (!pin_chroma.valid || pin_chroma.ready) && remaining != '0) begin
      pin_chroma.seq <= job.seq;
      pin_chroma.x <= regions[next_index].x;
      pin_chroma.y <= regions[next_index].y;
      pin_chroma.width <= regions[next_index].width;
      pin_chroma.height <= regions[next_index].height;
    end
  end

  tsh_fifo #(
      .DEPTH(JOB_QUEUE_DEPTH),
      .WIDTH($bits(job_t))
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (state == DECIDE_PUSH && !job_full),
      .push_data(job),
      .full     (job_full),
      .pop      (jobs.valid && jobs.ready),
      .pop_data (job_head),
      .empty    (job_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign jobs.valid = !job_empty;
  assign jobs.seq = job_head.seq;
  assign jobs.mode = job_head.mode;
  assign jobs.record = job_head.record;
  assign jobs.lines = job_head.lines;
  assign jobs.last_row = job_head.last_row;
  assign jobs.row_end = job_head.row_end;
  assign jobs.frame_end = job_head.frame_end;
  assign jobs.reads = job_head.reads;
  assign jobs.mv_above = job_head.mv_above;
  assign jobs.above_usable = job_head.above_usable;
  assign jobs.left_usable = job_head.left_usable;

  // peaks given per frame
  logic frame_peaks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_peaks <= 1'b0;
    end else if (jobs.valid && jobs.ready) begin
      frame_peaks <= !job_head.frame_end && (frame_peaks || job_head.gave_peak);
    end
  end

  assign frame_has_peaks = jobs.valid && (frame_peaks || job_head.gave_peak);
  assign peaks_tag = job_head.record.tag;

endmodule
