#!/usr/bin/env bash
# usage: run_tests.sh BUILD_ROOT TEST_LIST KNOWN_FAILURES LOG_DIR [JOBS]
set -u
build_root=$1
test_list=$2
known_list=$3
log_dir=$4
jobs=${5:-$(nproc)}
binary=${TB_BINARY:-Vtsh_tb_top}
label=${TB_RESULT_LABEL:+$TB_RESULT_LABEL: }
# The top-level testbench counts simulator errors and fails on them itself. A
# testbench that does not must run with a limit of 1, so the first error stops it.
error_limit=${TB_ERROR_LIMIT:-100}

# The cycle watchdog of each testbench decides a test that runs too long. The
# wall-clock stop only ends a hung simulator, at TB_WALL_FACTOR (or the line's
# +WALL_FACTOR) times the wall time of the reference line, which runs first and
# alone. Without a reference line the unit is TB_WALL_UNIT seconds.
wall_factor=${TB_WALL_FACTOR:-40}
wall_unit=${TB_WALL_UNIT:-60}
reference=${TB_REFERENCE:-}

untexted=$(awk '!/^[[:space:]]*(#|$)/ && NF < 4' "$known_list" 2>/dev/null)
if [ -n "$untexted" ]; then
  echo "known failures without their expected message: $untexted"
  exit 1
fi

mkdir -p "$log_dir"
rm -f "$log_dir"/*.log "$log_dir"/*.result "$log_dir"/*.dat

run_one() {
  local index=$1 name=$2 build=$3 seed=$4
  shift 4
  local tag="${name}_${build}_${seed}"
  local log="$log_dir/$tag.log"
  local bin="$build_root/$build/$binary"
  local line rc arg times factor=$wall_factor limit
  for arg in "$@"; do
    case $arg in
      +WALL_FACTOR=*) factor=${arg#+WALL_FACTOR=} ;;
    esac
  done
  limit=$(awk -v f="$factor" -v u="$wall_unit" 'BEGIN { printf "%d", f * u + 0.999 }')
  if [ ! -x "$bin" ]; then
    echo "FAIL $name: no testbench build $build [$build seed $seed]" > "$log_dir/$index.result"
    return
  fi
  # an instrumented build writes its coverage data here, and any other ignores the name
  times=$( { TIMEFORMAT='%R %U %S'; time timeout "$limit" "$bin" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+"$error_limit" \
    +verilator+coverage+file+"$log_dir/$tag.dat" "$@" > "$log" 2>&1; } 2>&1 )
  rc=$?
  line=$(grep -m1 -E "^(PASS $name\$|FAIL $name:)" "$log")
  if [ "$rc" -eq 124 ]; then
    line="FAIL $name: killed after ${limit} s"
  elif [ -z "$line" ]; then
    line="FAIL $name: no result line, exit $rc, $(grep -m1 -E '%Error|Assertion' "$log" | cut -c1-160)"
  elif [ "$rc" -ne 0 ] && [ "${line#PASS}" != "$line" ]; then
    line="FAIL $name: exit $rc after its PASS line"
  fi
  echo "$line [$build seed $seed]" > "$log_dir/$index.result"
  grep '^measure' "$log" | sed 's/^/  /' >> "$log_dir/$index.result"
  read -r wall user system <<< "$times"
  awk -v w="$wall" -v u="$user" -v s="$system" -v l="$limit" \
    'BEGIN { printf "  time %.1f s wall, %.1f s processor, stop at %d s\n", w, u + s, l }' \
    >> "$log_dir/$index.result"
}
export -f run_one
export build_root log_dir wall_factor wall_unit binary error_limit

lines=$(grep -v -E '^[[:space:]]*(#|$)' "$test_list" | nl -w1 -s' ')
reference_index=
if [ -n "$reference" ]; then
  reference_index=$(awk -v key="$reference" '$2 " " $3 " " $4 == key { print $1; exit }' <<< "$lines")
fi
if [ -n "$reference_index" ]; then
  awk -v i="$reference_index" '$1 == i' <<< "$lines" | xargs -L1 bash -c 'run_one "$@"' _
  reference_wall=$(sed -n 's/^  time \([0-9.]*\) s wall.*/\1/p' "$log_dir/$reference_index.result")
  if head -n 1 "$log_dir/$reference_index.result" | grep -q '^PASS' && [ -n "$reference_wall" ]; then
    wall_unit=$reference_wall
  fi
  echo "${label}reference $reference: $reference_wall s wall, the wall-clock stop is $wall_factor x $wall_unit s"
fi
awk -v i="$reference_index" '$1 != i' <<< "$lines" | xargs -P "$jobs" -L1 bash -c 'run_one "$@"' _

# A listed failure counts as known only when its message begins with the
# listed text, so that the test failing another check is still a failure.
known_failure() {
  local name=$1 where=$2 line=$3 text
  text=$(awk -v key="$name $where" '!/^[[:space:]]*#/ && NF >= 4 && $1 " " $2 " " $3 == key {
      sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+/, "")
      print
      exit
    }' "$known_list" 2>/dev/null)
  [ -n "$text" ] && [[ $line == "FAIL $name: $text"* ]]
}

passed=0
failed=0
known=0
count=$(grep -c -v -E '^[[:space:]]*(#|$)' "$test_list")
for index in $(seq 1 "$count"); do
  result="$log_dir/$index.result"
  if [ ! -f "$result" ]; then
    echo "FAIL test $index of the list: did not run"
    failed=$((failed + 1))
    continue
  fi
  cat "$result"
  line=$(head -n 1 "$result")
  name=$(echo "$line" | awk '{print $2}' | tr -d ':')
  where=$(echo "$line" | sed -n 's/.*\[\([^ ]*\) seed \([0-9]*\)\]$/\1 \2/p')
  if [ "${line#PASS}" != "$line" ]; then
    passed=$((passed + 1))
  elif [[ $line == *": no testbench build "* ]]; then
    failed=$((failed + 1))
  elif known_failure "$name" "$where" "$line"; then
    known=$((known + 1))
  else
    failed=$((failed + 1))
  fi
done
# processor time per line, costliest first
echo "${label}processor time per test line:"
for index in $(seq 1 "$count"); do
  result="$log_dir/$index.result"
  [ -f "$result" ] || continue
  awk 'NR == 1 { name = $2; sub(/:$/, "", name); run = $0; sub(/.*\[/, "", run); sub(/\]$/, "", run) }
    /^  time / { printf "%8.1f s  %s %s\n", $5, name, run }' "$result"
done | sort -k1,1 -n -r
awk '/^  time / { sum += $5 } END { printf "%s%.1f s of processor time in the test lines\n", label, sum }' \
  label="$label" "$log_dir"/*.result
echo "$label$passed passed, $((failed + known)) failed"
[ "$known" -eq 0 ] || echo "$known of the failures are listed as known failures"
[ "$count" -gt 0 ] || echo "${label}the test list is empty"
[ "$failed" -eq 0 ] && [ "$count" -gt 0 ]
