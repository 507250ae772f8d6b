[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top tsh_axi_wr_arb_formal tsh_pkg.sv tsh_axi_wr_if.sv tsh_fifo.sv tsh_skid.sv tsh_axi_grant.sv tsh_axi_wr_arb.sv tsh_axi_wr_arb_formal.sv
prep -top tsh_axi_wr_arb_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/if/tsh_axi_wr_if.sv
../../rtl/common/tsh_fifo.sv
../../rtl/common/tsh_skid.sv
../../rtl/axi/tsh_axi_grant.sv
../../rtl/axi/tsh_axi_wr_arb.sv
tsh_axi_wr_arb_formal.sv
