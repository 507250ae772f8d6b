interface tsh_cache_pin_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  coord_t x;
  coord_t y;
  logic [6:0] width;
  logic [4:0] height;

  modport matcher(output valid, output seq, output x, output y, output width, output height, input ready);

  modport cache(input valid, input seq, input x, input y, input width, input height, output ready);

  modport monitor(input valid, input seq, input x, input y, input width, input height, input ready);
endinterface
