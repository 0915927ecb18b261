#!/usr/bin/env bash
# make sim: the top-level simulation of Edge-switch (Lab-min: make sim CONFIG=lab_min, the third
# argument) on mixed random traffic (test "sim": every header stack, every kind of destination,
# a few faulty frames, mild egress back-pressure, checked against the reference model by the
# scoreboard and the counters).
# Prints what the run measured: frames in and out per port, drops by reason (the block's
# counters), throughput, latency min/mean/max and the functional coverage of the run. Exits
# non-zero when the test fails.
# With SCENARIO=<file.json> (make sim SCENARIO=<file> [OUT=<dir>]) the run is set up by the
# scenario (schema: dv/sim/ita_scenario.py and the integration chapter) through the software
# driver, and OUT also receives counters.json.
# With PCAP=<file> in the environment (make sim PCAP=<file> [PORT=<n>] [OUT=<dir>]) the frames
# of that Ethernet pcap go into port PORT (or are spread over the ports), and OUT (default
# <build dir>/sim/out) receives egress_port<n>.pcap per egress port and decisions.jsonl, one
# JSON object per input frame (dv/sim/ita_pcap.py converts with scapy; PYTHON names a Python
# with scapy, default .venv/bin/python of the clone, else python3).
# With WAVES=1 the testbench is built with tracing (its own build directory) and the run writes
# <build dir>/sim/waves.fst for the core cycles WAVE_FROM (default 0) to WAVE_FROM +
# WAVE_CYCLES (default 20,000).
# Usage: run_sim.sh [build dir] [seed] [config: edge|lab]
set -uo pipefail
build="${1:-build}"
seed="${2:-1}"
cfg="${3:-edge}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/dv_top_$cfg"
[ "${WAVES:-0}" = 1 ] && out="$build/dv_top_${cfg}_waves"
log="$build/sim/sim_${cfg}_seed$seed.log"
mkdir -p "$build/sim"
python="${PYTHON:-}"
[ -n "$python" ] || { [ -x "$root/.venv/bin/python" ] && python="$root/.venv/bin/python"; }
[ -n "$python" ] || python=python3
pcap_out="${OUT:-$build/sim/out}"
plusargs=()
if [ "${WAVES:-0}" = 1 ]; then
  plusargs+=("+WAVES=$build/sim/waves.fst" "+WAVE_FROM=${WAVE_FROM:-0}"
             "+WAVE_CYCLES=${WAVE_CYCLES:-20000}")
fi
if [ -n "${SCENARIO:-}" ]; then
  mkdir -p "$pcap_out"
  pcap_out="$(cd "$pcap_out" && pwd)"
  "$python" "$root/dv/sim/ita_scenario.py" "$SCENARIO" "$pcap_out/scenario.cmd" \
    || { echo "FAIL sim: cannot use the scenario $SCENARIO"; exit 1; }
  plusargs+=("+SCENARIO=$pcap_out/scenario.cmd" "+OUT=$pcap_out")
elif [ -n "${PCAP:-}" ]; then
  mkdir -p "$pcap_out"
  pcap_out="$(cd "$pcap_out" && pwd)"
  "$python" "$root/dv/sim/ita_pcap.py" to-hex "$PCAP" "$pcap_out/input.hex" \
    || { echo "FAIL sim: cannot read $PCAP"; exit 1; }
  plusargs+=("+PCAP=$pcap_out/input.hex" "+OUT=$pcap_out" "+PORT=${PORT:--1}")
fi
# The inputs are converted first, so that an unreadable pcap or a faulty scenario ends the run
# before the build.
ITA_WAVES="${WAVES:-0}" bash "$root/dv/top/ita_top_build.sh" "$cfg" "$out" 4 \
  || { echo "FAIL sim: build"; exit 1; }
ITA_TEST_TIMEOUT="${ITA_TEST_TIMEOUT:-1800}" bash "$root/dv/top/ita_top_run.sh" "$out" sim \
  "$seed" "$log" "${plusargs[@]}"
rc=$?
if [ -n "${PCAP:-}${SCENARIO:-}" ]; then
  "$python" "$root/dv/sim/ita_pcap.py" to-pcap "$pcap_out" || rc=1
  echo "egress frames, decisions.jsonl${SCENARIO:+ and counters.json} in $pcap_out"
fi
sed -n '/^SUMMARY/,$p' "$log" | grep -v '^\(PASS\|FAIL\) \|^- ' || true
grep -h "\] ERROR:" "$log" | head -5
if [ -f "${log%.log}.cov.dat" ]; then
  echo "functional coverage of this run:"
  bash "$root/dv/sim/cov_summary.sh" "${log%.log}.cov.dat"
fi
echo "log: $log"
exit $rc
