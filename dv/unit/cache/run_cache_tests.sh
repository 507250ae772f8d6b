#!/usr/bin/env bash
# usage: run_cache_tests.sh BUILD_ROOT TEST_LIST
set -u
build_root=$1
test_list=$2
test_timeout=${CACHE_TEST_TIMEOUT:-600}
jobs=${CACHE_TEST_JOBS:-2}
log_dir=$build_root/logs

mkdir -p "$log_dir"
rm -f "$log_dir"/*.log "$log_dir"/*.result

run_one() {
  local index=$1 name=$2 build=$3 seed=$4
  local log="$log_dir/${name}_${build}_${seed}.log"
  local bin="$build_root/$build/Vtsh_cache_tb"
  local line rc
  if [ ! -x "$bin" ]; then
    echo "FAIL $name: no testbench build $build [$build seed $seed]" > "$log_dir/$index.result"
    return
  fi
  timeout "$test_timeout" "$bin" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  line=$(grep -m1 -E "^(PASS $name\$|FAIL $name:)" "$log")
  if [ "$rc" -eq 124 ]; then
    line="FAIL $name: killed after ${test_timeout} s"
  elif [ -z "$line" ]; then
    line="FAIL $name: no result line, exit $rc, $(grep -m1 -E '%Error|Assertion' "$log" | cut -c1-160)"
  elif [ "$rc" -ne 0 ] && [ "${line#PASS}" != "$line" ]; then
    line="FAIL $name: exit $rc after its PASS line"
  fi
  echo "$line [$build seed $seed]" > "$log_dir/$index.result"
  grep '^measure' "$log" | sed 's/^/  /' >> "$log_dir/$index.result"
}
export -f run_one
export build_root log_dir test_timeout

grep -v -E '^[[:space:]]*(#|$)' "$test_list" | nl -w1 -s' ' |
  xargs -P "$jobs" -L1 bash -c 'run_one "$@"' _

passed=0
failed=0
count=$(grep -c -v -E '^[[:space:]]*(#|$)' "$test_list")
for index in $(seq 1 "$count"); do
  result="$log_dir/$index.result"
  if [ ! -f "$result" ]; then
    echo "FAIL test $index of the list: did not run"
    failed=$((failed + 1))
    continue
  fi
  cat "$result"
  if head -n 1 "$result" | grep -q '^PASS'; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "cache: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
