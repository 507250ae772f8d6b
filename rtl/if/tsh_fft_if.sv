interface tsh_fft_if;
  import tsh_pkg::*;

  logic in_valid;
  logic in_ready;
  fft_pass_e in_pass;
  logic signed [FFT_SAMPLE_BITS-1:0] in_re;
  logic signed [FFT_SAMPLE_BITS-1:0] in_im;
  logic [FFT_EXP_BITS-1:0] in_exponent;
  logic in_last;
  logic out_valid;
  logic out_ready;
  logic signed [FFT_SAMPLE_BITS-1:0] out_re;
  logic signed [FFT_SAMPLE_BITS-1:0] out_im;
  logic [FFT_EXP_BITS-1:0] out_exponent;
  logic [9:0] out_index;
  logic out_last;

  modport client(
      output in_valid,
      output in_pass,
      output in_re,
      output in_im,
      output in_exponent,
      output in_last,
      input in_ready,
      input out_valid,
      input out_re,
      input out_im,
      input out_exponent,
      input out_index,
      input out_last,
      output out_ready
  );

  modport engine(
      input in_valid,
      input in_pass,
      input in_re,
      input in_im,
      input in_exponent,
      input in_last,
      output in_ready,
      output out_valid,
      output out_re,
      output out_im,
      output out_exponent,
      output out_index,
      output out_last,
      input out_ready
  );
endinterface
