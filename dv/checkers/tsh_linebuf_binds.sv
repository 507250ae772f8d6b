bind tsh_linebuf tsh_linebuf_chk #(
    .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
) u_linebuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx(ctx),
    .wr(wr),
    .status(status),
    .raster(raster),
    .tile(tile),
    .matcher(matcher),
    .filter(filter)
);
