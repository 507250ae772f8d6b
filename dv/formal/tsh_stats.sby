[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top tsh_stats_formal tsh_pkg.sv tsh_job_pkg.sv tsh_ctx_if.sv tsh_job_if.sv tsh_lut_if.sv tsh_fifo.sv tsh_skid.sv tsh_ram_1r1w.sv tsh_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tsh_stats_divider.sv tsh_stats_stage.sv tsh_stats_hist.sv tsh_stats.sv tsh_stats_formal.sv
prep -top tsh_stats_formal

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/pkg/tsh_job_pkg.sv
../../rtl/if/tsh_ctx_if.sv
../../rtl/if/tsh_job_if.sv
../../rtl/if/tsh_lut_if.sv
../../rtl/common/tsh_fifo.sv
../../rtl/common/tsh_skid.sv
../../rtl/common/tsh_ram_1r1w.sv
../../rtl/common/tsh_ram_1r1w_macro.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/stats/tsh_stats_divider.sv
../../rtl/stats/tsh_stats_stage.sv
../../rtl/stats/tsh_stats_hist.sv
../../rtl/stats/tsh_stats.sv
tsh_stats_formal.sv
