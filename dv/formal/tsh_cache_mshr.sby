[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 12
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top tsh_cache_mshr_formal -G MAX_OUTSTANDING_READS=8 tsh_pkg.sv tsh_axi_rd_if.sv tsh_fifo.sv tsh_ram_1r1w.sv tsh_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tsh_cache_pkg.sv tsh_cache_mshr.sv tsh_cache_mshr_ghost.sv tsh_cache_mshr_formal.sv
prep -top tsh_cache_mshr_formal

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/if/tsh_axi_rd_if.sv
../../rtl/common/tsh_fifo.sv
../../rtl/common/tsh_ram_1r1w.sv
../../rtl/common/tsh_ram_1r1w_macro.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/cache/tsh_cache_pkg.sv
../../rtl/cache/tsh_cache_mshr.sv
../checkers/tsh_cache_mshr_ghost.sv
tsh_cache_mshr_formal.sv
