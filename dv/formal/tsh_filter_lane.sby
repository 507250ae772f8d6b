[tasks]
prove

[options]
prove: mode prove
prove: depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang --top tsh_filter_lane_formal tsh_pkg.sv tsh_filter_pkg.sv tsh_filter_lane.sv tsh_filter_lane_formal.sv
prep -top tsh_filter_lane_formal

[files]
../../rtl/pkg/tsh_pkg.sv
../../rtl/filter/tsh_filter_pkg.sv
../../rtl/filter/tsh_filter_lane.sv
tsh_filter_lane_formal.sv
