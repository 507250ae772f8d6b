#!/usr/bin/env bash
# usage: prove_mutant.sh ID
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=${1:?usage: prove_mutant.sh ID}
work=${TSH_MUTANT_WORK:-$root/build/mutants}/proof/$id
for tool in eqy sby yosys; do
  command -v "$tool" > /dev/null || { echo "prove: $tool not found"; exit 1; }
done

# the gate is the design with the mutated line written plainly
rm -rf "$work"
mkdir -p "$work"
file=$(python3 "$here/switch.py" "$here/mutants.tsv" "$root" --plain "$id" "$work/gate.sv") ||
  { echo "prove: $file"; exit 1; }
top=$(awk '/^module / { sub(/[ #(].*/, "", $2); print $2; exit }' "$root/$file")
unmatched=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$here/unmatched.tsv")

sources() {
  sed -n 's|^\(rtl/.*\.sv\)$|\1|p' "$root/rtl/tsh.f" | while read -r source; do
    if [ "$source" = "$file" ]; then echo "$1"; else echo "$root/$source"; fi
  done | tr '\n' ' '
}

# The sat strategy passes faults on a register even where they reach the
# outputs, so every partition is proved unbounded with abc pdr instead.
# State listed in unmatched.tsv is kept out of the name match, so a
# register that differs only while it is unused does not cut the proof.
cat > "$work/mutant.eqy" <<CONFIG
[gold]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top $top $(sources "$root/$file")
prep -top $top
memory_map

[gate]
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top $top $(sources "$work/gate.sv")
prep -top $top
memory_map

[match *]
$(for net in $unmatched; do printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net"; done)

[strategy pdr]
use sby
engine abc pdr
CONFIG

# eqy only sets up the partitions. They are proved one at a time, those on a
# net of the mutated line first, and the first one that fails ends the run,
# because eqy needs every partition.
cat > "$work/partitions.sh" <<'SCRIPT'
names=" $1 "
eqy -f -m mutant.eqy && [ -s mutant/summary_targets.list ] || exit 1
while read -r target; do
  net=${target#strategies/*.}
  net=${net%%/*}
  case $names in
    *" ${net%.[0-9]*} "*) echo "0 $target" ;;
    *) echo "1 $target" ;;
  esac
done < mutant/summary_targets.list | sort -k1,1n -k2 | while read -r _ target; do
  make -C mutant -f strategies.mk "$target" && grep -q PASS "mutant/$target" || exit 1
done
SCRIPT
names=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $6, $7 }' "$here/mutants.tsv" |
  { grep -o -E '[A-Za-z_][A-Za-z0-9_]*' || true; } | sort -u | tr '\n' ' ')

# registers that match by name and partitions proved equal make the
# designs equivalent in every state
cd "$work"
limit=${TSH_PROOF_TIMEOUT:-600}
if TMPDIR=/tmp timeout "$limit" bash partitions.sh "$names" > eqy.log 2>&1; then
  echo "eqy proved $top equivalent, abc pdr${unmatched:+, unmatched $unmatched}"
  exit 0
fi

# A fault in a reset value leaves one register different, so eqy cannot
# close. The miter then starts both copies from the state after reset, with
# every register that has no reset at zero in both, and abc pdr proves that
# no input sequence makes an output differ.
sed "s/^module $top\b/module ${top}_gate/" gate.sv > gate_renamed.sv
cat > miter.ys <<SCRIPT
read_slang -D SYNTHESIS --ignore-assertions --allow-toplevel-iface-ports --top $top --top ${top}_gate $(sources "$root/$file") $work/gate_renamed.sv
proc
opt_expr
opt_clean
memory_map
opt_clean
miter -equiv -flatten -make_assert -ignore_gold_x $top ${top}_gate miter
hierarchy -top miter
flatten
opt_clean
sim -clock in_clk -resetn in_rst_n -rstlen 2 -n 2 -w miter
setundef -zero -init
write_rtlil miter.il
SCRIPT
cat > miter.sby <<SCRIPT
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
hierarchy -top miter

[files]
miter.il
SCRIPT
TMPDIR=/tmp timeout "$limit" yosys -q -l miter.log miter.ys > /dev/null 2>&1 ||
  { echo "prove: the miter of $top did not build, see $work/miter.log"; exit 1; }
TMPDIR=/tmp timeout "$limit" sby -f miter.sby > sby.log 2>&1 || true
grep -q "DONE (PASS" sby.log ||
  { tail -n 5 sby.log; echo "prove: neither eqy nor the miter proved $top equivalent"; exit 1; }
echo "abc pdr proved $top equivalent from reset"
