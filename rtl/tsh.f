rtl/pkg/tsh_pkg.sv
rtl/pkg/tsh_job_pkg.sv
rtl/ctrl/tsh_ctrl_pkg.sv
rtl/writer/tsh_writer_pkg.sv
rtl/cache/tsh_cache_pkg.sv
rtl/matcher/tsh_search_pkg.sv
rtl/matcher/tsh_matcher_pkg.sv
rtl/mcfetch/tsh_mcfetch_pkg.sv
rtl/filter/tsh_filter_pkg.sv
rtl/fft/tsh_fft_tables_pkg.sv
rtl/corr/tsh_corr_tables_pkg.sv
rtl/corr/tsh_corr_pkg.sv
rtl/if/tsh_axi_rd_if.sv
rtl/if/tsh_axi_wr_if.sv
rtl/if/tsh_cache_pin_if.sv
rtl/if/tsh_cache_read_if.sv
rtl/if/tsh_ctx_if.sv
rtl/if/tsh_fft_if.sv
rtl/if/tsh_job_if.sv
rtl/if/tsh_lb_port_if.sv
rtl/if/tsh_lb_status_if.sv
rtl/if/tsh_lb_wr_if.sv
rtl/if/tsh_lut_if.sv
rtl/if/tsh_peak_if.sv
rtl/if/tsh_pred_if.sv
rtl/if/tsh_record_if.sv
rtl/if/tsh_rotate_if.sv
rtl/if/tsh_search_if.sv
rtl/if/tsh_stats_if.sv
rtl/if/tsh_window_if.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/common/macros/fakeram7_256x256.sv
rtl/common/macros/fakeram7_256x32.sv
rtl/common/macros/fakeram7_256x34.sv
rtl/common/macros/fakeram7_64x21.sv
rtl/common/macros/fakeram7_64x25.sv
rtl/common/macros/fakeram7_64x256.sv
rtl/common/macros/fakeram7_64x28.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram_256x64.sv
rtl/common/macros/fakeram_32x46.sv
rtl/common/macros/fakeram_512x8.sv
rtl/common/macros/fakeram_64x20.sv
rtl/common/macros/fakeram_64x22.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/tsh_fifo.sv
rtl/common/tsh_ram_1r1w.sv
rtl/common/tsh_ram_1r1w_macro.sv
rtl/common/tsh_ram_sp.sv
rtl/common/tsh_ram_sp_macro.sv
rtl/common/tsh_skid.sv
rtl/axi/tsh_axi_arb.sv
rtl/axi/tsh_axi_grant.sv
rtl/axi/tsh_axi_rd_arb.sv
rtl/axi/tsh_axi_wr_arb.sv
rtl/ctrl/tsh_ctrl.sv
rtl/ctrl/tsh_ctrl_ctx.sv
rtl/ctrl/tsh_ctrl_regs.sv
rtl/ingress/tsh_dec_writer.sv
rtl/ingress/tsh_decimator.sv
rtl/ingress/tsh_ingress.sv
rtl/ingress/tsh_ingress_framer.sv
rtl/linebuf/tsh_linebuf.sv
rtl/writer/tsh_frame_retire.sv
rtl/writer/tsh_raster_out.sv
rtl/writer/tsh_row_scan.sv
rtl/writer/tsh_frame_scan.sv
rtl/writer/tsh_tile_writer.sv
rtl/writer/tsh_vec_writer.sv
rtl/writer/tsh_writer.sv
rtl/cache/tsh_cache.sv
rtl/cache/tsh_cache_assemble.sv
rtl/cache/tsh_cache_banks.sv
rtl/cache/tsh_cache_chroma_port.sv
rtl/cache/tsh_cache_error_table.sv
rtl/cache/tsh_cache_fill_buffer.sv
rtl/cache/tsh_cache_luma_port.sv
rtl/cache/tsh_cache_mshr.sv
rtl/cache/tsh_cache_probe.sv
rtl/cache/tsh_cache_reach.sv
rtl/cache/tsh_cache_tags.sv
rtl/cache/tsh_cache_wait.sv
rtl/cache/tsh_cache_walk.sv
rtl/matcher/tsh_search_sad.sv
rtl/matcher/tsh_search.sv
rtl/matcher/tsh_matcher_rows.sv
rtl/matcher/tsh_matcher_vec.sv
rtl/matcher/tsh_matcher_gather.sv
rtl/matcher/tsh_matcher_above.sv
rtl/matcher/tsh_matcher_prefetch.sv
rtl/matcher/tsh_matcher_issue.sv
rtl/matcher/tsh_matcher_decide.sv
rtl/matcher/tsh_matcher.sv
rtl/mcfetch/tsh_mcfetch_interp.sv
rtl/mcfetch/tsh_mcfetch_emit.sv
rtl/mcfetch/tsh_mcfetch.sv
rtl/filter/tsh_filter_recip.sv
rtl/filter/tsh_filter_gate.sv
rtl/filter/tsh_filter_fetch.sv
rtl/filter/tsh_filter_rows.sv
rtl/filter/tsh_filter_lane.sv
rtl/filter/tsh_filter_out.sv
rtl/filter/tsh_filter.sv
rtl/fft/tsh_fft_stage.sv
rtl/fft/tsh_fft_twiddle.sv
rtl/fft/tsh_fft_core.sv
rtl/fft/tsh_fft_load.sv
rtl/fft/tsh_fft_window.sv
rtl/fft/tsh_fft.sv
rtl/corr/tsh_corr_sched.sv
rtl/corr/tsh_corr_dec.sv
rtl/corr/tsh_corr_spec.sv
rtl/corr/tsh_corr_norm.sv
rtl/corr/tsh_corr_product.sv
rtl/corr/tsh_corr_peaks.sv
rtl/corr/tsh_corr_divider.sv
rtl/corr/tsh_corr_fit.sv
rtl/corr/tsh_corr_table.sv
rtl/corr/tsh_corr.sv
rtl/stats/tsh_stats_divider.sv
rtl/stats/tsh_stats_stage.sv
rtl/stats/tsh_stats_hist.sv
rtl/stats/tsh_stats.sv
rtl/top/tsh_top.sv
