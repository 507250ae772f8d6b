  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // frame widths, fixed, a multiple of a line buffer word
  dim_t width_held[CTX_DEPTH];

  always_ff @(posedge clk) width_held <= width_in;

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_width
    always_comb begin
      assume (width_in[tag] >= dim_t'(LB_WORD_PIXELS) && width_in[tag] <= dim_t'(MAX_LINE_WIDTH)
          && width_in[tag][$clog2(
          LB_WORD_PIXELS
      )-1:0] == '0);
      if (!first) assume (width_in[tag] == width_held[tag]);
    end
  end
