bind tsh_mcfetch tsh_mcfetch_chk u_mcfetch_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .jobs_in    (jobs_in),
    .jobs_out   (jobs_out),
    .pred       (pred),
    .read_luma  (read_luma),
    .read_chroma(read_chroma),
    .retire     (retire)
);
