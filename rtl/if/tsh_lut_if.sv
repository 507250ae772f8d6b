interface tsh_lut_if;
  import tsh_pkg::*;

  ctx_tag_t tag;
  logic [5:0] index;
  logic [NOISE_SIGMA_BITS-1:0] sigma;

  modport ctrl(input tag, input index, output sigma);
  modport reader(output tag, output index, input sigma);
endinterface
