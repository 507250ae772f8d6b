[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang --top tsh_raster_out_formal tsh_pkg.sv tsh_lb_port_if.sv tsh_fifo.sv tsh_skid.sv tsh_raster_out.sv tsh_raster_out_formal.sv
prep -top tsh_raster_out_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/if/tsh_lb_port_if.sv
../../rtl/common/tsh_fifo.sv
../../rtl/common/tsh_skid.sv
../../rtl/writer/tsh_raster_out.sv
tsh_formal_frame.svh
tsh_raster_out_formal.sv
