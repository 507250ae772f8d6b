module tsh_matcher_above
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    input  logic        in_valid,
    output logic        in_ready,
    input  block_info_t in_info,
    input  candidates_t in_candidates,

    tsh_job_if.monitor final_jobs,

    output logic        out_valid,
    input  logic        out_ready,
    output block_info_t out_info,
    output candidates_t out_candidates,
    output neighbours_t out_neighbours
);

  localparam int unsigned MAX_BLOCK_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;
  localparam int unsigned STORE_DEPTH = 2 * MAX_BLOCK_COLS;
  localparam int unsigned STORE_ADDR_BITS = $clog2(STORE_DEPTH);

  typedef logic [STORE_ADDR_BITS-1:0] store_addr_t;

  typedef struct packed {
    logic exists;
    final_entry_t entry;
  } neighbour_t;

  function automatic store_addr_t store_address(input logic parity, input block_col_t col);
    return STORE_ADDR_BITS'(32'(col) + (parity ? MAX_BLOCK_COLS : 0));
  endfunction

  // final records by row parity
  logic final_take;
  block_col_t final_col;
  logic final_parity;
  block_index_t final_count;
  final_entry_t final_entry;

  assign final_take = final_jobs.valid && final_jobs.ready;
  assign final_entry = '{
          mv: final_jobs.record.mv,
          valid: final_jobs.record.valid,
          usable: final_jobs.mode == MODE_FILTER || final_jobs.mode == MODE_FALLBACK
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_col <= '0;
      final_parity <= 1'b0;
      final_count <= '0;
    end else if (final_take) begin
      final_count <= final_count + 1'b1;
      if (final_jobs.frame_end) begin
        final_col <= '0;
        final_parity <= 1'b0;
      end else if (final_jobs.row_end) begin
        final_col <= '0;
        final_parity <= !final_parity;
      end else begin
        final_col <= final_col + 1'b1;
      end
    end
  end

  // remaining job fields unused
  /* verilator lint_off UNUSEDSIGNAL */
  job_t unused_job;
  assign unused_job = '{
          seq: final_jobs.seq,
          mode: final_jobs.mode,
          record: final_jobs.record,
          lines: final_jobs.lines,
          last_row: final_jobs.last_row,
          row_end: final_jobs.row_end,
          frame_end: final_jobs.frame_end,
          reads: final_jobs.reads,
          mv_above: final_jobs.mv_above,
          above_usable: final_jobs.above_usable,
          left_usable: final_jobs.left_usable,
          gave_peak: 1'b0
      };
  /* verilator lint_on UNUSEDSIGNAL */

  // three neighbours above
  typedef enum logic [2:0] {
    ABOVE_IDLE,
    ABOVE_READ,
    ABOVE_CAPTURE,
    ABOVE_SHIFT,
    ABOVE_PREDICT,
    ABOVE_OUT
  } above_state_e;

  above_state_e state;
  block_info_t held;
  candidates_t held_candidates;
  block_index_t above_base;
  block_col_t read_col;
  neighbour_t left;
  neighbour_t middle;
  neighbour_t right;
  final_entry_t read_entry;
  logic read_now;
  block_index_t read_gap;

  // the count is compared on wide block numbers, because the 8-bit sequence can wrap within
  // one row at 4096 pixels
  assign read_gap = final_count - (above_base + block_index_t'(read_col));
  assign read_now = state == ABOVE_READ && read_gap != '0 && !read_gap[BLOCK_INDEX_BITS-1];
  assign in_ready = state == ABOVE_IDLE;

  tsh_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH($bits(final_entry_t))
  ) u_store (
      .clk  (clk),
      .re   (read_now),
      .raddr(store_address(!held.row[0], read_col)),
      .rdata(read_entry),
      .we   (final_take),
      .waddr(store_address(final_parity, final_col)),
      .wdata(final_entry)
  );

  logic needs_above;
  assign needs_above = in_info.frame_searched && in_info.row != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ABOVE_IDLE;
      out_valid <= 1'b0;
    end else begin
      case (state)
        ABOVE_IDLE: begin
          if (in_valid) begin
            if (!needs_above) begin
              state <= ABOVE_PREDICT;
            end else if (in_info.col == '0 || in_info.col != in_info.last_col) begin
              state <= ABOVE_READ;
            end else begin
              state <= ABOVE_SHIFT;
            end
          end
        end
        ABOVE_READ: begin
          if (read_now) begin
            state <= ABOVE_CAPTURE;
          end
        end
        ABOVE_CAPTURE: begin
          state <= (held.col == '0 && read_col == '0) ? ABOVE_READ : ABOVE_SHIFT;
        end
        ABOVE_SHIFT: state <= ABOVE_PREDICT;
        ABOVE_PREDICT: begin
          state <= ABOVE_OUT;
          out_valid <= 1'b1;
        end
        ABOVE_OUT: begin
          if (out_ready) begin
            state <= ABOVE_IDLE;
            out_valid <= 1'b0;
          end
        end
        default: state <= ABOVE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == ABOVE_IDLE && in_valid) begin
      held <= in_info;
      held_candidates <= in_candidates;
      above_base <= in_info.index - block_index_t'(in_info.col) -
          block_index_t'(in_info.last_col) - 1'b1;
      read_col <= (in_info.col == '0) ? '0 : in_info.col + 1'b1;
      if (!needs_above) begin
        left   <= '0;
        middle <= '0;
        right  <= '0;
      end
    end

    if (state == ABOVE_CAPTURE) begin
      if (held.col == '0 && read_col == '0) begin
        middle   <= '{exists: 1'b1, entry: read_entry};
        read_col <= block_col_t'(1);
      end
    end

    if (state == ABOVE_SHIFT) begin
      if (held.col == '0) begin
        left  <= '0;
        right <= '{exists: 1'b1, entry: read_entry};
      end else begin
        left   <= middle;
        middle <= right;
        right  <= (held.col != held.last_col) ? '{exists: 1'b1, entry: read_entry} : '0;
      end
    end
  end

  // median predictor
  mv_t above_mv;
  mv_t left_mv;
  mv_t right_mv;

  assign above_mv = middle.entry.valid ? middle.entry.mv : '0;
  assign left_mv  = (left.exists && left.entry.valid) ? left.entry.mv : above_mv;
  assign right_mv = (right.exists && right.entry.valid) ? right.entry.mv : above_mv;

  always_ff @(posedge clk) begin
    if (state == ABOVE_PREDICT) begin
      out_info <= held;
      out_candidates <= held_candidates;
      out_neighbours.predictor.x <= median3(left_mv.x, above_mv.x, right_mv.x);
      out_neighbours.predictor.y <= median3(left_mv.y, above_mv.y, right_mv.y);
      out_neighbours.above_mv <= middle.entry.mv;
      out_neighbours.above_usable <= middle.exists && middle.entry.usable;
    end
  end

endmodule
