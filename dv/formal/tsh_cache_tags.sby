[tasks]
prove_chroma tags chroma
prove_luma tags
cover tags chroma
prove_cache cache
cover_cache cache

[options]
prove_chroma: mode prove
prove_chroma: depth 5
prove_luma: mode prove
prove_luma: depth 2
cover: mode cover
cover: depth 12
prove_cache: mode prove
prove_cache: depth 2
cover_cache: mode cover
cover_cache: depth 16
cover_cache: vcd_sim on

[engines]
smtbmc yices

[script]
chroma: read_slang --top tsh_cache_tags_formal tsh_pkg.sv tsh_cache_pkg.sv tsh_cache_probe.sv tsh_cache_tags.sv tsh_cache_tags_formal.sv
prove_luma: read_slang --top tsh_cache_tags_formal -G CHROMA=0 -G SETS=8 -G HISTORY=8 -G PROBES=8 tsh_pkg.sv tsh_cache_pkg.sv tsh_cache_probe.sv tsh_cache_tags.sv tsh_cache_tags_formal.sv
cache: read_slang --top tsh_cache_tags_cache_formal tsh_pkg.sv tsh_cache_pkg.sv tsh_cache_probe.sv tsh_cache_tags.sv tsh_ctx_if.sv tsh_rotate_if.sv tsh_cache_pin_if.sv tsh_cache_read_if.sv tsh_axi_rd_if.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeram_256x128.sv fakeram_256x64.sv fakeram_32x46.sv fakeram_512x8.sv fakeram_64x20.sv fakeram_64x22.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv tsh_ram_sp.sv tsh_ram_sp_macro.sv tsh_ram_1r1w.sv tsh_ram_1r1w_macro.sv tsh_fifo.sv tsh_skid.sv tsh_cache.sv tsh_cache_assemble.sv tsh_cache_banks.sv tsh_cache_chroma_port.sv tsh_cache_error_table.sv tsh_cache_fill_buffer.sv tsh_cache_luma_port.sv tsh_cache_mshr.sv tsh_cache_reach.sv tsh_cache_walk.sv tsh_cache_wait.sv tsh_cache_tags_cache_formal.sv
tags: prep -top tsh_cache_tags_formal
cache: prep -top tsh_cache_tags_cache_formal

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/cache/tsh_cache_pkg.sv
../../rtl/cache/tsh_cache_probe.sv
../../rtl/cache/tsh_cache_tags.sv
tsh_cache_tags_formal.sv
cache: ../../rtl/if/tsh_ctx_if.sv
cache: ../../rtl/if/tsh_rotate_if.sv
cache: ../../rtl/if/tsh_cache_pin_if.sv
cache: ../../rtl/if/tsh_cache_read_if.sv
cache: ../../rtl/if/tsh_axi_rd_if.sv
cache: ../../rtl/common/macros/fakeram7_128x64.sv
cache: ../../rtl/common/macros/fakeram7_2048x39.sv
cache: ../../rtl/common/macros/fakeram7_256x256.sv
cache: ../../rtl/common/macros/fakeram7_256x32.sv
cache: ../../rtl/common/macros/fakeram7_256x34.sv
cache: ../../rtl/common/macros/fakeram7_64x21.sv
cache: ../../rtl/common/macros/fakeram7_64x25.sv
cache: ../../rtl/common/macros/fakeram7_64x256.sv
cache: ../../rtl/common/macros/fakeram7_64x28.sv
cache: ../../rtl/common/macros/fakeram_256x128.sv
cache: ../../rtl/common/macros/fakeram_256x64.sv
cache: ../../rtl/common/macros/fakeram_32x46.sv
cache: ../../rtl/common/macros/fakeram_512x8.sv
cache: ../../rtl/common/macros/fakeram_64x20.sv
cache: ../../rtl/common/macros/fakeram_64x22.sv
cache: ../../rtl/common/macros/fakeregfile_128x64.sv
cache: ../../rtl/common/macros/fakeregfile_32x46.sv
cache: ../../rtl/common/macros/fakeregfile_64x64.sv
cache: ../../rtl/common/tsh_ram_sp.sv
cache: ../../rtl/common/tsh_ram_sp_macro.sv
cache: ../../rtl/common/tsh_ram_1r1w.sv
cache: ../../rtl/common/tsh_ram_1r1w_macro.sv
cache: ../../rtl/common/tsh_fifo.sv
cache: ../../rtl/common/tsh_skid.sv
cache: ../../rtl/cache/tsh_cache.sv
cache: ../../rtl/cache/tsh_cache_assemble.sv
cache: ../../rtl/cache/tsh_cache_banks.sv
cache: ../../rtl/cache/tsh_cache_chroma_port.sv
cache: ../../rtl/cache/tsh_cache_error_table.sv
cache: ../../rtl/cache/tsh_cache_fill_buffer.sv
cache: ../../rtl/cache/tsh_cache_luma_port.sv
cache: ../../rtl/cache/tsh_cache_mshr.sv
cache: ../../rtl/cache/tsh_cache_reach.sv
cache: ../../rtl/cache/tsh_cache_walk.sv
cache: ../../rtl/cache/tsh_cache_wait.sv
cache: tsh_cache_tags_cache_formal.sv
