#!/usr/bin/env bash
# Runs one top-level test on a built testbench, from random initial state with assertions on,
# with a limit (ITA_TEST_TIMEOUT seconds of CPU time, four times as many of wall-clock time);
# the test's own last line (PASS <name> / FAIL <name>: <reason>) is the verdict, and anything
# else (crash, limit reached, no verdict) is a FAIL.
# Usage: ita_top_run.sh <build dir> <test> <seed> <log file> [plusargs...]
set -uo pipefail
bin="${1:?build directory}/sim"
test="${2:?test name}"
seed="${3:?seed}"
log="${4:?log file}"
shift 4
limit="${ITA_TEST_TIMEOUT:-900}"
if [ ! -x "$bin" ]; then
  echo "FAIL $test: testbench $bin not built"
  exit 1
fi
mkdir -p "$(dirname "$log")"
{
  (
    ulimit -c 0
    ulimit -S -t "$limit"
    exec timeout "$((limit * 4))" "$bin" +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +verilator+quiet \
      +verilator+coverage+file+"${log%.log}.cov.dat" "$@"
  )
} > "$log" 2>&1
rc=$?
# The simulator's own exit code, for the known-fail rule of dv/run_tests.sh.
echo "$rc" > "${log%.log}.rc"
last="$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)"
if [ $rc -eq 0 ] && [ "$last" = "PASS $test" ]; then
  echo "PASS $test"
  exit 0
fi
if [ -n "$last" ]; then
  echo "$last"
elif [ $rc -eq 124 ]; then
  echo "FAIL $test: wall-clock limit of $((limit * 4))s reached (CPU-time limit ${limit}s)"
elif [ $rc -eq 152 ]; then
  echo "FAIL $test: CPU-time limit of ${limit}s reached (wall-clock limit $((limit * 4))s)"
else
  echo "FAIL $test: no verdict (exit $rc), see $log"
fi
exit 1
