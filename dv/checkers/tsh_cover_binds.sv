bind tsh_search tsh_matcher_cover #(
    .SLOTS    (SLOTS),
    .SLOT_BITS(SLOT_BITS)
) u_matcher_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept      (accept),
    .accept_slot (alloc_slot),
    .accept_keep (search.req_keep),
    .finish      (finish),
    .better      (better),
    .result_valid(result_valid),
    .result_slot (result_slot),
    .result_tag  (result_tag),
    .result_cost (result_cost),
    .result_sad  (result_sad),
    .best_cost   (data[result_slot].best_cost),
    .best_sad    (data[result_slot].best_sad),
    .respond     (respond),
    .respond_mv  (search.rsp_mv)
);

bind tsh_mcfetch tsh_mcfetch_cover u_mcfetch_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .load            (port_load[LUMA]),
    .load_width      (ctx.ctx[issue_job.record.tag].width),
    .load_height     (ctx.ctx[issue_job.record.tag].height),
    .request         (read_luma.req_valid && read_luma.req_ready),
    .request_x       (read_luma.req_x),
    .request_y       (read_luma.req_y),
    .job_accept      (job_accept),
    .job_reads       (jobs_in.reads),
    .job_above_usable(jobs_in.above_usable),
    .job_mv          (jobs_in.record.mv),
    .job_mv_above    (jobs_in.mv_above)
);

bind tsh_filter tsh_filter_cover u_filter_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .zero_valid   (u_out.ctrl[2].valid),
    .zero_fallback(u_out.ctrl[2].fallback),
    .zero_chosen  (u_out.g_lane[0].u_lane.use_zero),
    .ramp_valid   (u_out.ctrl[5].valid),
    .ramp_low     (u_out.ctrl[5].low),
    .ramp_span    (u_out.ctrl[5].span),
    .ramp_gain    (u_out.g_lane[0].u_lane.s5_gain),
    .gate_valid   (u_out.ctrl[6].valid),
    .gate_fallback(u_out.ctrl[6].fallback),
    .gate_product (u_out.g_lane[0].u_lane.s6_gate)
);

bind tsh_fft tsh_fft_cover u_fft_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .window_shifted      (state == PROC_FORWARD_ROWS && window_shift != '0),
    .column_shifted      (state == PROC_FORWARD_COLUMNS && column_shift != '0),
    .row_shifted         (state == PROC_INVERSE_ROWS && row_shift != '0),
    .forward_then_inverse(state == PROC_FORWARD_COLUMNS && write_count == PASS_POINTS),
    .inverse_then_forward(sample_fire && state == PROC_INVERSE_ROWS)
);

bind tsh_corr tsh_corr_cover u_corr_cover (
    .clk(clk),
    .rst_n(rst_n),
    .written(u_fit.state == u_fit.FIT_WRITE),
    .dropped(u_fit.drop),
    .four_kept(u_fit.list[PEAKS_PER_WINDOW-1].valid),
    .gate_decided(u_fit.state == u_fit.FIT_KEEP),
    .gate_in_range(u_fit.in_range),
    .first_kept(u_fit.list[0].valid),
    .admitted(u_fit.admit),
    .request(peaks.req_valid),
    .request_bank_live(u_table.match[u_table.read_bank]),
    .request_ready(u_table.ready_now)
);

// the histogram read is seen at the APB port, so this one is bound to the top
bind tsh_top tsh_stats_cover u_stats_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cut(u_stats.u_stage.accept && u_stats.u_stage.cut_now),
    .cut_first_row(u_stats.u_stage.job.record.row == '0),
    .cut_last_row(u_stats.u_stage.job.last_row),
    .publication(u_stats.u_hist.swap),
    .read(psel && penable && !pwrite),
    .address(paddr)
);

bind tsh_ctrl tsh_ctrl_cover u_ctrl_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .commit    (u_regs.commit),
    .write     (u_regs.write_access),
    .in_frame  (input_active),
    .restart   (u_regs.restart_pending),
    .bypass    (u_regs.ctrl_bypass),
    .base_write(u_regs.base_write),
    .base_high (u_regs.base_high),
    .base_index(u_regs.base_index)
);

bind tsh_axi_arb tsh_axi_arb_cover u_axi_arb_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .ids_busy          (&u_rd.busy),
    .read_wait_expired (u_rd.u_grant.other_turn && u_rd.u_grant.pixel_valid),
    .write_wait_expired(u_wr.u_grant.other_turn && u_wr.u_grant.pixel_valid),
    .r_beat            (m_axi_rvalid && m_axi_rready),
    .r_resp            (m_axi_rresp),
    .b_beat            (m_axi_bvalid && m_axi_bready),
    .b_resp            (m_axi_bresp)
);

bind tsh_ingress tsh_ingress_cover u_ingress_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .events(events)
);

bind tsh_top tsh_top_cover u_top_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .scene_cut     (scene_cut),
    .frame_start   (ctx_bus.start),
    .short_frame   (ingress_events.short_frame),
    .long_frame    (ingress_events.long_frame),
    .job_accept    (jobs_mc.valid && jobs_mc.ready),
    .job_reads     (jobs_mc.reads),
    .job_col       (jobs_mc.record.col),
    .job_row       (jobs_mc.record.row),
    .job_mv        (jobs_mc.record.mv),
    .job_width     (ctx_bus.ctx[jobs_mc.record.tag].width),
    .job_height    (ctx_bus.ctx[jobs_mc.record.tag].height),
    .fill_request  (rd_cache.ar_valid && rd_cache.ar_ready),
    .fill_beat     (rd_cache.r_valid),
    .fill_last     (rd_cache.r_valid && rd_cache.r_last),
    .fill_resp     (rd_cache.r_resp),
    .register_write(u_ctrl.u_regs.write_access),
    .in_frame      (input_active),
    .output_held   (m_axis_tvalid && !m_axis_tready)
);
