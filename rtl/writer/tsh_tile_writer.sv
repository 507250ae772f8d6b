module tsh_tile_writer
  import tsh_pkg::*;
  import tsh_writer_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    input line_seq_t  processed,
    input block_col_t processed_cols,
    input frame_ctx_t ctx           [CTX_DEPTH],

    input  logic     job_valid,
    input  row_job_t job,
    output logic     job_pop,

    tsh_lb_port_if.client tile,
    tsh_axi_wr_if.client  tile_wr,

    output line_seq_t    tile_free,
    output logic         frame_end,
    output ctx_tag_t     frame_end_tag,
    output burst_count_t frame_end_target,
    output burst_count_t response_count
);

  localparam int unsigned MAX_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;
  localparam int unsigned COL_BITS = $clog2(MAX_COLS);
  localparam int unsigned WORD_SHIFT = $clog2(LB_WORD_PIXELS);
  localparam int unsigned ROW_BITS = BLOCK_WIDTH * SAMPLE_BITS;
  localparam int unsigned ROW_INDEX_BITS = $clog2(BLOCK_HEIGHT);
  localparam int unsigned PHASE_BITS = $clog2(HALF_TILE_ROWS);
  localparam int unsigned FIFO_ROWS = 4;
  localparam int unsigned CREDIT_BITS = $clog2(FIFO_ROWS + 1);
  localparam int unsigned TILE_SHIFT = $clog2(TILE_BYTES);
  localparam int unsigned PLANE_SHIFT = $clog2(TILE_CHROMA_OFFSET);
  localparam int unsigned PAGE_COLUMN_BITS = $clog2(TILE_PAGE_TILES);
  localparam int unsigned NEXT_PAGE_BYTES =
      TILE_PAGE_BYTES - (TILE_PAGE_TILES - 1) * TILE_PLANE_BYTES;
  localparam logic [ROW_INDEX_BITS-1:0] ROW_LAST = ROW_INDEX_BITS'(BLOCK_HEIGHT - 1);

  typedef logic [COL_BITS-1:0] col_t;
  typedef logic [ROW_INDEX_BITS-1:0] row_index_t;
  typedef logic [CREDIT_BITS-1:0] credit_t;
  typedef logic [ROW_BITS-1:0] plane_row_t;
  typedef logic [PHASE_BITS-1:0] phase_t;

  typedef struct packed {
    logic       chroma;
    row_index_t row;
    logic       advance;
    row_lines_t lines;
  } read_token_t;

  typedef struct packed {
    row_index_t row;
    plane_row_t samples;
  } row_entry_t;

  typedef enum logic [2:0] {
    TILE_IDLE,
    TILE_OFFSET,
    TILE_BASE,
    TILE_WAIT,
    TILE_READ
  } tile_state_e;

  tile_state_e state;

  // row being tiled
  line_seq_t start_seq;
  lb_slot_t start_slot;
  block_row_t row_index;
  col_t last_col;
  logic [TILE_PITCH_BITS-1:0] pitch_log2;
  addr_t frame_base;
  addr_t row_offset;
  addr_t tile_addr;

  col_t col;
  logic chroma;
  row_index_t row;
  lb_slot_t slot;

  logic job_tiled;
  logic row_accept;
  logic row_covered;
  logic row_current;
  logic col_final;
  logic next_final;
  logic col_step;
  line_seq_t covered_lines;
  lb_slot_t slot_after_row;
  lb_slot_t slot_after_job;
  logic read_take;
  logic plane_start;
  logic plane_done;
  logic row_done;

  assign job_tiled = !job.frame_end && job.en && job.complete;
  assign row_accept = state == TILE_IDLE && job_valid && job_tiled;
  assign covered_lines = processed - start_seq;
  assign row_covered = !covered_lines[LINE_SEQ_BITS-1] &&
      covered_lines >= line_seq_t'(BLOCK_HEIGHT);
  assign row_current = processed == start_seq;

  assign read_take = tile.req_valid && tile.req_ready;
  assign plane_start = row == '0;
  assign plane_done = row == ROW_LAST;
  assign row_done = read_take && plane_done && chroma && col == last_col;

  always_comb begin
    slot_after_row = start_slot + lb_slot_t'(BLOCK_HEIGHT);
    if (slot_after_row >= lb_slot_t'(LB_LINES)) begin
      slot_after_row = slot_after_row - lb_slot_t'(LB_LINES);
    end
    slot_after_job = start_slot + lb_slot_t'(job.lines);
    if (slot_after_job >= lb_slot_t'(LB_LINES)) begin
      slot_after_job = slot_after_job - lb_slot_t'(LB_LINES);
    end
  end

  always_comb begin
    job_pop = 1'b0;
    if (state == TILE_IDLE && job_valid) begin
      job_pop = job.frame_end || !job_tiled;
    end else if (row_done) begin
      job_pop = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= TILE_IDLE;
      start_seq  <= '0;
      start_slot <= '0;
      col        <= '0;
      chroma     <= 1'b0;
      row        <= '0;
      slot       <= '0;
    end else begin
      unique case (state)
        TILE_IDLE: begin
          if (row_accept) begin
            state <= TILE_OFFSET;
          end else if (job_valid && !job.frame_end) begin
            start_seq  <= start_seq + line_seq_t'(job.lines);
            start_slot <= slot_after_job;
          end
        end
        TILE_OFFSET: state <= TILE_BASE;
        TILE_BASE: begin
          state  <= TILE_WAIT;
          col    <= '0;
          chroma <= 1'b0;
          row    <= '0;
          slot   <= start_slot;
        end
        TILE_WAIT: begin
          if (row_current || row_covered) begin
            state <= TILE_READ;
          end
        end
        TILE_READ: begin
          if (read_take) begin
            row  <= row + 1'b1;
            slot <= lb_next_slot(slot);
            if (plane_done) begin
              slot   <= start_slot;
              chroma <= !chroma;
              if (chroma) begin
                col <= col + 1'b1;
              end
            end
            if (row_done) begin
              state      <= TILE_IDLE;
              start_seq  <= start_seq + line_seq_t'(BLOCK_HEIGHT);
              start_slot <= slot_after_row;
            end
          end
        end
        default:     state <= TILE_IDLE;
      endcase
    end
  end

  // read retired tile columns
  assign col_step = read_take && plane_done && chroma;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_final  <= 1'b0;
      next_final <= 1'b0;
    end else begin
      next_final <= row_covered || (row_current && 32'(processed_cols) > 32'(col) + 1);
      if (state == TILE_BASE) begin
        col_final <= 1'b0;
      end else if (col_step) begin
        col_final <= next_final;
      end else begin
        col_final <= col_final || row_covered || (row_current && 32'(processed_cols) > 32'(col));
      end
    end
  end

  // row addressing
  always_ff @(posedge clk) begin
    if (row_accept) begin
      row_index  <= job.row;
      last_col   <= col_t'((ctx[job.tag].width >> WORD_SHIFT) - 1'b1);
      pitch_log2 <= ctx[job.tag].tile_pitch_log2;
      frame_base <= ctx[job.tag].ref_wr_base;
    end

    if (state == TILE_OFFSET) begin
      row_offset <= addr_t'(row_index) << (TILE_SHIFT + 32'(pitch_log2));
    end

    if (state == TILE_BASE) begin
      tile_addr <= frame_base + row_offset;
    end else if (read_take && plane_done && chroma) begin
      tile_addr <= tile_addr + ((&col[PAGE_COLUMN_BITS-1:0]) ? addr_t'(NEXT_PAGE_BYTES) :
          addr_t'(TILE_PLANE_BYTES));
    end
  end

  // reads and write addresses
  burst_count_t planned;
  credit_t reserved;
  logic row_pop;

  assign tile.req_valid = state == TILE_READ && col_final && reserved < credit_t'(FIFO_ROWS) &&
      !(plane_start && tile_wr.aw_valid);
  assign tile.req_write = 1'b0;
  assign tile.req_slot = slot;
  assign tile.req_col = lb_col_t'(col);
  assign tile.req_wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_wr.aw_valid <= 1'b0;
      planned          <= '0;
    end else begin
      if (read_take && plane_start) begin
        tile_wr.aw_valid <= 1'b1;
        planned          <= planned + 1'b1;
      end else if (tile_wr.aw_ready) begin
        tile_wr.aw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_take && plane_start) begin
      tile_wr.aw_addr <= tile_addr | (addr_t'(chroma) << PLANE_SHIFT);
    end
  end

  assign tile_wr.aw_len = axi_len_t'(TILE_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (read_take && !row_pop) begin
      reserved <= reserved + 1'b1;
    end else if (!read_take && row_pop) begin
      reserved <= reserved - 1'b1;
    end
  end

  // tokens follow the read latency
  read_token_t token_pipe[LB_READ_LATENCY];
  read_token_t token_in;
  read_token_t token_out;

  always_comb begin
    token_in = '0;
    if (read_take) begin
      token_in.chroma  = chroma;
      token_in.row     = row;
      token_in.advance = row_done;
      token_in.lines   = row_lines_t'(BLOCK_HEIGHT);
    end else if (state == TILE_IDLE && job_valid && !job.frame_end && !job_tiled) begin
      token_in.advance = 1'b1;
      token_in.lines   = job.lines;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LB_READ_LATENCY; stage++) begin
        token_pipe[stage] <= '0;
      end
    end else begin
      token_pipe[0] <= token_in;
      for (int stage = 1; stage < LB_READ_LATENCY; stage++) begin
        token_pipe[stage] <= token_pipe[stage-1];
      end
    end
  end

  assign token_out = token_pipe[LB_READ_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_free <= '0;
    end else if (token_out.advance) begin
      tile_free <= tile_free + line_seq_t'(token_out.lines);
    end
  end

  // plane extraction
  row_entry_t push_row;
  row_entry_t head;
  logic rows_empty;

  // full and count for checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic rows_full;
  logic [$clog2(FIFO_ROWS+1)-1:0] rows_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_row.row = token_out.row;
    for (int pixel = 0; pixel < LB_WORD_PIXELS; pixel++) begin
      push_row.samples[pixel*SAMPLE_BITS+:SAMPLE_BITS] = token_out.chroma ?
          tile.rsp_data[pixel*PIXEL_BITS+SAMPLE_BITS+:SAMPLE_BITS] :
          tile.rsp_data[pixel*PIXEL_BITS+:SAMPLE_BITS];
    end
  end

  tsh_fifo #(
      .DEPTH(FIFO_ROWS),
      .WIDTH($bits(row_entry_t))
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tile.rsp_valid),
      .push_data(push_row),
      .full     (rows_full),
      .pop      (row_pop),
      .pop_data (head),
      .empty    (rows_empty),
      .count    (rows_count)
  );

  // four rows to three beats
  localparam int unsigned SPLIT = AXI_DATA_BITS - ROW_BITS;

  phase_t phase;
  plane_row_t held;
  axi_data_t beat;
  logic beat_made;

  assign phase = head.row[PHASE_BITS-1:0];
  assign beat_made = phase != '0;
  assign row_pop = !rows_empty && (!beat_made || !tile_wr.w_valid || tile_wr.w_ready);

  always_comb begin
    unique case (phase)
      phase_t'(1): beat = {head.samples[SPLIT-1:0], held};
      phase_t'(2): beat = {head.samples[2*SPLIT-1:0], held[2*SPLIT-1:0]};
      default: beat = {head.samples, held[SPLIT-1:0]};
    endcase
  end

  always_ff @(posedge clk) begin
    if (row_pop) begin
      unique case (phase)
        phase_t'(0): held <= head.samples;
        phase_t'(1): held[2*SPLIT-1:0] <= head.samples[ROW_BITS-1:SPLIT];
        phase_t'(2): held[SPLIT-1:0] <= head.samples[ROW_BITS-1:2*SPLIT];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_wr.w_valid <= 1'b0;
      tile_wr.w_last  <= 1'b0;
    end else if (row_pop && beat_made) begin
      tile_wr.w_valid <= 1'b1;
      tile_wr.w_last  <= head.row == ROW_LAST;
    end else if (tile_wr.w_ready) begin
      tile_wr.w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_pop && beat_made) begin
      tile_wr.w_data <= beat;
    end
  end

  assign tile_wr.w_strb = '1;

  // responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_count <= '0;
    end else if (tile_wr.b_valid) begin
      response_count <= response_count + 1'b1;
    end
  end

  assign frame_end = state == TILE_IDLE && job_valid && job.frame_end;
  assign frame_end_tag = job.tag;
  assign frame_end_target = planned;

endmodule
