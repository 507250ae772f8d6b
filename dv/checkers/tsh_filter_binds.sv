bind tsh_filter tsh_filter_chk #(
    .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
) u_filter_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctx(ctx),
    .jobs(jobs),
    .pred(pred),
    .lb_status(lb_status),
    .lb(lb),
    .records(records),
    .issue(u_out.issue),
    .issue_fallback(u_out.block.fallback),
    .issue_half(u_out.block.half),
    .lane_cur(u_out.lane_cur),
    .lane_own(u_out.lane_own),
    .lane_zero(u_out.lane_zero),
    .lane_smooth(u_out.lane_smooth),
    .lane_smooth_zero(u_out.lane_smooth_zero),
    .issue_low(u_out.issue_ctrl.low),
    .issue_span(u_out.issue_ctrl.span),
    .lane_rho(u_out.lookup_rho),
    .issue_seq(u_out.block.seq),
    .issue_tag(u_out.block.tag),
    .issue_confidence(u_out.issue_ctrl.confidence),
    .issue_zero_confidence(u_out.issue_ctrl.zero_confidence),
    .out_valid(u_out.ctrl[10].valid),
    .lane_out(u_out.lane_out),
    .correction_valid(u_out.ctrl[3].valid),
    .correction_half(u_out.ctrl[3].half),
    .correction({
      u_out.g_lane[3].u_lane.s3_correction,
      u_out.g_lane[2].u_lane.s3_correction,
      u_out.g_lane[1].u_lane.s3_correction,
      u_out.g_lane[0].u_lane.s3_correction
    }),
    .luma_gain_valid(u_out.ctrl[7].valid),
    .luma_gain({
      u_out.g_lane[3].u_lane.s7_gain,
      u_out.g_lane[2].u_lane.s7_gain,
      u_out.g_lane[1].u_lane.s7_gain,
      u_out.g_lane[0].u_lane.s7_gain
    }),
    .chroma_gain_valid(u_out.ctrl[8].valid),
    .chroma_gain({
      u_out.g_lane[3].u_lane.chroma_k,
      u_out.g_lane[2].u_lane.chroma_k,
      u_out.g_lane[1].u_lane.chroma_k,
      u_out.g_lane[0].u_lane.chroma_k
    }),
    .table_wait(!u_gate.head_empty && u_gate.filterable
        && !u_gate.table_ready[u_gate.head.record.tag]),
    .table_wait_tag(u_gate.head.record.tag),
    .release_valid(release_valid),
    .release_tag(release_tag)
);

bind tsh_filter_rows tsh_filter_ring_chk #(
    .DEPTH(RING_ROWS),
    .WIDTH($bits(ring_entry_t))
) u_ring_chk (
    .clk(clk),
    .rst_n(rst_n),
    .row_valid(r2_valid),
    .row(ring_wdata),
    .push(ring_push),
    .pop(ring_pop),
    .head_valid(ring_valid),
    .head(ring_head)
);

bind tsh_filter_fetch tsh_filter_store_chk #(
    .BUFFERS(WORD_BUFFERS),
    .ROWS(PRED_ROWS),
    .WIDTH($bits(luma_row_t)),
    .BUFFER_BITS($bits(buffer_t)),
    .ROW_BITS(ROW_INDEX_BITS)
) u_store_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fill(word_valid),
    .fill_buffer(fill_buffer),
    .fill_row(fill_row),
    .fill_data({fill_upper, word_data[SAMPLE_BITS-1:0]}),
    .head(head),
    .row(store_row),
    .filled_rows(main_rows),
    .main(store_main)
);
