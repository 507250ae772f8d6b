#!/usr/bin/env bash
# usage: variant.sh ROOT OUT_DIR MAX_LINE_WIDTH MAX_OUTSTANDING_READS
set -euo pipefail
root=$1
out=$2
width=$3
reads=$4
mkdir -p "$out"

# The netlist has no parameters, and it keeps the nets of the top's interface
# instances under escaped names but nothing inside a unit. The probes of the
# bound line buffer checker and of the decimated-luma writer become
# constants, which only the throughput capacity and write_stall tests read.
perl -0pe 's/tsh_top #\(.*?\) u_dut \(/tsh_top u_dut (/s' "$root/dv/tb/tsh_tb_top.sv" |
  sed -E 's/u_dut\.(peaks|lb_status)\.([a-z_]+)/u_dut.\\\1.\2 /g' > "$out/tsh_tb_top.sv"
grep -q "tsh_top u_dut (" "$out/tsh_tb_top.sv" || {
  echo "variant: no tsh_top instance u_dut in $root/dv/tb/tsh_tb_top.sv" >&2
  exit 1
}
sed -E -e 's/tsh_tb_top\.u_dut\.u_linebuf\.u_linebuf_chk\.capacity/0/g' \
  -e 's/tsh_tb_top\.u_dut\.u_ingress\.u_dec_writer\.(sample_count|SAMPLE_DEPTH)/0/g' \
  -e 's/tsh_tb_top\.u_dut\.u_ingress\.u_dec_writer\.(room|sample_push)/1/g' \
  "$root/dv/tests/tsh_tests.svh" > "$out/tsh_tests.svh"
if grep -n 'u_dut\.' "$out/tsh_tests.svh"; then
  echo "variant: internal probes left in the tests" >&2
  exit 1
fi

# port checkers only, with the parameters of the netlist's build
awk '/^bind tsh_top tsh_top_chk/ { exit } { print }' "$root/dv/checkers/tsh_top_binds.sv" |
  sed -e "s/(MAX_OUTSTANDING_READS)/($reads)/" -e "s/(MAX_LINE_WIDTH)/($width)/" \
  > "$out/tsh_gate_binds.sv"
grep -q "tsh_apb_chk" "$out/tsh_gate_binds.sv" || {
  echo "variant: no port checker binds in $root/dv/checkers/tsh_top_binds.sv" >&2
  exit 1
}
