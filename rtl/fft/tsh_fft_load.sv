module tsh_fft_load
  import tsh_pkg::*;
  import tsh_fft_tables_pkg::*;
#(
    localparam int unsigned INDEX_BITS = FFT_INDEX_BITS,
    localparam int unsigned SHIFT_BITS = 6
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [DEC_SAMPLE_BITS-1:0] push_sample,
    input  logic [     INDEX_BITS-1:0] push_index,
    input  logic                       push_last,
    output logic                       ready,
    output logic [DEC_SAMPLE_BITS-1:0] mean,
    output logic [     SHIFT_BITS-1:0] shift,
    input  logic                       take
);

  localparam int unsigned BANDS = 16;
  localparam int unsigned BAND_BITS = 4;
  localparam int unsigned HALF_BITS = 4;
  localparam int unsigned SUM_BITS = DEC_SAMPLE_BITS + INDEX_BITS;
  localparam int unsigned DEVIATION_BITS = DEC_SAMPLE_BITS;
  localparam int unsigned BOUND_BITS = 32;
  localparam int unsigned TOP_SHIFT = 33;

  typedef enum logic [1:0] {
    LOAD_COLLECT = 2'd0,
    LOAD_BANDS   = 2'd1,
    LOAD_SHIFT   = 2'd2,
    LOAD_READY   = 2'd3
  } load_state_e;

  typedef logic [DEC_SAMPLE_BITS-1:0] sample_t;
  typedef logic signed [DEC_SAMPLE_BITS:0] signed_t;

  load_state_e                      state;
  logic                             held_valid;
  sample_t                          held_sample;
  logic        [     BAND_BITS-1:0] held_band;
  logic                             held_last;
  logic        [     HALF_BITS-1:0] fold_x;
  logic        [     HALF_BITS-1:0] fold_y;
  logic        [      SUM_BITS-1:0] sum;
  sample_t                          band_min        [BANDS];
  sample_t                          band_max        [BANDS];
  logic        [         BANDS-1:0] band_seen;
  logic        [     BAND_BITS-1:0] scan;
  logic                             scan_valid;
  logic        [     BAND_BITS-1:0] scan_band;
  logic        [DEVIATION_BITS-1:0] deviation;
  logic                             deviation_valid;
  logic        [     BAND_BITS-1:0] deviation_band;
  signed_t                          above;
  signed_t                          below;
  logic        [    BOUND_BITS-1:0] bound;
  logic        [    BOUND_BITS-1:0] scaled;
  logic                             scan_done;
  logic        [               5:0] bound_log2;

  // fold the window onto one quadrant
  assign fold_x = push_index[HALF_BITS] ? ~push_index[HALF_BITS-1:0] : push_index[HALF_BITS-1:0];
  assign fold_y = push_index[INDEX_BITS/2+HALF_BITS] ? ~push_index[INDEX_BITS/2+:HALF_BITS] :
      push_index[INDEX_BITS/2+:HALF_BITS];

  always_ff @(posedge clk) begin
    held_sample <= push_sample;
    held_band   <= WINDOW_BAND[{fold_y, fold_x}];
    held_last   <= push_last;
  end

  // sum and band extremes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      sum <= '0;
      band_seen <= '0;
    end else begin
      held_valid <= push;
      if (take) begin
        sum <= '0;
        band_seen <= '0;
      end else if (held_valid) begin
        sum <= sum + SUM_BITS'(held_sample);
        band_seen[held_band] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_valid) begin
      if (!band_seen[held_band] || held_sample < band_min[held_band]) begin
        band_min[held_band] <= held_sample;
      end
      if (!band_seen[held_band] || held_sample > band_max[held_band]) begin
        band_max[held_band] <= held_sample;
      end
    end
  end

  assign mean = sum[SUM_BITS-1:INDEX_BITS];

  // band bound and shift
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LOAD_COLLECT;
      scan <= '0;
      scan_valid <= 1'b0;
      deviation_valid <= 1'b0;
      scan_done <= 1'b0;
    end else begin
      scan_valid <= 1'b0;
      deviation_valid <= scan_valid;
      scan_done <= 1'b0;
      case (state)
        LOAD_COLLECT: begin
          if (held_valid && held_last) begin
            state <= LOAD_BANDS;
            scan  <= '0;
          end
        end
        LOAD_BANDS: begin
          scan_valid <= 1'b1;
          scan <= scan + 1'b1;
          if (scan == BAND_BITS'(BANDS - 1)) begin
            state <= LOAD_SHIFT;
          end
        end
        LOAD_SHIFT: begin
          scan_done <= !scan_done && !scan_valid && !deviation_valid;
          if (scan_done) begin
            state <= LOAD_READY;
          end
        end
        LOAD_READY: begin
          if (take) begin
            state <= LOAD_COLLECT;
          end
        end
        default: state <= LOAD_COLLECT;
      endcase
    end
  end

  assign above = signed_t'({1'b0, band_max[scan_band]}) - signed_t'({1'b0, mean});
  assign below = signed_t'({1'b0, mean}) - signed_t'({1'b0, band_min[scan_band]});

  always_ff @(posedge clk) begin
    scan_band <= scan;
    deviation_band <= scan_band;
    if (scan_valid) begin
      if (!band_seen[scan_band]) begin
        deviation <= '0;
      end else if (above > below) begin
        deviation <= DEVIATION_BITS'(above);
      end else begin
        deviation <= DEVIATION_BITS'(below);
      end
    end
  end

  assign scaled = BOUND_BITS'(deviation) << ({1'b0, deviation_band} + 1'b1);

  always_ff @(posedge clk) begin
    if (state == LOAD_COLLECT) begin
      bound <= '0;
    end else if (deviation_valid && scaled > bound) begin
      bound <= scaled;
    end
  end

  // leading one of the bound
  always_comb begin
    bound_log2 = '0;
    for (int i = 0; i < BOUND_BITS; i++) begin
      if (bound[i]) begin
        bound_log2 = 6'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_done) begin
      shift <= bound == '0 ? '0 : SHIFT_BITS'(TOP_SHIFT) - bound_log2;
    end
  end

  assign ready = state == LOAD_READY;

endmodule
