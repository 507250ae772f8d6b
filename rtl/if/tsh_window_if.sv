interface tsh_window_if;
  import tsh_pkg::*;

  logic row_ready;
  logic frame_end;
  ctx_tag_t tag;
  logic [WINDOW_ROW_BITS-1:0] row;
  logic [WINDOW_COUNT_BITS-1:0] columns;
  logic last_row;
  logic retire;

  modport ingress(
      output row_ready,
      output frame_end,
      output tag,
      output row,
      output columns,
      output last_row,
      input retire
  );
  modport correlation(
      input row_ready,
      input frame_end,
      input tag,
      input row,
      input columns,
      input last_row,
      output retire
  );
endinterface
