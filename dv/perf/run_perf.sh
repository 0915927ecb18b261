#!/usr/bin/env bash
# make perf: the performance targets of Edge-switch, measured by top-level tests.
# Builds the Edge-switch testbench, runs line_rate (back-to-back 64-byte frames on all eight
# ports, 20,000 packets), burst_accept (packets accepted per core cycle by the parser and the
# exact-match engine, at the bound probes), idle_latency (full-stack parse latency, last
# ingress word to first egress word on an idle switch) and the exact-match fill testbench (MAC
# table fill at the first failed insert), the prefix-match and scheduler unit testbenches (route
# capacity and lookup rate; DWRR shares and shaper rates), prints every figure the tests measured
# against its target and exits non-zero if a test fails, a figure misses its target or a
# figure expected here was not measured.
# Usage: run_perf.sh [build dir] [seed]
set -uo pipefail
build="${1:-build}"
seed="${2:-1}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/dv_top_edge"
logs="$build/perf"
mkdir -p "$logs"
bash "$root/dv/top/ita_top_build.sh" edge "$out" 4 || { echo "FAIL perf: build"; exit 1; }
fail=0
# The three runs are independent: in parallel, each with its own log and verdict.
pids=()
for t in line_rate burst_accept idle_latency; do
  ITA_TEST_TIMEOUT="${ITA_TEST_TIMEOUT:-1800}" \
    bash "$root/dv/top/ita_top_run.sh" "$out" "$t" "$seed" "$logs/$t.log" &
  pids+=($!)
done
# MAC table fill at the first failed insert: the exact-match fill testbench (random keys
# inserted through the table access until the first TBL_ERR_FULL), Edge-switch runs only
# (16,384 bucket entries and 32 CAM entries = 16,416 places); the figure is the lowest seed.
BUILD="$build/perf_fill" JOBS=4 bash "$root/dv/run_tests.sh" '^ita_em_fill_tb$' \
  > "$logs/em_fill.log" 2>&1 || fail=1
# Prefix-match and scheduler figures: their unit testbenches at Edge-switch with PERF=1
# (prefix match: realistic route mix inserted until the first TBL_ERR_FULL, then back-to-back
# lookups; scheduler: one port's DWRR group over 20,000 frames of 60 to 1522 bytes, queue and
# port shapers at several rates). Each prints its FIGURE lines.
for tb in ita_lpm_tb:lookup ita_sched_tb:egress; do
  name="${tb%%:*}"
  dir="${tb##*:}"
  (
    cd "$root" || exit 1
    mkdir -p "$build/perf_$name"
    "${VERILATOR:-/usr/local/bin/verilator}" --binary --timing --assert -O2 -Wno-fatal \
      -Wno-lint -Wno-style --top-module "$name" -f "dv/$dir/$name.f" -GCONFIG_SEL=0 -GPERF=1 \
      -Mdir "$build/perf_$name" -o sim -j 2 > "$build/perf_$name/build.log" 2>&1 \
      && timeout "${ITA_TEST_TIMEOUT:-1800}" "$build/perf_$name/sim" +verilator+seed+"$seed" \
        +test_name="$name.perf" > "$logs/$name.log" 2>&1
  ) &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || fail=1
done
fill="$(grep -h "^figure em_fill_fraction .* of 16416 places" "$build/perf_fill/tests/runs/"*.log \
  2> /dev/null | awk '{print $3}' | sort -n | head -1)"
if [ -n "$fill" ]; then
  pct="$(awk -v f="$fill" 'BEGIN {printf "%.1f", 100 * f}')"
  verdict="$(awk -v f="$fill" 'BEGIN {print (f >= 0.90) ? "PASS" : "FAIL"}')"
  echo "FIGURE mac_table_fill_at_first_insert_failure_pct $pct percent target >=90 $verdict" \
    > "$logs/em_fill_figure.log"
else
  echo "FAIL perf: no Edge-switch fill figure in $build/perf_fill/tests/runs" >&2
fi
echo "Edge-switch performance (seed $seed; logs in $logs):"
printf '  %-44s %-10s %-14s %-8s %s\n' figure measured unit target verdict
for f in line_rate_64b_packets line_rate_64b_drops parser_accept_per_cycle \
         parser_cycles_per_packet lookup_accept_per_cycle parse_latency_full_stack_cycles \
         idle_latency_cycles mac_table_fill_at_first_insert_failure_pct \
         lpm_lookup_accept_per_cycle lpm_v4_prefixes_at_first_insert_failure \
         lpm_v6_prefixes_at_first_insert_failure dwrr_share_max_error_pct \
         shaper_rate_max_error_pct; do
  line="$(grep -h "^FIGURE $f " "$logs"/*.log 2>/dev/null | tail -1)"
  if [ -z "$line" ]; then
    printf '  %-44s %-10s %-14s %-8s %s\n' "$f" "-" "-" "-" "FAIL (not measured)"
    fail=1
    continue
  fi
  # FIGURE <name> <value> <unit> target <target> <PASS|FAIL>
  read -r _ name value unit _ target verdict <<< "$line"
  printf '  %-44s %-10s %-14s %-8s %s\n' "$name" "$value" "$unit" "$target" "$verdict"
  [ "$verdict" = PASS ] || fail=1
done
grep -h "line rate:" "$logs/line_rate.log" 2>/dev/null | sed 's/^\[[0-9]*\] /  /'
if [ $fail -ne 0 ]; then
  echo "FAIL perf: a run failed or a target was missed"
  exit 1
fi
echo "PASS perf"
