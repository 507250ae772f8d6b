interface tsh_stats_if;
  import tsh_pkg::*;

  logic valid;
  ctx_tag_t tag;
  block_row_t row;
  block_col_t col;
  logic flat;
  logic still;
  sample_t mean_luma;
  logic [15:0] abs_diff_sum;

  modport source(
      output valid,
      output tag,
      output row,
      output col,
      output flat,
      output still,
      output mean_luma,
      output abs_diff_sum
  );

  modport sink(
      input valid,
      input tag,
      input row,
      input col,
      input flat,
      input still,
      input mean_luma,
      input abs_diff_sum
  );
endinterface
