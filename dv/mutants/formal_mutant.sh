#!/usr/bin/env bash
# usage: formal_mutant.sh ID SBY_FILE TASK
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
id=${1:?usage: formal_mutant.sh ID SBY_FILE TASK}
config=${2:?usage: formal_mutant.sh ID SBY_FILE TASK}
task=${3:?usage: formal_mutant.sh ID SBY_FILE TASK}
work=${TSH_MUTANT_WORK:-$root/build/mutants}/formal/$id-${config%.sby}-$task
command -v sby > /dev/null || { echo "formal: sby not found"; exit 2; }

# the proof reads the mutated line written plainly, because it cannot take a plusarg
rm -rf "$work"
mkdir -p "$work/tree/dv"
cp -r "$root/rtl" "$work/tree/rtl"
cp -r "$root/dv/formal" "$work/tree/dv/formal"
if [ "$id" != 0 ]; then
  file=$(python3 "$here/switch.py" "$here/mutants.tsv" "$root" --plain "$id" "$work/mutant.sv") ||
    { echo "formal: $file"; exit 2; }
  cp "$work/mutant.sv" "$work/tree/$file"
fi

cd "$work/tree/dv/formal"
TMPDIR=${TMPDIR:-/tmp} sby -f -d "$work/run" "$config" "$task" > "$work/sby.log" 2>&1
if grep -q 'DONE (PASS' "$work/sby.log"; then
  echo "PASS"
elif grep -q 'DONE (FAIL' "$work/sby.log"; then
  echo "FAIL formal: $(grep -m1 'failed assertion' "$work/sby.log" | sed 's/.*summary: *//')"
  exit 1
else
  echo "formal: no result, see $work/sby.log"
  exit 2
fi
