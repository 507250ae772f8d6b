module tsh_filter_rows
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
#(
    parameter int unsigned ERROR_ADDR_BITS = 9
) (
    input logic clk,
    input logic rst_n,

    input  logic   block_valid,
    input  block_t block,
    output logic   block_pop,

    tsh_pred_if.sink pred,

    output logic      [ROW_INDEX_BITS-1:0] store_row,
    output logic      [ROW_INDEX_BITS-1:0] store_row_next,
    input  luma_row_t                      store_main,
    input  sample_t                        store_next,
    input  logic      [ROW_INDEX_BITS-1:0] main_rows,
    input  logic      [ROW_INDEX_BITS-1:0] next_rows,
    output logic                           store_pop,

    input  logic       above_valid,
    input  error_row_t above,
    output logic       above_pop,

    output logic                       error_we,
    output logic [ERROR_ADDR_BITS-1:0] error_waddr,
    output logic [ERROR_WORD_BITS-1:0] error_wdata,

    output logic   out_push,
    output block_t out_block,
    input  logic   out_full,

    output logic        ring_valid,
    output ring_entry_t ring_head,
    input  logic        ring_pop,
    output logic        zero_valid,
    output pred_entry_t zero_head,
    input  logic        zero_pop
);

  localparam logic [ROW_INDEX_BITS-1:0] LAST_ROW = ROW_INDEX_BITS'(PRED_ROWS - 1);
  localparam logic [ROW_INDEX_BITS-1:0] ERROR_ROW = ROW_INDEX_BITS'(BLOCK_HEIGHT - 1);
  localparam int unsigned RING_BITS = $clog2(RING_ROWS);
  localparam int unsigned RING_COUNT_BITS = $clog2(RING_ROWS + 1);
  localparam int unsigned ZERO_BITS = $clog2(ZERO_ROWS);
  localparam int unsigned ZERO_COUNT_BITS = $clog2(ZERO_ROWS + 1);

  typedef logic [VSUM_BITS-1:0] vsum_t;
  typedef vsum_t [ERROR_COLUMNS-1:0] vsum_row_t;
  typedef logic signed [SIGNED_VSUM_BITS-1:0] signed_vsum_t;
  typedef signed_vsum_t [ERROR_COLUMNS-1:0] signed_vsum_row_t;

  function automatic error_t abs_diff(input sample_t a, input sample_t b);
    return (a >= b) ? a - b : b - a;
  endfunction

  function automatic signed_error_t signed_diff(input sample_t a, input sample_t b);
    return signed_error_t'({1'b0, a}) - signed_error_t'({1'b0, b});
  endfunction

  // block sequence
  typedef enum logic [2:0] {
    ROWS_IDLE,
    ROWS_DROP,
    ROWS_DRAIN,
    ROWS_OWN,
    ROWS_ZERO,
    ROWS_FINISH
  } rows_state_e;

  rows_state_e state;
  // unused block fields
  /* verilator lint_off UNUSEDSIGNAL */
  block_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_INDEX_BITS-1:0] row;
  logic [ROW_INDEX_BITS-1:0] row_next;
  logic [ROW_INDEX_BITS:0] drain_left;
  logic previous_filtered;
  logic accept;
  logic cur_ready;
  logic ring_room;
  logic zero_room;
  logic row_ready;
  logic start;

  assign start = state == ROWS_IDLE && block_valid && !out_full;
  assign store_row = row;

  // wait for the current pixels of the row, except a row 8 past the frame end
  assign cur_ready = (row == LAST_ROW && !current.has_row8)
      || (main_rows > row && (current.row_end || next_rows > row));

  always_comb begin
    row_ready = 1'b0;
    if (state == ROWS_OWN) begin
      row_ready = cur_ready && (row == '0 ? (current.top || above_valid) : ring_room);
    end else if (state == ROWS_ZERO) begin
      row_ready = cur_ready && (row == '0 || zero_room);
    end
  end

  assign pred.ready = row_ready || state == ROWS_DRAIN;
  assign accept = pred.valid && row_ready;

  // the word store reads a clock ahead
  always_comb begin
    row_next = row;
    if (start) begin
      row_next = '0;
    end else if (accept) begin
      row_next = (row == LAST_ROW) ? '0 : row + 1'b1;
    end
  end

  assign store_row_next = row_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= ROWS_IDLE;
      row               <= '0;
      drain_left        <= '0;
      previous_filtered <= 1'b0;
    end else begin
      row <= row_next;
      unique case (state)
        ROWS_IDLE: begin
          if (start) begin
            drain_left <= block.fallback ? (ROW_INDEX_BITS + 1)'(2 * PRED_ROWS)
                : (ROW_INDEX_BITS + 1)'(PRED_ROWS);
            if (block.filterable) begin
              state <= block.drop ? ROWS_DROP : ROWS_OWN;
            end else if (block.drain) begin
              state <= ROWS_DRAIN;
            end else begin
              previous_filtered <= 1'b0;
            end
          end
        end
        ROWS_DROP: state <= ROWS_OWN;
        ROWS_DRAIN: begin
          if (pred.valid) begin
            drain_left <= drain_left - 1'b1;
            if (drain_left == (ROW_INDEX_BITS + 1)'(1)) begin
              state             <= ROWS_IDLE;
              previous_filtered <= 1'b0;
            end
          end
        end
        ROWS_OWN: begin
          if (accept) begin
            if (row == LAST_ROW) begin
              state <= current.fallback ? ROWS_ZERO : ROWS_FINISH;
            end
          end
        end
        ROWS_ZERO: begin
          if (accept) begin
            if (row == LAST_ROW) begin
              state <= ROWS_FINISH;
            end
          end
        end
        default: begin
          state             <= ROWS_IDLE;
          previous_filtered <= 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      current <= block;
    end
  end

  assign out_push  = start;
  assign out_block = block;
  assign block_pop = start;
  assign store_pop = state == ROWS_DROP || state == ROWS_FINISH;
  assign above_pop = state == ROWS_FINISH && !current.top;

  // stage 1: row errors
  error_t left_errors[PRED_ROWS];
  logic r1_valid;
  logic r1_zero;
  logic r1_top;
  logic r1_has_row8;
  block_col_t r1_col;
  logic [ROW_INDEX_BITS-1:0] r1_row;
  error_row_t r1_errors;
  signed_row_t r1_signed;
  pixel_row_t r1_pixels;
  error_row_t row_errors;
  signed_row_t row_signed;
  pixel_row_t pred_pixels;

  assign pred_pixels = pixel_row_t'(pred.data[BLOCK_WIDTH*PIXEL_BITS-1:0]);

  always_comb begin
    sample_t right_luma;
    right_luma = pred.data[BLOCK_WIDTH*PIXEL_BITS+:SAMPLE_BITS];
    for (int column = 0; column < BLOCK_WIDTH; column++) begin
      row_errors[column+1] = abs_diff(store_main[column], pred_pixels[column].y);
    end
    row_errors[ERROR_COLUMNS-1] = current.row_end ? row_errors[ERROR_COLUMNS-2] :
        abs_diff(store_next, right_luma);
    if (state == ROWS_ZERO || current.left_edge) begin
      row_errors[0] = row_errors[1];
    end else begin
      row_errors[0] = previous_filtered ? left_errors[row] : ERROR_PASS;
    end
  end

  // signed errors stay inside the block
  always_comb begin
    sample_t right_luma;
    right_luma = pred.data[BLOCK_WIDTH*PIXEL_BITS+:SAMPLE_BITS];
    for (int column = 0; column < BLOCK_WIDTH; column++) begin
      row_signed[column+1] = signed_diff(store_main[column], pred_pixels[column].y);
    end
    row_signed[ERROR_COLUMNS-1] = current.row_end ? row_signed[ERROR_COLUMNS-2] :
        signed_diff(store_next, right_luma);
    row_signed[0] = row_signed[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      r1_zero     <= state == ROWS_ZERO;
      r1_top      <= current.top;
      r1_has_row8 <= current.has_row8;
      r1_col      <= current.col;
      r1_row      <= row;
      r1_errors   <= row_errors;
      r1_signed   <= row_signed;
      r1_pixels   <= pred_pixels;
    end
  end

  // stage 2: vertical taps
  error_row_t window_top;
  error_row_t window_mid;
  error_row_t window_new;
  pixel_row_t pixels_held;
  signed_row_t signed_top;
  signed_row_t signed_mid;
  signed_row_t signed_new;
  logic r2_valid;
  logic r2_zero;
  vsum_row_t r2_vsum;
  signed_vsum_row_t r2_signed_vsum;
  pixel_row_t r2_pixels;
  vsum_row_t vsum;
  signed_vsum_row_t signed_vsum;
  logic replicate_last;

  assign replicate_last = r1_row == LAST_ROW && !r1_has_row8;
  assign window_new = replicate_last ? window_mid : r1_errors;
  assign signed_new = replicate_last ? signed_mid : r1_signed;

  always_comb begin
    for (int column = 0; column < ERROR_COLUMNS; column++) begin
      vsum[column] = vsum_t'(window_top[column]) + (vsum_t'(window_mid[column]) << 1)
          + vsum_t'(window_new[column]);
      signed_vsum[column] = signed_vsum_t'(signed_top[column])
          + (signed_vsum_t'(signed_mid[column]) <<< 1) + signed_vsum_t'(signed_new[column]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid && r1_row != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      pixels_held <= r1_pixels;
      if (r1_row == '0) begin
        window_mid <= r1_errors;
        window_top <= (r1_zero || r1_top) ? r1_errors : above;
        signed_mid <= r1_signed;
        signed_top <= r1_signed;
      end else begin
        window_top     <= window_mid;
        window_mid     <= window_new;
        signed_top     <= signed_mid;
        signed_mid     <= signed_new;
        r2_zero        <= r1_zero;
        r2_vsum        <= vsum;
        r2_signed_vsum <= signed_vsum;
        r2_pixels      <= pixels_held;
      end
      if (!r1_zero) begin
        left_errors[r1_row] <= window_new[ERROR_COLUMNS-2];
      end
    end
  end

  // row 7 errors for below
  logic [ERROR_BITS*BLOCK_WIDTH-1:0] error_hold;
  logic [1:0] error_word;
  logic error_pending;
  logic [ERROR_ADDR_BITS-1:0] error_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_pending <= 1'b0;
      error_word    <= '0;
    end else if (r1_valid && !r1_zero && r1_row == ERROR_ROW) begin
      error_pending <= 1'b1;
      error_word    <= '0;
    end else if (error_pending) begin
      error_word <= error_word + 1'b1;
      if (error_word == 2'(ERROR_BLOCK_WORDS - 1)) begin
        error_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid && !r1_zero && r1_row == ERROR_ROW) begin
      for (int column = 0; column < BLOCK_WIDTH; column++) begin
        error_hold[column*ERROR_BITS+:ERROR_BITS] <= r1_errors[column+1];
      end
      error_base <= ERROR_ADDR_BITS'({r1_col, 2'b00});
    end
  end

  assign error_we = error_pending;
  assign error_waddr = error_base + ERROR_ADDR_BITS'(error_word);
  assign error_wdata = error_hold[error_word*ERROR_WORD_BITS+:ERROR_WORD_BITS];

  // stage 3: horizontal taps
  logic r3_valid;
  logic r3_zero;
  pred_entry_t r3_entry;
  smooth_row_t smooth;
  signed_smooth_row_t smooth_signed;

  always_comb begin
    for (int column = 0; column < BLOCK_WIDTH; column++) begin
      logic [HSUM_BITS-1:0] sum;
      logic signed [SIGNED_HSUM_BITS-1:0] signed_sum;
      sum = HSUM_BITS'(r2_vsum[column]) + (HSUM_BITS'(r2_vsum[column+1]) << 1)
          + HSUM_BITS'(r2_vsum[column+2]) + HSUM_BITS'(8);
      smooth[column] = error_t'(sum >> 4);
      signed_sum = SIGNED_HSUM_BITS'(r2_signed_vsum[column])
          + (SIGNED_HSUM_BITS'(r2_signed_vsum[column+1]) <<< 1)
          + SIGNED_HSUM_BITS'(r2_signed_vsum[column+2]) + SIGNED_HSUM_BITS'(8);
      smooth_signed[column] = signed_error_t'(signed_sum >>> 4);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) begin
      r3_zero  <= r2_zero;
      r3_entry <= '{smooth: smooth, pixels: r2_pixels};
    end
  end

  // ring in a register file, zero queue in flops
  logic [RING_BITS-1:0] ring_read;
  logic [RING_BITS-1:0] ring_read_next;
  logic [RING_BITS-1:0] ring_fill;
  logic [RING_COUNT_BITS-1:0] ring_count;
  logic [RING_COUNT_BITS-1:0] ring_reserved;
  ring_entry_t ring_wdata;
  pred_entry_t [ZERO_ROWS-1:0] zero_rows;
  logic [ZERO_BITS-1:0] zero_read;
  logic [ZERO_BITS-1:0] zero_write;
  logic [ZERO_COUNT_BITS-1:0] zero_count;
  logic [ZERO_COUNT_BITS-1:0] zero_reserved;
  logic ring_store;
  logic ring_push;
  logic zero_push;
  logic reserve_ring;
  logic reserve_zero;

  assign ring_store = r2_valid && !r2_zero;
  assign ring_push = r3_valid && !r3_zero;
  assign zero_push = r3_valid && r3_zero;
  assign reserve_ring = accept && state == ROWS_OWN && row != '0;
  assign reserve_zero = accept && state == ROWS_ZERO && row != '0;
  assign ring_room = ring_reserved < RING_COUNT_BITS'(RING_ROWS);
  assign zero_room = zero_reserved < ZERO_COUNT_BITS'(ZERO_ROWS);

  always_comb begin
    ring_read_next = ring_read;
    if (ring_pop) begin
      ring_read_next = (ring_read == RING_BITS'(RING_ROWS - 1)) ? '0 : ring_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_read     <= '0;
      ring_fill     <= '0;
      ring_count    <= '0;
      ring_reserved <= '0;
      zero_read     <= '0;
      zero_write    <= '0;
      zero_count    <= '0;
      zero_reserved <= '0;
    end else begin
      if (ring_store) begin
        ring_fill <= (ring_fill == RING_BITS'(RING_ROWS - 1)) ? '0 : ring_fill + 1'b1;
      end
      ring_read <= ring_read_next;
      ring_count <= ring_count + RING_COUNT_BITS'(ring_push) - RING_COUNT_BITS'(ring_pop);
      ring_reserved <= ring_reserved + RING_COUNT_BITS'(reserve_ring) - RING_COUNT_BITS'(ring_pop);
      if (zero_push) begin
        zero_write <= zero_write + 1'b1;
      end
      if (zero_pop) begin
        zero_read <= zero_read + 1'b1;
      end
      zero_count <= zero_count + ZERO_COUNT_BITS'(zero_push) - ZERO_COUNT_BITS'(zero_pop);
      zero_reserved <= zero_reserved + ZERO_COUNT_BITS'(reserve_zero) - ZERO_COUNT_BITS'(zero_pop);
    end
  end

  // Ring rows are written from the stage 3 sums a clock before they are
  // counted, because the read is registered. The head address is read every
  // clock.
  assign ring_wdata = '{smooth: smooth, smooth_signed: smooth_signed, pixels: r2_pixels};

  tsh_ram_1r1w #(
      .DEPTH(RING_ROWS),
      .WIDTH($bits(ring_entry_t))
  ) u_ring (
      .clk  (clk),
      .re   (1'b1),
      .raddr(ring_read_next),
      .rdata(ring_head),
      .we   (ring_store),
      .waddr(ring_fill),
      .wdata(ring_wdata)
  );

  always_ff @(posedge clk) begin
    if (zero_push) begin
      zero_rows[zero_write] <= r3_entry;
    end
  end

  assign ring_valid = ring_count != '0;
  assign zero_valid = zero_count != '0;
  assign zero_head  = zero_rows[zero_read];

endmodule
