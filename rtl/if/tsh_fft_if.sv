interface tsh_fft_if;
  import tsh_pkg::*;

  // decimated samples of the next window, row by row
  logic sample_valid;
  logic sample_ready;
  logic [DEC_SAMPLE_BITS-1:0] sample;
  logic sample_last;

  // cross-power points, in the order the spectrum left
  logic product_valid;
  logic product_ready;
  logic signed [FFT_SAMPLE_BITS-1:0] product_re;
  logic signed [FFT_SAMPLE_BITS-1:0] product_im;
  logic product_last;

  // spectrum points and phase-plane points
  logic out_valid;
  logic out_ready;
  fft_pass_e out_pass;
  logic signed [FFT_SAMPLE_BITS-1:0] out_re;
  logic signed [FFT_SAMPLE_BITS-1:0] out_im;
  logic signed [FFT_EXP_BITS-1:0] out_exponent;
  logic [FFT_INDEX_BITS-1:0] out_index;
  logic out_last;

  modport client(
      output sample_valid,
      output sample,
      output sample_last,
      input sample_ready,
      output product_valid,
      output product_re,
      output product_im,
      output product_last,
      input product_ready,
      input out_valid,
      input out_pass,
      input out_re,
      input out_im,
      input out_exponent,
      input out_index,
      input out_last,
      output out_ready
  );

  modport engine(
      input sample_valid,
      input sample,
      input sample_last,
      output sample_ready,
      input product_valid,
      input product_re,
      input product_im,
      input product_last,
      output product_ready,
      output out_valid,
      output out_pass,
      output out_re,
      output out_im,
      output out_exponent,
      output out_index,
      output out_last,
      input out_ready
  );
endinterface
