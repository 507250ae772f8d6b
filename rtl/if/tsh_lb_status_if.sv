interface tsh_lb_status_if;
  import tsh_pkg::*;

  line_seq_t written;
  line_seq_t released;
  line_seq_t processed;
  block_col_t processed_cols;
  line_meta_t meta[LB_LINES];
  logic release_line;

  modport linebuf(
      output written,
      output released,
      output meta,
      input release_line
  );

  modport processing(
      input written,
      input released,
      input meta,
      output processed,
      output processed_cols
  );

  modport writer(
      input written,
      input released,
      input processed,
      input processed_cols,
      input meta,
      output release_line
  );

  modport monitor(
      input written,
      input released,
      input processed,
      input processed_cols,
      input meta,
      input release_line
  );
endinterface
