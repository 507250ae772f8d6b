interface tsh_pred_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  logic [2:0] row;
  logic zero;
  lb_word_t data;

  modport source(output valid, output seq, output row, output zero, output data, input ready);
  modport sink(input valid, input seq, input row, input zero, input data, output ready);
endinterface
