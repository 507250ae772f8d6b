module tsh_matcher_issue
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input frame_cfg_t cfg[CTX_DEPTH],

    input  logic            in_valid,
    output logic            in_pop,
    input  prefetch_entry_t in_entry,

           tsh_lb_port_if.client                      lb,
           tsh_lut_if.reader                          lut,
    output logic                                      request_valid,
    input  logic                                      request_ready,
    output block_seq_t                                request_seq,
    output coord_t                                    request_x,
    output coord_t                                    request_y,
    output logic                 [               7:0] request_lambda,
    output logic                 [MAX_CANDIDATES-1:0] request_keep,
    output mv_t                  [MAX_CANDIDATES-1:0] request_candidates,
    output mv_t                                       request_predictor,
    output block_luma_t                               request_luma,
    input  logic                                      table_full,

    output logic          out_push,
    output decide_entry_t out_entry,
    input  logic          out_full
);

  localparam int unsigned ROW_BITS = BLOCK_WIDTH * SAMPLE_BITS;
  localparam int unsigned ROW_SUM_BITS = SAMPLE_BITS + $clog2(BLOCK_WIDTH);
  localparam int unsigned PART_SIZE = 4;
  localparam int unsigned PARTS = BLOCK_WIDTH / PART_SIZE;
  localparam int unsigned PART_BITS = SAMPLE_BITS + $clog2(PART_SIZE);
  localparam int unsigned DIFF_SUM_BITS = SAMPLE_BITS + $clog2(2 * BLOCK_WIDTH);
  localparam int unsigned LUMA_SUM_BITS = SAMPLE_BITS + $clog2(BLOCK_PIXELS);
  localparam int unsigned LINE_COUNT_BITS = $clog2(BLOCK_HEIGHT + 1);
  localparam int unsigned MEAN_SHIFT = $clog2(BLOCK_PIXELS);
  localparam int unsigned SIGMA_INDEX_SHIFT = SAMPLE_BITS - 6;
  localparam int unsigned STAT_STAGES = 4;

  typedef logic [ROW_BITS-1:0] luma_row_t;
  typedef logic [LINE_COUNT_BITS-1:0] line_count_t;
  typedef logic [PARTS-1:0][PART_BITS-1:0] parts_t;

  function automatic sample_t row_sample(input luma_row_t row, input int unsigned i);
    return row[i*SAMPLE_BITS+:SAMPLE_BITS];
  endfunction

  function automatic sample_t difference(input sample_t a, input sample_t b);
    return (a > b) ? a - b : b - a;
  endfunction

  typedef enum logic [2:0] {
    ISSUE_IDLE,
    ISSUE_READ,
    ISSUE_MEAN,
    ISSUE_SIGMA,
    ISSUE_REQUEST
  } issue_state_e;

  issue_state_e state;
  ctx_tag_t held_tag;
  line_count_t requested;
  line_count_t returned;

  // unsearched blocks
  logic pass_now;
  logic start_search;
  logic queue_free;
  assign queue_free = !out_full && !out_push;
  assign pass_now = state == ISSUE_IDLE && in_valid && queue_free &&
      (!in_entry.info.searched || table_full);
  assign start_search = state == ISSUE_IDLE && in_valid && queue_free && !pass_now;

  // line reads
  logic read_take;
  assign read_take = lb.req_valid && lb.req_ready;
  assign lb.req_write = 1'b0;
  assign lb.req_wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb.req_valid <= 1'b0;
      requested <= '0;
    end else begin
      if (start_search) begin
        lb.req_valid <= 1'b1;
        requested <= '0;
      end else if (read_take) begin
        requested <= requested + 1'b1;
        lb.req_valid <= requested != line_count_t'(BLOCK_HEIGHT - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_search) begin
      lb.req_slot <= in_entry.info.slot;
      lb.req_col  <= lb_col_t'(in_entry.info.col);
    end else if (read_take) begin
      lb.req_slot <= lb_next_slot(lb.req_slot);
    end
  end

  // luma rows as they return
  luma_row_t row_now;
  luma_row_t row_before;
  logic [STAT_STAGES-1:0] stat_valid;

  always_comb begin
    for (int i = 0; i < BLOCK_WIDTH; i++) begin
      row_now[i*SAMPLE_BITS+:SAMPLE_BITS] = lb.rsp_data[i*PIXEL_BITS+:SAMPLE_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned   <= '0;
      stat_valid <= '0;
    end else begin
      stat_valid <= {stat_valid[STAT_STAGES-2:0], lb.rsp_valid && state == ISSUE_READ};
      if (start_search) begin
        returned <= '0;
      end else if (lb.rsp_valid && state == ISSUE_READ) begin
        returned <= returned + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lb.rsp_valid && state == ISSUE_READ) begin
      request_luma[returned*ROW_BITS+:ROW_BITS] <= row_now;
      row_before <= row_now;
    end
  end

  // block sum and activity
  luma_row_t stat_row;
  luma_row_t stat_above;
  logic stat_first;
  parts_t row_parts;
  logic [BLOCK_WIDTH-2:0][SAMPLE_BITS-1:0] across;
  logic [BLOCK_WIDTH-1:0][SAMPLE_BITS-1:0] down;
  logic [ROW_SUM_BITS-1:0] row_sum;
  parts_t across_parts;
  parts_t down_parts;
  logic [ROW_SUM_BITS-1:0] row_total;
  logic [DIFF_SUM_BITS-1:0] diff_total;
  logic [LUMA_SUM_BITS-1:0] luma_sum;
  logic [ACTIVITY_SUM_BITS-1:0] activity;

  always_ff @(posedge clk) begin
    if (lb.rsp_valid && state == ISSUE_READ) begin
      stat_row   <= row_now;
      stat_above <= row_before;
      stat_first <= returned == '0;
    end

    // stage 1: differences and sums
    for (int i = 0; i < BLOCK_WIDTH - 1; i++) begin
      across[i] <= difference(row_sample(stat_row, i), row_sample(stat_row, i + 1));
    end
    for (int i = 0; i < BLOCK_WIDTH; i++) begin
      down[i] <= stat_first ? '0 : difference(row_sample(stat_row, i), row_sample(stat_above, i));
    end
    for (int part = 0; part < PARTS; part++) begin
      logic [PART_BITS-1:0] sum;
      sum = '0;
      for (int i = 0; i < PART_SIZE; i++) begin
        sum = sum + PART_BITS'(row_sample(stat_row, part * PART_SIZE + i));
      end
      row_parts[part] <= sum;
    end

    // stage 2: partial sums
    begin
      logic [ROW_SUM_BITS-1:0] sum;
      sum = '0;
      for (int part = 0; part < PARTS; part++) begin
        logic [PART_BITS-1:0] across_sum;
        logic [PART_BITS-1:0] down_sum;
        across_sum = '0;
        down_sum   = '0;
        for (int i = 0; i < PART_SIZE; i++) begin
          if (part * PART_SIZE + i < BLOCK_WIDTH - 1) begin
            across_sum = across_sum + PART_BITS'(across[part*PART_SIZE+i]);
          end
          down_sum = down_sum + PART_BITS'(down[part*PART_SIZE+i]);
        end
        across_parts[part] <= across_sum;
        down_parts[part]   <= down_sum;
        sum = sum + ROW_SUM_BITS'(row_parts[part]);
      end
      row_sum <= sum;
    end

    // stage 3: row totals
    begin
      logic [DIFF_SUM_BITS-1:0] sum;
      sum = '0;
      for (int part = 0; part < PARTS; part++) begin
        sum = sum + DIFF_SUM_BITS'(across_parts[part]) + DIFF_SUM_BITS'(down_parts[part]);
      end
      diff_total <= sum;
      row_total  <= row_sum;
    end
  end

  // stage 4: block totals
  always_ff @(posedge clk) begin
    if (start_search) begin
      luma_sum <= '0;
      activity <= '0;
    end else if (stat_valid[STAT_STAGES-1]) begin
      luma_sum <= luma_sum + LUMA_SUM_BITS'(row_total);
      activity <= activity + ACTIVITY_SUM_BITS'(diff_total);
    end
  end

  // mean, sigma and the request
  sample_t mean;
  logic [15:0] activity_saturated;

  assign mean = sample_t'(luma_sum >> MEAN_SHIFT);
  assign activity_saturated = (activity > ACTIVITY_SUM_BITS'(16'hFFFF)) ? 16'hFFFF : activity[15:0];
  assign lut.tag = held_tag;
  assign lut.index = 6'(mean >> SIGMA_INDEX_SHIFT);

  logic request_take;
  assign request_take = request_valid && request_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ISSUE_IDLE;
      request_valid <= 1'b0;
    end else begin
      case (state)
        ISSUE_IDLE: begin
          if (start_search) begin
            state <= ISSUE_READ;
          end
        end
        ISSUE_READ: begin
          if (returned == line_count_t'(BLOCK_HEIGHT) && stat_valid == '0) begin
            state <= ISSUE_MEAN;
          end
        end
        ISSUE_MEAN: state <= ISSUE_SIGMA;
        ISSUE_SIGMA: begin
          state <= ISSUE_REQUEST;
          request_valid <= 1'b1;
        end
        ISSUE_REQUEST: begin
          if (request_take) begin
            state <= ISSUE_IDLE;
            request_valid <= 1'b0;
          end
        end
        default: state <= ISSUE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_search) begin
      held_tag <= in_entry.info.tag;
    end
    if (state == ISSUE_SIGMA) begin
      out_entry.sigma <= lut.sigma;
    end
    if (state == ISSUE_MEAN) begin
      out_entry.mean_luma <= mean;
      out_entry.activity <= activity_saturated;
      out_entry.activity_sum <= activity;
    end
    if (start_search) begin
      request_seq <= in_entry.info.index[BLOCK_SEQ_BITS-1:0];
      request_x <= block_x(in_entry.info.col);
      request_y <= block_y(in_entry.info.row);
      request_lambda <= cfg[in_entry.info.tag].lambda;
      request_keep <= in_entry.candidates.keep;
      request_candidates <= in_entry.candidates.list;
      request_predictor <= in_entry.neighbours.predictor;
      out_entry.info <= in_entry.info;
      out_entry.failed <= 1'b0;
      out_entry.zero_admit <= in_entry.candidates.zero_admit;
      out_entry.zero_test <= in_entry.candidates.zero_test;
      out_entry.above_mv <= in_entry.neighbours.above_mv;
      out_entry.above_usable <= in_entry.neighbours.above_usable;
    end
    if (pass_now) begin
      out_entry <= '{
          info: in_entry.info,
          failed: in_entry.info.searched,
          zero_admit: 1'b0,
          zero_test: 1'b0,
          above_mv: in_entry.neighbours.above_mv,
          above_usable: in_entry.neighbours.above_usable,
          mean_luma: '0,
          activity: '0,
          activity_sum: '0,
          sigma: '0
      };
      out_entry.info.searched <= 1'b0;
    end
  end

  assign in_pop = pass_now || request_take;

  // decision push timing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_push <= 1'b0;
    end else begin
      out_push <= pass_now || request_take;
    end
  end

endmodule
