#!/usr/bin/env bash
# make sim: the top-level simulation of Edge-switch on mixed random traffic (test "sim":
# every header stack, every kind of destination, a few faulty frames, mild egress
# back-pressure, checked against the reference model by the scoreboard and the counters).
# Prints what the run measured: frames in and out per port, drops by reason (the block's
# counters), throughput, latency min/mean/max and the functional coverage of the run. Exits
# non-zero when the test fails.
# With PCAP=<file> in the environment (make sim PCAP=<file> [PORT=<n>] [OUT=<dir>]) the frames
# of that Ethernet pcap go into port PORT (or are spread over the ports), and OUT (default
# <build dir>/sim/out) receives egress_port<n>.pcap per egress port and decisions.jsonl, one
# JSON object per input frame (dv/sim/ita_pcap.py converts with scapy; PYTHON names a Python
# with scapy, default .venv/bin/python of the clone, else python3).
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
plusargs=()
if [ -n "${PCAP:-}" ]; then
  python="${PYTHON:-}"
  [ -n "$python" ] || { [ -x "$root/.venv/bin/python" ] && python="$root/.venv/bin/python"; }
  [ -n "$python" ] || python=python3
  pcap_out="${OUT:-$build/sim/out}"
  mkdir -p "$pcap_out"
  pcap_out="$(cd "$pcap_out" && pwd)"
  "$python" "$root/dv/sim/ita_pcap.py" to-hex "$PCAP" "$pcap_out/input.hex" \
    || { echo "FAIL sim: cannot read $PCAP"; exit 1; }
  plusargs+=("+PCAP=$pcap_out/input.hex" "+OUT=$pcap_out" "+PORT=${PORT:--1}")
fi
ITA_TEST_TIMEOUT="${ITA_TEST_TIMEOUT:-1800}" bash "$root/dv/top/ita_top_run.sh" "$out" sim \
  "$seed" "$log" "${plusargs[@]}"
rc=$?
if [ -n "${PCAP:-}" ]; then
  "$python" "$root/dv/sim/ita_pcap.py" to-pcap "$pcap_out" || rc=1
  echo "egress frames and decisions.jsonl in $pcap_out"
fi
sed -n '/^SUMMARY/,$p' "$log" | grep -v '^\(PASS\|FAIL\) \|^- ' || true
grep -h "ERROR:" "$log" | head -5
if [ -f "${log%.log}.cov.dat" ]; then
  echo "functional coverage of this run:"
  bash "$root/dv/sim/cov_summary.sh" "${log%.log}.cov.dat"
fi
echo "log: $log"
exit $rc
