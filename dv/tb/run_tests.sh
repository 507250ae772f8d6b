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
# A run that missed a target prints a FAIL line for each and then this closing
# line, and a run without it was stopped by the fault of its last FAIL line. A
# testbench that ends every fault with a non-zero exit code sets it empty.
closing=${TB_CLOSING_LINE-MISSED}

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
  local fails=() suffix="[$build seed $seed]" end line
  mapfile -t fails < <(grep -E "^FAIL $name: " "$log")
  if [ "$rc" -eq 124 ]; then
    end="fatal, killed after ${limit} s"
  elif grep -q -x "PASS $name" "$log"; then
    if [ "$rc" -ne 0 ]; then end="fatal, exit $rc after its PASS line"
    elif [ "${#fails[@]}" -gt 0 ]; then end="fatal, FAIL lines beside its PASS line"
    else end=passed
    fi
  elif [ "${#fails[@]}" -eq 0 ]; then
    end="fatal, no result line, exit $rc, $(grep -m1 -E '%Error|Assertion' "$log" | cut -c1-160)"
  elif [ "$rc" -ne 0 ]; then
    end="fatal, exit $rc"
  elif [ -n "$closing" ] && ! grep -q -E "^$closing $name: " "$log"; then
    end="fatal, stopped by its last FAIL line"
  else
    end=missed
  fi
  {
    if [ "$end" = passed ]; then
      echo "PASS $name $suffix"
    elif [ "${#fails[@]}" -eq 0 ]; then
      echo "FAIL $name: ${end#fatal, } $suffix"
    fi
    for line in "${fails[@]}"; do echo "$line $suffix"; done
    echo "  end: $end"
  } > "$log_dir/$index.result"
  grep '^measure' "$log" | sed 's/^/  /' >> "$log_dir/$index.result"
  read -r wall user system <<< "$times"
  awk -v w="$wall" -v u="$user" -v s="$system" -v l="$limit" \
    'BEGIN { printf "  time %.1f s wall, %.1f s processor, stop at %d s\n", w, u + s, l }' \
    >> "$log_dir/$index.result"
}
export -f run_one
export build_root log_dir wall_factor wall_unit binary error_limit closing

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

# A run is a known failure only when it ended normally and every FAIL line of it
# begins with the text of one of its entries, followed by a space or nothing. An
# entry that matches no FAIL line is reported, because its miss may be gone.
listed_texts() {
  awk -v key="$1 $2" '!/^[[:space:]]*#/ && NF >= 4 && $1 " " $2 " " $3 == key {
      sub(/^[[:space:]]*[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+[^[:space:]]+[[:space:]]+/, "")
      sub(/[[:space:]]+$/, "")
      print
    }' "$known_list" 2>/dev/null
}

passed=0
failed=0
known=0
unseen=0
count=$(grep -c -v -E '^[[:space:]]*(#|$)' "$test_list")
for index in $(seq 1 "$count"); do
  result="$log_dir/$index.result"
  if [ ! -f "$result" ]; then
    echo "FAIL test $index of the list: did not run"
    failed=$((failed + 1))
    continue
  fi
  grep -v -x '  end: passed' "$result"
  line=$(head -n 1 "$result")
  name=$(echo "$line" | awk '{print $2}' | tr -d ':')
  where=$(echo "$line" | sed -n 's/.*\[\([^ ]*\) seed \([0-9]*\)\]$/\1 \2/p')
  end=$(sed -n 's/^  end: //p' "$result")
  mapfile -t texts < <(listed_texts "$name" "$where")
  mapfile -t reasons < <(sed -n "s/^FAIL $name: \(.*\) \[[^]]*\]\$/\1/p" "$result")
  seen=()
  unlisted=0
  for reason in "${reasons[@]}"; do
    matched=0
    for k in "${!texts[@]}"; do
      if [[ $reason == "${texts[$k]}" || $reason == "${texts[$k]} "* ]]; then
        matched=1
        seen[$k]=1
      fi
    done
    if [ "$matched" -eq 0 ]; then
      unlisted=$((unlisted + 1))
      [ "${#texts[@]}" -eq 0 ] || echo "  not listed: $reason"
    fi
  done
  for k in "${!texts[@]}"; do
    if [ -z "${seen[$k]:-}" ]; then
      echo "  listed and not seen: ${texts[$k]}"
      unseen=$((unseen + 1))
    fi
  done
  if [ "$end" = passed ] && [ "${line#PASS}" != "$line" ]; then
    passed=$((passed + 1))
  elif [ "$end" = missed ] && [ "$unlisted" -eq 0 ]; then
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
[ "$unseen" -eq 0 ] || echo "$unseen listed misses were not seen"
[ "$count" -gt 0 ] || echo "${label}the test list is empty"
[ "$failed" -eq 0 ] && [ "$count" -gt 0 ]
