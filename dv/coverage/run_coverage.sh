#!/usr/bin/env bash
# usage: run_coverage.sh LOG_DIR TEST_LIST BUILDS MINIMUM OUT_DIR
set -u
log_dir=$1
test_list=$2
builds=$3
minimum=$4
out=$5
here=$(cd "$(dirname "$0")" && pwd)
top=$(cd "$here/../.." && pwd)

command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# every run of an instrumented build that passed must have left its data
merged=()
failed=()
missing=0
while read -r name build seed _; do
  case " $builds " in
    *" $build "*) ;;
    *) continue ;;
  esac
  tag="${name}_${build}_${seed}"
  log="$log_dir/$tag.log"
  data="$log_dir/$tag.dat"
  if [ ! -f "$log" ]; then
    echo "coverage: $tag did not run (no $log)"
    missing=$((missing + 1))
  elif ! grep -q -x "PASS $name" "$log"; then
    failed+=("$tag")
  elif [ ! -s "$data" ]; then
    echo "coverage: $tag passed without writing $data"
    missing=$((missing + 1))
  else
    merged+=("$data")
  fi
done < <(grep -v -E '^[[:space:]]*(#|$)' "$test_list")

if [ "$missing" -ne 0 ]; then
  echo "coverage: FAIL $missing runs without coverage data"
  exit 1
fi
if [ "${#merged[@]}" -eq 0 ]; then
  echo "coverage: FAIL no passing run of the builds $builds in $log_dir"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${merged[@]}" > "$out/merge.log" 2>&1 ||
  { cat "$out/merge.log"; echo "coverage: FAIL the data files do not merge"; exit 1; }

echo "coverage: ${#merged[@]} passing runs merged, ${#failed[@]} failed runs left out${failed[*]:+ (${failed[*]})}"
python3 "$here/coverage_report.py" "$out/merged.dat" --root "$top" \
  --exclusions "$here/exclusions.list" --cover-points "$here/cover_points.list" \
  --minimum "$minimum" | tee "$out/report.txt"
exit "${PIPESTATUS[0]}"
