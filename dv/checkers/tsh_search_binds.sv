bind tsh_search tsh_search_chk u_search_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .search(search),
    .read  (read),
    .result_valid(result_valid),
    .result_seq(data[result_slot].seq),
    .result_tag(result_tag),
    .result_mv(result_mv),
    .result_cost(result_cost),
    .result_sad(result_sad)
);
