interface tsh_job_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  block_record_t record;
  mv_t mv_above;
  mv_t mv_left;
  logic above_usable;
  logic left_usable;
  logic passthrough;

  modport source(
      output valid,
      output seq,
      output record,
      output mv_above,
      output mv_left,
      output above_usable,
      output left_usable,
      output passthrough,
      input ready
  );

  modport sink(
      input valid,
      input seq,
      input record,
      input mv_above,
      input mv_left,
      input above_usable,
      input left_usable,
      input passthrough,
      output ready
  );
endinterface
