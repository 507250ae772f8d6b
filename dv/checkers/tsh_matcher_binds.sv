bind tsh_matcher tsh_matcher_chk #(
    .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
) u_matcher_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctx                (ctx),
    .lb                 (lb),
    .vec_rd             (vec_rd),
    .peaks              (peaks),
    .pin_luma           (pin_luma),
    .pin_chroma         (pin_chroma),
    .rotate             (rotate),
    .search             (search),
    .jobs               (jobs),
    .final_jobs         (final_jobs),
    .ref_done           (ref_done),
    .ref_done_tag       (ref_done_tag),
    .restart_next       (restart_next),
    .restart_tag        (restart_tag),
    .frame_has_peaks    (frame_has_peaks),
    .peaks_tag          (peaks_tag),
    .gather_take        (gather_valid && gather_ready),
    .gather_searched    (gather_info.searched),
    .gather_zero_kept   (gather_candidates.keep[0]),
    .gather_window_admit(gather_candidates.zero_admit),
    .gather_zero_test   (gather_candidates.zero_test),
    .decide_push        (u_decide.u_jobs.push),
    .decide_record      (u_decide.job.record),
    .decide_sigma       (u_decide.held.sigma),
    .decide_activity_sum(u_decide.held.activity_sum),
    .decide_seq         (u_decide.job.seq),
    .decide_gave_peak   (u_decide.job.gave_peak)
);

bind tsh_matcher_vec tsh_matcher_vec_chk #(
    .WORD_BITS (WORD_BITS),
    .COUNT_BITS(BURST_BEAT_BITS)
) u_vec_chk (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(vec_rd.r_valid),
    .beat_last(vec_rd.r_last),
    .beat_slot(beat_slot),
    .beat_second(beat_second),
    .beat_word(beat_word)
);
