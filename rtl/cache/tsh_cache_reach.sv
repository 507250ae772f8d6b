module tsh_cache_reach
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               restart,
    input  logic   [TC_BITS:0] row_tiles,
    input  logic               capture,
    input  pin_t               capture_block,
    // verilator lint_off UNUSEDSIGNAL
    // right edge unused
    input  box_t               capture_box,
    // verilator lint_on UNUSEDSIGNAL
    output reach_t             reach
);

  typedef logic [HR_BITS-2:0] tile_row_t;

  // block position
  pin_t                  target;
  pin_t                  position;
  tc_t                   column;
  tile_row_t             row;
  pin_t                  remaining;
  logic      [TC_BITS:0] room;
  logic                  behind;
  logic                  same_row;

  assign behind    = position < target;
  assign remaining = target - position;
  assign room      = row_tiles - TC_BITS'(1) - {1'b0, column};
  assign same_row  = remaining <= pin_t'(room);

  // last captured extent
  logic       pending;
  pin_t       pending_block;
  hr_t        pending_top;
  hr_t        pending_bottom;
  tc_t        pending_left;
  logic       apply;
  reach_row_t block_top;
  reach_row_t relative_top;
  reach_row_t relative_bottom;

  assign apply           = pending && pending_block == position && !behind;
  assign block_top       = reach_row_t'({row, 1'b0});
  assign relative_top    = reach_row_t'({2'b00, pending_top}) - block_top;
  assign relative_bottom = reach_row_t'({2'b00, pending_bottom}) - block_top;

  // row extents, this and previous
  logic       run_valid;
  reach_row_t run_top;
  reach_row_t run_bottom;
  logic       previous_valid;
  reach_row_t previous_top;
  reach_row_t previous_bottom;
  logic       left_valid;
  tc_t        left;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      target         <= '0;
      position       <= '0;
      column         <= '0;
      row            <= '0;
      pending        <= 1'b0;
      run_valid      <= 1'b0;
      previous_valid <= 1'b0;
      left_valid     <= 1'b0;
    end else begin
      if (capture) begin
        target  <= capture_block;
        pending <= 1'b1;
      end else if (apply) begin
        pending <= 1'b0;
      end

      if (behind) begin
        left_valid <= 1'b0;
        if (same_row) begin
          position <= target;
          column   <= column + TC_BITS'(remaining);
        end else begin
          position       <= position + pin_t'(room) + 1'b1;
          column         <= '0;
          row            <= row + 1'b1;
          run_valid      <= 1'b0;
          previous_valid <= run_valid;
        end
      end else if (apply) begin
        run_valid  <= 1'b1;
        left_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      pending_block  <= capture_block;
      pending_top    <= capture_box.hr_lo;
      pending_bottom <= capture_box.hr_hi;
      pending_left   <= capture_box.tc_lo;
    end
    if (behind && !same_row) begin
      previous_top    <= run_top;
      previous_bottom <= run_bottom;
    end
    if (apply) begin
      run_top    <= (!run_valid || relative_top < run_top) ? relative_top : run_top;
      run_bottom <= (!run_valid || relative_bottom > run_bottom) ? relative_bottom : run_bottom;
      left       <= (!left_valid || pending_left < left) ? pending_left : left;
    end
  end

  // reach, this row and next
  reach_row_t top;
  reach_row_t bottom;

  always_comb begin
    top    = '0;
    bottom = reach_row_t'(1);
    if (run_valid && previous_valid) begin
      top    = (run_top < previous_top) ? run_top : previous_top;
      bottom = (run_bottom > previous_bottom) ? run_bottom : previous_bottom;
    end else if (run_valid) begin
      top    = run_top;
      bottom = run_bottom;
    end else if (previous_valid) begin
      top    = previous_top;
      bottom = previous_bottom;
    end
  end

  always_ff @(posedge clk) begin
    reach.current_top    <= block_top + top;
    reach.current_bottom <= block_top + bottom;
    reach.next_top       <= block_top + top + reach_row_t'(2);
    reach.next_bottom    <= block_top + bottom + reach_row_t'(2);
    reach.future_left    <= left_valid ? left : column;
    reach.far_current    <= row_tiles + {1'b0, column};
    reach.far_other      <= row_tiles;
  end

endmodule
