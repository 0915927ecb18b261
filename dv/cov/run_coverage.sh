#!/usr/bin/env bash
# make coverage: runs the test suite (dv/tests.list, or the tests matching COV_TESTS) with
# every testbench built for line and branch coverage, merges the data of every run, and
# checks the RTL's line and branch coverage against the target (90 %) with the exclusions of
# lint/coverage_exclusions.txt (each with its reason), and that every bin of every cover point
# of the top-level covergroups (the test plan's cover points) is hit, or excluded with its
# reason in dv/cov/cover_exclusions.txt (an exclusion of a bin that was hit, or of no bin, is
# an error: the list stays current). A test that fails is reported and fails the target; its
# data still counts.
# Usage: run_coverage.sh <build dir>
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/coverage"
cd "$root"
rm -rf "$out"
mkdir -p "$out"
status=0
BUILD="$out" ITA_COVERAGE=1 bash dv/run_tests.sh "${COV_TESTS:-}" > "$out/tests.log" 2>&1 \
  || { echo "coverage: FAIL some tests failed (see $out/tests.log):"; grep '^FAIL' "$out/tests.log" | head; status=1; }
tail -1 "$out/tests.log"
mapfile -t data < <(find "$out/tests/runs" -name '*.cov.dat' | sort)
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: FAIL no coverage data was written"
  exit 1
fi
verilator_cov="${VERILATOR_COVERAGE:-/usr/local/bin/verilator_coverage}"
"$verilator_cov" --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1 \
  && "$verilator_cov" --write-info "$out/coverage.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 \
  || { echo "coverage: FAIL verilator_coverage (see $out/merge.log)"; exit 1; }
python3 dv/cov/cov_report.py "$out/coverage.info" lint/coverage_exclusions.txt 90 \
  "$out/report.txt" || status=1
# Cover points: every bin hit, or excluded with its reason.
bash dv/sim/cov_summary.sh "$out/merged.dat" > "$out/cover_points.txt"
bash dv/sim/cov_summary.sh --missing "$out/merged.dat" | sort > "$out/cover_missing.txt"
excl="dv/cov/cover_exclusions.txt"
grep -v -E '^\s*(#|$)' "$excl" | awk '{print $1, $2}' | sort > "$out/cover_excluded.txt"
points=$(grep -c 'bins hit' "$out/cover_points.txt")
unexcused=$(comm -23 "$out/cover_missing.txt" "$out/cover_excluded.txt")
stale=$(comm -13 "$out/cover_missing.txt" "$out/cover_excluded.txt")
bins=$(awk '{n += $4} END {print n + 0}' "$out/cover_points.txt")
echo "coverage: cover points $points, bins $bins, $(grep -c . "$out/cover_missing.txt") not hit" \
  "($(grep -c . "$out/cover_excluded.txt") excluded with a reason in $excl)" \
  "$([ -z "$unexcused" ] && [ -z "$stale" ] && [ "$points" -gt 0 ] && echo PASS || echo FAIL)"
if [ -n "$unexcused" ]; then
  echo "coverage: bins not hit and not excluded:"
  echo "$unexcused" | sed 's/^/  /'
  status=1
fi
if [ -n "$stale" ]; then
  echo "coverage: excluded bins that were hit or do not exist (update $excl):"
  echo "$stale" | sed 's/^/  /'
  status=1
fi
[ "$points" -gt 0 ] || status=1
exit $status
