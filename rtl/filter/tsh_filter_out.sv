module tsh_filter_out
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_ctx_t ctx[CTX_DEPTH],

    input  logic   block_push,
    input  block_t block_in,
    output logic   block_full,

    input  logic        ring_valid,
    input  ring_entry_t ring_head,
    output logic        ring_pop,
    input  logic        zero_valid,
    input  pred_entry_t zero_head,
    output logic        zero_pop,

    output logic                         lookup_table,
    output logic    [RHO_INDEX_BITS-1:0] lookup_index [LANES],
    input  rho_t                         lookup_rho   [LANES],
    input  coring_t                      lookup_coring[LANES],

    output logic     cur_valid,
    output lb_slot_t cur_slot,
    output lb_col_t  cur_col,
    input  logic     cur_take,
    input  logic     cur_word_valid,
    input  lb_word_t cur_word,

    output logic     write_valid,
    output lb_slot_t write_slot,
    output lb_col_t  write_col,
    output lb_word_t write_data,
    input  logic     write_take,
    input  logic     write_done,

    output line_seq_t  processed,
    output block_col_t processed_cols,
    output logic       release_valid,
    output ctx_tag_t   release_tag
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE_DEPTH);
  localparam int unsigned LANE_STAGES = 10;
  localparam int unsigned ROW_COUNT_BITS = 8;
  localparam int unsigned RETIRE_DEPTH = 4;
  localparam logic [ROW_INDEX_BITS-1:0] LAST_ROW = ROW_INDEX_BITS'(BLOCK_HEIGHT - 1);
  localparam logic [GROUP_BITS-1:0] LAST_GROUP = GROUP_BITS'(GROUPS - 1);

  typedef logic [QUEUE_BITS:0] queue_ptr_t;
  typedef logic [ROW_COUNT_BITS-1:0] row_count_t;

  typedef struct packed {
    logic                  valid;
    logic [GROUP_BITS-1:0] group;
    lb_slot_t              slot;
    lb_col_t               col;
    logic                  fallback;
    logic                  half;
    gain_t                 span;
    gain_t                 low;
    logic [7:0]            confidence;
    logic [7:0]            zero_confidence;
    gain_t                 chroma_gain;
  } lane_ctrl_t;

  typedef struct packed {
    logic       row_end;
    logic [3:0] lines;
    logic       frame_end;
    ctx_tag_t   tag;
    row_count_t target;
  } retire_t;

  typedef struct packed {
    lb_slot_t slot;
    lb_col_t  col;
    lb_word_t word;
  } write_t;

  // blocks from the row engine
  block_t queue[QUEUE_DEPTH];
  queue_ptr_t queue_write;
  queue_ptr_t reader_ptr;
  queue_ptr_t sequencer_ptr;
  // unused block fields
  /* verilator lint_off UNUSEDSIGNAL */
  block_t reader_block;
  block_t block;
  /* verilator lint_on UNUSEDSIGNAL */

  assign block_full = (queue_write - sequencer_ptr) == queue_ptr_t'(QUEUE_DEPTH);
  assign reader_block = queue[reader_ptr[QUEUE_BITS-1:0]];
  assign block = queue[sequencer_ptr[QUEUE_BITS-1:0]];

  always_ff @(posedge clk) begin
    if (block_push) begin
      queue[queue_write[QUEUE_BITS-1:0]] <= block_in;
    end
  end

  // current words, read ahead
  localparam int unsigned CUR_COUNT_BITS = $clog2(CUR_WORDS + 1);

  logic [ROW_INDEX_BITS-1:0] reader_row;
  logic reader_pending;
  logic [CUR_COUNT_BITS-1:0] cur_reserved;
  logic cur_pop;
  logic cur_empty;
  lb_word_t cur_head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cur_full;
  logic [CUR_COUNT_BITS-1:0] cur_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reader_pending = reader_ptr != queue_write;
  assign cur_valid = reader_pending && reader_block.filterable
      && cur_reserved < CUR_COUNT_BITS'(CUR_WORDS);
  assign cur_slot = slot_add(reader_block.base_slot, reader_row);
  assign cur_col = lb_col_t'(reader_block.col);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_ptr   <= '0;
      reader_row   <= '0;
      cur_reserved <= '0;
    end else begin
      if (reader_pending && !reader_block.filterable) begin
        reader_ptr <= reader_ptr + 1'b1;
      end else if (cur_take) begin
        reader_row <= (reader_row == LAST_ROW) ? '0 : reader_row + 1'b1;
        if (reader_row == LAST_ROW) begin
          reader_ptr <= reader_ptr + 1'b1;
        end
      end
      cur_reserved <= cur_reserved + CUR_COUNT_BITS'(cur_take) - CUR_COUNT_BITS'(cur_pop);
    end
  end

  tsh_fifo #(
      .DEPTH(CUR_WORDS),
      .WIDTH(LB_WORD_BITS)
  ) u_cur (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cur_word_valid),
      .push_data(cur_word),
      .full     (cur_full),
      .pop      (cur_pop),
      .pop_data (cur_head),
      .empty    (cur_empty),
      .count    (cur_count)
  );

  // sequencer, four groups per row
  localparam int unsigned WRITE_COUNT_BITS = $clog2(WRITE_WORDS + 1);

  logic [ROW_INDEX_BITS-1:0] row;
  logic [GROUP_BITS-1:0] group;
  logic sequencer_pending;
  logic row_start;
  logic issue;
  logic block_pass;
  logic block_done;
  logic [WRITE_COUNT_BITS-1:0] write_reserved;
  logic retire_full;
  logic retire_push;
  retire_t retire_in;
  row_count_t rows_issued;

  assign sequencer_pending = sequencer_ptr != queue_write;
  assign row_start = sequencer_pending && block.filterable && group == '0 && !cur_empty
      && ring_valid && (!block.fallback || zero_valid)
      && write_reserved < WRITE_COUNT_BITS'(WRITE_WORDS) && !retire_full;
  assign issue = row_start || group != '0;
  assign block_pass = sequencer_pending && !block.filterable && !retire_full;
  assign block_done = issue && group == LAST_GROUP && row == LAST_ROW;
  assign cur_pop = issue && group == LAST_GROUP;
  assign ring_pop = cur_pop;
  assign zero_pop = cur_pop && block.fallback;
  assign retire_push = block_pass || block_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequencer_ptr <= '0;
      row           <= '0;
      group         <= '0;
      rows_issued   <= '0;
    end else begin
      if (issue) begin
        group <= group + 1'b1;
        if (group == LAST_GROUP) begin
          row <= (row == LAST_ROW) ? '0 : row + 1'b1;
        end
      end
      if (row_start) begin
        rows_issued <= rows_issued + 1'b1;
      end
      if (block_pass || block_done) begin
        sequencer_ptr <= sequencer_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
    end else if (block_push) begin
      queue_write <= queue_write + 1'b1;
    end
  end

  // lane inputs of the group
  gain_t k_min;
  gain_t k_max;
  gain_t chroma_gain;
  gain_t low;
  gain_t high;
  lane_ctrl_t issue_ctrl;
  pixel_t lane_cur[LANES];
  pixel_t lane_own[LANES];
  pixel_t lane_zero[LANES];
  error_t lane_smooth[LANES];
  error_t lane_smooth_zero[LANES];
  signed_error_t lane_smooth_signed[LANES];
  pixel_row_t cur_pixels;

  assign k_min = ctx[block.tag].k_min;
  assign k_max = ctx[block.tag].k_max;
  assign chroma_gain = ctx[block.tag].chroma_gain;
  assign low = (k_min > GAIN_ONE) ? GAIN_ONE : k_min;
  assign high = (k_max > GAIN_ONE) ? GAIN_ONE : ((k_max < low) ? low : k_max);
  assign cur_pixels = pixel_row_t'(cur_head);
  assign lookup_table = block.tag[0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int column;
      column                   = int'(group) * LANES + lane;
      lane_cur[lane]           = cur_pixels[column];
      lane_own[lane]           = ring_head.pixels[column];
      lane_smooth[lane]        = ring_head.smooth[column];
      lane_zero[lane]          = zero_head.pixels[column];
      lane_smooth_zero[lane]   = zero_head.smooth[column];
      lane_smooth_signed[lane] = ring_head.smooth_signed[column];
      lookup_index[lane]       = lane_cur[lane].y[SAMPLE_BITS-1-:RHO_INDEX_BITS];
    end
  end

  assign issue_ctrl = '{
          valid: issue,
          group: group,
          slot: slot_add(block.base_slot, row),
          col: lb_col_t'(block.col),
          fallback: block.fallback,
          half: block.half,
          span: high - low,
          low: low,
          confidence: block.confidence,
          zero_confidence: block.zero_confidence,
          chroma_gain: chroma_gain
      };

  // control beside the lane pipeline
  lane_ctrl_t ctrl[LANE_STAGES+1];

  assign ctrl[0] = issue_ctrl;

  for (genvar stage = 1; stage <= LANE_STAGES; stage++) begin : g_ctrl
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctrl[stage].valid <= 1'b0;
      end else begin
        ctrl[stage].valid <= ctrl[stage-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      ctrl[stage].group           <= ctrl[stage-1].group;
      ctrl[stage].slot            <= ctrl[stage-1].slot;
      ctrl[stage].col             <= ctrl[stage-1].col;
      ctrl[stage].fallback        <= ctrl[stage-1].fallback;
      ctrl[stage].half            <= ctrl[stage-1].half;
      ctrl[stage].span            <= ctrl[stage-1].span;
      ctrl[stage].low             <= ctrl[stage-1].low;
      ctrl[stage].confidence      <= ctrl[stage-1].confidence;
      ctrl[stage].zero_confidence <= ctrl[stage-1].zero_confidence;
      ctrl[stage].chroma_gain     <= ctrl[stage-1].chroma_gain;
    end
  end

  pixel_t lane_out[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tsh_filter_lane u_lane (
        .clk               (clk),
        .cur               (lane_cur[lane]),
        .own               (lane_own[lane]),
        .zero              (lane_zero[lane]),
        .smooth            (lane_smooth[lane]),
        .smooth_zero       (lane_smooth_zero[lane]),
        .smooth_signed     (lane_smooth_signed[lane]),
        .rho               (lookup_rho[lane]),
        .coring            (lookup_coring[lane]),
        .fallback_s2       (ctrl[2].fallback),
        .half_s2           (ctrl[2].half),
        .span_s3           (ctrl[3].span),
        .low_s4            (ctrl[4].low),
        .confidence_s5     (ctrl[5].confidence),
        .zero_confidence_s5(ctrl[5].zero_confidence),
        .fallback_s6       (ctrl[6].fallback),
        .chroma_gain_s7    (ctrl[7].chroma_gain),
        .out               (lane_out[lane])
    );
  end

  // write-back words
  /* verilator lint_off UNUSEDSIGNAL */
  lane_ctrl_t done;
  /* verilator lint_on UNUSEDSIGNAL */
  pixel_row_t assembly;
  logic write_push;
  write_t write_in;
  write_t write_head;
  logic write_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic write_full;
  logic [WRITE_COUNT_BITS-1:0] write_count;
  /* verilator lint_on UNUSEDSIGNAL */
  pixel_row_t finished;

  assign done = ctrl[LANE_STAGES];
  assign write_push = done.valid && done.group == LAST_GROUP;

  always_comb begin
    finished = assembly;
    for (int lane = 0; lane < LANES; lane++) begin
      finished[int'(LAST_GROUP)*LANES+lane] = lane_out[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (done.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        assembly[int'(done.group)*LANES+lane] <= lane_out[lane];
      end
    end
  end

  assign write_in = '{slot: done.slot, col: done.col, word: lb_word_t'(finished)};

  tsh_fifo #(
      .DEPTH(WRITE_WORDS),
      .WIDTH($bits(write_t))
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (write_push),
      .push_data(write_in),
      .full     (write_full),
      .pop      (write_take),
      .pop_data (write_head),
      .empty    (write_empty),
      .count    (write_count)
  );

  assign write_valid = !write_empty;
  assign write_slot  = write_head.slot;
  assign write_col   = write_head.col;
  assign write_data  = write_head.word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_reserved <= '0;
    end else begin
      write_reserved <= write_reserved + WRITE_COUNT_BITS'(row_start)
          - WRITE_COUNT_BITS'(write_take);
    end
  end

  // in-order retirement
  retire_t retire_head;
  logic retire_empty;
  logic retire_now;
  row_count_t rows_written;
  row_count_t rows_behind;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RETIRE_DEPTH + 1)-1:0] retire_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign retire_in = '{
          row_end: block.row_end,
          lines: block.lines,
          frame_end: block.frame_end,
          tag: block.tag,
          target: block_done ? rows_issued : rows_issued + row_count_t'(row_start)
      };

  tsh_fifo #(
      .DEPTH(RETIRE_DEPTH),
      .WIDTH($bits(retire_t))
  ) u_retire (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (retire_push),
      .push_data(retire_in),
      .full     (retire_full),
      .pop      (retire_now),
      .pop_data (retire_head),
      .empty    (retire_empty),
      .count    (retire_count)
  );

  assign rows_behind = retire_head.target - rows_written;
  assign retire_now  = !retire_empty && (rows_behind == '0 || rows_behind[ROW_COUNT_BITS-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_written   <= '0;
      processed      <= '0;
      processed_cols <= '0;
    end else begin
      if (write_done) begin
        rows_written <= rows_written + 1'b1;
      end
      if (retire_now && retire_head.row_end) begin
        processed      <= processed + line_seq_t'(retire_head.lines);
        processed_cols <= '0;
      end else if (retire_now) begin
        processed_cols <= processed_cols + 1'b1;
      end
    end
  end

  assign release_valid = retire_now && retire_head.frame_end;
  assign release_tag   = retire_head.tag;

endmodule
