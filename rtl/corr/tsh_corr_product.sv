module tsh_corr_product
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              job_correlate,
    input  logic                              job_valid,
    input  logic                              job_loaded,
    output logic                              job_start,
    output logic                              job_done,
    input  logic                              in_valid,
    output logic                              in_ready,
    input  logic signed [FFT_SAMPLE_BITS-1:0] in_re,
    input  logic signed [FFT_SAMPLE_BITS-1:0] in_im,
    input  logic        [     POINT_BITS-1:0] in_index,
    output logic                              stage_re,
    output logic        [STAGE_ADDR_BITS-1:0] stage_raddr,
    input  axi_data_t                         stage_rdata,
    output logic                              stage_we,
    output logic        [STAGE_ADDR_BITS-1:0] stage_waddr,
    output axi_data_t                         stage_wdata,
    output logic                              product_valid,
    input  logic                              product_ready,
    output logic signed [FFT_SAMPLE_BITS-1:0] product_re,
    output logic signed [FFT_SAMPLE_BITS-1:0] product_im,
    output logic                              product_last
);

  localparam int unsigned HALF_BITS = POINT_BITS / 2;
  localparam int unsigned LANE_BITS = $clog2(AXI_DATA_BITS / SPEC_WORD_BITS);
  localparam int unsigned CROSS_BITS = 2 * SPEC_PART_BITS + 1;
  localparam int unsigned CROSS_SHIFT = 2 * SPEC_FRACTION - PRODUCT_FRACTION;
  localparam int signed PRODUCT_MAX = 2 ** PRODUCT_FRACTION - 1;
  localparam int signed PRODUCT_MIN = -(2 ** PRODUCT_FRACTION);

  typedef logic signed [CROSS_BITS-1:0] cross_t;
  typedef logic signed [CROSS_BITS-CROSS_SHIFT-1:0] cross_rounded_t;

  typedef struct packed {
    logic correlate;
    logic last;
    logic [POINT_BITS-1:0] index;
  } carry_t;

  function automatic logic low_frequency(logic [HALF_BITS-1:0] frequency);
    return frequency == '0 || frequency == HALF_BITS'(1) || frequency == '1;
  endfunction

  function automatic logic signed [FFT_SAMPLE_BITS-1:0] limit(cross_rounded_t value);
    logic signed [FFT_SAMPLE_BITS-1:0] result;
    if (value > cross_rounded_t'(PRODUCT_MAX)) begin
      result = FFT_SAMPLE_BITS'(PRODUCT_MAX);
    end else if (value < cross_rounded_t'(PRODUCT_MIN)) begin
      result = FFT_SAMPLE_BITS'(PRODUCT_MIN);
    end else begin
      result = FFT_SAMPLE_BITS'(value);
    end
    return result;
  endfunction

  logic                                  active;
  logic                                  correlate;
  logic           [        POINT_BITS:0] accepted;
  logic                                  move;
  logic                                  in_fire;
  carry_t                                in_carry;
  logic                                  norm_valid;
  spec_part_t                            norm_re;
  spec_part_t                            norm_im;
  carry_t                                norm_carry;
  logic                                  fetch_valid;
  spec_part_t                            fetch_re;
  spec_part_t                            fetch_im;
  carry_t                                fetch_carry;
  logic           [       LANE_BITS-1:0] fetch_lane;
  logic           [  SPEC_WORD_BITS-1:0] previous;
  spec_part_t                            previous_re;
  spec_part_t                            previous_im;
  logic                                  cross_valid;
  carry_t                                cross_carry;
  logic signed    [2*SPEC_PART_BITS-1:0] re_re;
  logic signed    [2*SPEC_PART_BITS-1:0] im_im;
  logic signed    [2*SPEC_PART_BITS-1:0] im_re;
  logic signed    [2*SPEC_PART_BITS-1:0] re_im;
  cross_rounded_t                        cross_re;
  cross_rounded_t                        cross_im;
  logic                                  cleared;

  // one job per window
  assign job_start = job_valid && job_loaded && !active;
  assign move = !(product_valid && !product_ready);
  assign in_ready = move && active && accepted != (POINT_BITS + 1)'(WINDOW_POINTS);
  assign in_fire = in_valid && in_ready;
  assign in_carry = '{
          correlate: correlate,
          last: accepted == (POINT_BITS + 1)'(WINDOW_POINTS - 1),
          index: in_index
      };
  assign job_done = fetch_valid && move && fetch_carry.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      correlate <= 1'b0;
      accepted <= '0;
    end else begin
      if (job_start) begin
        active <= 1'b1;
        correlate <= job_correlate;
        accepted <= '0;
      end else if (in_fire) begin
        accepted <= accepted + 1'b1;
      end
      if (job_done) begin
        active <= 1'b0;
      end
    end
  end

  // unit magnitude
  tsh_corr_norm #(
      .CARRY_BITS($bits(carry_t))
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .move     (move),
      .in_valid (in_fire),
      .in_re    (in_re),
      .in_im    (in_im),
      .in_carry (in_carry),
      .out_valid(norm_valid),
      .out_re   (norm_re),
      .out_im   (norm_im),
      .out_carry(norm_carry)
  );

  // the previous point is replaced in place, which is safe because its word returns 32
  // points later
  assign stage_re = norm_valid && move;
  assign stage_raddr = {
    norm_carry.index[POINT_BITS-1:HALF_BITS],
    norm_carry.index[HALF_BITS-1:HALF_BITS-(STAGE_ADDR_BITS-HALF_BITS)]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else if (move) begin
      fetch_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      fetch_re <= norm_re;
      fetch_im <= norm_im;
      fetch_carry <= norm_carry;
      fetch_lane <= norm_carry.index[LANE_BITS-1:0];
    end
  end

  assign previous = stage_rdata[fetch_lane*SPEC_WORD_BITS+:SPEC_WORD_BITS];
  assign previous_re = previous[SPEC_PART_BITS-1:0];
  assign previous_im = previous[SPEC_WORD_BITS-1:SPEC_PART_BITS];

  always_comb begin
    stage_wdata = stage_rdata;
    stage_wdata[fetch_lane*SPEC_WORD_BITS+:SPEC_WORD_BITS] = {fetch_im, fetch_re};
  end

  assign stage_we = fetch_valid && move;
  assign stage_waddr = {
    fetch_carry.index[POINT_BITS-1:HALF_BITS],
    fetch_carry.index[HALF_BITS-1:HALF_BITS-(STAGE_ADDR_BITS-HALF_BITS)]
  };

  // cross-power with previous conjugate
  always_ff @(posedge clk) begin
    if (move) begin
      re_re <= fetch_re * previous_re;
      im_im <= fetch_im * previous_im;
      im_re <= fetch_im * previous_re;
      re_im <= fetch_re * previous_im;
      cross_carry <= fetch_carry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_valid <= 1'b0;
    end else if (move) begin
      cross_valid <= fetch_valid;
    end
  end

  assign cross_re = cross_rounded_t'((cross_t'(re_re) + cross_t'(im_im) +
                                     cross_t'(1 << (CROSS_SHIFT - 1))) >>> CROSS_SHIFT);
  assign cross_im = cross_rounded_t'((cross_t'(im_re) - cross_t'(re_im) +
                                     cross_t'(1 << (CROSS_SHIFT - 1))) >>> CROSS_SHIFT);

  // own spectrum, nine lowest points
  assign cleared = !cross_carry.correlate || (low_frequency(
      cross_carry.index[HALF_BITS-1:0]
  ) && low_frequency(
      cross_carry.index[POINT_BITS-1:HALF_BITS]
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else if (move) begin
      product_valid <= cross_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      product_re   <= cleared ? '0 : limit(cross_re);
      product_im   <= cleared ? '0 : limit(cross_im);
      product_last <= cross_carry.last;
    end
  end

endmodule
