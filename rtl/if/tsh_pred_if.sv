interface tsh_pred_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  logic [3:0] row;
  logic zero;
  logic last;
  pred_row_t data;

  modport source(output valid, output seq, output row, output zero, output last, output data, input ready);
  modport sink(input valid, input seq, input row, input zero, input last, input data, output ready);
  modport monitor(input valid, input seq, input row, input zero, input last, input data, input ready);
endinterface
