#!/usr/bin/env bash
# usage: run_mutants.sh [ID...]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
elaborated=$here/elaborated.tsv
work=${TSH_MUTANT_WORK:-$root/build/mutants}
jobs=${TSH_MUTANT_JOBS:-$(nproc)}
test_timeout=${TSH_MUTANT_TIMEOUT:-1800}
tree=$work/tree
plain=$work/plain
results=$work/results
max_waived=2
max_unresolved=2

for tool in rsync make timeout python3 verilator; do
  command -v "$tool" > /dev/null || { echo "mutants: $tool not found"; exit 1; }
done
[ -f "$table" ] || { echo "mutants: no $table"; exit 1; }

rows() {
  awk -F'\t' 'NR > 1 && NF' "$table" |
    if [ $# -gt 0 ]; then awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")'; else cat; fi
}

# rows whose line is fixed at elaboration cannot be switched at run time
elaborated_ids=" $(awk -F'\t' 'NR > 1 && NF { printf "%s ", $1 }' "$elaborated" 2> /dev/null)"
is_elaborated() { [ "${elaborated_ids#* $1 }" != "$elaborated_ids" ]; }

# one copy of the tree carries every other mutant behind its +MUTANT select
rm -rf "$tree" "$plain" "$results"
mkdir -p "$tree" "$plain" "$results"
rsync -a --exclude=/build --exclude=/.git "$root/" "$tree/"
awk -F'\t' -v ids="$elaborated_ids" 'NR == 1 || !index(ids, " " $1 " ")' "$table" > "$work/switched.tsv"
python3 "$here/switch.py" "$work/switched.tsv" "$tree" ||
  { echo "mutants: the table does not apply"; exit 1; }

# each of those gets a copy of its own with the fault written plainly
plain_ids=()
while IFS=$'\t' read -r id _; do
  is_elaborated "$id" || continue
  mkdir -p "$plain/$id"
  rsync -a --exclude=/build --exclude=/.git "$root/" "$plain/$id/"
  file=$(python3 "$here/switch.py" "$table" "$root" --plain "$id" "$work/plain-$id.sv") ||
    { echo "mutants: $file"; exit 1; }
  cp "$work/plain-$id.sv" "$plain/$id/$file"
  plain_ids+=("$id")
done < <(rows "$@")

# the proofs need no build, so they run beside the builds and tests
proof_pids=()
while IFS=$'\t' read -r id outcome; do
  [ "$outcome" = proved ] || continue
  { TIMEFORMAT='%U %S'
    { time "$here/prove_mutant.sh" "$id" > "$results/$id.proof" 2>&1; } 2> "$results/$id.proof_time"
    echo $? > "$results/$id.proof_rc"; } &
  proof_pids+=($!)
done < <(rows "$@" | cut -f1,9)

# the harnesses and builds that the named tests need, per copy of the tree
harness_of() {
  awk -F'\t' '{ split($8, t, " ")
    if (t[1] == "top") print "top", t[3]; else if (t[1] == "cache") print "cache", t[3];
    else if (t[1] == "ram") print "ram", t[2]; else print t[1] }'
}
# the switched copy also builds for the plain rows, whose tests it runs unmutated
harnesses=$(rows "$@" | harness_of | sed -e 's/^ram .*/ram/' -e "s|^|$tree |" | sort -u)
ram_runs=$(rows "$@" | harness_of | awk '$1 == "ram" { print $2 }' | sort -u | tr '\n' ' ')
for id in "${plain_ids[@]}"; do
  harnesses+=$'\n'$(rows "$id" | harness_of | sed "s|^|$plain/$id |")
done
# the builds run side by side
pids=()
logs=()
trees=()
runs=()
while read -r copy harness build; do
  [ -n "$harness" ] || continue
  case $harness in
    # the named tests are short, so their testbench is compiled at -O1 to save build time
    top) target=(-f dv/tb/tb.mk TB_JOBS="$jobs" TB_CFLAGS= TB_OPT_FAST=-O1 TB_OPT_SLOW=-O0 "tb-build-$build") ;;
    cache) target=("cache-build-$build") ;;
    fft) target=(fft-build) ;;
    ram) target=(test-ram) ;;
    formal) continue ;;
    *) echo "mutants: no harness named $harness"; exit 1 ;;
  esac
  # the switched copy builds only the RAM runs that a row names, and lint warnings on names
  # that a plain fault leaves unused must not stop its build
  if [ "$harness" = ram ] && [ "$copy" = "$tree" ]; then
    target+=(RAM_RUNS="$ram_runs")
  elif [ "$harness" = ram ]; then
    target+=(RAM_RUNS="$build" RAM_EXTRA_FLAGS=-Wno-fatal)
  fi
  log=$work/build-$(basename "$copy")-$harness${build:+-$build}.log
  { TIMEFORMAT='%U %S'; time make -C "$copy" "${target[@]}" > "$log" 2>&1; } 2> "$log.time" &
  pids+=($!)
  logs+=("$log")
  trees+=("$copy")
  runs+=("$harness $build")
done <<< "$harnesses"
build_failed=0
for index in "${!pids[@]}"; do
  wait "${pids[$index]}" && continue
  # test-ram also runs the RAM tests, and a failed test there is no failed build
  if [ "${runs[$index]%% *}" = ram ] && [ -n "$(ls "${trees[$index]}"/build/ram/*.rc 2> /dev/null)" ] &&
      ! grep -q -x build "${trees[$index]}"/build/ram/*.rc; then
    continue
  fi
  echo "mutants: a build of a mutant tree failed, see ${logs[$index]}"
  build_failed=1
done
[ "$build_failed" -eq 0 ] || exit 1

# prints pass, fail with the first failure, or timeout
run_test() {
  local mutant=$1 harness=$2 tree=$tree
  shift 2
  [ ! -d "$plain/$mutant" ] || tree=$plain/$mutant
  local log=$results/$mutant-$(echo "$*" | tr ' +=/' '____').log rc bin name
  case $harness in
    top)
      name=$1
      bin=$tree/build/tb/$2/Vtsh_tb_top
      timeout "$test_timeout" "$bin" +TEST="$1" +SEED="$3" +verilator+seed+"$3" \
        +verilator+rand+reset+2 +verilator+error+limit+100 "${@:4}" +MUTANT="$mutant" > "$log" 2>&1
      ;;
    cache)
      name=$1
      bin=$tree/build/cache_tb/$2/Vtsh_cache_tb
      timeout "$test_timeout" "$bin" +TEST="$1" +SEED="$3" +verilator+seed+"$3" \
        +verilator+rand+reset+2 +MUTANT="$mutant" > "$log" 2>&1
      ;;
    fft)
      name=$1
      bin=$tree/build/fft_tb/tsh_fft_tb
      timeout "$test_timeout" "$bin" +TEST="$1" +SEED="$2" +verilator+seed+"$2" \
        +verilator+rand+reset+2 +MUTANT="$mutant" > "$log" 2>&1
      ;;
    ram)
      name=
      case $1 in
        fifo) bin=$tree/build/ram/$1/tsh_fifo_tb ;;
        tiling) bin=$tree/build/ram/$1/tsh_ram_tiling_tb ;;
        *) bin=$tree/build/ram/$1/tsh_ram_tb ;;
      esac
      timeout "$test_timeout" "$bin" +MUTANT="$mutant" > "$log" 2>&1
      ;;
    formal)
      name=
      timeout "$test_timeout" "$here/formal_mutant.sh" "$mutant" "$1" "$2" > "$log" 2>&1
      rc=$?
      # a proof that could not run is no kill
      if [ "$rc" -ne 0 ] && [ "$rc" -ne 1 ] && [ "$rc" -ne 124 ]; then
        echo "no proof result, $(head -n 1 "$log")"
        return
      fi
      (exit "$rc")
      ;;
  esac
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "timeout after $test_timeout s"
  elif [ "$rc" -eq 0 ] && { if [ -n "$name" ]; then grep -q -E "^PASS $name(:|\$)" "$log"
      else grep -q '^PASS' "$log" && ! grep -q '^FAIL' "$log"; fi; }; then
    echo "pass"
  else
    echo "fail $(grep -m1 -E '^FAIL|%Error' "$log" | cut -c1-180)"
  fi
}
export -f run_test
export tree plain results test_timeout here

# a test that fails without a fault cannot catch one
run_baseline() {
  local status
  { TIMEFORMAT='%U %S'; time status=$(run_test 0 $1); } 2> "$results/baseline-$(echo "$1" | tr ' +=/' '____').time"
  echo "$1"$'\t'"$status"
}
export -f run_baseline
baseline=$(rows "$@" | cut -f8 | sort -u | xargs -P "$jobs" -d '\n' -n 1 bash -c 'run_baseline "$1"' _)

run_row() {
  local id=$1 spec=$2 status
  { TIMEFORMAT='%U %S'; time status=$(run_test "$id" $spec); } 2> "$results/$id.time"
  echo "$status" > "$results/$id.status"
}
export -f run_row
rows "$@" | awk -F'\t' '{print $1 "\t" $8}' | xargs -P "$jobs" -d '\n' -n 1 \
  bash -c 'IFS=$'"'"'\t'"'"' read -r id spec <<< "$1"; run_row "$id" "$spec"' _

for pid in "${proof_pids[@]}"; do wait "$pid"; done

# A row whose result differs from its outcome in the table fails the run. A
# survivor that the table lists as survived is a known issue and does not.
killed=0 proved=0 waived=0 survived=0 not_run=0 differing=0
while IFS=$'\t' read -r id unit class file line old new spec outcome; do
  base=$(awk -F'\t' -v s="$spec" '$1 == s {print $2}' <<< "$baseline")
  status=$(cat "$results/$id.status" 2> /dev/null || echo "no result")
  result=
  if [ "$base" != pass ]; then
    verdict="not run, $spec fails unmutated: $base"
    not_run=$((not_run + 1))
  elif [ "${status#fail}" != "$status" ]; then
    verdict="killed by $spec:${status#fail}"
    result=killed
    killed=$((killed + 1))
  elif [ "$status" != pass ]; then
    verdict="not run, $spec: $status"
    not_run=$((not_run + 1))
  elif [ "$outcome" = proved ]; then
    if [ "$(cat "$results/$id.proof_rc" 2> /dev/null)" = 0 ]; then
      verdict="survived $spec, proved equivalent ($(tail -n 1 "$results/$id.proof"))"
      result=proved
      proved=$((proved + 1))
    else
      verdict="survived $spec, proof failed, see $results/$id.proof"
      result=survived
      survived=$((survived + 1))
    fi
  elif [ "$outcome" = waived ]; then
    verdict="survived $spec, waived"
    result=waived
    waived=$((waived + 1))
  else
    verdict="survived $spec"
    result=survived
    survived=$((survived + 1))
  fi
  if [ -n "$result" ] && [ "$result" != "$outcome" ]; then
    verdict="$verdict, the table says $outcome"
    differing=$((differing + 1))
  fi
  printf '%3s %-8s %-8s %s\n' "$id" "$unit" "$class" "$verdict"
done < <(rows "$@")

# processor time of every build, run and proof, costliest first
cost_line() {
  tail -n 1 "$1" 2> /dev/null | awk -v what="$2" 'NF == 2 { printf "%8.1f s  %s\n", $1 + $2, what }'
}
echo "mutants: processor time per build, run and proof:"
{
  for index in "${!logs[@]}"; do
    cost_line "${logs[$index]}.time" "build of ${runs[$index]% } in ${trees[$index]#"$work"/}"
  done
  while read -r spec; do
    cost_line "$results/baseline-$(echo "$spec" | tr ' +=/' '____').time" "unmutated $spec"
  done < <(rows "$@" | cut -f8 | sort -u)
  while IFS=$'\t' read -r id spec outcome; do
    cost_line "$results/$id.time" "row $id, $spec"
    [ "$outcome" != proved ] || cost_line "$results/$id.proof_time" "proof of row $id"
  done < <(rows "$@" | cut -f1,8,9)
} | sort -n -r | tee "$work/costs.txt"
awk '{ sum += $1 } END { printf "mutants: %.1f s of processor time in these\n", sum }' "$work/costs.txt"

# a waived row and a listed survivor both leave a fault unresolved
unresolved=$((waived + survived))
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $survived survived, $not_run not run"
[ "$waived" -le "$max_waived" ] || echo "mutants: $waived waived, more than $max_waived"
[ "$unresolved" -le "$max_unresolved" ] ||
  echo "mutants: $unresolved rows neither killed nor proved, more than $max_unresolved"
[ "$differing" -eq 0 ] || echo "mutants: $differing results differ from the table"
[ "$not_run" -eq 0 ] && [ "$differing" -eq 0 ] && [ "$waived" -le "$max_waived" ] &&
  [ "$unresolved" -le "$max_unresolved" ]
