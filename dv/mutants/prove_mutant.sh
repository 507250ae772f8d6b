#!/usr/bin/env bash
# usage: prove_mutant.sh ID
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=${1:?usage: prove_mutant.sh ID}
work=${TSH_MUTANT_WORK:-$root/build/mutants}/proof/$id
command -v eqy > /dev/null || { echo "prove: eqy not found"; exit 1; }

IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$here/mutants.tsv")
[ -n "${file:-}" ] || { echo "prove: no mutant $id"; exit 1; }
top=$(awk '/^module / { sub(/[ #(].*/, "", $2); print $2; exit }' "$root/$file")
unmatched=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$here/unmatched.tsv")

# the gate is the design with the mutated line written plainly
rm -rf "$work"
mkdir -p "$work"
actual=$(sed -n "${line}p" "$root/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
[ "$actual" = "$old" ] || { echo "prove: $file:$line reads \"$actual\""; exit 1; }
NEW_TEXT=$new awk -v n="$line" \
  'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
  "$root/$file" > "$work/gate.sv"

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

cd "$work"
TMPDIR=/tmp eqy -f mutant.eqy > eqy.log 2>&1 || { tail -n 20 eqy.log; exit 1; }
grep -q "Successfully proved designs equivalent" eqy.log || { tail -n 20 eqy.log; exit 1; }
echo "eqy proved $top equivalent, abc pdr${unmatched:+, unmatched $unmatched}"
