#!/usr/bin/env bash
# usage: run_mutants.sh ID...
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
source_tree=${TSH_MUTANT_SOURCE:-$root}
work=${TSH_MUTANT_WORK:-$root/build/mutants}
build_jobs=${TSH_MUTANT_BUILD_JOBS:-1}
test_timeout=${TSH_MUTANT_TIMEOUT:-600}

[ $# -gt 0 ] || { echo "usage: run_mutants.sh ID..."; exit 2; }
for tool in rsync make timeout flock md5sum; do
  command -v "$tool" > /dev/null || { echo "run_mutants: $tool not found"; exit 2; }
done
[ -f "$table" ] || { echo "run_mutants: no $table"; exit 2; }
mkdir -p "$work"

tree_sum() {
  (cd "$1" && find rtl dv -type f ! -path 'dv/mutants/*' -print0 | LC_ALL=C sort -z |
    xargs -0 md5sum | md5sum | cut -d' ' -f1)
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  rsync -a --exclude=/build --exclude=/.git "$source_tree/" "$1/"
}

# builds are made once per tree and kept without their object files
build_once() {
  local tree=$1 name=$2
  [ -x "$tree/build/tb/$name/Vtsh_tb_top" ] && return 0
  [ -f "$tree/build/tb-$name.failed" ] && return 1
  mkdir -p "$tree/build"
  if make -C "$tree" -f dv/tb/tb.mk TB_JOBS="$build_jobs" "tb-build-$name" \
      > "$tree/build/tb-$name.log" 2>&1; then
    rm -rf "$tree/build/tb/$name/obj"
    return 0
  fi
  touch "$tree/build/tb-$name.failed"
  return 1
}

# prints pass, timeout, or fail with the first failure and assertion message
run_test() {
  local tree=$1 name=$2 build=$3 seed=$4
  shift 4
  local log="$tree/build/logs/${name}_${build}_${seed}.log"
  local rc reason assertion
  mkdir -p "$tree/build/logs"
  timeout "$test_timeout" "$tree/build/tb/$build/Vtsh_tb_top" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+100 "$@" \
    > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "timeout"
  elif [ "$rc" -eq 0 ] && grep -q -x "PASS $name" "$log"; then
    echo "pass"
  else
    reason=$(grep -m1 "^FAIL $name:" "$log" | cut -c1-160)
    assertion=$(grep -m1 '%Error' "$log" | cut -c1-200)
    [ -n "$reason" ] || reason="exit $rc"
    echo "fail $reason${assertion:+, $assertion}"
  fi
}

test_lines() {
  grep -v -E '^[[:space:]]*(#|$)' "$1/dv/tests/tests.list"
}

# A test that fails without a mutant cannot kill one, so the unmutated tree
# is built and run once and its result kept until the tree changes.
ensure_baseline() {
  local base=$work/base sum line status
  sum=$(tree_sum "$source_tree")
  if [ "$(cat "$base/source.sum" 2> /dev/null)" != "$sum" ]; then
    copy_tree "$base"
    echo "$sum" > "$base/source.sum"
  fi
  [ -f "$base/baseline.txt" ] && return 0
  echo "run_mutants: building and running the unmutated tree in $base"
  : > "$base/baseline.tmp"
  while read -r line; do
    set -- $line
    if ! build_once "$base" "$2"; then
      echo "run_mutants: the unmutated tree does not build ($base/build/tb-$2.log)"
      return 1
    fi
    status=$(run_test "$base" "$@")
    printf '%s %s %s\t%s\n' "$1" "$2" "$3" "$status" >> "$base/baseline.tmp"
  done < <(test_lines "$base")
  mv "$base/baseline.tmp" "$base/baseline.txt"
}

baseline_passes() {
  grep -q -x -F "$1"$'\t'"pass" "$work/base/baseline.txt"
}

run_mutant() {
  local id=$1 row file line old new named tree actual spec status passed skipped
  row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  [ -n "$row" ] || { echo "$id not run: no such row in the table"; return 1; }
  IFS=$'\t' read -r _ file line old new named _ <<< "$row"
  tree=$work/$id
  copy_tree "$tree"

  actual=$(sed -n "${line}p" "$tree/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$actual" != "$old" ]; then
    echo "$id not run: $file:$line reads \"$actual\""
    return 1
  fi
  NEW_TEXT=$new awk -v n="$line" \
    'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW_TEXT"] } { print }' \
    "$tree/$file" > "$tree/$file.mutant" && mv "$tree/$file.mutant" "$tree/$file"

  # the named test first, then the list in its own order
  named=$(echo "$named" | awk '$1 != "survived" {print $1, $2, $3}')
  passed=0
  skipped=0
  while read -r spec; do
    set -- $spec
    if ! baseline_passes "$1 $2 $3"; then
      skipped=$((skipped + 1))
      continue
    fi
    if ! build_once "$tree" "$2"; then
      echo "$id not run: build error in $2 ($tree/build/tb-$2.log)"
      return 1
    fi
    status=$(run_test "$tree" "$@")
    case $status in
      pass) passed=$((passed + 1)) ;;
      timeout)
        echo "$id not run: time-out after $test_timeout s in $1 $2 $3"
        return 1
        ;;
      *)
        echo "$id killed by $1 $2 $3: ${status#fail }"
        return 0
        ;;
    esac
  done < <({
    if [ -n "$named" ]; then test_lines "$tree" | awk -v n="$named" '$1 " " $2 " " $3 == n'; fi
    test_lines "$tree" | awk -v n="$named" '$1 " " $2 " " $3 != n'
  } | awk '!seen[$1 " " $2 " " $3]++')
  echo "$id survived: $passed tests passed, $skipped skipped because they fail unmutated"
}

(
  flock 9
  ensure_baseline
) 9> "$work/base.lock" || exit 1

for id in "$@"; do
  result=$(run_mutant "$id")
  echo "$result"
  echo "$result" > "$work/$id.result"
done
