#!/usr/bin/env bash
# make perf: the performance targets of Edge-switch, measured by top-level tests.
# Builds the Edge-switch testbench, runs line_rate (back-to-back 64-byte frames on all eight
# ports, 20,000 packets), line_rate_mixed (random 60 to 200-byte frames at 25G wire timing on
# all eight ports, 20,000 packets, shared words at every lane), burst_accept (packets accepted
# per core cycle by the parser and the exact-match engine, at the bound probes), idle_latency
# (full-stack parse latency, last ingress word to first egress word on an idle switch: 60-byte
# frames and the worst of the frame sizes 60 to 1518),
# line_rate_65b (65-byte frames, 20,000 packets), the whole line-rate length sweep (every
# stream length from 60 to 200 bytes and a spread above up to 1518, 2,000 packets each, run as
# SWEEP_PARTS parallel parts; make test runs a sample of the lengths only), incast_7to1, the
# exact-match fill testbench (MAC table fill at the first failed insert, random and sequential
# keys), learn_rate (stations learned per second at line rate from new sources), line_rate_edited
# (routed 64-byte frames, each edited, 20,000 packets), the 802.1Q tagging and untagging runs
# (line_rate_vlan_untag, and every length from 60 to 200 bytes tagged and untagged, in
# SWEEP_PARTS parts), sched_top_perf (DWRR shares and shapers
# at the top level over 20,000 frames) and the parser's
# shared-word backlog in its unit testbench (ita_parser_tb.perf), the prefix-match and
# scheduler unit testbenches (route capacity of five route sets, update time and lookup rate,
# the worst of four seeds; DWRR shares and shaper rates), acl_line_rate and acl (the ternary
# ACL at line rate with every rule in use, and random rules against the model), line_rate_ecmp
# (every frame routed through an eight-member ECMP group: drops, bytes per member),
# line_rate_lag and lag (link aggregation: bytes per member, flows moved by a failover), mcast_rate
# (line-rate 1-to-8 multicast of 256-byte frames from one port: ingress drops and copies per
# packet), the observability tests obs_trace and obs_counters (trace records and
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
# 802.1Q egress tagging: 64-byte tagged frames that leave untagged (20,000 packets), and
# untagged frames of every length from 60 to 200 bytes that leave tagged, offered at the
# tagged frame's egress wire rate (2,000 packets per length, in SWEEP_PARTS parts).
runs+=("line_rate_vlan_untag|line_rate_vlan_untag|+vlan_full")
for ((i = 0; i < parts; i++)); do
  runs+=("vlan_sweep_$i|line_rate_vlan_tag_sweep|+vlan_lens=all +sweep_part=$i +sweep_parts=$parts")
done
# Tagged frames of every length from 60 to 200 bytes that leave untagged (2,000 packets per
# length, in SWEEP_PARTS parts): no extra read-port slot for a frame that shrinks.
for ((i = 0; i < parts; i++)); do
  runs+=("vlan_untag_sweep_$i|line_rate_vlan_untag_sweep|+vlan_lens=all +sweep_part=$i +sweep_parts=$parts")
done
# Ternary ACL: line rate with every rule in use and a backlog; random rules against the model.
runs+=("acl_line_rate|acl_line_rate|" "acl|acl|")
# ECMP: 40,000 flows of 64-byte frames at line rate on all eight ports, every frame through an
# eight-member group: drops and the bytes per member against one eighth.
runs+=("line_rate_ecmp|line_rate_ecmp|")
# Link aggregation: 40,000 flows through an eight-port group at line rate (bytes per member),
# and the lag test's failover (flows of the surviving members that moved).
runs+=("line_rate_lag|line_rate_lag|" "lag|lag|")
# Multicast groups: every group at full membership, a frame to each (packets short of a copy).
runs+=("mcast_full_groups|mcast_full_groups|")
# Observability: trace records and every counter after a random run against the model.
runs+=("obs_trace|obs_trace|" "obs_counters|obs_counters|")
# Control unit: every counter of a snapshot read by the driver through the fast path.
runs+=("counter_read|counter_read|")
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
# (prefix match: the realistic mix in both families, consecutive /24s, host routes and /64s in
# one /48, each inserted until the first TBL_ERR_FULL with a lookup in every other cycle, then
# back-to-back lookups, seeds 1 to 4, each figure the worst seed's; scheduler: one port's DWRR
# group over 20,000 frames of 60 to 1522 bytes, queue and port shapers at several rates). Each
# prints its FIGURE lines.
lpm_seeds=(1 2 3 4)
for tb in ita_lpm_tb:lookup ita_sched_tb:egress; do
  name="${tb%%:*}"
  dir="${tb##*:}"
  seeds=("$seed")
  [ "$name" = ita_lpm_tb ] && seeds=("${lpm_seeds[@]}")
  (
    cd "$root" || exit 1
    mkdir -p "$build/perf_$name"
    "${VERILATOR:-/usr/local/bin/verilator}" --binary --timing --assert -O2 -Wno-fatal \
      -Wno-lint -Wno-style --top-module "$name" -f "dv/$dir/$name.f" -GCONFIG_SEL=0 -GPERF=1 \
      -Mdir "$build/perf_$name" -o sim -j 2 > "$build/perf_$name/build.log" 2>&1 || exit 1
    spids=()
    for s in "${seeds[@]}"; do
      timeout "${ITA_TEST_TIMEOUT:-1800}" "$build/perf_$name/sim" +verilator+seed+"$s" \
        +test_name="$name.perf" > "$logs/$name.seed$s.out" 2>&1 &
      spids+=($!)
    done
    rc=0
    for p in "${spids[@]}"; do wait "$p" || rc=1; done
    exit $rc
  ) &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || fail=1
done
mv -f "$logs/ita_sched_tb.seed$seed.out" "$logs/ita_sched_tb.log" 2> /dev/null
# Prefix match: each figure from the worst seed (the fewest prefixes or lookups per cycle, the
# most update cycles); a seed without the figure leaves it unmeasured.
: > "$logs/ita_lpm_tb.log"
lpm_outs=()
for s in "${lpm_seeds[@]}"; do lpm_outs+=("$logs/ita_lpm_tb.seed$s.out"); done
for f in lpm_lookup_accept_per_cycle lpm_v4_prefixes_at_first_insert_failure \
         lpm_v6_prefixes_at_first_insert_failure lpm_v4_sequential_24_at_first_insert_failure \
         lpm_v4_host_routes_at_first_insert_failure \
         lpm_v6_clustered_64_at_first_insert_failure lpm_update_max_cycles; do
  order=-g
  [ "$f" = lpm_update_max_cycles ] && order=-gr
  n="$(grep -h "^FIGURE $f " "${lpm_outs[@]}" 2> /dev/null | wc -l)"
  [ "$n" -eq "${#lpm_seeds[@]}" ] || continue
  grep -h "^FIGURE $f " "${lpm_outs[@]}" | sort $order -k3,3 | head -1 \
    >> "$logs/ita_lpm_tb.log"
done
# A sweep's figure is the worst of its parts; a part without its figure leaves it unmeasured.
# Usage: sweep_figure <figure> <log prefix> <figure log>
sweep_figure() {
  local fig="$1" prefix="$2" out_log="$3" worst="" v i verdict
  for ((i = 0; i < parts; i++)); do
    v="$(grep -h "^FIGURE $fig " "$logs/${prefix}_$i.log" 2> /dev/null | awk '{print $3}' \
      | tail -1)"
    if [ -z "$v" ]; then
      echo "FAIL perf: $prefix part $i measured nothing (see $logs/${prefix}_$i.log)" >&2
      worst=""
      break
    fi
    if [ -z "$worst" ] || [ "$v" -gt "$worst" ]; then worst="$v"; fi
  done
  rm -f "$logs/$out_log"
  if [ -n "$worst" ]; then
    verdict="$([ "$worst" -eq 0 ] && echo PASS || echo FAIL)"
    echo "FIGURE $fig $worst packets target 0 $verdict" > "$logs/$out_log"
  fi
}
sweep_figure line_rate_sweep_worst_drops sweep sweep_figure.log
sweep_figure line_rate_vlan_tag_sweep_worst_drops vlan_sweep vlan_sweep_figure.log
sweep_figure line_rate_vlan_untag_sweep_worst_drops vlan_untag_sweep vlan_untag_sweep_figure.log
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
         idle_latency_60b_cycles idle_latency_cycles \
         mac_table_fill_at_first_insert_failure_pct line_rate_65b_drops \
         line_rate_sweep_worst_drops incast_7to1_congested_port_idle_cycles_while_queued \
         incast_7to1_other_port_drops line_rate_mixed_small_drops \
         parser_holds_without_same_type_collision parser_accept_per_cycle_shared_words \
         mac_table_fill_sequential_pct learn_rate_mstations_per_s \
         lpm_lookup_accept_per_cycle lpm_v4_prefixes_at_first_insert_failure \
         lpm_v6_prefixes_at_first_insert_failure lpm_v4_sequential_24_at_first_insert_failure \
         lpm_v4_host_routes_at_first_insert_failure \
         lpm_v6_clustered_64_at_first_insert_failure lpm_update_max_cycles \
         dwrr_share_max_error_pct \
         shaper_rate_max_error_pct \
         multicast_1to8_256b_ingress_drops multicast_1to8_256b_copies_per_packet \
         line_rate_64b_edited_drops idle_latency_routed_60b_cycles idle_latency_routed_cycles \
         trace_record_mismatches \
         counter_mismatches_after_random_run dwrr_share_max_error_pct_top \
         shaper_rate_max_error_pct_top counter_read_ctrl_cycles_per_counter \
         line_rate_64b_vlan_untag_drops line_rate_vlan_tag_sweep_worst_drops \
         line_rate_vlan_untag_sweep_worst_drops \
         acl_lookup_accept_per_cycle line_rate_64b_acl_drops acl_rule_mismatches \
         mcast_full_groups_short_packets \
         line_rate_64b_ecmp_drops ecmp_share_max_error_pct \
         lag_share_max_error_pct lag_failover_surviving_flows_moved; do
  src=("$logs"/*.log)
  [ "$f" = line_rate_sweep_worst_drops ] && src=("$logs/sweep_figure.log")
  [ "$f" = line_rate_vlan_tag_sweep_worst_drops ] && src=("$logs/vlan_sweep_figure.log")
  [ "$f" = line_rate_vlan_untag_sweep_worst_drops ] && src=("$logs/vlan_untag_sweep_figure.log")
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
