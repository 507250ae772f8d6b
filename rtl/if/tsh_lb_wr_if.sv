interface tsh_lb_wr_if;
  import tsh_pkg::*;

  logic valid;
  logic ready;
  lb_word_t data;
  lb_col_t col;
  logic last;
  line_meta_t meta;
  logic mark_eof;

  modport ingress(
      output valid,
      output data,
      output col,
      output last,
      output meta,
      output mark_eof,
      input ready
  );

  modport linebuf(
      input valid,
      input data,
      input col,
      input last,
      input meta,
      input mark_eof,
      output ready
  );
endinterface
