#!/usr/bin/env bash
# usage: run_coverage.sh COVERAGE_ROOT JOBS MINIMUM
set -u
root=$1
jobs=$2
minimum=$3
here=$(cd "$(dirname "$0")" && pwd)
top=$(cd "$here/../.." && pwd)

rm -rf "$root/data" "$root/logs" "$root/merged.dat"
mkdir -p "$root/data"
TB_COVERAGE_DIR="$root/data" "$top/dv/tb/run_tests.sh" "$root/tb" "$here/tests.list" \
  "$top/dv/tests/known_failures.list" "$root/logs" "$jobs"
tests_status=$?

# only the runs that pass are merged
passed=()
for log in "$root"/logs/*.log; do
  [ -f "$log" ] || continue
  if grep -q -E '^PASS ' "$log"; then
    data="$root/data/$(basename "$log" .log).dat"
    if [ ! -f "$data" ]; then
      echo "coverage: $(basename "$log") passed without writing $data"
      exit 1
    fi
    passed+=("$data")
  fi
done
if [ "${#passed[@]}" -eq 0 ]; then
  echo "coverage: no test passed"
  exit 1
fi
verilator_coverage --write "$root/merged.dat" "${passed[@]}" || exit 1

python3 "$here/coverage_report.py" "$root/merged.dat" --root "$top" \
  --exclusions "$here/exclusions.list" --cover-points "$here/cover_points.list" \
  --minimum "$minimum" | tee "$root/report.txt"
report_status=${PIPESTATUS[0]}
echo "coverage: ${#passed[@]} passing runs merged"
[ "$tests_status" -eq 0 ] || echo "coverage: a test of the list failed"
[ "$tests_status" -eq 0 ] && [ "$report_status" -eq 0 ]
