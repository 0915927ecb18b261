#!/usr/bin/env bash
# make sim: the top-level simulation of Edge-switch on mixed random traffic (test "sim":
# every header stack, every kind of destination, a few faulty frames, mild egress
# back-pressure, checked against the reference model by the scoreboard and the counters).
# Prints what the run measured: frames in and out per port, drops by reason (the block's
# counters), throughput, latency min/mean/max and the functional coverage of the run. Exits
# non-zero when the test fails.
# Usage: run_sim.sh [build dir] [seed] [config: edge|lab]
set -uo pipefail
build="${1:-build}"
seed="${2:-1}"
cfg="${3:-edge}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/dv_top_$cfg"
log="$build/sim/sim_${cfg}_seed$seed.log"
mkdir -p "$build/sim"
bash "$root/dv/top/ita_top_build.sh" "$cfg" "$out" 4 || { echo "FAIL sim: build"; exit 1; }
ITA_TEST_TIMEOUT="${ITA_TEST_TIMEOUT:-1800}" bash "$root/dv/top/ita_top_run.sh" "$out" sim \
  "$seed" "$log"
rc=$?
sed -n '/^SUMMARY/,$p' "$log" | grep -v '^\(PASS\|FAIL\) \|^- ' || true
grep -h "ERROR:" "$log" | head -5
if [ -f "${log%.log}.cov.dat" ]; then
  echo "functional coverage of this run:"
  bash "$root/dv/sim/cov_summary.sh" "${log%.log}.cov.dat"
fi
echo "log: $log"
exit $rc
