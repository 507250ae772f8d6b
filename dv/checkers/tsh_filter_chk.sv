module tsh_filter_chk
  import tsh_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH = 1920,
    localparam int unsigned LANES          = 4
) (
    input logic                       clk,
    input logic                       rst_n,
          tsh_ctx_if.unit             ctx,
          tsh_job_if.sink             jobs,
          tsh_pred_if.sink            pred,
          tsh_lb_status_if.processing lb_status,
          tsh_lb_port_if.client       lb,
          tsh_record_if.source        records,

    // output stage: lane inputs at issue and lane outputs ten clocks later
    input logic issue,
    input logic issue_fallback,
    input logic issue_half,
    input pixel_t lane_cur[LANES],
    input pixel_t lane_own[LANES],
    input pixel_t lane_zero[LANES],
    input logic [SAMPLE_BITS-1:0] lane_smooth[LANES],
    input logic [SAMPLE_BITS-1:0] lane_smooth_zero[LANES],
    input logic [7:0] issue_low,
    input logic [7:0] issue_span,
    input logic [15:0] lane_rho[LANES],
    input block_seq_t issue_seq,
    input ctx_tag_t issue_tag,
    input logic [7:0] issue_confidence,
    input logic [7:0] issue_zero_confidence,
    input logic out_valid,
    input pixel_t lane_out[LANES],

    // half-pel correction of each lane three clocks after issue
    input logic                             correction_valid,
    input logic                             correction_half,
    input logic [LANES*(SAMPLE_BITS+1)-1:0] correction,

    // luma gain after gating and chroma gain after the clamp
    input logic               luma_gain_valid,
    input logic [LANES*8-1:0] luma_gain,
    input logic               chroma_gain_valid,
    input logic [LANES*8-1:0] chroma_gain,

    // gate held by a filtered block without its noise scale table, and
    // frames leaving the filter
    input logic     table_wait,
    input ctx_tag_t table_wait_tag,
    input logic     release_valid,
    input ctx_tag_t release_tag
);

  localparam int unsigned LANE_STAGES = 10;
  localparam int unsigned JOB_RING = 16;
  localparam int unsigned JOB_RING_BITS = $clog2(JOB_RING);
  localparam logic [3:0] LAST_PRED_ROW = 4'(PRED_ROWS - 1);
  localparam logic [7:0] GAIN_ONE = 8'd128;
  localparam int unsigned TABLE_CLOCKS = 2 + NOISE_LUT_ENTRIES * 8;
  localparam int unsigned TABLE_WAIT_LIMIT = 2 * TABLE_CLOCKS;
  localparam int unsigned COMMIT_BITS = 8;
  localparam int unsigned DIFF_BITS = SAMPLE_BITS + 1;
  localparam int unsigned CORRECTION_STAGE = 2;
  localparam int unsigned GAIN_STAGE = 7;
  localparam int unsigned NORM_MAX = 4095;
  localparam int unsigned NORM_KNEE = 256;
  localparam int unsigned NORM_HIGH = 768;
  localparam int unsigned RAMP_MAX = 512;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic between(input sample_t value, input sample_t first,
                                   input sample_t second);
    return (first <= second) ? (value >= first && value <= second)
        : (value >= second && value <= first);
  endfunction

  function automatic logic convex(input pixel_t out, input pixel_t cur, input pixel_t p);
    return between(out.y, cur.y, p.y) && between(out.c, cur.c, p.c);
  endfunction

  logic job_take;
  logic pred_take;
  logic record_take;
  logic write_grant;

  assign job_take = jobs.valid && jobs.ready;
  assign pred_take = pred.valid && pred.ready;
  assign record_take = records.valid && records.ready;
  assign write_grant = lb.req_valid && lb.req_ready && lb.req_write;

  // reset state
  records_reset :
  assert property (disable iff (1'b0) !rst_n |=> !records.valid)
  else $error("records.valid after reset");

  line_buffer_reset :
  assert property (disable iff (1'b0) !rst_n |=> !lb.req_valid)
  else $error("line buffer request after reset");

  processed_reset :
  assert property (disable iff (1'b0) !rst_n |=> lb_status.processed == '0)
  else $error("processed %0d after reset", lb_status.processed);

  records_stable :
  assert property (records.valid && !records.ready |=> records.valid && $stable(records.record))
  else $error("record changed while held");

  // every output sample lies between the current sample and its prediction
  pixel_t cur_pipe[LANE_STAGES][LANES];
  pixel_t own_pipe[LANE_STAGES][LANES];
  pixel_t zero_pipe[LANE_STAGES][LANES];
  logic fallback_pipe[LANE_STAGES];

  always_ff @(posedge clk) begin
    cur_pipe[0]      <= lane_cur;
    own_pipe[0]      <= lane_own;
    zero_pipe[0]     <= lane_zero;
    fallback_pipe[0] <= issue_fallback;
    for (int stage = 1; stage < LANE_STAGES; stage++) begin
      cur_pipe[stage]      <= cur_pipe[stage-1];
      own_pipe[stage]      <= own_pipe[stage-1];
      zero_pipe[stage]     <= zero_pipe[stage-1];
      fallback_pipe[stage] <= fallback_pipe[stage-1];
    end
  end

  // the prediction each lane must use, and the gains it may see
  pixel_t mc_pipe[LANE_STAGES][LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mc_pipe[0][lane] <= (issue_fallback && lane_smooth_zero[lane] < lane_smooth[lane]) ?
          lane_zero[lane] : lane_own[lane];
    end
    for (int stage = 1; stage < LANE_STAGES; stage++) begin
      mc_pipe[stage] <= mc_pipe[stage-1];
    end
  end

  lane_gains_clamped :
  assert property (issue |-> issue_low <= GAIN_ONE && issue_span <= GAIN_ONE - issue_low)
  else $error("lane gains low %0d span %0d", issue_low, issue_span);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pixel_t cur;
    pixel_t own;
    pixel_t zero;
    logic   fallback;

    assign cur = cur_pipe[LANE_STAGES-1][lane];
    assign own = own_pipe[LANE_STAGES-1][lane];
    assign zero = zero_pipe[LANE_STAGES-1][lane];
    assign fallback = fallback_pipe[LANE_STAGES-1];

    output_convex :
    assert property (out_valid |-> convex(
        lane_out[lane], cur, own
    ) || (fallback && convex(
        lane_out[lane], cur, zero
    )))
    else
      $error(
          "lane %0d output y %0d c %0d outside cur (%0d, %0d) and p (%0d, %0d)",
          lane,
          lane_out[lane].y,
          lane_out[lane].c,
          cur.y,
          cur.c,
          own.y,
          own.c
      );

    output_between_cur_and_mc :
    assert property (out_valid |-> convex(lane_out[lane], cur, mc_pipe[LANE_STAGES-1][lane]))
    else
      $error(
          "lane %0d output y %0d c %0d outside cur (%0d, %0d) and mc (%0d, %0d)",
          lane,
          lane_out[lane].y,
          lane_out[lane].c,
          cur.y,
          cur.c,
          mc_pipe[LANE_STAGES-1][lane].y,
          mc_pipe[LANE_STAGES-1][lane].c
      );

    luma_gain_range :
    assert property (luma_gain_valid |-> luma_gain[lane*8+:8] <= GAIN_ONE)
    else $error("lane %0d luma k %0d", lane, luma_gain[lane*8+:8]);

    chroma_gain_range :
    assert property (chroma_gain_valid |-> chroma_gain[lane*8+:8] <= GAIN_ONE)
    else $error("lane %0d chroma k %0d", lane, chroma_gain[lane*8+:8]);
  end

  // gate confidences by block from the record, 255 for a FALLBACK block of a
  // window that passed the zero test
  localparam int unsigned SEQ_COUNT = 1 << BLOCK_SEQ_BITS;

  logic [7:0] own_confidence_of[SEQ_COUNT];
  logic [7:0] zero_confidence_of[SEQ_COUNT];
  logic gated_of[SEQ_COUNT];

  always_ff @(posedge clk) begin
    if (job_take) begin
      gated_of[jobs.seq] <= jobs.mode == MODE_FALLBACK && !jobs.record.zero_test;
      if (jobs.mode == MODE_FALLBACK && jobs.record.zero_test) begin
        own_confidence_of[jobs.seq]  <= 8'd255;
        zero_confidence_of[jobs.seq] <= 8'd255;
      end else begin
        own_confidence_of[jobs.seq]  <= jobs.record.gain_confidence;
        zero_confidence_of[jobs.seq] <= jobs.record.zero_gain_confidence;
      end
    end
  end

  descriptor_confidences :
  assert property (issue |-> issue_confidence == own_confidence_of[issue_seq]
      && issue_zero_confidence == zero_confidence_of[issue_seq])
  else
    $error(
        "block %0d issued with confidences %0d and %0d, record gives %0d and %0d",
        issue_seq,
        issue_confidence,
        issue_zero_confidence,
        own_confidence_of[issue_seq],
        zero_confidence_of[issue_seq]
    );

  // luma gain of each lane from the issue values: k(t) raised by the
  // confidence of the prediction the pixel takes
  function automatic int unsigned normalized(input logic [SAMPLE_BITS-1:0] smooth,
                                             input logic [15:0] rho);
    int unsigned scaled;
    scaled = (int'(smooth) * int'(rho)) >> 8;
    return (scaled > NORM_MAX) ? NORM_MAX : scaled;
  endfunction

  function automatic int unsigned ramp(input int unsigned t, input int unsigned low,
                                       input int unsigned high);
    int unsigned over;
    over = (t <= NORM_KNEE) ? 0 : (t - NORM_KNEE > RAMP_MAX) ? RAMP_MAX : t - NORM_KNEE;
    return low + (((high - low) * over) >> 9);
  endfunction

  function automatic logic [7:0] raised(input int unsigned gain, input logic [7:0] confidence);
    return 8'(gain + (((int'(GAIN_ONE) - gain) * (255 - int'(confidence))) >> 8));
  endfunction

  function automatic sample_t blend(input sample_t p, input sample_t cur, input int unsigned k);
    int difference;
    difference = int'(cur) - int'(p);
    return sample_t'(int'(p) + ((int'(k) * difference + 64) >>> 7));
  endfunction

  int unsigned frame_low;
  int unsigned frame_high;

  assign frame_low = (ctx.ctx[issue_tag].k_min > GAIN_ONE) ? GAIN_ONE : ctx.ctx[issue_tag].k_min;
  assign frame_high = (ctx.ctx[issue_tag].k_max > GAIN_ONE) ? GAIN_ONE :
      (ctx.ctx[issue_tag].k_max < frame_low) ? frame_low : ctx.ctx[issue_tag].k_max;

  logic [7:0] gain_pipe[LANE_STAGES][LANES];
  logic zero_side_pipe[LANE_STAGES][LANES];
  logic half_pipe[LANE_STAGES];
  logic [7:0] chroma_gain_pipe[LANE_STAGES];
  int unsigned lane_t[LANES];
  int unsigned lane_t_zero[LANES];
  logic [LANES-1:0] zero_side;
  logic [LANES-1:0] both_high;
  logic [LANES-1:0] zero_below;
  logic [LANES-1:0] own_below;
  logic [LANES-1:0] one_high;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_t[lane] = normalized(lane_smooth[lane], lane_rho[lane]);
      lane_t_zero[lane] = normalized(lane_smooth_zero[lane], lane_rho[lane]);
      zero_side[lane] = issue_fallback && lane_smooth_zero[lane] < lane_smooth[lane];
      both_high[lane] = issue_fallback && lane_t[lane] >= NORM_HIGH
          && lane_t_zero[lane] >= NORM_HIGH;
      zero_below[lane] = issue_fallback && !both_high[lane] && zero_side[lane];
      own_below[lane] = issue_fallback && !both_high[lane] && !zero_side[lane];
      one_high[lane] = issue_fallback
          && ((lane_t[lane] >= NORM_HIGH) != (lane_t_zero[lane] >= NORM_HIGH));
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (both_high[lane]) begin
        gain_pipe[0][lane] <= GAIN_ONE;
      end else if (zero_side[lane]) begin
        gain_pipe[0][lane] <=
            raised(ramp(lane_t_zero[lane], frame_low, frame_high), zero_confidence_of[issue_seq]);
      end else begin
        gain_pipe[0][lane] <=
            raised(ramp(lane_t[lane], frame_low, frame_high), own_confidence_of[issue_seq]);
      end
      zero_side_pipe[0][lane] <= zero_side[lane];
    end
    half_pipe[0] <= issue_half;
    chroma_gain_pipe[0] <= ctx.ctx[issue_tag].chroma_gain;
    for (int stage = 1; stage < LANE_STAGES; stage++) begin
      gain_pipe[stage] <= gain_pipe[stage-1];
      zero_side_pipe[stage] <= zero_side_pipe[stage-1];
      half_pipe[stage] <= half_pipe[stage-1];
      chroma_gain_pipe[stage] <= chroma_gain_pipe[stage-1];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_gain
    int unsigned chroma_k;
    pixel_t expected;

    luma_gain_model :
    assert property (luma_gain_valid |-> luma_gain[lane*8+:8] == gain_pipe[GAIN_STAGE-1][lane])
    else
      $error(
          "lane %0d luma k %0d, expected %0d on the %s side",
          lane,
          luma_gain[lane*8+:8],
          gain_pipe[GAIN_STAGE-1][lane],
          zero_side_pipe[GAIN_STAGE-1][lane] ? "zero" : "own"
      );

    // half-pel blocks move the luma prediction, which correction_range covers
    assign chroma_k = ((int'(gain_pipe[LANE_STAGES-1][lane])
        * int'(chroma_gain_pipe[LANE_STAGES-1])) >> 6 > GAIN_ONE) ? GAIN_ONE
        : (int'(gain_pipe[LANE_STAGES-1][lane]) * int'(chroma_gain_pipe[LANE_STAGES-1])) >> 6;
    assign expected.y = blend(
        mc_pipe[LANE_STAGES-1][lane].y,
        cur_pipe[LANE_STAGES-1][lane].y,
        gain_pipe[LANE_STAGES-1][lane]
    );
    assign expected.c = blend(
        mc_pipe[LANE_STAGES-1][lane].c, cur_pipe[LANE_STAGES-1][lane].c, chroma_k
    );

    output_model :
    assert property (out_valid && !half_pipe[LANE_STAGES-1] |-> lane_out[lane] == expected)
    else
      $error(
          "lane %0d output y %0d c %0d, expected y %0d c %0d",
          lane,
          lane_out[lane].y,
          lane_out[lane].c,
          expected.y,
          expected.c
      );
  end

  // gated FALLBACK blocks, and both predictions below the bound in one block
  logic block_seen;
  block_seq_t block_seq;
  logic block_zero_below;
  logic block_own_below;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_seen <= 1'b0;
    end else if (issue) begin
      block_seen <= 1'b1;
      block_seq  <= issue_seq;
      if (!block_seen || issue_seq != block_seq) begin
        block_zero_below <= zero_below != '0;
        block_own_below  <= own_below != '0;
      end else begin
        block_zero_below <= block_zero_below || zero_below != '0;
        block_own_below  <= block_own_below || own_below != '0;
      end
    end
  end

  gated_confidences_differ :
  cover property (issue && gated_of[issue_seq] && issue_confidence != issue_zero_confidence);

  gated_zero_confidence_inside :
  cover property (issue && gated_of[issue_seq] && issue_zero_confidence != '0
      && issue_zero_confidence != 8'd255);

  plain_fallback :
  cover property (issue && issue_fallback && !gated_of[issue_seq]);

  zero_and_own_below_bound :
  cover property (issue && gated_of[issue_seq] && block_seen && issue_seq == block_seq
      && (block_zero_below || zero_below != '0) && (block_own_below || own_below != '0));

  one_error_high :
  cover property (issue && gated_of[issue_seq] && one_high != '0);

  issue_known :
  assert property (issue |-> !$isunknown({issue_fallback, issue_half}))
  else $error("issue with an unknown mode");

  half_only_filter :
  assert property (issue && issue_half |-> !issue_fallback)
  else $error("half-pel correction in a FALLBACK block");

  // the correction lies between 0 and cur - M, and is zero outside half-pel blocks
  for (genvar lane = 0; lane < LANES; lane++) begin : g_correction
    logic signed [DIFF_BITS-1:0] amount;
    logic signed [DIFF_BITS-1:0] error;

    assign amount = correction[lane*DIFF_BITS+:DIFF_BITS];
    assign error = $signed(
        {1'b0, cur_pipe[CORRECTION_STAGE][lane].y}
    ) - $signed(
        {1'b0, own_pipe[CORRECTION_STAGE][lane].y}
    );

    correction_range :
    assert property (correction_valid |-> (error >= 0 ? (amount >= 0 && amount <= error)
        : (amount <= 0 && amount >= error)) && (correction_half || amount == 0))
    else $error("lane %0d correction %0d against cur - M %0d", lane, amount, error);
  end

  // processed counts whole block rows, never falls and never passes written
  line_seq_t processed_past;
  line_seq_t processed_step;
  line_seq_t ahead;
  lb_slot_t  row_slot_past;
  lb_slot_t  row_slot;

  assign processed_step = lb_status.processed - processed_past;
  assign ahead = lb_status.written - lb_status.processed;

  // Slot of line processed, stepped in the clock in which processed moves. A
  // write-back can be granted in that clock, and its offset must be taken from
  // the same block row as the span it is compared with.
  assign row_slot = lb_slot_t'((32'(row_slot_past) + 32'(processed_step)) % LB_LINES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      processed_past <= '0;
      row_slot_past  <= '0;
    end else begin
      processed_past <= lb_status.processed;
      row_slot_past  <= row_slot;
    end
  end

  processed_monotonic :
  assert property (processed_step <= line_seq_t'(BLOCK_HEIGHT))
  else $error("processed moved from %0d to %0d", processed_past, lb_status.processed);

  processed_behind_written :
  assert property (!ahead[LINE_SEQ_BITS-1])
  else $error("processed %0d ahead of written %0d", lb_status.processed, lb_status.written);

  // write-back lands in a block row whose jobs have arrived and whose lines
  // are not yet processed
  line_seq_t job_base;
  logic row_open;
  logic [3:0] open_lines;
  lb_slot_t write_offset;
  line_seq_t open_span;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_base   <= '0;
      row_open   <= 1'b0;
      open_lines <= '0;
    end else if (job_take) begin
      if (jobs.row_end) begin
        job_base <= job_base + line_seq_t'(jobs.lines);
        row_open <= 1'b0;
      end else begin
        row_open   <= 1'b1;
        open_lines <= jobs.lines;
      end
    end
  end

  assign write_offset = lb_slot_t'((32'(lb.req_slot) + LB_LINES - 32'(row_slot)) % LB_LINES);
  assign open_span = job_base - lb_status.processed + (row_open ? line_seq_t'(open_lines) : '0);

  write_in_block_row :
  assert property (write_grant |-> line_seq_t'(write_offset) < open_span
      && line_seq_t'(write_offset) < ahead)
  else $error("write-back to slot %0d outside the block rows being filtered", lb.req_slot);

  logic row_edge_grant;
  assign row_edge_grant = write_grant && processed_step != '0;

  row_edge_write :
  cover property (row_edge_grant);

  // row edge write-backs counted for the tests' reports
  int unsigned row_edge_writes;
  int unsigned row_edge_last_row_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_edge_writes          <= 0;
      row_edge_last_row_writes <= 0;
    end else if (row_edge_grant) begin
      row_edge_writes <= row_edge_writes + 1;
      if (open_span <= line_seq_t'(BLOCK_HEIGHT)) begin
        row_edge_last_row_writes <= row_edge_last_row_writes + 1;
      end
    end
  end

  write_in_line :
  assert property (write_grant |-> 32'(lb.req_col) < MAX_LINE_WIDTH / BLOCK_WIDTH
      && (dim_t'(lb.req_col) << 4) < ctx.ctx[lb_status.meta[lb.req_slot].tag].width)
  else $error("write-back to word %0d beyond the line", lb.req_col);

  // jobs in block order; records of frames with EN set leave in the same order
  logic job_seen;
  block_seq_t last_job;
  block_record_t record_ring[JOB_RING];
  logic [JOB_RING_BITS:0] record_write;
  logic [JOB_RING_BITS:0] record_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_seen     <= 1'b0;
      last_job     <= '0;
      record_write <= '0;
      record_read  <= '0;
    end else begin
      if (job_take) begin
        job_seen <= 1'b1;
        last_job <= jobs.seq;
        if (ctx.ctx[jobs.record.tag].en) begin
          record_ring[JOB_RING_BITS'(record_write)] <= jobs.record;
          record_write <= record_write + 1'b1;
        end
      end
      if (record_take) begin
        record_read <= record_read + 1'b1;
      end
    end
  end

  jobs_in_order :
  assert property (job_take && job_seen |-> jobs.seq == last_job + 1'b1)
  else $error("job %0d after %0d", jobs.seq, last_job);

  record_of_job :
  assert property (record_take |-> record_read != record_write
      && records.record == record_ring[JOB_RING_BITS'(record_read)])
  else $error("record of block (%0d, %0d) out of order", records.record.col, records.record.row);

  // prediction rows only for blocks that read, in block and row order
  block_seq_t pred_ring[JOB_RING];
  logic fallback_ring[JOB_RING];
  logic [JOB_RING_BITS:0] pred_write;
  logic [JOB_RING_BITS:0] pred_read;
  logic [3:0] pred_row;
  logic pred_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_write <= '0;
      pred_read  <= '0;
      pred_row   <= '0;
      pred_zero  <= 1'b0;
    end else begin
      if (job_take && jobs.reads && jobs.mode != MODE_PASS) begin
        pred_ring[JOB_RING_BITS'(pred_write)]     <= jobs.seq;
        fallback_ring[JOB_RING_BITS'(pred_write)] <= jobs.mode == MODE_FALLBACK;
        pred_write                                <= pred_write + 1'b1;
      end
      if (pred_take) begin
        if (pred.last) begin
          pred_read <= pred_read + 1'b1;
          pred_row  <= '0;
          pred_zero <= 1'b0;
        end else begin
          pred_row  <= (pred.row == LAST_PRED_ROW) ? '0 : pred.row + 1'b1;
          pred_zero <= pred_zero || pred.row == LAST_PRED_ROW;
        end
      end
    end
  end

  pred_for_its_block :
  assert property (pred_take |-> pred_read != pred_write
      && pred.seq == pred_ring[JOB_RING_BITS'(pred_read)] && pred.row == pred_row
      && pred.zero == pred_zero
      && pred.last == (pred.row == LAST_PRED_ROW && (pred_zero
      || !fallback_ring[JOB_RING_BITS'(pred_read)])))
  else $error("pred row %0d zero %0b of block %0d not expected", pred.row, pred.zero, pred.seq);

  // once every older frame has left the filter, nothing but the divider itself
  // may delay the table of the frame at the gate
  logic [CTX_DEPTH-1:0] live_seen;
  logic [CTX_DEPTH-1:0] live_rise;
  logic [CTX_DEPTH-1:0] in_filter_past;
  logic [CTX_DEPTH-1:0] in_filter;
  logic [COMMIT_BITS-1:0] commit_count;
  logic [COMMIT_BITS-1:0] commit_order_past[CTX_DEPTH];
  logic [COMMIT_BITS-1:0] commit_order[CTX_DEPTH];
  logic older_in_filter;
  logic [$clog2(TABLE_WAIT_LIMIT + 1)-1:0] table_wait_clocks;

  assign live_rise = ctx.live & ~live_seen;

  // a commit or a release counts from its own clock, as table_wait does
  always_comb begin
    for (int tag = 0; tag < CTX_DEPTH; tag++) begin
      in_filter[tag] = live_rise[tag] || (in_filter_past[tag]
          && !(release_valid && release_tag == ctx_tag_t'(tag)));
      commit_order[tag] = live_rise[tag] ? commit_count : commit_order_past[tag];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_seen      <= '0;
      in_filter_past <= '0;
      commit_count   <= '0;
    end else begin
      live_seen         <= ctx.live;
      in_filter_past    <= in_filter;
      commit_order_past <= commit_order;
      if (live_rise != '0) begin
        commit_count <= commit_count + 1'b1;
      end
    end
  end

  always_comb begin
    older_in_filter = 1'b0;
    for (int tag = 0; tag < CTX_DEPTH; tag++) begin
      logic [COMMIT_BITS-1:0] age;
      age = commit_order[table_wait_tag] - commit_order[tag];
      if (in_filter[tag] && ctx_tag_t'(tag) != table_wait_tag && age != '0
          && !age[COMMIT_BITS-1]) begin
        older_in_filter = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_wait_clocks <= '0;
    end else if (table_wait && !older_in_filter) begin
      if (32'(table_wait_clocks) < TABLE_WAIT_LIMIT) begin
        table_wait_clocks <= table_wait_clocks + 1'b1;
      end
    end else begin
      table_wait_clocks <= '0;
    end
  end

  table_progress :
  assert property (32'(table_wait_clocks) < TABLE_WAIT_LIMIT)
  else
    $error(
        "frame of tag %0d waited %0d clocks for its noise scale table",
        table_wait_tag,
        TABLE_WAIT_LIMIT
    );

endmodule
