interface tsh_cache_pin_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  logic chroma;
  coord_t x;
  coord_t y;
  logic [6:0] width;
  logic [4:0] height;
  block_seq_t oldest;

  modport matcher(
      output valid,
      output seq,
      output chroma,
      output x,
      output y,
      output width,
      output height,
      input ready
  );

  modport cache(
      input valid,
      input seq,
      input chroma,
      input x,
      input y,
      input width,
      input height,
      input oldest,
      output ready
  );

  modport retire(output oldest);
endinterface
