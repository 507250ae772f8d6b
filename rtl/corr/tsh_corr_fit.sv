module tsh_corr_fit
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    peaks_done,
    output logic                                    peaks_take,
    input  corr_candidate_t  [PEAKS_PER_WINDOW-1:0] candidates,
    input  plane_t                                  origin,
    input  logic signed      [    FFT_EXP_BITS-1:0] plane_shift,
    input  corr_result_job_t                        job,
    input  logic                                    job_valid,
    output logic                                    job_done,
    input  logic                                    dropped,
    output logic                                    table_we,
    output corr_job_t                               table_job,
    output corr_entry_t                             table_entry
);

  localparam int unsigned HALF_BITS = POINT_BITS / 2;
  localparam int unsigned DIVIDE_BITS = PLANE_BITS + 5;
  localparam int unsigned FIT_BITS = 3;
  localparam int unsigned FRACTION_BITS = 8;
  localparam int signed LIMIT_X = MV_X_LIMIT;
  localparam int signed LIMIT_Y = MV_Y_LIMIT;

  typedef logic signed [PLANE_BITS+1:0] difference_t;
  typedef logic [DIVIDE_BITS-1:0] divide_t;
  typedef logic signed [MV_BITS+1:0] vector_t;

  typedef enum logic [2:0] {
    FIT_IDLE    = 3'd0,
    FIT_SETUP   = 3'd1,
    FIT_X       = 3'd2,
    FIT_Y_START = 3'd3,
    FIT_Y       = 3'd4,
    FIT_KEEP    = 3'd5,
    FIT_ADMIT   = 3'd6,
    FIT_WRITE   = 3'd7
  } fit_state_e;

  function automatic logic [PEAK_HEIGHT_BITS-1:0] height_of(plane_t value,
                                                            logic signed [FFT_EXP_BITS-1:0] shift);
    logic signed [PLANE_BITS+1:0] rounded;
    logic [PEAK_HEIGHT_BITS-1:0] result;
    rounded = ((PLANE_BITS + 2)'(value) + ((PLANE_BITS + 2)'(1) <<< (shift + 1'b1))) >>>
        (shift + FFT_EXP_BITS'(2));
    if (rounded < 0) begin
      result = '0;
    end else if (rounded > (PLANE_BITS + 2)'(2 ** PEAK_HEIGHT_BITS - 1)) begin
      result = '1;
    end else begin
      result = PEAK_HEIGHT_BITS'(rounded);
    end
    return result;
  endfunction

  function automatic vector_t signed_position(logic [HALF_BITS-1:0] position);
    return position[HALF_BITS-1] ? vector_t'({1'b0, position}) - vector_t'(FFT_POINTS) :
        vector_t'({1'b0, position});
  endfunction

  fit_state_e                                           state;
  corr_candidate_t [              PEAKS_PER_WINDOW-1:0] held;
  logic            [      $clog2(PEAKS_PER_WINDOW)-1:0] current;
  logic            [    $clog2(PEAKS_PER_WINDOW+1)-1:0] kept;
  peak_t           [              PEAKS_PER_WINDOW-1:0] list;
  logic                                                 drop;
  corr_candidate_t                                      candidate;
  difference_t                                          numerator;
  difference_t                                          spread;
  difference_t                                          absolute;
  logic                                                 negative;
  divide_t                                              magnitude;
  logic                                                 divide_start;
  logic                                                 divide_done;
  logic            [                      FIT_BITS-1:0] quotient;
  vector_t                                              offset_x;
  vector_t                                              vector_x;
  vector_t                                              vector_y;
  logic                                                 in_range;
  logic            [              PEAK_HEIGHT_BITS-1:0] origin_height;
  logic            [PEAK_HEIGHT_BITS+FRACTION_BITS-1:0] zero_bound;
  logic                                                 admit;
  logic                                                 range_hold;

  assign candidate = held[current];

  // parabola through three points
  always_comb begin
    if (state == FIT_Y_START || state == FIT_Y) begin
      numerator = difference_t'(candidate.below) - difference_t'(candidate.above);
      spread = (difference_t'(candidate.value) <<< 1) - difference_t'(candidate.above) -
          difference_t'(candidate.below);
    end else begin
      numerator = difference_t'(candidate.right) - difference_t'(candidate.left);
      spread = (difference_t'(candidate.value) <<< 1) - difference_t'(candidate.left) -
          difference_t'(candidate.right);
    end
  end

  assign negative  = numerator < 0;
  assign absolute  = negative ? -numerator : numerator;
  assign magnitude = divide_t'(absolute);

  tsh_corr_divider #(
      .VALUE_BITS   (DIVIDE_BITS),
      .QUOTIENT_BITS(FIT_BITS)
  ) u_divider (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (divide_start),
      .dividend((magnitude << 3) + divide_t'(spread)),
      .divisor (divide_t'(spread) << 1),
      .done    (divide_done),
      .quotient(quotient)
  );

  // sequence over the four candidates
  assign divide_start = (state == FIT_SETUP && candidate.valid) || state == FIT_Y_START;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FIT_IDLE;
      current <= '0;
      kept <= '0;
      drop <= 1'b0;
    end else begin
      case (state)
        FIT_IDLE: begin
          if (peaks_done && job_valid) begin
            state <= FIT_SETUP;
            current <= '0;
            kept <= '0;
            drop <= dropped || !job.job.correlate;
          end
        end
        FIT_SETUP: begin
          state <= candidate.valid ? FIT_X : FIT_ADMIT;
        end
        FIT_X: begin
          if (divide_done) begin
            state <= FIT_Y_START;
          end
        end
        FIT_Y_START: state <= FIT_Y;
        FIT_Y: begin
          if (divide_done) begin
            state <= FIT_KEEP;
          end
        end
        FIT_KEEP: begin
          if (in_range) begin
            kept <= kept + 1'b1;
          end
          current <= current + 1'b1;
          state   <= current == '1 ? FIT_ADMIT : FIT_SETUP;
        end
        FIT_ADMIT: state <= FIT_WRITE;
        FIT_WRITE: state <= FIT_IDLE;
        default: state <= FIT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == FIT_IDLE) begin
      held <= candidates;
    end
  end

  // signed quotient in half pixels
  always_ff @(posedge clk) begin
    if (state == FIT_X && divide_done) begin
      offset_x <= negative ? -vector_t'(quotient) : vector_t'(quotient);
    end
  end

  assign vector_x = -(vector_t'(signed_position(candidate.index[HALF_BITS-1:0]) <<< 3) + offset_x);
  assign vector_y = -(vector_t'(signed_position(
      candidate.index[POINT_BITS-1:HALF_BITS]
  ) <<< 3) + (negative ? -vector_t'(quotient) : vector_t'(quotient)));

  always_ff @(posedge clk) begin
    if (state == FIT_IDLE) begin
      list <= '0;
    end else if (state == FIT_Y && divide_done && in_range) begin
      list[kept].valid  <= 1'b1;
      list[kept].height <= height_of(candidate.value, plane_shift);
      list[kept].mv.x   <= MV_BITS'(vector_x);
      list[kept].mv.y   <= MV_BITS'(vector_y);
    end
  end

  // range gate
  always_ff @(posedge clk) begin
    if (state == FIT_Y && divide_done) begin
      range_hold <= vector_x >= -vector_t'(LIMIT_X) && vector_x <= vector_t'(LIMIT_X) &&
          vector_y >= -vector_t'(LIMIT_Y) && vector_y <= vector_t'(LIMIT_Y);
    end
  end

  assign in_range = (state == FIT_Y) ?
      vector_x >= -vector_t'(LIMIT_X) && vector_x <= vector_t'(LIMIT_X) &&
      vector_y >= -vector_t'(LIMIT_Y) && vector_y <= vector_t'(LIMIT_Y) : range_hold;

  // zero test, first kept peak
  assign origin_height = height_of(origin, plane_shift);
  assign zero_bound = list[0].height * job.peak_frac;

  always_ff @(posedge clk) begin
    if (state == FIT_ADMIT) begin
      admit <= drop || !list[0].valid ||
          {FRACTION_BITS'(0), origin_height} >= (zero_bound >> FRACTION_BITS);
    end
  end

  assign table_we = state == FIT_WRITE;
  assign table_job = job.job;
  assign table_entry.admit = admit;
  assign table_entry.peaks = drop ? '0 : list;
  assign job_done = state == FIT_WRITE;
  assign peaks_take = state == FIT_WRITE;

endmodule
