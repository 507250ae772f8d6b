interface tsh_job_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  block_seq_t seq;
  block_mode_e mode;
  block_record_t record;
  logic [3:0] lines;
  logic last_row;
  logic row_end;
  logic frame_end;
  logic reads;
  mv_t mv_above;
  logic above_usable;
  logic left_usable;

  modport source(
      output valid,
      output seq,
      output mode,
      output record,
      output lines,
      output last_row,
      output row_end,
      output frame_end,
      output reads,
      output mv_above,
      output above_usable,
      output left_usable,
      input ready
  );

  modport sink(
      input valid,
      input seq,
      input mode,
      input record,
      input lines,
      input last_row,
      input row_end,
      input frame_end,
      input reads,
      input mv_above,
      input above_usable,
      input left_usable,
      output ready
  );

  modport monitor(
      input valid,
      input seq,
      input mode,
      input record,
      input lines,
      input last_row,
      input row_end,
      input frame_end,
      input reads,
      input mv_above,
      input above_usable,
      input left_usable,
      input ready
  );
endinterface
