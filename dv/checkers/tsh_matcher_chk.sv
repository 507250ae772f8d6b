module tsh_matcher_chk
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920,
    localparam int unsigned ACTIVITY_SUM_BITS = 20
) (
    input logic clk,
    input logic rst_n,
    tsh_ctx_if.unit ctx,
    tsh_lb_port_if.client lb,
    tsh_axi_rd_if.client vec_rd,
    tsh_peak_if.matcher peaks,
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
    input logic frame_has_peaks,
    input ctx_tag_t peaks_tag,
    input logic gather_take,
    input logic gather_searched,
    input logic gather_zero_kept,
    input logic gather_window_admit,
    input logic gather_zero_test,

    // job entering the decision queue, with the sigma and activity sum of its block
    input logic decide_push,
    input block_record_t decide_record,
    input logic [NOISE_SIGMA_BITS-1:0] decide_sigma,
    input logic [ACTIVITY_SUM_BITS-1:0] decide_activity_sum,
    input block_seq_t decide_seq,
    input logic decide_gave_peak
);

  localparam int unsigned SEQ_COUNT = 1 << BLOCK_SEQ_BITS;
  localparam int unsigned HALF_SEQ = SEQ_COUNT / 2;
  localparam int unsigned MAX_BLOCK_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;

  // weights of the half-pel terms and the detail gate, in 32nds
  localparam int unsigned REFERENCE_FACTOR = 18;
  localparam int unsigned STEP_FACTOR = 12;
  localparam int unsigned DETAIL_FACTOR = 13;
  localparam int unsigned DETAIL_GATE = 29;
  localparam int unsigned DETAIL_NOISE_SIGMAS = 16;
  localparam int unsigned ACTIVITY_SUM_MAX = 950_040;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic mv_in_range(input mv_t mv);
    int x;
    int y;
    x = int'($signed(mv.x));
    y = int'($signed(mv.y));
    return x <= MV_X_LIMIT && x >= -MV_X_LIMIT && y <= MV_Y_LIMIT && y >= -MV_Y_LIMIT;
  endfunction

  // seq is at or after the reference, in wrapping order
  logic job_take;
  logic final_take;
  logic request_take;
  logic result_take;
  logic luma_take;
  logic chroma_take;

  assign job_take = jobs.valid && jobs.ready;
  assign final_take = final_jobs.valid && final_jobs.ready;
  assign request_take = search.req_valid && search.req_ready;
  assign result_take = search.rsp_valid && search.rsp_ready;
  assign luma_take = pin_luma.valid && pin_luma.ready;
  assign chroma_take = pin_chroma.valid && pin_chroma.ready;

  // reset
  property p_quiet_after_reset(signal);
    !rst_n |=> !signal;
  endproperty

  a_job_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(jobs.valid));
  a_search_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(search.req_valid));
  a_luma_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(pin_luma.valid));
  a_chroma_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(pin_chroma.valid));
  a_vec_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(vec_rd.ar_valid));
  a_rotate_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(rotate.request));
  a_line_reset :
  assert property (disable iff (1'b0) p_quiet_after_reset(lb.req_valid));

  // held requests
  a_job_hold :
  assert property (jobs.valid && !jobs.ready |=> jobs.valid && $stable(
      jobs.seq
  ) && $stable(
      jobs.mode
  ) && $stable(
      jobs.record
  ) && $stable(
      jobs.lines
  ) && $stable(
      jobs.last_row
  ) && $stable(
      jobs.row_end
  ) && $stable(
      jobs.frame_end
  ) && $stable(
      jobs.reads
  ) && $stable(
      jobs.mv_above
  ) && $stable(
      jobs.above_usable
  ) && $stable(
      jobs.left_usable
  ));

  a_search_hold :
  assert property (search.req_valid && !search.req_ready |=> search.req_valid && $stable(
      search.req_seq
  ) && $stable(
      search.req_x
  ) && $stable(
      search.req_y
  ) && $stable(
      search.req_lambda
  ) && $stable(
      search.req_keep
  ) && $stable(
      search.req_candidates
  ) && $stable(
      search.req_predictor
  ) && $stable(
      search.req_luma
  ));

  a_luma_hold :
  assert property (pin_luma.valid && !pin_luma.ready |=> pin_luma.valid && $stable(
      pin_luma.seq
  ) && $stable(
      pin_luma.x
  ) && $stable(
      pin_luma.y
  ) && $stable(
      pin_luma.width
  ) && $stable(
      pin_luma.height
  ));

  a_chroma_hold :
  assert property (pin_chroma.valid && !pin_chroma.ready |=> pin_chroma.valid && $stable(
      pin_chroma.seq
  ) && $stable(
      pin_chroma.x
  ) && $stable(
      pin_chroma.y
  ) && $stable(
      pin_chroma.width
  ) && $stable(
      pin_chroma.height
  ));

  a_vec_hold :
  assert property (vec_rd.ar_valid && !vec_rd.ar_ready |=> vec_rd.ar_valid && $stable(
      vec_rd.ar_addr
  ) && $stable(
      vec_rd.ar_len
  ) && $stable(
      vec_rd.ar_tag
  ));

  a_rotate_hold :
  assert property (rotate.request && !rotate.done |=> rotate.request && $stable(
      rotate.tag
  ) && $stable(
      rotate.first_seq
  ));

  a_rotate_release :
  assert property (rotate.request && rotate.done |=> !rotate.request);

  // no lookup of any block while the cache is asked to rotate
  a_rotate_quiet :
  assert property (rotate.request |-> !pin_luma.valid);

  // line reads only
  a_line_read_only :
  assert property (lb.req_valid |-> !lb.req_write && 32'(lb.req_slot) < LB_LINES &&
                   32'(lb.req_col) < MAX_BLOCK_COLS);

  // vector record bursts
  a_vec_burst :
  assert property (vec_rd.ar_valid |-> 32'(vec_rd.ar_len) < AXI_MAX_BURST &&
                   vec_rd.ar_addr[4:0] == '0 &&
                   32'(vec_rd.ar_addr[11:0]) + (32'(vec_rd.ar_len) + 1) * AXI_BEAT_BYTES <= 4096);

  // vector range
  logic candidates_in_range;

  always_comb begin
    candidates_in_range = mv_in_range(search.req_predictor);
    for (int k = 0; k < MAX_CANDIDATES; k++) begin
      if (search.req_keep[k] && !mv_in_range(search.req_candidates[k])) begin
        candidates_in_range = 1'b0;
      end
    end
  end

  a_candidates_in_range :
  assert property (search.req_valid |-> candidates_in_range && search.req_keep != '0 &&
                   search.req_candidates[0] == '0);
  a_job_mv_in_range :
  assert property (jobs.valid |-> mv_in_range(jobs.record.mv) && mv_in_range(jobs.mv_above));

  // kept candidates pairwise distinct
  logic candidates_distinct;
  logic candidates_adjacent;

  always_comb begin
    candidates_distinct = 1'b1;
    candidates_adjacent = 1'b0;
    for (int k = 0; k < MAX_CANDIDATES; k++) begin
      for (int earlier = 0; earlier < k; earlier++) begin
        int dx;
        int dy;
        dx = int'($signed(search.req_candidates[k].x)) -
            int'($signed(search.req_candidates[earlier].x));
        dy = int'($signed(search.req_candidates[k].y)) -
            int'($signed(search.req_candidates[earlier].y));
        if (search.req_keep[k] && search.req_keep[earlier]) begin
          if (dx == 0 && dy == 0) begin
            candidates_distinct = 1'b0;
          end
          if (dx >= -2 && dx <= 2 && dy >= -2 && dy <= 2) begin
            candidates_adjacent = 1'b1;
          end
        end
      end
    end
  end

  a_candidates_distinct :
  assert property (search.req_valid |-> candidates_distinct);

  // two kept candidates within one integer step of each other
  c_adjacent_kept :
  cover property (request_take && candidates_distinct && candidates_adjacent);

  // confidence and gain confidence
  logic job_half_pel;

  assign job_half_pel = jobs.record.mv.x[0] || jobs.record.mv.y[0];

  a_gain_confidence_bound :
  assert property (jobs.valid && jobs.record.valid |->
      jobs.record.gain_confidence <= jobs.record.confidence &&
      (job_half_pel || jobs.record.gain_confidence == jobs.record.confidence));
  a_confidence_mode :
  assert property (jobs.valid && jobs.record.valid |->
      (jobs.mode == MODE_FILTER) == (jobs.record.confidence >= 8'd128));
  a_zero_record_gain :
  assert property (jobs.valid && !jobs.record.valid |-> jobs.record.gain_confidence == '0);

  // zero gain confidence
  function automatic logic [7:0] gain_of_sad(input sad_t sad, input int unsigned expected,
                                             input logic [7:0] conf_gain);
    longint unsigned excess;
    longint unsigned penalty;
    excess  = (longint'(sad) > longint'(expected)) ? longint'(sad) - longint'(expected) : 0;
    penalty = (excess * longint'(conf_gain)) >> 10;
    return 8'(255 - ((penalty > 255) ? 255 : penalty));
  endfunction

  a_fallback_zero_sad :
  assert property (jobs.valid && jobs.mode == MODE_FALLBACK |-> jobs.record.zero_sad_valid);
  a_zero_gain_unknown :
  assert property (jobs.valid && !(jobs.record.valid && jobs.record.zero_sad_valid) |->
      jobs.record.zero_gain_confidence == '0);
  a_zero_gain_confidence :
  assert property (decide_push && decide_record.valid && decide_record.zero_sad_valid |->
      decide_record.zero_gain_confidence == gain_of_sad(
      decide_record.zero_sad, 9 * int'(decide_sigma), ctx.ctx[decide_record.tag].conf_gain
  ))
  else
    $error(
        "zero gain confidence %0d for zero SAD %0d at sigma %0d",
        decide_record.zero_gain_confidence,
        decide_record.zero_sad,
        decide_sigma
    );

  // half-pel confidence from the reference and step SADs of the result
  sad_t reference_sad_of[SEQ_COUNT];
  sad_t step_sad_of[SEQ_COUNT];

  always_ff @(posedge clk) begin
    if (result_take) begin
      reference_sad_of[search.rsp_seq] <= search.rsp_reference;
      step_sad_of[search.rsp_seq] <= search.rsp_step_sad;
    end
  end

  function automatic longint unsigned excess_of(input sad_t sad, input int unsigned expected);
    return (longint'(sad) > longint'(expected)) ? longint'(sad) - longint'(expected) : 0;
  endfunction

  // four times what x exceeds the scaled excess by, or x where that is larger
  function automatic longint unsigned half_pel_term(
      input longint unsigned x, input longint unsigned excess, input int unsigned weight);
    longint unsigned scaled;
    longint unsigned term;
    scaled = (excess * longint'(weight)) >> 5;
    term   = (x > scaled) ? 4 * (x - scaled) : 0;
    return (term < x) ? term : x;
  endfunction

  function automatic logic [7:0] confidence_of(input longint unsigned excess,
                                               input logic [7:0] conf_gain);
    longint unsigned penalty;
    penalty = (excess * longint'(conf_gain)) >> 10;
    return 8'(255 - ((penalty > 255) ? 255 : penalty));
  endfunction

  logic decide_half_pel;
  int unsigned decide_expected;
  logic [7:0] decide_conf_gain;
  longint unsigned plain_excess;
  longint unsigned reference_excess;
  longint unsigned step_excess;
  longint unsigned detail_noise;
  longint unsigned detail;
  longint unsigned reference_term;
  longint unsigned step_term;
  longint unsigned detail_term;
  logic detail_gate_open;
  longint unsigned model_excess;
  logic [7:0] model_confidence;
  logic [7:0] model_gain_confidence;

  always_comb begin
    decide_half_pel = decide_record.mv.x[0] || decide_record.mv.y[0];
    decide_expected = 9 * int'(decide_sigma);
    decide_conf_gain = ctx.ctx[decide_record.tag].conf_gain;
    plain_excess = excess_of(decide_record.sad, decide_expected);
    reference_excess = excess_of(reference_sad_of[decide_seq], decide_expected);
    step_excess = excess_of(step_sad_of[decide_seq], decide_expected);
    detail_noise = longint'(DETAIL_NOISE_SIGMAS) * longint'(decide_sigma);
    detail = (longint'(decide_activity_sum) > detail_noise) ?
        longint'(decide_activity_sum) - detail_noise : 0;
    reference_term = half_pel_term(plain_excess, reference_excess, REFERENCE_FACTOR);
    step_term = half_pel_term(plain_excess, step_excess, STEP_FACTOR);
    detail_term = half_pel_term(plain_excess, detail, DETAIL_FACTOR);
    detail_gate_open = plain_excess <= ((longint'(DETAIL_GATE) * step_excess) >> 5);
    model_excess = plain_excess;
    if (decide_half_pel) begin
      model_excess = reference_term;
      if (decide_gave_peak && step_term < model_excess) begin
        model_excess = step_term;
      end
      if (decide_gave_peak && detail_gate_open && detail_term < model_excess) begin
        model_excess = detail_term;
      end
    end
    model_confidence = confidence_of(model_excess, decide_conf_gain);
    model_gain_confidence = confidence_of(plain_excess, decide_conf_gain);
  end

  a_confidence :
  assert property (decide_push && decide_record.valid |->
      decide_record.confidence == model_confidence &&
      decide_record.gain_confidence == model_gain_confidence)
  else
    $error(
        "block %0d has confidences %0d and %0d, expected %0d and %0d",
        decide_seq,
        decide_record.confidence,
        decide_record.gain_confidence,
        model_confidence,
        model_gain_confidence
    );

  // activity sum within its full range, and saturated to 16 bits in the record
  a_activity_sum :
  assert property (decide_push && decide_record.valid |->
      32'(decide_activity_sum) <= ACTIVITY_SUM_MAX &&
      32'(decide_record.activity) == ((32'(decide_activity_sum) > 32'hffff) ?
                                      32'hffff : 32'(decide_activity_sum)))
  else
    $error(
        "block %0d has activity %0d for the activity sum %0d",
        decide_seq,
        decide_record.activity,
        decide_activity_sum
    );

  // blocks whose step or detail term lies below the reference term
  logic step_term_lower;
  logic step_term_decides;
  logic step_term_unused;
  logic detail_term_lower;
  logic detail_term_decides;
  logic detail_gate_closed;

  assign step_term_lower = decide_push && decide_record.valid && decide_half_pel &&
      step_term < reference_term;
  assign step_term_decides = step_term_lower && decide_gave_peak &&
      !(detail_gate_open && detail_term < step_term);
  assign step_term_unused = step_term_lower && !decide_gave_peak;
  assign detail_term_lower = decide_push && decide_record.valid && decide_half_pel &&
      decide_gave_peak && detail_term < reference_term && detail_term < step_term;
  assign detail_term_decides = detail_term_lower && detail_gate_open;
  assign detail_gate_closed = detail_term_lower && !detail_gate_open;

  // the step SAD sets the excess of a block given a valid peak
  c_step_term_decides :
  cover property (step_term_decides);

  // a block given no valid peak keeps the reference term that the step SAD would lower
  c_no_peak_reference_term :
  cover property (step_term_unused);

  // the detail of a block given a valid peak sets its excess
  c_detail_term_decides :
  cover property (detail_term_decides);

  // x above 29/32 of g keeps out a detail term below the other two
  c_detail_gate_closed :
  cover property (detail_gate_closed);

  // block order of jobs, searches and each lookup group
  //
  // Blocks without a search make no lookups, so a run of them can wrap the
  // sequence between two lookups. Each number is therefore widened against
  // the count of jobs taken, which is valid because every lookup and request
  // comes before its job and fewer than 128 blocks are in flight.
  int unsigned jobs_taken;
  block_seq_t next_job_seq;
  int unsigned last_search;
  int unsigned last_luma;
  int unsigned last_chroma;
  logic search_seen;
  logic luma_seen;
  logic chroma_seen;

  function automatic int unsigned widen(input block_seq_t seq, input int unsigned next_job);
    return next_job + 32'(block_seq_t'(seq - block_seq_t'(next_job)));
  endfunction

  function automatic logic pending_block(input block_seq_t seq, input int unsigned next_job);
    return widen(seq, next_job) - next_job < HALF_SEQ;
  endfunction

  assign next_job_seq = block_seq_t'(jobs_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_search <= 0;
      last_luma   <= 0;
      last_chroma <= 0;
      search_seen <= 1'b0;
      luma_seen   <= 1'b0;
      chroma_seen <= 1'b0;
    end else begin
      if (request_take) begin
        last_search <= widen(search.req_seq, jobs_taken);
        search_seen <= 1'b1;
      end
      if (luma_take) begin
        last_luma <= widen(pin_luma.seq, jobs_taken);
        luma_seen <= 1'b1;
      end
      if (chroma_take) begin
        last_chroma <= widen(pin_chroma.seq, jobs_taken);
        chroma_seen <= 1'b1;
      end
    end
  end

  a_job_order :
  assert property (jobs.valid |-> jobs.seq == next_job_seq);
  a_search_order :
  assert property (request_take |-> pending_block(
      search.req_seq, jobs_taken
  ) && (!search_seen || widen(
      search.req_seq, jobs_taken
  ) > last_search));
  a_luma_order :
  assert property (luma_take |-> pending_block(
      pin_luma.seq, jobs_taken
  ) && (!luma_seen || widen(
      pin_luma.seq, jobs_taken
  ) >= last_luma));
  a_chroma_order :
  assert property (chroma_take |-> pending_block(
      pin_chroma.seq, jobs_taken
  ) && (!chroma_seen || widen(
      pin_chroma.seq, jobs_taken
  ) >= last_chroma));

  // results return in request order
  block_seq_t outstanding[SEQ_COUNT];
  int unsigned requests_made;
  int unsigned results_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requests_made <= 0;
      results_taken <= 0;
    end else begin
      if (request_take) begin
        outstanding[requests_made%SEQ_COUNT] <= search.req_seq;
        requests_made <= requests_made + 1;
      end
      if (result_take) begin
        results_taken <= results_taken + 1;
      end
    end
  end

  a_result_in_order :
  assert property (result_take |-> results_taken != requests_made &&
                   search.rsp_seq == outstanding[results_taken%SEQ_COUNT]);

  // one record per block, in raster order within each frame
  logic frame_open;
  ctx_tag_t frame_tag;
  block_row_t expect_row;
  block_col_t expect_col;
  int unsigned frame_cols;
  int unsigned frame_rows;

  assign frame_cols = 32'(ctx.ctx[jobs.record.tag].width) / BLOCK_WIDTH;
  assign frame_rows = 32'(ctx.ctx[jobs.record.tag].height) / BLOCK_HEIGHT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      frame_tag  <= '0;
      expect_row <= '0;
      expect_col <= '0;
    end else if (job_take) begin
      frame_open <= !jobs.frame_end;
      frame_tag  <= jobs.record.tag;
      if (jobs.row_end) begin
        expect_row <= jobs.record.row + 1'b1;
        expect_col <= '0;
      end else begin
        expect_row <= jobs.record.row;
        expect_col <= jobs.record.col + 1'b1;
      end
      if (jobs.frame_end) begin
        expect_row <= '0;
        expect_col <= '0;
      end
    end
  end

  a_record_position :
  assert property (jobs.valid |-> jobs.record.row == expect_row && jobs.record.col == expect_col &&
                   (!frame_open || jobs.record.tag == frame_tag));
  a_row_end :
  assert property (jobs.valid |-> jobs.row_end == (32'(jobs.record.col) == frame_cols - 1));
  a_frame_end :
  assert property (jobs.valid && jobs.frame_end |-> jobs.row_end);
  a_last_row :
  assert property (jobs.valid |-> jobs.last_row == (32'(jobs.record.row) + 1 >= frame_rows));
  a_lines :
  assert property (jobs.valid |-> jobs.lines != '0 && 32'(jobs.lines) <= BLOCK_HEIGHT &&
                   (jobs.lines == 4'(BLOCK_HEIGHT) || jobs.frame_end || !jobs.row_end));
  a_reads_mode :
  assert property (jobs.valid |-> jobs.reads == (jobs.mode != MODE_PASS));
  a_left_usable :
  assert property (jobs.valid && jobs.record.col == '0 |-> !jobs.left_usable);
  a_above_usable :
  assert property (jobs.valid && jobs.record.row == '0 |-> !jobs.above_usable);

  // No block is searched before the final records of the blocks above it
  // are known. The block position is known from its job, so the count of
  // final records at the request is kept and compared when the job leaves.
  int unsigned finals_taken;
  int unsigned request_finals[SEQ_COUNT];
  logic [SEQ_COUNT-1:0] request_pending;
  coord_t request_x[SEQ_COUNT];
  coord_t request_y[SEQ_COUNT];
  int unsigned job_index;
  int unsigned above_right;
  logic job_searched;
  logic above_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_taken <= 0;
      finals_taken <= 0;
      request_pending <= '0;
    end else begin
      if (job_take) begin
        jobs_taken <= jobs_taken + 1;
        request_pending[jobs.seq] <= 1'b0;
      end
      if (final_take) begin
        finals_taken <= finals_taken + 1;
      end
      if (request_take) begin
        request_pending[search.req_seq] <= 1'b1;
        request_finals[search.req_seq] <= finals_taken;
        request_x[search.req_seq] <= search.req_x;
        request_y[search.req_seq] <= search.req_y;
      end
    end
  end

  assign job_index = jobs_taken;
  assign job_searched = request_pending[jobs.seq];
  assign above_right = job_index - frame_cols + ((32'(jobs.record.col) + 1 < frame_cols) ? 1 : 0);
  assign above_known = jobs.record.row == '0 || request_finals[jobs.seq] > above_right;

  a_search_after_above :
  assert property (job_take && job_searched |-> above_known);
  a_search_position :
  assert property (job_take && job_searched |->
                   request_x[jobs.seq] == coord_t'({jobs.record.col, 4'b0000}) &&
                   request_y[jobs.seq] == coord_t'({jobs.record.row, 3'b000}));

  // once a job of a frame has carried frame_has_peaks, every later job of the
  // frame carries it, and the tag is always that of the offered job
  logic peaks_seen;
  logic frame_marked;
  logic job_marked;

  assign job_marked = (jobs.record.row == '0 && jobs.record.col == '0) ?
      restart_next && restart_tag == jobs.record.tag : frame_marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peaks_seen   <= 1'b0;
      frame_marked <= 1'b0;
    end else if (job_take) begin
      peaks_seen   <= !jobs.frame_end && frame_has_peaks;
      frame_marked <= !jobs.frame_end && job_marked;
    end
  end

  a_peaks_tag :
  assert property (jobs.valid |-> peaks_tag == jobs.record.tag);
  a_peaks_held :
  assert property (jobs.valid && peaks_seen |-> frame_has_peaks);
  a_peaks_quiet :
  assert property (!jobs.valid |-> !frame_has_peaks);

  // A frame marked for restart when its first job leaves is neither searched
  // nor looked up, and every job of it is a pass job with a zero record.
  a_marked_pass :
  assert property (job_take && job_marked |-> !job_searched && jobs.mode == MODE_PASS &&
                   !jobs.record.valid && !jobs.record.error && jobs.record.mv == '0 &&
                   !jobs.above_usable && !jobs.left_usable);

  // A marked frame asks for no peaks and rotates nothing. Its predecessor has
  // left the matcher when it starts, so the mark is already set.
  a_marked_no_peaks :
  assert property (peaks.req_valid |-> !(restart_next && restart_tag == peaks.req_tag));
  a_marked_no_rotation :
  assert property (rotate.request |-> !(restart_next && restart_tag == rotate.tag));

  // Vector rows are read only for a frame whose predecessor was searched. A
  // searched frame starts after every job of the frame before it has left, so
  // the last completed frame is that predecessor.
  logic first_job;
  logic first_searched;
  logic open_searched;
  logic done_searched;

  assign first_job = jobs.record.row == '0 && jobs.record.col == '0;
  assign first_searched = ctx.ctx[jobs.record.tag].en && !ctx.ctx[jobs.record.tag].restart &&
      !job_marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_searched <= 1'b0;
      done_searched <= 1'b0;
    end else if (job_take) begin
      if (first_job) begin
        open_searched <= first_searched;
      end
      if (jobs.frame_end) begin
        done_searched <= first_job ? first_searched : open_searched;
      end
    end
  end

  a_vec_temporal :
  assert property (vec_rd.ar_valid |-> done_searched);

  // zero candidate admission
  a_fallback_zero_kept :
  assert property (gather_take && gather_window_admit |-> gather_searched && gather_zero_kept);

  c_rest_zero :
  cover property (gather_take && gather_searched && gather_zero_kept && !gather_window_admit);

  // a window that passed the zero test admits the fallback
  a_zero_test_admits :
  assert property (gather_take && gather_zero_test |-> gather_searched && gather_window_admit);

  // ref_done reports frames in order, so its tag only needs to be legal
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ref;
  assign unused_ref = ref_done ^ (^ref_done_tag);
  /* verilator lint_on UNUSEDSIGNAL */

  // search occupancy for the throughput report
  longint unsigned clocks;
  longint unsigned request_clock[SEQ_COUNT];
  longint unsigned latency_sum;
  longint unsigned latency_min;
  longint unsigned latency_max;
  longint unsigned latency_count;
  longint unsigned last_request_clock;
  longint unsigned interval_sum;
  longint unsigned interval_count;
  longint unsigned job_count;
  longint unsigned step_term_count;
  longint unsigned step_unused_count;
  longint unsigned detail_term_count;
  longint unsigned detail_gate_count;

  // luma lookups and kept candidates per searched block
  longint unsigned kept_sum;
  int unsigned kept_max;
  longint unsigned luma_lookups;
  longint unsigned luma_clocks;
  longint unsigned luma_blocks;
  int unsigned block_lookups;
  int unsigned block_clocks;
  int unsigned lookups_max;
  int unsigned lookup_clocks_max;
  block_seq_t lookup_seq;
  logic lookup_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_sum <= 0;
      kept_max <= 0;
      luma_lookups <= 0;
      luma_clocks <= 0;
      luma_blocks <= 0;
      block_lookups <= 0;
      block_clocks <= 0;
      lookups_max <= 0;
      lookup_clocks_max <= 0;
      lookup_open <= 1'b0;
    end else begin
      if (request_take) begin
        kept_sum <= kept_sum + longint'($countones(search.req_keep));
        if ($countones(search.req_keep) > kept_max) kept_max <= $countones(search.req_keep);
      end
      if (pin_luma.valid) begin
        int unsigned lookups;
        int unsigned lookup_clocks;
        lookups = (lookup_open && pin_luma.seq == lookup_seq) ? block_lookups : 0;
        lookup_clocks = (lookup_open && pin_luma.seq == lookup_seq) ? block_clocks : 0;
        lookups = lookups + 32'(luma_take);
        lookup_clocks = lookup_clocks + 1;
        if (!lookup_open || pin_luma.seq != lookup_seq) luma_blocks <= luma_blocks + 1;
        if (lookups > lookups_max) lookups_max <= lookups;
        if (lookup_clocks > lookup_clocks_max) lookup_clocks_max <= lookup_clocks;
        block_lookups <= lookups;
        block_clocks <= lookup_clocks;
        lookup_seq <= pin_luma.seq;
        lookup_open <= 1'b1;
        luma_lookups <= luma_lookups + longint'(luma_take);
        luma_clocks <= luma_clocks + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clocks <= 0;
      latency_sum <= 0;
      latency_min <= '1;
      latency_max <= 0;
      latency_count <= 0;
      interval_sum <= 0;
      interval_count <= 0;
      last_request_clock <= 0;
      job_count <= 0;
      step_term_count <= 0;
      step_unused_count <= 0;
      detail_term_count <= 0;
      detail_gate_count <= 0;
    end else begin
      clocks <= clocks + 1;
      if (job_take) begin
        job_count <= job_count + 1;
      end
      if (step_term_decides) begin
        step_term_count <= step_term_count + 1;
      end
      if (step_term_unused) begin
        step_unused_count <= step_unused_count + 1;
      end
      if (detail_term_decides) begin
        detail_term_count <= detail_term_count + 1;
      end
      if (detail_gate_closed) begin
        detail_gate_count <= detail_gate_count + 1;
      end
      if (request_take) begin
        request_clock[search.req_seq] <= clocks;
        last_request_clock <= clocks;
        if (requests_made != 0) begin
          interval_sum   <= interval_sum + (clocks - last_request_clock);
          interval_count <= interval_count + 1;
        end
      end
      if (result_take) begin
        longint unsigned latency;
        latency = clocks - request_clock[search.rsp_seq];
        latency_sum   <= latency_sum + latency;
        latency_count <= latency_count + 1;
        if (latency < latency_min) latency_min <= latency;
        if (latency > latency_max) latency_max <= latency;
      end
    end
  end

  final begin
    if (latency_count != 0) begin
      $display("measure matcher searches %0d", latency_count);
      $display("measure matcher search_latency_min %0d", latency_min);
      $display("measure matcher search_latency_max %0d", latency_max);
      $display("measure matcher search_latency_mean %0.1f",
               real'(latency_sum) / real'(latency_count));
    end
    if (interval_count != 0) begin
      $display("measure matcher search_interval_mean %0.1f",
               real'(interval_sum) / real'(interval_count));
    end
    if (luma_blocks != 0 && requests_made != 0) begin
      $display("measure matcher kept candidates %0.2f per searched block, %0d at most",
               real'(kept_sum) / real'(requests_made), kept_max);
      $display(
          "measure matcher luma lookups %0.2f per block, %0d at most, valid %0.2f clocks per block, %0d at most",
          real'(luma_lookups) / real'(luma_blocks), lookups_max,
          real'(luma_clocks) / real'(luma_blocks), lookup_clocks_max);
    end
    $display("measure matcher jobs %0d", job_count);
    $display("measure matcher step_term_blocks %0d", step_term_count);
    $display("measure matcher step_term_unused_blocks %0d", step_unused_count);
    $display("measure matcher detail_term_blocks %0d", detail_term_count);
    $display("measure matcher detail_gate_closed_blocks %0d", detail_gate_count);
  end

endmodule
