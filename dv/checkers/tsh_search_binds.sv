bind tsh_search tsh_search_chk u_search_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .search(search),
    .read  (read)
);
