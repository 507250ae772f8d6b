module tsh_vec_writer
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    input frame_ctx_t ctx[CTX_DEPTH],

    input  logic     job_valid,
    // line count unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     job_pop,

    tsh_record_if.sink   records,
    tsh_axi_wr_if.client vec_wr,

    output logic         frame_end,
    output ctx_tag_t     frame_end_tag,
    output burst_count_t frame_end_target,
    output burst_count_t response_count
);

  localparam int unsigned MAX_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;
  localparam int unsigned COL_BITS = $clog2(MAX_COLS);
  localparam int unsigned WORD_SHIFT = $clog2(BLOCK_WIDTH);
  localparam int unsigned RECORD_BITS = $bits(vec_record_t);
  localparam int unsigned BEAT_RECORDS = AXI_DATA_BITS / RECORD_BITS;
  localparam int unsigned LANE_BITS = $clog2(BEAT_RECORDS);
  localparam int unsigned BEAT_INDEX_BITS = COL_BITS > LANE_BITS ? COL_BITS - LANE_BITS : 1;
  localparam int unsigned BURST_BEATS = 2;
  localparam int unsigned BURST_INDEX_BITS = $clog2(BURST_BEATS);
  localparam int unsigned FIFO_BEATS = BURST_BEATS;
  localparam int unsigned ROW_SHIFT = $clog2(VEC_ROW_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);

  typedef logic [COL_BITS-1:0] col_t;
  typedef logic [LANE_BITS-1:0] lane_t;
  typedef logic [BEAT_INDEX_BITS-1:0] beat_index_t;
  typedef logic [BURST_INDEX_BITS-1:0] burst_index_t;

  typedef struct packed {
    logic      last;
    axi_strb_t strb;
    axi_data_t data;
  } beat_entry_t;

  typedef enum logic [1:0] {
    VEC_IDLE,
    VEC_BASE,
    VEC_COLLECT
  } vec_state_e;

  vec_state_e state;

  // row being collected
  logic keep;
  block_row_t row_index;
  col_t last_col;
  addr_t frame_base;
  addr_t row_addr;

  col_t col;
  lane_t lane;
  beat_index_t beat_index;
  axi_data_t beat_data;
  logic [BEAT_RECORDS-1:0] beat_lanes;
  logic beat_full;
  logic beat_row_last;
  logic row_taken;

  logic row_accept;
  logic record_take;
  logic burst_end;
  logic beat_push;
  logic beat_done;
  logic beats_full;
  vec_record_t word;

  assign lane = lane_t'(col);
  assign row_accept = state == VEC_IDLE && job_valid && !job.frame_end && job.en;
  assign record_take = records.valid && records.ready;
  assign burst_end = beat_row_last ||
      beat_index[BURST_INDEX_BITS-1:0] == burst_index_t'(BURST_BEATS - 1);

  // an address goes out only once its burst is buffered, so a granted burst never waits
  // for the matcher
  assign beat_done = beat_full && (!keep || (!beats_full && !(burst_end && vec_wr.aw_valid)));
  assign beat_push = beat_done && keep;

  assign records.ready = state == VEC_COLLECT && !beat_full && !row_taken;

  assign word = '{
          confidence: records.record.confidence,
          reserved: '0,
          error: records.record.error,
          valid: records.record.valid,
          mv: records.record.mv
      };

  always_comb begin
    job_pop = 1'b0;
    if (state == VEC_IDLE && job_valid) begin
      job_pop = job.frame_end || !job.en;
    end else if (beat_done && beat_row_last) begin
      job_pop = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= VEC_IDLE;
      col           <= '0;
      beat_index    <= '0;
      beat_lanes    <= '0;
      beat_full     <= 1'b0;
      beat_row_last <= 1'b0;
      row_taken     <= 1'b0;
    end else begin
      unique case (state)
        VEC_IDLE: begin
          if (row_accept) begin
            state <= VEC_BASE;
          end
        end
        VEC_BASE: begin
          state      <= VEC_COLLECT;
          col        <= '0;
          beat_index <= '0;
          row_taken  <= 1'b0;
        end
        VEC_COLLECT: begin
          if (record_take) begin
            col              <= col + 1'b1;
            beat_lanes[lane] <= 1'b1;
            beat_full        <= lane == lane_t'(BEAT_RECORDS - 1) || col == last_col;
            beat_row_last    <= col == last_col;
            row_taken        <= col == last_col;
          end
          if (beat_done) begin
            beat_full  <= 1'b0;
            beat_lanes <= '0;
            beat_index <= beat_index + 1'b1;
            if (beat_row_last) begin
              state <= VEC_IDLE;
            end
          end
        end
        default: state <= VEC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (row_accept) begin
      keep       <= job.complete;
      row_index  <= job.row;
      last_col   <= col_t'((ctx[job.tag].width >> WORD_SHIFT) - 1'b1);
      frame_base <= ctx[job.tag].vec_wr_base;
    end

    if (state == VEC_BASE) begin
      row_addr <= frame_base + (addr_t'(row_index) << ROW_SHIFT);
    end

    if (record_take) begin
      beat_data[lane*RECORD_BITS+:RECORD_BITS] <= word;
    end
  end

  // write addresses
  burst_count_t planned;
  beat_index_t  burst_first;

  assign burst_first = beat_index & ~beat_index_t'(BURST_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vec_wr.aw_valid <= 1'b0;
      planned         <= '0;
    end else begin
      if (beat_push && burst_end) begin
        vec_wr.aw_valid <= 1'b1;
        planned         <= planned + 1'b1;
      end else if (vec_wr.aw_ready) begin
        vec_wr.aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_push && burst_end) begin
      vec_wr.aw_addr <= row_addr | (addr_t'(burst_first) << BEAT_SHIFT);
      vec_wr.aw_len  <= axi_len_t'(beat_index[BURST_INDEX_BITS-1:0]);
    end
  end

  // write data
  beat_entry_t push_beat;
  beat_entry_t head;
  logic beats_empty;

  // count unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_BEATS+1)-1:0] beats_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_beat.last = burst_end;
    push_beat.data = beat_data;
    for (int record = 0; record < BEAT_RECORDS; record++) begin
      push_beat.strb[record*VEC_RECORD_BYTES+:VEC_RECORD_BYTES] = {VEC_RECORD_BYTES{beat_lanes[record]}};
    end
  end

  tsh_fifo #(
      .DEPTH(FIFO_BEATS),
      .WIDTH($bits(beat_entry_t))
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_push),
      .push_data(push_beat),
      .full     (beats_full),
      .pop      (vec_wr.w_valid && vec_wr.w_ready),
      .pop_data (head),
      .empty    (beats_empty),
      .count    (beats_count)
  );

  // wlast is qualified, because the fifo storage has no reset
  assign vec_wr.w_valid = !beats_empty;
  assign vec_wr.w_data  = head.data;
  assign vec_wr.w_strb  = head.strb;
  assign vec_wr.w_last  = !beats_empty && head.last;

  // responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_count <= '0;
    end else if (vec_wr.b_valid) begin
      response_count <= response_count + 1'b1;
    end
  end

  assign frame_end = state == VEC_IDLE && job_valid && job.frame_end;
  assign frame_end_tag = job.tag;
  assign frame_end_target = planned;

endmodule
