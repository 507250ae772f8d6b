[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 32

[engines]
~bmc: smtbmc yices
bmc: abc bmc3

[script]
read_slang --top tsh_axi_arb_formal -G MAX_OUTSTANDING_READS=8 tsh_pkg.sv tsh_axi_rd_if.sv tsh_axi_wr_if.sv tsh_fifo.sv tsh_skid.sv tsh_axi_grant.sv tsh_axi_rd_arb.sv tsh_axi_wr_arb.sv tsh_axi_arb.sv tsh_axi_arb_formal.sv
prep -top tsh_axi_arb_formal

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/if/tsh_axi_rd_if.sv
../../rtl/if/tsh_axi_wr_if.sv
../../rtl/common/tsh_fifo.sv
../../rtl/common/tsh_skid.sv
../../rtl/axi/tsh_axi_grant.sv
../../rtl/axi/tsh_axi_rd_arb.sv
../../rtl/axi/tsh_axi_wr_arb.sv
../../rtl/axi/tsh_axi_arb.sv
tsh_axi_arb_formal.sv
