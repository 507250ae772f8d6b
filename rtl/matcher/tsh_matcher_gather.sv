module tsh_matcher_gather
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_cfg_t cfg[CTX_DEPTH],

    input  logic      row_valid,
    input  row_desc_t row,
    output logic      row_pop,

    tsh_peak_if.matcher peaks,
    input logic ref_done,
    input logic restart_next,
    input ctx_tag_t restart_tag,

    output logic             fetch_valid,
    output block_row_t       fetch_row,
    output addr_t            fetch_base,
    output block_col_t       fetch_last_col,
    input  logic             fetch_ready,
    input  logic       [1:0] slot_idle,
    output logic             temporal_read,
    output logic             temporal_slot,
    output block_col_t       temporal_col,
    input  temporal_t        temporal,

    output logic        out_valid,
    input  logic        out_ready,
    output block_info_t out_info,
    output candidates_t out_candidates
);

  localparam int unsigned WINDOW_BLOCK_COLS = WINDOW_PIXELS / BLOCK_WIDTH;
  localparam int unsigned WINDOW_BLOCK_ROWS = WINDOW_PIXELS / BLOCK_HEIGHT;
  localparam int unsigned COL_SHIFT = $clog2(WINDOW_BLOCK_COLS);
  localparam int unsigned ROW_SHIFT = $clog2(WINDOW_BLOCK_ROWS);
  localparam int unsigned WINDOWS = 1 << WINDOW_COL_BITS;
  localparam int unsigned CREDIT_BITS = $clog2(PEAK_QUEUE_DEPTH + 1);
  localparam int unsigned FIRST_PEAK = 2;
  localparam int unsigned SIDE_PEAK = FIRST_PEAK + PEAKS_PER_WINDOW;
  localparam int unsigned NEAR_PEAK = SIDE_PEAK + 1;
  localparam int unsigned FRAME_COUNT_BITS = 4;
  localparam logic [PEAK_HEIGHT_BITS-1:0] WEAK_HEIGHT = PEAK_HEIGHT_BITS'(PEAK_WEAK_HEIGHT);

  typedef struct packed {
    window_col_t wx;
    window_row_t wy;
    window_col_t side_x;
    window_row_t near_y;
    logic side_exists;
    logic near_exists;
    logic first;
    logic no_peaks;
  } window_info_t;

  typedef struct packed {
    block_info_t  info;
    window_info_t window;
    logic         records;
    logic         temporal;
  } gathered_t;

  typedef struct packed {
    logic ready;
    logic zero_admit;
    peak_t [PEAKS_PER_WINDOW-1:0] peaks;
  } peak_answer_t;

  typedef logic [FRAME_COUNT_BITS-1:0] frame_count_t;

  typedef enum logic [3:0] {
    GATHER_IDLE,
    GATHER_TEMPORAL,
    GATHER_OWN,
    GATHER_SIDE,
    GATHER_NEAR,
    GATHER_LIST,
    GATHER_MERGE,
    GATHER_KEEP,
    GATHER_OUT
  } gather_state_e;

  gather_state_e state;

  // block sequence
  logic row_active;
  row_desc_t current;
  block_col_t col;
  block_index_t index;
  frame_cfg_t frame;
  logic frame_start;
  logic block_searched;

  assign frame = cfg[current.tag];
  assign frame_start = current.row == '0 && col == '0;

  // settings by block tag
  /* verilator lint_off UNUSEDSIGNAL */
  logic [23:0] unused_settings;
  assign unused_settings = {frame.peak_frac, frame.lambda, frame.conf_gain};
  /* verilator lint_on UNUSEDSIGNAL */

  // the first block of a searched frame waits until the previous reference is written, so a
  // cut in that frame has already marked this one for restart
  frame_count_t en_frames;
  frame_count_t ref_frames;
  frame_count_t ref_gap;
  logic ref_written;
  logic start_wait;
  logic marked_now;
  logic frame_marked;
  logic block_marked;

  assign ref_gap = en_frames - ref_frames;
  assign ref_written = ref_gap == '0 || ref_gap[FRAME_COUNT_BITS-1];
  assign start_wait = frame_start && frame.searched && !ref_written;
  assign marked_now = restart_next && restart_tag == current.tag;
  assign block_marked = frame_start ? marked_now : frame_marked;
  assign block_searched = frame.searched && !block_marked && current.complete;

  // peak and vector availability
  logic frame_active;
  logic prev_searched;
  logic prev_prev_searched;
  logic frame_no_peaks;
  logic frame_temporal;
  logic block_no_peaks;
  logic block_temporal;
  logic block_records;

  assign frame_active   = frame.searched && !marked_now;
  assign block_no_peaks = frame_start ? !prev_searched : frame_no_peaks;
  assign block_temporal = frame_start ? prev_searched && prev_prev_searched : frame_temporal;
  assign block_records  = block_searched && !block_no_peaks;

  // own and nearest windows
  window_info_t window;

  always_comb begin
    window_col_t wx;
    window_row_t wy;
    logic left_side;
    logic upper_side;
    logic has_left;
    logic has_right;
    logic has_up;
    logic has_down;

    wx = window_col_t'(col >> COL_SHIFT);
    if (wx > frame.window_last_col) begin
      wx = frame.window_last_col;
    end
    wy = window_row_t'(current.row >> ROW_SHIFT);
    if (wy > frame.window_last_row) begin
      wy = frame.window_last_row;
    end
    left_side = col < block_col_t'({wx, 3'b100});
    upper_side = current.row < block_row_t'({wy, 4'b1000});
    has_left = wx != '0;
    has_right = wx != frame.window_last_col;
    has_up = wy != '0;
    has_down = wy != frame.window_last_row;

    window.wx = wx;
    window.wy = wy;
    window.side_exists = has_left || has_right;
    window.side_x = ((left_side && has_left) || !has_right) ? wx - 1'b1 : wx + 1'b1;
    window.near_exists = has_up || has_down;
    window.near_y = ((upper_side && has_up) || !has_down) ? wy - 1'b1 : wy + 1'b1;
    window.first = col == block_col_t'({wx, 3'b000}) && current.row == block_row_t'({wy, 4'b0000});
    window.no_peaks = block_no_peaks;
  end

  // own, side, near requests
  logic [CREDIT_BITS-1:0] credits;
  logic [1:0] requested;
  logic [1:0] fetched;
  logic fetch_second;
  logic request;
  logic requests_done;
  logic fetches_done;
  logic block_queue_full;
  logic block_queue_empty;
  logic block_push;
  logic answer_pop;
  logic [WINDOW_INDEX_BITS-1:0] request_window;

  // record row loads
  assign fetch_second = current.row == '0 && current.row != frame.last_row;
  assign fetches_done = !block_records || col != '0 ||
      (fetched == 2'd2) || (fetched == 2'd1 && !fetch_second) ||
      (current.row != '0 && (fetched == 2'd1 || current.row == frame.last_row));
  // a fetch waits until every earlier block has read its record, because it reloads their slot
  assign fetch_valid = row_active && !start_wait && !fetches_done && block_queue_empty &&
      state != GATHER_TEMPORAL;
  assign fetch_row = (current.row == '0) ? block_row_t'(fetched) : current.row + 1'b1;
  assign fetch_base = frame.vec_base;
  assign fetch_last_col = frame.last_col;

  assign requests_done = !block_searched || requested == 2'(WINDOW_REQUESTS);
  assign request = row_active && fetches_done && !start_wait && !requests_done && credits != '0;
  assign block_push = row_active && fetches_done && !start_wait && requests_done &&
      !block_queue_full;
  assign row_pop = (!row_active || (block_push && col == frame.last_col)) && row_valid;

  always_comb begin
    case (requested)
      2'd0: request_window = {window.wy, window.wx};
      2'd1: request_window = {window.wy, window.side_exists ? window.side_x : window.wx};
      default: request_window = {window.near_exists ? window.near_y : window.wy, window.wx};
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_active <= 1'b0;
      col <= '0;
      index <= '0;
      requested <= '0;
      fetched <= '0;
      credits <= CREDIT_BITS'(PEAK_QUEUE_DEPTH);
      en_frames <= '0;
      ref_frames <= '0;
      frame_marked <= 1'b0;
      prev_searched <= 1'b0;
      prev_prev_searched <= 1'b0;
      frame_no_peaks <= 1'b0;
      frame_temporal <= 1'b0;
      peaks.req_valid <= 1'b0;
    end else begin
      peaks.req_valid <= request;
      credits <= credits - CREDIT_BITS'(request) + CREDIT_BITS'(answer_pop);
      if (ref_done) begin
        ref_frames <= ref_frames + 1'b1;
      end
      if (fetch_valid && fetch_ready) begin
        fetched <= fetched + 1'b1;
      end
      if (request) begin
        requested <= requested + 1'b1;
      end
      if (block_push) begin
        col <= col + 1'b1;
        index <= index + 1'b1;
        requested <= '0;
        fetched <= '0;
        frame_no_peaks <= block_no_peaks;
        frame_temporal <= block_temporal;
        if (frame_start) begin
          frame_marked <= marked_now;
          prev_searched <= frame_active;
          prev_prev_searched <= prev_searched;
          en_frames <= en_frames + frame_count_t'(frame.en);
        end
        if (col == frame.last_col) begin
          row_active <= 1'b0;
        end
      end
      if (row_pop) begin
        row_active <= 1'b1;
        col <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop) begin
      current <= row;
    end
    if (request) begin
      peaks.req_tag <= current.tag;
      peaks.req_window <= request_window;
    end
  end

  // blocks waiting for their answers
  gathered_t push_block;
  gathered_t block;
  logic block_pop;

  always_comb begin
    push_block = '0;
    push_block.info.index = index;
    push_block.info.tag = current.tag;
    push_block.info.row = current.row;
    push_block.info.col = col;
    push_block.info.last_col = frame.last_col;
    push_block.info.slot = current.slot;
    push_block.info.lines = current.lines;
    push_block.info.en = frame.en;
    push_block.info.frame_searched = frame.searched && !block_marked;
    push_block.info.searched = block_searched;
    push_block.info.frame_first = current.row == '0 && col == '0;
    push_block.info.row_end = col == frame.last_col;
    push_block.info.last_row = current.row >= frame.last_row;
    push_block.window = window;
    push_block.records = block_records;
    push_block.temporal = block_searched && block_temporal;
  end

  tsh_fifo #(
      .DEPTH(BLOCK_QUEUE_DEPTH),
      .WIDTH($bits(gathered_t))
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (block_push),
      .push_data(push_block),
      .full     (block_queue_full),
      .pop      (block_pop),
      .pop_data (block),
      .empty    (block_queue_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // answers in request order
  peak_answer_t answer_in;
  peak_answer_t answer;
  logic answer_empty;

  assign answer_in = '{
          ready: peaks.rsp_ready,
          zero_admit: peaks.rsp_zero_admit,
          peaks: peaks.rsp_peaks
      };

  tsh_fifo #(
      .DEPTH(PEAK_QUEUE_DEPTH),
      .WIDTH($bits(peak_answer_t))
  ) u_answers (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (peaks.rsp_valid),
      .push_data(answer_in),
      // credit-bounded queue
      // verilator lint_off PINCONNECTEMPTY
      .full     (),
      // verilator lint_on PINCONNECTEMPTY
      .pop      (answer_pop),
      .pop_data (answer),
      .empty    (answer_empty),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // assembly
  gathered_t held;
  logic [WINDOWS-1:0] late_row;
  logic [WINDOWS-1:0] late_above;
  window_row_t late_wy;

  // own window answer
  logic own_usable;
  logic own_admit;
  logic own_zero_test;
  peak_t [PEAKS_PER_WINDOW-1:0] own_peaks;
  logic [PEAK_HEIGHT_BITS-1:0] threshold;
  logic side_ok;
  mv_t side_mv;
  logic near_ok;
  mv_t near_mv;
  logic near_late;

  // candidate list
  logic [MAX_CANDIDATES-1:0] present;
  mv_t [MAX_CANDIDATES-1:0] list;
  logic [MAX_CANDIDATES-1:0][MAX_CANDIDATES-1:0] same;
  logic [MAX_CANDIDATES-1:0] keep;

  // rest test
  logic record_near;
  logic at_rest;

  logic own_late_now;
  logic own_usable_now;
  logic own_late;
  logic gave_peak;
  logic [PEAK_HEIGHT_BITS+7:0] threshold_product;

  assign block_pop = state == GATHER_IDLE && !block_queue_empty;
  assign answer_pop = !answer_empty &&
      (state == GATHER_OWN || state == GATHER_SIDE || state == GATHER_NEAR);
  assign own_late_now = held.window.first && !held.window.no_peaks && !answer.ready;
  assign own_usable_now = !held.window.no_peaks && answer.ready && !late_row[held.window.wx];
  assign threshold_product = answer.peaks[0].height * cfg[held.info.tag].peak_frac;
  assign near_late = held.window.near_y < held.window.wy && late_above[held.window.wx];
  assign record_near = mv_at_rest(temporal.mv) && (held.temporal || temporal.confident);
  assign at_rest = held.records && (!temporal.usable || record_near);

  // own peaks compacted to front
  assign gave_peak = (own_usable && own_peaks[0].valid) || side_ok || near_ok;

  assign temporal_read = state == GATHER_TEMPORAL && slot_idle[held.info.row[0]];
  assign temporal_slot = held.info.row[0];
  assign temporal_col = held.info.col;

  // an entry equal to an earlier present one also equals an earlier kept one, so the keep bits
  // need no chain through the earlier entries
  always_comb begin
    for (int k = 0; k < MAX_CANDIDATES; k++) begin
      keep[k] = present[k] && (present & same[k]) == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GATHER_IDLE;
      late_row <= '0;
      late_above <= '0;
      late_wy <= '0;
      out_valid <= 1'b0;
    end else begin
      case (state)
        GATHER_IDLE: begin
          if (block_pop) begin
            state <= !block.info.searched ? GATHER_LIST :
                block.records ? GATHER_TEMPORAL : GATHER_OWN;
            if (block.info.frame_first) begin
              late_row <= '0;
              late_above <= '0;
              late_wy <= '0;
            end else if (block.window.wy != late_wy) begin
              late_row <= '0;
              late_above <= late_row;
              late_wy <= block.window.wy;
            end
          end
        end
        GATHER_TEMPORAL: begin
          if (temporal_read) begin
            state <= GATHER_OWN;
          end
        end
        GATHER_OWN: begin
          if (answer_pop) begin
            state <= GATHER_SIDE;
            if (own_late_now) begin
              late_row[held.window.wx] <= 1'b1;
            end
          end
        end
        GATHER_SIDE: begin
          if (answer_pop) begin
            state <= GATHER_NEAR;
          end
        end
        GATHER_NEAR: begin
          if (answer_pop) begin
            state <= GATHER_LIST;
          end
        end
        GATHER_LIST: state <= GATHER_MERGE;
        GATHER_MERGE: state <= GATHER_KEEP;
        GATHER_KEEP: begin
          state <= GATHER_OUT;
          out_valid <= 1'b1;
        end
        GATHER_OUT: begin
          if (out_ready) begin
            state <= GATHER_IDLE;
            out_valid <= 1'b0;
          end
        end
        default: state <= GATHER_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (block_pop) begin
      held <= block;
      own_late <= 1'b0;
    end

    // after a restarted frame every answer counts as an entry without peaks
    if (state == GATHER_OWN && answer_pop) begin
      own_usable <= own_usable_now;
      own_admit <= !own_usable_now || answer.zero_admit || answer.peaks[0].height < WEAK_HEIGHT ||
          !(answer.peaks[0].valid || answer.peaks[1].valid || answer.peaks[2].valid ||
            answer.peaks[3].valid);
      // the table's admit bit is the zero test once the window has a valid peak
      own_zero_test <= own_usable_now && answer.peaks[0].valid && answer.zero_admit;
      own_peaks <= answer.peaks;
      own_late <= own_late_now;
      threshold <= PEAK_HEIGHT_BITS'(threshold_product >> 8);
    end
    if (state == GATHER_SIDE && answer_pop) begin
      side_ok <= !held.window.no_peaks && held.window.side_exists && answer.ready &&
          !late_row[held.window.side_x] && answer.peaks[0].valid;
      side_mv <= answer.peaks[0].mv;
    end
    if (state == GATHER_NEAR && answer_pop) begin
      near_ok <= !held.window.no_peaks && held.window.near_exists && answer.ready && !near_late &&
          answer.peaks[0].valid;
      near_mv <= answer.peaks[0].mv;
    end

    // clamp, then compare with earlier
    if (state == GATHER_LIST) begin
      present <= '0;
      list <= '0;
      present[0] <= own_admit || at_rest;
      if (held.info.searched) begin
        present[1] <= held.temporal && temporal.usable;
        list[1] <= temporal.mv;
        for (int n = 0; n < PEAKS_PER_WINDOW; n++) begin
          present[FIRST_PEAK+n] <= own_usable && own_peaks[n].valid &&
              own_peaks[n].height >= threshold;
          list[FIRST_PEAK+n] <= clamp_mv(own_peaks[n].mv);
        end
        present[SIDE_PEAK] <= side_ok;
        list[SIDE_PEAK] <= clamp_mv(side_mv);
        present[NEAR_PEAK] <= near_ok;
        list[NEAR_PEAK] <= clamp_mv(near_mv);
      end
    end
    if (state == GATHER_MERGE) begin
      for (int k = 0; k < MAX_CANDIDATES; k++) begin
        for (int earlier = 0; earlier < MAX_CANDIDATES; earlier++) begin
          same[k][earlier] <= earlier < k && list[k] == list[earlier];
        end
      end
    end
    if (state == GATHER_KEEP) begin
      out_info <= held.info;
      out_info.gave_peak <= held.info.searched && gave_peak;
      out_info.late_window <= own_late;
      out_candidates.keep <= held.info.searched ? keep : '0;
      out_candidates.zero_admit <= held.info.searched && own_admit;
      out_candidates.zero_test <= held.info.searched && own_zero_test;
      for (int k = 0; k < MAX_CANDIDATES; k++) begin
        out_candidates.list[k] <= keep[k] ? list[k] : '0;
      end
    end
  end

endmodule
