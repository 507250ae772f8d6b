module tsh_corr_peaks
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   in_valid,
    output logic                                   in_ready,
    input  plane_t                                 in_value,
    input  logic            [      POINT_BITS-1:0] in_index,
    input  logic signed     [    FFT_EXP_BITS-1:0] in_exponent,
    output logic                                   done,
    input  logic                                   take,
    output corr_candidate_t [PEAKS_PER_WINDOW-1:0] candidates,
    output plane_t                                 origin,
    output logic signed     [    FFT_EXP_BITS-1:0] plane_shift
);

  localparam int unsigned SIZE = FFT_POINTS;
  localparam int unsigned HALF_BITS = POINT_BITS / 2;
  localparam int unsigned SLOTS = 6;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned STEP_BITS = HALF_BITS + 1;
  localparam int unsigned STEPS = SIZE + 2;
  localparam int unsigned TRANSFORM_GAIN = 10;

  typedef logic [HALF_BITS-1:0] coord_t;

  typedef enum logic [1:0] {
    PEAKS_COLLECT = 2'd0,
    PEAKS_FINISH  = 2'd1,
    PEAKS_HOLD    = 2'd2
  } peaks_state_e;

  // rows 0 and 1 stay for the wrap-around tests, the others rotate
  function automatic logic [SLOT_BITS-1:0] slot_of(coord_t plane_row);
    logic [1:0] ring;
    logic [SLOT_BITS-1:0] result;
    ring = plane_row[1:0] - 2'd2;
    if (plane_row < HALF_BITS'(2)) begin
      result = SLOT_BITS'(plane_row);
    end else begin
      result = SLOT_BITS'(2) + SLOT_BITS'(ring);
    end
    return result;
  endfunction

  function automatic logic better(plane_t value, logic [POINT_BITS-1:0] index, logic held_valid,
                                  plane_t held_value, logic [POINT_BITS-1:0] held_index);
    return !held_valid || value > held_value || (value == held_value && index < held_index);
  endfunction

  peaks_state_e                           state;
  logic            [         HALF_BITS:0] arrived;
  logic            [       HALF_BITS-1:0] arrival_column;
  coord_t                                 arrival_row;
  logic                                   in_fire;
  logic                                   slot_free;
  logic            [         HALF_BITS:0] scanned;
  coord_t                                 scan_row;
  logic                                   scan_active;
  logic                                   scan_ready;
  logic            [       STEP_BITS-1:0] step;
  coord_t                                 load_column;
  plane_t                                 window         [3][3];
  logic                                   window_valid;
  coord_t                                 window_column;
  coord_t                                 window_row;
  logic                                   maximum;
  corr_candidate_t                        found;
  logic                                   found_origin;
  logic signed     [        PLANE_BITS:0] threshold;
  logic                                   found_pending;
  logic signed     [    FFT_EXP_BITS-1:0] shift;
  corr_candidate_t [PEAKS_PER_WINDOW-1:0] ranked;

  assign arrival_row = in_index[POINT_BITS-1:HALF_BITS];
  assign arrival_column = in_index[HALF_BITS-1:0];

  // rotating slot release
  assign slot_free = arrived < (HALF_BITS + 1)'(SLOTS) || scanned + (HALF_BITS + 1)'(3) >= arrived;
  assign in_ready = state == PEAKS_COLLECT && arrived != (HALF_BITS + 1)'(SIZE) && slot_free;
  assign in_fire = in_valid && in_ready;

  // The row stores are packed so that they stay in flip-flops, because the
  // flow refuses an inferred memory of more than 4,096 bits.
  plane_t [SLOTS-1:0][SIZE-1:0] rows;

  always_ff @(posedge clk) begin
    if (in_fire) begin
      rows[slot_of(arrival_row)][arrival_column] <= in_value;
    end
  end

  // scan rows 1 to 31 as their lower neighbours arrive, then row 0
  assign scan_row = scanned == (HALF_BITS + 1)'(SIZE - 1) ? '0 : coord_t'(scanned + 1'b1);
  assign scan_ready = scanned == (HALF_BITS + 1)'(SIZE - 1) || scanned == (HALF_BITS + 1)'(SIZE - 2) ?
      arrived == (HALF_BITS + 1)'(SIZE) : arrived > scanned + (HALF_BITS + 1)'(2);
  assign load_column = coord_t'(step - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PEAKS_COLLECT;
      arrived <= '0;
      scanned <= '0;
      scan_active <= 1'b0;
      step <= '0;
      window_valid <= 1'b0;
      shift <= '0;
    end else begin
      if (in_fire && arrival_column == '1) begin
        arrived <= arrived + 1'b1;
      end
      if (in_fire) begin
        shift <= FFT_EXP_BITS'(TRANSFORM_GAIN) - in_exponent;
      end

      window_valid <= scan_active && step >= STEP_BITS'(2);
      if (!scan_active && scan_ready && scanned != (HALF_BITS + 1)'(SIZE) &&
          state != PEAKS_HOLD) begin
        scan_active <= 1'b1;
        step <= '0;
      end else if (scan_active) begin
        step <= step + 1'b1;
        if (step == STEP_BITS'(STEPS - 1)) begin
          scan_active <= 1'b0;
          scanned <= scanned + 1'b1;
        end
      end

      case (state)
        PEAKS_COLLECT: begin
          if (arrived == (HALF_BITS + 1)'(SIZE)) begin
            state <= PEAKS_FINISH;
          end
        end
        PEAKS_FINISH: begin
          if (scanned == (HALF_BITS + 1)'(SIZE) && !scan_active && !window_valid &&
              !found_pending) begin
            state <= PEAKS_HOLD;
          end
        end
        PEAKS_HOLD: begin
          if (take) begin
            state   <= PEAKS_COLLECT;
            arrived <= '0;
            scanned <= '0;
          end
        end
        default: state <= PEAKS_COLLECT;
      endcase
    end
  end

  // one column read per slot, shared by the three window rows
  plane_t column_values[SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      column_values[slot] = rows[slot][load_column];
    end
  end

  // sliding 3 x 3 window
  always_ff @(posedge clk) begin
    if (scan_active) begin
      for (int r = 0; r < 3; r++) begin
        window[r][0] <= window[r][1];
        window[r][1] <= window[r][2];
      end
      window[0][2] <= column_values[slot_of(scan_row-1'b1)];
      window[1][2] <= column_values[slot_of(scan_row)];
      window[2][2] <= column_values[slot_of(scan_row+1'b1)];
      window_column <= coord_t'(step - STEP_BITS'(2));
      window_row <= scan_row;
    end
  end

  // local maximum, earlier wins ties
  assign threshold = (PLANE_BITS + 1)'(1) <<< (shift + 1'b1);
  assign maximum = window[1][1] > window[0][0] && window[1][1] > window[0][1] &&
      window[1][1] > window[0][2] && window[1][1] > window[1][0] &&
      window[1][1] >= window[1][2] && window[1][1] >= window[2][0] &&
      window[1][1] >= window[2][1] && window[1][1] >= window[2][2] &&
      (PLANE_BITS + 1)'(window[1][1]) >= threshold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found <= '0;
      found_origin <= 1'b0;
      found_pending <= 1'b0;
    end else begin
      found_pending <= window_valid;
      found.valid <= window_valid && maximum;
      found_origin <= window_valid && window_row == '0 && window_column == '0;
      found.value <= window[1][1];
      found.index <= {window_row, window_column};
      found.left <= window[1][0];
      found.right <= window[1][2];
      found.above <= window[0][1];
      found.below <= window[2][1];
    end
  end

  // four best, in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ranked <= '0;
      origin <= '0;
    end else if (state == PEAKS_HOLD && take) begin
      ranked <= '0;
    end else begin
      if (found_origin) begin
        origin <= found.value;
      end
      if (found.valid) begin
        for (int i = 0; i < PEAKS_PER_WINDOW; i++) begin
          if (better(
                  found.value, found.index, ranked[i].valid, ranked[i].value, ranked[i].index
              )) begin
            if (i == 0 || !better(
                    found.value,
                    found.index,
                    ranked[i-1].valid,
                    ranked[i-1].value,
                    ranked[i-1].index
                )) begin
              ranked[i] <= found;
            end else begin
              ranked[i] <= ranked[i-1];
            end
          end
        end
      end
    end
  end

  assign done = state == PEAKS_HOLD;
  assign candidates = ranked;
  assign plane_shift = shift;

endmodule
