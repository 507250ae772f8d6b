#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
file_list=$root/rtl/tsh.f
top=tsh_top
options=()

while getopts "f:t:G:D:" flag; do
  case $flag in
    f) file_list=$OPTARG ;;
    t) top=$OPTARG ;;
    G) options+=(-G "$OPTARG") ;;
    D) options+=(-D "$OPTARG") ;;
    *)
      echo "usage: $0 [-f file_list] [-t top] [-G NAME=VALUE]... [-D NAME[=VALUE]]..." >&2
      exit 2 ;;
  esac
done

[ -f "$file_list" ] || { echo "elab: no file list $file_list" >&2; exit 1; }

# file list
sources=()
while read -r line || [ -n "$line" ]; do
  line=${line%%//*}
  line=${line//[[:space:]]/}
  case $line in
    "") ;;
    +incdir+*)
      for dir in $(tr '+' ' ' <<< "${line#+incdir+}"); do
        options+=(-I "$root/$dir")
      done ;;
    +define+*)
      for define in $(tr '+' ' ' <<< "${line#+define+}"); do
        options+=(-D "$define")
      done ;;
    /*) sources+=("$line") ;;
    *) sources+=("$root/$line") ;;
  esac
done < "$file_list"

# The macro models are blackboxed, as the flow does with their Liberty views.
for model in "$root"/rtl/common/macros/*.sv; do
  options+=(--blackboxed-module "$(basename "$model" .sv)")
done

export TMPDIR=/tmp
netlist=$(mktemp /tmp/elab.XXXXXX.il)
trap 'rm -f "$netlist"' EXIT

# check runs on the flat netlist before opt_clean, because opt_clean removes
# an undriven net whose readers drive nothing. Whatever check would find after
# opt_clean it finds here as well, so only the latch check follows opt_clean.
yosys -q ${ELAB_LOG:+-l "$ELAB_LOG"} -p "
  read_slang -D SYNTHESIS --compat=vcs --ignore-assertions --top $top ${options[*]} ${sources[*]}
  hierarchy -check -top $top
  proc
  flatten
  check -assert
  write_rtlil $netlist
  opt_clean
  check -assert -latchonly
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_*
  scc -expect 0
"

# The frontend ties a variable that nothing assigns to x through a buffer,
# which check does not report, so such buffers are listed here. The buffers
# carry no source attribute, so the variable is named by its module.
undriven=$(awk '
  /^module / { module = $2; sub(/^\\/, "", module) }
  /^ *cell \$buf / { buffer = 1 }
  /^ *end$/ { buffer = 0 }
  buffer && /connect \\A .*[0-9]+\047[01xz]*x/ {
    getline
    sub(/^ *connect \\Y /, "")
    print "  " $0 " in " module
  }' "$netlist")
if [ -n "$undriven" ]; then
  echo "elab: undriven in $top:" >&2
  echo "$undriven" >&2
  exit 1
fi

echo "elab: $top has no latch, loop, undriven or multiply driven net"
