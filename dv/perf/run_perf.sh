#!/usr/bin/env bash
# make perf: the performance targets of Edge-switch, measured by top-level tests.
# Builds the Edge-switch testbench, runs line_rate (back-to-back 64-byte frames on all eight
# ports, 20,000 packets), line_rate_mixed (random 60 to 200-byte frames at 25G wire timing on
# all eight ports, 20,000 packets, shared words at every lane), burst_accept (packets accepted
# per core cycle by the parser and the exact-match engine, at the bound probes), idle_latency
# (full-stack parse latency, last ingress word to first egress word on an idle switch),
# line_rate_65b (65-byte frames, 20,000 packets), the whole line-rate length sweep (every
# stream length from 60 to 200 bytes and a spread above up to 1518, 2,000 packets each, run as
# SWEEP_PARTS parallel parts; make test runs a sample of the lengths only), incast_7to1, the
# exact-match fill testbench (MAC table fill at the first failed insert, random and sequential
# keys), learn_rate (stations learned per second at line rate from new sources), line_rate_edited
# (routed 64-byte frames, each edited, 20,000 packets), sched_top_perf (DWRR shares and shapers
# at the top level over 20,000 frames) and the parser's
# shared-word backlog in its unit testbench (ita_parser_tb.perf), the prefix-match and
# scheduler unit testbenches (route capacity and lookup rate; DWRR shares and shaper rates),
# acl_line_rate and acl (the ternary ACL at line rate with every rule in use, and random
# rules against the model), mcast_rate (line-rate 1-to-8 multicast of 256-byte frames from one port: ingress drops and
# copies per packet), the observability tests obs_trace and obs_counters (trace records and
# every counter, histogram bin and watermark after a random run against the model), at
# most PERF_JOBS
# simulations at a time (default 4), prints every figure the tests measured against its target
# and exits non-zero if a test fails, a figure misses its target or a figure expected here was
# not measured.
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
jobs_max="${PERF_JOBS:-4}"
parts="${SWEEP_PARTS:-8}"
# The runs are independent: at most jobs_max at a time, each with its own log and verdict
# (<log name>|<test>|<plusargs>).
runs=("line_rate|line_rate|" "burst_accept|burst_accept|" "idle_latency|idle_latency|"
      "line_rate_65b|line_rate_65b|" "incast_7to1|incast_7to1|"
      "line_rate_mixed|line_rate_mixed|" "learn_rate|learn_rate|"
      "sched_top_perf|sched_top_perf|")
# Line-rate 1-to-8 multicast of 256-byte frames from one port (ita_test_mcast_rate).
runs+=("mcast_rate|mcast_rate|")
# Packet editor: routed 64-byte frames, each with a MAC rewrite, a TTL decrement and a checksum
# update (same length), at line rate on all eight ports.
runs+=("line_rate_edited|line_rate_edited|" "idle_latency_routed|idle_latency_routed|")
# Ternary ACL: line rate with every rule in use and a backlog; random rules against the model.
runs+=("acl_line_rate|acl_line_rate|" "acl|acl|")
# Observability: trace records and every counter after a random run against the model.
runs+=("obs_trace|obs_trace|" "obs_counters|obs_counters|")
for ((i = 0; i < parts; i++)); do
  runs+=("sweep_$i|line_rate_sweep|+sweep_lens=all +sweep_part=$i +sweep_parts=$parts")
done
for r in "${runs[@]}"; do
  IFS='|' read -r log t args <<< "$r"
  rm -f "$logs/$log.verdict"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do wait -n; done
  # shellcheck disable=SC2086
  ITA_TEST_TIMEOUT="${ITA_TEST_TIMEOUT:-3600}" \
    bash "$root/dv/top/ita_top_run.sh" "$out" "$t" "$seed" "$logs/$log.log" $args \
    > "$logs/$log.verdict" 2>&1 &
done
# MAC table fill at the first failed insert: the exact-match fill testbench (random keys
# inserted through the table access until the first TBL_ERR_FULL), Edge-switch runs only
# (16,384 bucket entries and 32 CAM entries = 16,416 places); the figure is the lowest seed.
BUILD="$build/perf_fill" JOBS=4 bash "$root/dv/run_tests.sh" '^ita_em_fill_tb(\.seq)?$' \
  > "$logs/em_fill.log" 2>&1 || fail=1
# Front end: the parser's shared-word backlog (unit testbench, a backlog of the corpus frames of
# 60 to 128 bytes with shared words at every lane): hold cycles the requirements' same-type
# rule does not explain, and words accepted per cycle offered.
BUILD="$build/perf_parser" JOBS=2 bash "$root/dv/run_tests.sh" '^ita_parser_tb\.perf$' \
  > "$logs/parser_perf.log" 2>&1 || fail=1
grep -h "^FIGURE parser_" "$build/perf_parser/tests/runs/"*.log > "$logs/parser_figures.log" \
  2> /dev/null || echo "FAIL perf: no parser backlog figures" >&2
wait
# Each run's verdict line (a run that left none failed).
for r in "${runs[@]}"; do
  IFS='|' read -r log t _ <<< "$r"
  if [ "$(head -1 "$logs/$log.verdict" 2> /dev/null)" != "PASS $t" ]; then
    echo "FAIL perf: $log: $(head -1 "$logs/$log.verdict" 2> /dev/null)" >&2
    fail=1
  fi
done
pids=()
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
# The sweep's figure is the worst of its parts; a part without its figure leaves it unmeasured.
sweep_worst=""
for ((i = 0; i < parts; i++)); do
  v="$(grep -h "^FIGURE line_rate_sweep_worst_drops " "$logs/sweep_$i.log" 2> /dev/null \
    | awk '{print $3}' | tail -1)"
  if [ -z "$v" ]; then
    echo "FAIL perf: sweep part $i measured nothing (see $logs/sweep_$i.log)" >&2
    sweep_worst=""
    break
  fi
  if [ -z "$sweep_worst" ] || [ "$v" -gt "$sweep_worst" ]; then sweep_worst="$v"; fi
done
rm -f "$logs/sweep_figure.log"
if [ -n "$sweep_worst" ]; then
  verdict="$([ "$sweep_worst" -eq 0 ] && echo PASS || echo FAIL)"
  echo "FIGURE line_rate_sweep_worst_drops $sweep_worst packets target 0 $verdict" \
    > "$logs/sweep_figure.log"
fi
fill="$(grep -h "^figure em_fill_fraction .* of 16416 places" "$build/perf_fill/tests/runs/"*.log \
  2> /dev/null | awk '{print $3}' | sort -n | head -1)"
if [ -n "$fill" ]; then
  pct="$(awk -v f="$fill" 'BEGIN {printf "%.1f", 100 * f}')"
  verdict="$(awk -v f="$fill" 'BEGIN {print (f >= 0.97) ? "PASS" : "FAIL"}')"
  echo "FIGURE mac_table_fill_at_first_insert_failure_pct $pct percent target >=97 $verdict" \
    > "$logs/em_fill_figure.log"
else
  echo "FAIL perf: no Edge-switch fill figure in $build/perf_fill/tests/runs" >&2
fi
# The same for sequential keys (one OUI, consecutive station numbers), target 95 %.
fill="$(grep -h "^figure em_fill_fraction_sequential .* of 16416 places" \
  "$build/perf_fill/tests/runs/"*.log 2> /dev/null | awk '{print $3}' | sort -n | head -1)"
if [ -n "$fill" ]; then
  pct="$(awk -v f="$fill" 'BEGIN {printf "%.1f", 100 * f}')"
  verdict="$(awk -v f="$fill" 'BEGIN {print (f >= 0.95) ? "PASS" : "FAIL"}')"
  echo "FIGURE mac_table_fill_sequential_pct $pct percent target >=95 $verdict" \
    > "$logs/em_fill_seq_figure.log"
else
  echo "FAIL perf: no Edge-switch sequential fill figure in $build/perf_fill/tests/runs" >&2
fi
echo "Edge-switch performance (seed $seed; logs in $logs):"
printf '  %-44s %-10s %-14s %-8s %s\n' figure measured unit target verdict
for f in line_rate_64b_packets line_rate_64b_drops parser_accept_per_cycle \
         parser_cycles_per_packet lookup_accept_per_cycle parse_latency_full_stack_cycles \
         idle_latency_cycles mac_table_fill_at_first_insert_failure_pct line_rate_65b_drops \
         line_rate_sweep_worst_drops incast_7to1_congested_port_idle_cycles_while_queued \
         incast_7to1_other_port_drops line_rate_mixed_small_drops \
         parser_holds_without_same_type_collision parser_accept_per_cycle_shared_words \
         mac_table_fill_sequential_pct learn_rate_mstations_per_s \
         lpm_lookup_accept_per_cycle lpm_v4_prefixes_at_first_insert_failure \
         lpm_v6_prefixes_at_first_insert_failure dwrr_share_max_error_pct \
         shaper_rate_max_error_pct \
         multicast_1to8_256b_ingress_drops multicast_1to8_256b_copies_per_packet \
         line_rate_64b_edited_drops idle_latency_routed_cycles trace_record_mismatches \
         counter_mismatches_after_random_run dwrr_share_max_error_pct_top \
         shaper_rate_max_error_pct_top acl_lookup_accept_per_cycle line_rate_64b_acl_drops \
         acl_rule_mismatches; do
  src=("$logs"/*.log)
  [ "$f" = line_rate_sweep_worst_drops ] && src=("$logs/sweep_figure.log")
  line="$(grep -h "^FIGURE $f " "${src[@]}" 2>/dev/null | tail -1)"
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
grep -h "line rate:\|incast:" "$logs/line_rate.log" "$logs/incast_7to1.log" 2>/dev/null \
  | sed 's/^\[[0-9]*\] /  /'
if [ $fail -ne 0 ]; then
  echo "FAIL perf: a run failed or a target was missed"
  exit 1
fi
echo "PASS perf"
