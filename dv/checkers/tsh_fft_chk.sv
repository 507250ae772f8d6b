module tsh_fft_chk
  import tsh_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sample_valid,
    input logic                              sample_ready,
    input logic        [DEC_SAMPLE_BITS-1:0] sample,
    input logic                              sample_last,
    input logic                              product_valid,
    input logic                              product_ready,
    input logic signed [FFT_SAMPLE_BITS-1:0] product_re,
    input logic signed [FFT_SAMPLE_BITS-1:0] product_im,
    input logic                              product_last,
    input logic                              out_valid,
    input logic                              out_ready,
    input fft_pass_e                         out_pass,
    input logic signed [FFT_SAMPLE_BITS-1:0] out_re,
    input logic signed [FFT_SAMPLE_BITS-1:0] out_im,
    input logic signed [   FFT_EXP_BITS-1:0] out_exponent,
    input logic        [ FFT_INDEX_BITS-1:0] out_index,
    input logic                              out_last,
    input logic        [                2:0] state,
    input logic                              core_write,
    input fft_pass_e                         core_write_pass,
    input logic                              load_write,
    input logic        [   FFT_INDEX_BITS:0] load_count,
    input logic        [   FFT_INDEX_BITS:0] feed_count,
    input logic        [   FFT_INDEX_BITS:0] product_count,
    input logic                              feed_push,
    input logic                              feed_full,
    input logic                              result_push,
    input logic                              result_full,
    input logic                              result_pop,
    input logic        [                5:0] window_shift,
    input logic signed [                5:0] column_shift,
    input logic signed [                5:0] row_shift
);

  localparam int unsigned POINTS = FFT_POINTS * FFT_POINTS;
  localparam int unsigned COUNT_BITS = FFT_INDEX_BITS + 1;
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_FORWARD_ROWS = 3'd1;
  localparam logic [2:0] STATE_FORWARD_COLUMNS = 3'd2;
  localparam logic [2:0] STATE_INVERSE_COLUMNS = 3'd3;
  localparam logic [2:0] STATE_INVERSE_ROWS = 3'd4;
  localparam int EXPONENT_MIN = -(2 ** (FFT_EXP_BITS - 1));
  localparam int EXPONENT_MAX = 2 ** (FFT_EXP_BITS - 1) - 1;
  localparam int TRANSFORM_GAIN = 10;

  typedef logic [COUNT_BITS-1:0] count_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic      sample_fire;
  logic      product_fire;
  logic      out_fire;
  count_t    samples_seen;
  count_t    products_seen;
  count_t    results_seen;
  fft_pass_e result_pass;
  int        spectrum_exponent;
  int        plane_exponent;

  assign sample_fire = sample_valid && sample_ready;
  assign product_fire = product_valid && product_ready;
  assign out_fire = out_valid && out_ready;
  assign spectrum_exponent = TRANSFORM_GAIN - int'(window_shift) - int'(column_shift);
  assign plane_exponent = TRANSFORM_GAIN - int'(row_shift);

  // reference counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_seen  <= '0;
      products_seen <= '0;
      results_seen  <= '0;
      result_pass   <= FFT_FORWARD_COLUMNS;
    end else begin
      if (sample_fire) begin
        samples_seen <= samples_seen == count_t'(POINTS - 1) ? '0 : samples_seen + 1'b1;
      end
      if (product_fire) begin
        products_seen <= products_seen == count_t'(POINTS - 1) ? '0 : products_seen + 1'b1;
      end
      if (out_fire) begin
        results_seen <= out_last ? '0 : results_seen + 1'b1;
        if (out_last) begin
          result_pass <= result_pass == FFT_FORWARD_COLUMNS ? FFT_INVERSE_ROWS : FFT_FORWARD_COLUMNS;
        end
      end
    end
  end

  // handshakes
  sample_held :
  assert property (sample_valid && !sample_ready |=> sample_valid && $stable({sample, sample_last}))
  else $error("window sample changed while held off");

  product_held :
  assert property (product_valid && !product_ready |=> product_valid && $stable(
      {product_re, product_im, product_last}
  ))
  else $error("product changed while held off");

  result_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      {out_pass, out_re, out_im, out_exponent, out_index, out_last}
  ))
  else $error("result changed while held off");

  known_controls :
  assert property (!$isunknown({sample_ready, product_ready, out_valid}))
  else $error("engine handshake unknown");

  // points per pass
  sample_count :
  assert property (sample_fire |-> sample_last == (samples_seen == count_t'(POINTS - 1)))
  else $error("sample_last is not on the 1024th sample");

  product_count_last :
  assert property (product_fire |-> product_last == (products_seen == count_t'(POINTS - 1)))
  else $error("product_last is not on the 1024th product");

  result_count :
  assert property (out_fire |-> out_last == (results_seen == count_t'(POINTS - 1)))
  else $error("out_last is not on the 1024th point of a pass");

  result_order :
  assert property (out_fire |-> out_pass == result_pass)
  else $error("spectrum and phase-plane passes do not alternate");

  sample_range :
  assert property (out_fire && out_pass == FFT_FORWARD_COLUMNS |-> out_exponent == FFT_EXP_BITS'(
      spectrum_exponent
  ))
  else $error("spectrum exponent overflowed");

  plane_range :
  assert property (out_fire && out_pass == FFT_INVERSE_ROWS |-> out_exponent == FFT_EXP_BITS'(
      plane_exponent
  ))
  else $error("phase-plane exponent overflowed");

  exponent_bounds :
  assert property (spectrum_exponent >= EXPONENT_MIN && spectrum_exponent <= EXPONENT_MAX &&
      plane_exponent >= EXPONENT_MIN && plane_exponent <= EXPONENT_MAX)
  else $error("block exponent outside its field");

  shift_bounds :
  assert property (window_shift <= 6'd32 && column_shift >= -6'sd1 && column_shift <= 6'sd18 &&
      row_shift >= -6'sd1 && row_shift <= 6'sd18)
  else $error("block shift outside its range");

  // transpose buffer ownership
  one_writer :
  assert property (!(core_write && load_write))
  else $error("load and core write the buffer in one clock");

  write_own_pass :
  assert property (core_write |-> (state == STATE_FORWARD_ROWS && core_write_pass == FFT_FORWARD_ROWS) ||
      (state == STATE_FORWARD_COLUMNS && core_write_pass == FFT_FORWARD_COLUMNS) ||
      (state == STATE_INVERSE_COLUMNS && core_write_pass == FFT_INVERSE_COLUMNS))
  else $error("a pass wrote the buffer outside its own turn");

  load_behind_reads :
  assert property (load_write |-> state == STATE_IDLE ||
      (state == STATE_INVERSE_ROWS && load_count < feed_count))
  else $error("window load overtook the inverse row reads");

  product_behind_reads :
  assert property (product_fire |-> state == STATE_INVERSE_COLUMNS && product_count < feed_count)
  else $error("product accepted before its spectrum point was read");

  // queues
  feed_no_overflow :
  assert property (!(feed_push && feed_full))
  else $error("core input queue overflow");

  result_no_overflow :
  assert property (!(result_push && result_full && !result_pop))
  else $error("result queue overflow");

endmodule
