[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top tsh_linebuf_formal tsh_pkg.sv tsh_ctx_if.sv tsh_lb_wr_if.sv tsh_lb_status_if.sv tsh_lb_port_if.sv tsh_ram_sp.sv tsh_ram_sp_macro.sv tsh_linebuf.sv tsh_linebuf_formal.sv
prep -top tsh_linebuf_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/if/tsh_ctx_if.sv
../../rtl/if/tsh_lb_wr_if.sv
../../rtl/if/tsh_lb_status_if.sv
../../rtl/if/tsh_lb_port_if.sv
../../rtl/common/tsh_ram_sp.sv
../../rtl/common/tsh_ram_sp_macro.sv
../../rtl/linebuf/tsh_linebuf.sv
tsh_formal_frame.svh
tsh_linebuf_formal.sv
