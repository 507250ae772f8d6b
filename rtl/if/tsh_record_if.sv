interface tsh_record_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_record_t record;

  modport source(output valid, output record, input ready);
  modport sink(input valid, input record, output ready);
  modport monitor(input valid, input record, input ready);
endinterface
