[tasks]
ownership
watch
join
request
beat
row
completion
queue
open
issue
record
chain
stage
cover

[options]
ownership watch join request beat row completion queue open issue record chain stage: mode prove
ownership watch join request beat row completion queue open issue record chain stage: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top tsh_cache_mshr_formal -G MAX_OUTSTANDING_READS=8 tsh_pkg.sv tsh_axi_rd_if.sv tsh_fifo.sv tsh_ram_1r1w.sv tsh_ram_1r1w_macro.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv tsh_cache_pkg.sv tsh_cache_mshr.sv tsh_cache_mshr_ghost.sv tsh_cache_mshr_formal.sv
prep -top tsh_cache_mshr_formal
flatten
ownership: select -set others t:$check c:$* %d c:*ownership_* %d
watch: select -set others t:$check c:$* %d c:*watch_* %d
join: select -set others t:$check c:$* %d c:*join_* %d
request: select -set others t:$check c:$* %d c:*request_* %d
beat: select -set others t:$check c:$* %d c:*beat_* %d
row: select -set others t:$check c:$* %d c:*row_* %d
completion: select -set others t:$check c:$* %d c:*completion_* %d
queue: select -set others t:$check c:$* %d c:*queue_* %d
open: select -set others t:$check c:$* %d c:*open_* %d
issue: select -set others t:$check c:$* %d c:*issue_* %d
record: select -set others t:$check c:$* %d c:*record_* %d
chain: select -set others t:$check c:$* %d c:*chain_* %d
stage: select -set others t:$check c:$* %d c:*stage_* %d
ownership watch join request beat row completion queue open issue record chain stage: chformal -assert2assume @others
ownership watch join request beat row completion queue open issue record chain stage: chformal -delay 1 @others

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
