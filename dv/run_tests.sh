#!/usr/bin/env bash
# Test runner of `make test`: builds every testbench that dv/tests.list needs, once per
# configuration, runs every (test, configuration, seed) in parallel, prints one result line per
# run and a summary, and exits non-zero if any run fails.
# A run passes only when the simulator exits with 0 and its last PASS/FAIL line is "PASS <name>";
# a crash, a time-out, a missing verdict or a testbench that did not build is a FAIL. A
# known-fail line names the misses it tolerates, figures with a value or a bound
# (known_fail_ok) or the whole verdict (known_fail_verdict_ok): a run that fails by them alone
# prints XFAIL; any other failure of the run is a FAIL, and a run that passes prints XPASS,
# which fails the suite until the list is updated.
# Usage: dv/run_tests.sh [name regex]   Environment: BUILD (default build), JOBS (default
# nproc), VERILATOR, ITA_UNIT_TIMEOUT / ITA_TOP_TIMEOUT (limit of a run, default 300 / 600 s:
# CPU seconds of each of its processes, and four times as many of wall-clock time),
# ITA_TOP_CONFIG (edge or lab: the top-level tests in that configuration only), WAVES=1
# (top-level tests: built with tracing, each run writes build/tests/runs/<n>.fst of the core
# cycles WAVE_FROM to WAVE_FROM + WAVE_CYCLES, default 0 and 20,000, and names it in its
# result line), ITA_UNIT_OPT / ITA_TOP_OPT (C++ optimization of the fast-path code of the unit
# and top-level testbenches, default -O1; -O2 for the top level with ITA_COVERAGE=1),
# ITA_CCACHE=0 (no compiler cache, see below).
# Every build and run is timed (wall clock and CPU) in <build>/tests/times.txt; the summary
# prints the sums and the longest chain of a build and a run of its testbench.
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
cd "$root"
filter="${1:-}"
build="${BUILD:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/tests"
jobs="${JOBS:-$(nproc)}"
verilator="${VERILATOR:-/usr/local/bin/verilator}"
unit_timeout="${ITA_UNIT_TIMEOUT:-300}"
top_timeout="${ITA_TOP_TIMEOUT:-600}"
list="dv/tests.list"
macro_define="+define+ITA_USE_ASAP7_MACROS -f dv/common_cells/macro_models.f"
# Model functions are split at 1,000 statements: the compiler's time grows faster than the
# size of a function, and one sequential block of the top level made a function of 20,000 lines.
unit_flags="--cc --exe --main --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style"
unit_flags+=" --output-split-cfuncs 1000"
# The C++ of a unit testbench in one file (and one of its cold code): most of a small bench's
# compile time is the headers of each file (ita_bufq_chain_tb: 87 s of CPU instead of 122 s).
unit_flags+=" --output-groups 1"
# Loops whose unrolled body would pass 1,000 statements stay loops (Verilator's default limit
# is 30,000): testbench functions called from many places, each copy unrolled, had made most
# of the C++ of the large unit testbenches (ita_exact_match_tb in Edge-switch: 16.3 MB of C++
# and 83 s of compiler CPU, 4.6 MB and 34 s with the limit, its runs as fast).
unit_flags+=" --unroll-stmts 1000"
unit_opt="${ITA_UNIT_OPT:--O1}"
# Compiler cache: every testbench's C++ is compiled through ccache when it is on PATH, in
# CCACHE_DIR (default /var/tmp/ita_ccache, shared by every clone on the machine); a testbench
# whose generated C++ did not change since an earlier build anywhere on the machine is then
# linked from the cache. Without ccache, or with ITA_CCACHE=0, every file is compiled.
objcache=""
if [ "${ITA_CCACHE:-1}" = 1 ] && command -v ccache > /dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-/var/tmp/ita_ccache}"
  mkdir -p "$CCACHE_DIR" 2> /dev/null && [ -w "$CCACHE_DIR" ] && objcache=ccache
fi
# ITA_COVERAGE=1 (make coverage): every testbench with line and branch coverage of the RTL
# (dv/cov/coverage_rtl.vlt: none of the testbench's own code), every run writing its data file
# next to its log.
[ "${ITA_COVERAGE:-0}" = 1 ] && unit_flags+=" --coverage-line dv/cov/coverage_rtl.vlt"

# Python checks (scapy) use the clone's virtual environment when there is one (.ci/run).
if [ -x "$root/.venv/bin/python" ]; then
  export PATH="$root/.venv/bin:$PATH"
  export PYTHON="$root/.venv/bin/python"
fi
command -v "$verilator" > /dev/null || { echo "FAIL: verilator not found ($verilator)"; exit 1; }
[ -f "$list" ] || { echo "FAIL: $list not found"; exit 1; }
rm -rf "$out"
mkdir -p "$out/builds" "$out/runs" "$out/results" "$out/times"

# ------------------------------------------------------------------------------------------
# Parse the list into builds and runs
# ------------------------------------------------------------------------------------------

declare -A build_id     # build key -> directory name
build_keys=()   # in order of first use
run_lines=()    # "name|kind|config|seed|build dir|known-fail reason|timeout|plusargs"
parse_errors=0
line_no=0

while IFS= read -r line || [ -n "$line" ]; do
  line_no=$((line_no + 1))
  line="${line%%#*}"
  read -r -a tok <<< "$line"
  [ ${#tok[@]} -eq 0 ] && continue
  if [ ${#tok[@]} -lt 5 ]; then
    echo "FAIL $list:$line_no: expected <name> <kind> <configs> <seeds> <plusargs|->"
    parse_errors=$((parse_errors + 1))
    continue
  fi
  name="${tok[0]}"
  kind="${tok[1]}"
  configs="${tok[2]}"
  seeds="${tok[3]}"
  plusargs=""
  xfail=""
  limit=""
  for ((i = 4; i < ${#tok[@]}; i++)); do
    if [ "${tok[$i]}" = "known-fail" ]; then
      xfail="${tok[*]:$((i + 1))}"
      [ -n "$xfail" ] || xfail="(no reason given)"
      break
    elif [[ "${tok[$i]}" == timeout=* ]]; then
      limit="${tok[$i]#timeout=}"
    elif [ "${tok[$i]}" != "-" ]; then
      plusargs+=" ${tok[$i]}"
    fi
  done
  if [ -n "$filter" ] && ! [[ "$name" =~ $filter ]]; then
    continue
  fi
  case "$kind" in
    top) limit="${limit:-$top_timeout}" ;;
    unit | script) limit="${limit:-$unit_timeout}" ;;
    *)
      echo "FAIL $list:$line_no: kind must be unit, top or script, not '$kind'"
      parse_errors=$((parse_errors + 1))
      continue
      ;;
  esac
  IFS=',' read -r -a cfg_list <<< "$configs"
  IFS=',' read -r -a seed_list <<< "$seeds"
  for cfg in "${cfg_list[@]}"; do
    if [ "$kind" = script ]; then
      for seed in "${seed_list[@]}"; do
        run_lines+=("$name|$kind|$cfg|$seed|-|$xfail|$limit|$plusargs")
      done
      continue
    fi
    if [ "$kind" = top ]; then
      case "$cfg" in
        edge | lab) key="top|$cfg" ;;
        *)
          echo "FAIL $list:$line_no: top configuration must be edge or lab, not '$cfg'"
          parse_errors=$((parse_errors + 1))
          continue
          ;;
      esac
      [ -n "${ITA_TOP_CONFIG:-}" ] && [ "$cfg" != "$ITA_TOP_CONFIG" ] && continue
    else
      mode="${cfg%%:*}"
      case "$mode" in
        beh | macro) ;;
        *)
          echo "FAIL $list:$line_no: unit configuration must start with beh or macro: '$cfg'"
          parse_errors=$((parse_errors + 1))
          continue
          ;;
      esac
      key="unit|${name%%.*}|$cfg"
    fi
    if [ -z "${build_id[$key]:-}" ]; then
      if [ "$kind" = top ]; then
        build_id[$key]="top_$cfg"
      else
        build_id[$key]="${name%%.*}.${#build_keys[@]}"
      fi
      build_keys+=("$key")
    fi
    for seed in "${seed_list[@]}"; do
      run_lines+=("$name|$kind|$cfg|$seed|${build_id[$key]}|$xfail|$limit|$plusargs")
    done
  done
done < "$list"

if [ ${#run_lines[@]} -eq 0 ]; then
  echo "FAIL: no test selected"
  exit 1
fi

# ------------------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------------------

# Builds one testbench; writes <dir>/status (0 on success) when done.
build_one() {
  local key="$1" dir="$out/builds/${build_id[$1]}"
  local kind cfg tb flist mode params
  mkdir -p "$dir"
  IFS='|' read -r kind tb cfg <<< "$key"
  if [ "$kind" = top ]; then
    cfg="$tb"
    ITA_WAVES="${WAVES:-0}" bash dv/top/ita_top_build.sh "$cfg" "$dir" "$jobs" \
      > "$dir/build.out" 2>&1
    echo $? > "$dir/status"
    return
  fi
  flist=$(find dv -name "$tb.f" | sort)
  if [ "$(echo "$flist" | grep -c .)" -ne 1 ]; then
    echo "file list dv/<dir>/$tb.f: found '${flist}'" > "$dir/build.log"
    echo 1 > "$dir/status"
    return
  fi
  mode="${cfg%%:*}"
  params=""
  [ "$cfg" != "$mode" ] && params=$(echo "${cfg#*:}" | tr ':' ' ')
  local defs=""
  [ "$mode" = macro ] && defs="$macro_define"
  # shellcheck disable=SC2086
  if ! "$verilator" $unit_flags --top-module "$tb" -f "$flist" $defs $params -Mdir "$dir" \
    -o sim > "$dir/build.log" 2>&1; then
    echo 1 > "$dir/status"
    return
  fi
  reuse_runtime "$dir"
  # A file list's -CFLAGS -O<n> (a testbench whose own model runs in every cycle) sets the
  # optimization of the fast-path code alone: make gets it as OPT_FAST and the other -CFLAGS as
  # they are, so that the cold code (settle, coverage and constructor set-up, run once) stays at
  # -O0 as in every other build (ita_lpm_tb: its cold C++ is 7 MB).
  local fast_opt="$unit_opt" user_cflags=() flag
  for flag in $(sed -n '/^VM_USER_CFLAGS = /,/^$/p' "$dir/V$tb.mk" | tr -d '\\' | tail -n +2); do
    case "$flag" in
      -O*) fast_opt="$flag" ;;
      *) user_cflags+=("$flag") ;;
    esac
  done
  make -C "$dir" -f "V$tb.mk" -j1 OPT_FAST="$fast_opt" VM_USER_CFLAGS="${user_cflags[*]}" \
    OBJCACHE="$objcache" > "$dir/make.log" 2>&1 && [ -x "$dir/sim" ]
  echo $? > "$dir/status"
}

# Verilator's run-time library (verilated.o and friends) is the bulk of a small testbench's
# compile time and does not depend on the design, only on the build options, which are the
# same for every unit build. It is compiled once (runtime_build) and copied into each build
# whose option variables (VM_* in V<top>_classes.mk) match; make then compiles only the design.
runtime="$out/builds/runtime"
runtime_build() {
  local key tb flist
  mkdir -p "$runtime"
  for key in "${build_keys[@]}"; do
    [ "${key%%|*}" = unit ] || continue
    IFS='|' read -r _ tb _ <<< "$key"
    flist=$(find dv -name "$tb.f" | sort | head -1)
    [ -n "$flist" ] || continue
    # shellcheck disable=SC2086
    "$verilator" $unit_flags --top-module "$tb" -f "$flist" -Mdir "$runtime" -o sim \
      > "$runtime/build.log" 2>&1 \
      && make -C "$runtime" -f "V$tb.mk" OBJCACHE="$objcache" verilated.o verilated_timing.o \
        verilated_threads.o \
        >> "$runtime/build.log" 2>&1 \
      && grep -E '^VM_[A-Z0-9_]+ = ' "$runtime/V${tb}_classes.mk" > "$runtime/options"
    break
  done
  touch "$runtime/done"
}

reuse_runtime() {
  local dir="$1" classes
  while [ ! -f "$runtime/done" ]; do sleep 1; done
  [ -f "$runtime/options" ] || return 0
  classes=$(ls "$dir"/V*_classes.mk 2> /dev/null | head -1)
  [ -n "$classes" ] || return 0
  if [ "$(grep -E '^VM_[A-Z0-9_]+ = ' "$classes")" = "$(cat "$runtime/options")" ]; then
    cp "$runtime"/verilated*.o "$dir"/ && touch "$dir"/verilated*.o
  fi
}

# Runs a command under a run's limit (seconds): that much CPU time per process (a simulation
# that never ends) and four times as much wall-clock time (one that waits forever), so that a
# loaded machine does not fail a run that is slow only for want of a core. Exit 152 (SIGXCPU)
# or 124 when a limit is reached.
limited() {
  local limit="$1"
  shift
  (
    ulimit -c 0
    ulimit -S -t "$limit"
    exec timeout "$((limit * 4))" "$@"
  )
}

# Verdict of a unit or script run from its exit code and its last PASS/FAIL line.
verdict_of() {
  local name="$1" log="$2" rc="$3" limit="$4" last
  last="$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)"
  if [ "$rc" -eq 0 ] && [ "$last" = "PASS $name" ]; then
    echo "PASS $name"
    return 0
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL $name: wall-clock limit of $((limit * 4))s reached (CPU-time limit ${limit}s)"
  elif [ "$rc" -eq 152 ]; then
    echo "FAIL $name: CPU-time limit of ${limit}s reached (wall-clock limit $((limit * 4))s)"
  elif [ -n "$last" ] && [ "${last#FAIL }" != "$last" ]; then
    echo "$last"
  else
    echo "FAIL $name: no verdict (exit $rc), see $log"
  fi
  return 1
}

# True when a failed run of a known-fail line "known-fail <miss>[,<miss>...] <reason>" failed
# by named misses alone. A miss names a figure the test prints ("FIGURE <figure> <value> <unit>
# target <target> FAIL") and its value: <figure>=<value> matches that value exactly (fixed
# seeds: a value that moves, better or worse, needs this line updated); <figure>>=<value> or
# <figure><=<value> matches any value no worse than the bound (for a line whose runs, several
# seeds or configurations, measure different values). Every failing FIGURE line of the log
# must be one of the named misses (a named miss that now passes is no error); the test's
# verdict is "FAIL <name>: <figure> <value> ... (<n> errors)" with n the number of failing
# FIGURE lines (the misses are the run's only errors: no scoreboard, counter, leak, drain or
# watchdog error); the simulator reported nothing ("%Error", an assertion); and the run ended
# by the test's own exit (code 1), not by a limit or a crash.
known_fail_ok() {
  local name="$1" misses="$2" log="$3" rc="$4" verdict="$5" n fig val ok pair
  [ "$rc" -eq 1 ] || return 1
  n=0
  while read -r fig val; do
    [ -n "$fig" ] || continue
    n=$((n + 1))
    ok=0
    IFS=',' read -r -a pairs <<< "$misses"
    for pair in "${pairs[@]}"; do
      case "$pair" in
        "$fig>="*) awk -v v="$val" -v b="${pair#*>=}" 'BEGIN { exit !(v + 0 >= b + 0) }' && ok=1 ;;
        "$fig<="*) awk -v v="$val" -v b="${pair#*<=}" 'BEGIN { exit !(v + 0 <= b + 0) }' && ok=1 ;;
        "$fig=$val") ok=1 ;;
      esac
    done
    [ "$ok" -eq 1 ] || return 1
  done < <(grep -E '^FIGURE .* FAIL$' "$log" | awk '{print $2, $3}')
  [ "$n" -gt 0 ] || return 1
  [ "${verdict#FAIL "$name": }" != "$verdict" ] || return 1
  [ "${verdict% ("$n" errors)}" != "$verdict" ] || return 1
  ! grep -q -E '^%Error|Assertion failed' "$log"
}

# True when a failed run of a known-fail line 'known-fail verdict "<text>" <reason>' ended with
# exactly the verdict "FAIL <name>: <text>" (a failure that is not a figure, such as a check's
# error count or a limit reached, named to the letter: any other failure, or the same one with
# another count, is a FAIL), and the simulator reported nothing ("%Error", an assertion).
known_fail_verdict_ok() {
  local name="$1" spec="$2" log="$3" verdict="$4" text
  text="${spec#verdict \"}"
  [ "$text" != "$spec" ] || return 1
  text="${text%%\"*}"
  [ -n "$text" ] && [ "$verdict" = "FAIL $name: $text" ] || return 1
  ! grep -q -E '^%Error|Assertion failed' "$log"
}

# Runs one test once its build is done; writes the result line to results/<n>.
run_one() {
  local n="$1" name kind cfg seed bdir xfail limit plusargs
  IFS='|' read -r name kind cfg seed bdir xfail limit plusargs <<< "${run_lines[$n]}"
  local dir="$out/builds/$bdir" log="$out/runs/$n.log" verdict rc rc_run=1 start script
  if [ "$kind" != script ]; then
    while [ ! -f "$dir/status" ]; do sleep 1; done
  fi
  start=$(date +%s)
  if [ "$kind" = script ]; then
    script="$cfg"
    if [ ! -f "$script" ]; then
      verdict="FAIL $name: script $script not found"
      rc=1
    else
      # shellcheck disable=SC2086
      limited "$limit" bash "$script" "$seed" $plusargs > "$log" 2>&1 < /dev/null
      rc=$?
      rc_run=$rc
      verdict=$(verdict_of "$name" "$log" "$rc" "$limit")
      rc=$?
    fi
  elif [ "$(cat "$dir/status")" != 0 ]; then
    verdict="FAIL $name: testbench did not build, see $dir/build.log"
    rc=1
  elif [ "$kind" = top ]; then
    if [ "${WAVES:-0}" = 1 ]; then
      plusargs+=" +WAVES=${log%.log}.fst +WAVE_FROM=${WAVE_FROM:-0}"
      plusargs+=" +WAVE_CYCLES=${WAVE_CYCLES:-20000}"
    fi
    # shellcheck disable=SC2086
    verdict=$(ITA_TEST_TIMEOUT="$limit" bash dv/top/ita_top_run.sh "$dir" "$name" "$seed" \
      "$log" $plusargs)
    rc=$?
    rc_run=$(cat "${log%.log}.rc" 2> /dev/null || echo "$rc")
  else
    # shellcheck disable=SC2086
    limited "$limit" "$dir/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+quiet +verilator+coverage+file+"${log%.log}.cov.dat" +test_name="$name" \
      $plusargs > "$log" 2>&1 < /dev/null
    rc=$?
    rc_run=$rc
    verdict=$(verdict_of "$name" "$log" "$rc" "$limit")
    rc=$?
  fi
  local status="PASS" detail="" runnable=1
  if [ $rc -ne 0 ] || [ "${verdict%% *}" != PASS ]; then
    status="FAIL"
    detail="${verdict#FAIL $name}"
    detail="${detail#: }"
  fi
  # A known-fail test that cannot even start (no testbench, no script) is a plain FAIL.
  case "$verdict" in
    *"testbench did not build"* | *"script "*" not found"*) runnable=0 ;;
  esac
  if [ -n "$xfail" ] && [ $runnable -eq 1 ]; then
    if [ "$status" = PASS ]; then
      status="XPASS"
      detail="passes: take its known-fail mark out of $list"
    elif [ "${xfail%% *}" = verdict ] && known_fail_verdict_ok "$name" "$xfail" "$log" "$verdict"
    then
      status="XFAIL"
    elif [ "${xfail%% *}" != verdict ] && known_fail_ok "$name" "${xfail%% *}" "$log" "$rc_run" \
      "$verdict"; then
      status="XFAIL"
    else
      detail+=" (the known fail tolerates only: ${xfail%% *}${xfail#verdict})"
    fi
  fi
  local line
  line=$(printf '%-5s %s [%s] seed %s (%ss)' "$status" "$name" "$cfg" "$seed" \
    "$(($(date +%s) - start))")
  [ -n "$detail" ] && line+=": $detail"
  [ "$status" = XFAIL ] && line+=" (known fail: $xfail)"
  [ "$kind" = top ] && [ "${WAVES:-0}" = 1 ] && line+=" (waveform ${log%.log}.fst)"
  echo "$line" > "$out/results/$n"
  echo "$line"
}

# Runs the queued jobs with at most $jobs at a time, one scheduling decision per free slot:
#   1. a top-level build, Edge-switch first, as soon as no other one is in progress (one at a
#      time: 2 to 4 GB of memory each);
#   2. else a long run (top level, or a unit run with a limit above the default) whose
#      build is done, Edge-switch first, longest limit first;
#   3. else the next build, in order of cost: Verilator's run-time library, then the unit
#      builds by the size of their sources, largest first;
#   4. else any other run whose build is done, in the order of 2.
# So a run starts as soon as its build is done and a slot is free, the long runs start
# early and the short ones fill the cores around them.
# The slots are the tokens of a GNU make jobserver (a named pipe), shared with the make of
# every build: a job takes a token when it starts and gives it back when it ends, and a
# top-level build's make compiles in parallel on the tokens that are free (a unit build's make
# compiles one file at a time). Until the top-level testbenches are built (the longest chain:
# their runs are the longest), the loop keeps jobs / 2 tokens free for their compiles by
# starting at most the other half of the jobs itself.
js_fifo="$out/jobserver"
mkfifo "$js_fifo" || { echo "FAIL: cannot make the jobserver pipe $js_fifo"; exit 1; }
exec 3<> "$js_fifo"
for ((i = 0; i < jobs; i++)); do printf '+' >&3; done
export MAKEFLAGS="-j$jobs --jobserver-auth=fifo:$js_fifo"
top_reserve=$((jobs / 2))

# True while a top-level testbench is not built yet.
top_pending() {
  local key
  for key in "${build_keys[@]}"; do
    [ "${key%%|*}" = top ] && [ ! -f "$out/builds/${build_id[$key]}/status" ] && return 0
  done
  return 1
}

throttle() {
  local cap="$jobs"
  top_pending && [ $((jobs - top_reserve)) -ge 2 ] && cap=$((jobs - top_reserve))
  while [ "$(jobs -rp | wc -l)" -ge "$cap" ]; do
    wait -n 2> /dev/null || true
    cap="$jobs"
    top_pending && [ $((jobs - top_reserve)) -ge 2 ] && cap=$((jobs - top_reserve))
  done
  read -r -n 1 -u 3 _
}

# Runs a job ("<kind> <name>" for the record, then the command), appends its wall-clock and CPU
# seconds (its processes included) to times/, and gives its token back.
timed() {
  local kind="$1" name="$2"
  shift 2
  local TIMEFORMAT="$kind $name %R %U %S"
  { time "$@" 2>&4; } 4>&2 2>> "$out/times/$kind.$BASHPID"
  printf '+' >&3
}

# Sort key of a run: group (0 top edge, 1 top lab, 2 other), then the limit, longest first.
run_order() {
  local n name kind cfg seed bdir xfail limit plusargs group
  for n in "${!run_lines[@]}"; do
    IFS='|' read -r name kind cfg seed bdir xfail limit plusargs <<< "${run_lines[$n]}"
    group=2
    [ "$kind" = top ] && { [ "$cfg" = edge ] && group=0 || group=1; }
    printf '%d %08d %d\n' "$group" "$((99999999 - limit))" "$n"
  done | sort -n -k1,1 -k2,2 -k3,3 | awk '{print $3}'
}

# A long run: top level, or a limit above the default of a unit run.
run_long() {
  local name kind cfg seed bdir xfail limit rest
  IFS='|' read -r name kind cfg seed bdir xfail limit rest <<< "${run_lines[$1]}"
  [ "$kind" = top ] || [ "$limit" -gt "$unit_timeout" ]
}

run_ready() {
  local name kind cfg seed bdir rest
  IFS='|' read -r name kind cfg seed bdir rest <<< "${run_lines[$1]}"
  [ "$kind" = script ] || [ -f "$out/builds/$bdir/status" ]
}

# Bytes of the source files of a file list (nested -f lists included): the cost estimate of a
# unit build.
flist_bytes() {
  local f="$1" line sum=0 n
  while IFS= read -r line || [ -n "$line" ]; do
    line="${line%%//*}"
    read -r -a tok <<< "$line"
    [ ${#tok[@]} -eq 0 ] && continue
    if [ "${tok[0]}" = -f ] && [ -f "${tok[1]:-}" ]; then
      n=$(flist_bytes "${tok[1]}")
    elif [ -f "${tok[0]}" ]; then
      n=$(stat -c %s "${tok[0]}")
    else
      n=0
    fi
    sum=$((sum + n))
  done < "$f"
  echo "$sum"
}

# Build queue: top builds (Edge-switch first), "runtime", then unit builds, largest first.
build_order() {
  local key tb flist
  for key in "${build_keys[@]}"; do
    [ "$key" = "top|edge" ] && echo "$key"
  done
  for key in "${build_keys[@]}"; do
    [ "${key%%|*}" = top ] && [ "$key" != "top|edge" ] && echo "$key"
  done
  echo runtime
  for key in "${build_keys[@]}"; do
    [ "${key%%|*}" = unit ] || continue
    IFS='|' read -r _ tb _ <<< "$key"
    flist=$(find dv -name "$tb.f" | sort | head -1)
    printf '%012d %s\n' "$([ -n "$flist" ] && flist_bytes "$flist" || echo 0)" "$key"
  done | sort -r -k1,1 | awk '{print $2}'
}

# Index of the first pending run that is ready (and long, with "long"), or -1.
pick_run() {
  local i
  for i in "${!pending[@]}"; do
    if run_ready "${pending[$i]}" && { [ "$1" != long ] || run_long "${pending[$i]}"; }; then
      echo "$i"
      return
    fi
  done
  echo -1
}

# Index of the next build of the queue to start, or -1: with "top", a top-level build that can
# start now (rule 1); else any other build (rule 3).
pick_build() {
  local i key
  for i in "${!build_queue[@]}"; do
    key="${build_queue[$i]}"
    if [ "${key%%|*}" = top ]; then
      [ "$1" = top ] && ! top_building && { echo "$i"; return; }
    elif [ "$1" != top ]; then
      echo "$i"
      return
    fi
  done
  echo -1
}

# True while a top-level build has started and not ended.
top_building() {
  local key dir
  for key in "${build_keys[@]}"; do
    [ "${key%%|*}" = top ] || continue
    dir="$out/builds/${build_id[$key]}"
    [ -d "$dir" ] && [ ! -f "$dir/status" ] && return 0
  done
  return 1
}

echo "tests: ${#build_keys[@]} builds, ${#run_lines[@]} runs, $jobs jobs, logs in $out"
mapfile -t build_queue < <(build_order)
mapfile -t pending < <(run_order)
while [ ${#pending[@]} -gt 0 ] || [ ${#build_queue[@]} -gt 0 ]; do
  throttle
  picked=-1
  next=$(pick_build top)
  [ "$next" -lt 0 ] && picked=$(pick_run long)
  [ "$next" -lt 0 ] && [ "$picked" -lt 0 ] && next=$(pick_build any)
  if [ "$next" -ge 0 ]; then
    key="${build_queue[$next]}"
    unset "build_queue[$next]"
    build_queue=("${build_queue[@]}")
    if [ "$key" = runtime ]; then
      timed build runtime runtime_build &
    else
      mkdir -p "$out/builds/${build_id[$key]}"
      timed build "${build_id[$key]}" build_one "$key" &
    fi
    continue
  fi
  [ "$picked" -lt 0 ] && picked=$(pick_run any)
  if [ "$picked" -lt 0 ]; then
    printf '+' >&3
    # Nothing running and nothing ready: a build ended without a status; its runs fail.
    if [ "$(jobs -rp | wc -l)" -eq 0 ]; then
      for n in "${pending[@]}"; do
        IFS='|' read -r _ _ _ _ bdir _ <<< "${run_lines[$n]}"
        [ -f "$out/builds/$bdir/status" ] || echo 1 > "$out/builds/$bdir/status"
      done
    fi
    sleep 1
    continue
  fi
  timed run "${pending[$picked]}" run_one "${pending[$picked]}" &
  unset "pending[$picked]"
  pending=("${pending[@]}")
done
wait

# ------------------------------------------------------------------------------------------
# Summary
# ------------------------------------------------------------------------------------------

cat "$out"/results/* > "$out/results.txt" 2> /dev/null
count() { grep -c "^$1 " "$out/results.txt"; }
pass=$(count PASS)
fail=$(count FAIL)
xfail=$(count XFAIL)
xpass=$(count XPASS)
missing=$((${#run_lines[@]} - pass - fail - xfail - xpass))
echo "tests: $pass passed, $fail failed, $xfail known fails, $xpass known fails passed" \
  "($missing without result, $parse_errors list errors)"
[ "$xpass" -eq 0 ] || echo "tests: a known fail that passes fails the suite: update $list"

# Times: sums of wall-clock and CPU seconds of the builds and of the runs, the longest of each,
# and the longest chain (a testbench's build followed by one of its runs).
cat "$out"/times/* > "$out/times.txt" 2> /dev/null
for n in "${!run_lines[@]}"; do
  IFS='|' read -r name _ cfg seed bdir _ <<< "${run_lines[$n]}"
  echo "map $n $bdir $name[$cfg]/$seed"
done | tee "$out/times.map" | awk '
  $1 == "map" { bdir[$2] = $3; label[$2] = $4; next }
  { wall[$1] += $3; cpu[$1] += $4 + $5; count[$1]++ }
  $1 == "build" { bw[$2] = $3; if ($3 > maxw["build"]) { maxw["build"] = $3; maxn["build"] = $2 } }
  $1 == "run" {
    rw[$2] = $3
    if ($3 > maxw["run"]) { maxw["run"] = $3; maxn["run"] = label[$2] }
  }
  END {
    for (n in rw) {
      c = rw[n] + ((bdir[n] in bw) ? bw[bdir[n]] : 0)
      if (c > chain) { chain = c; chain_n = n }
    }
    printf "tests: %d builds %.0f s (CPU %.0f s), longest %s %.0f s; " \
      "%d runs %.0f s (CPU %.0f s), longest %s %.0f s\n", count["build"], wall["build"],
      cpu["build"], maxn["build"],
      maxw["build"], count["run"], wall["run"], cpu["run"], maxn["run"], maxw["run"]
    printf "tests: longest chain %.0f s: build %s %.0f s, then %s %.0f s\n", chain,
      bdir[chain_n], bw[bdir[chain_n]], label[chain_n], rw[chain_n]
  }' - "$out/times.txt"
# CPU seconds of every run (its processes included), largest first, and the sum per kind
# of run: the test stage's budget is about 10,000 CPU seconds with the builds.
awk '
  $1 == "map" { label[$2] = $4; next }
  $1 == "run" { printf "%8.1f %s\n", $4 + $5, label[$2] }
' "$out/times.map" "$out/times.txt" | sort -rn > "$out/cpu.txt"
echo "tests: CPU seconds per run (also in $out/cpu.txt):"
sed 's/^/  /' "$out/cpu.txt"
awk '$1 == "build" { b += $4 + $5 } $1 == "run" { r += $4 + $5 }
  END { printf "tests: CPU seconds: builds %.0f, runs %.0f, total %.0f\n", b, r, b + r }' \
  "$out/times.txt"
[ "$fail" -eq 0 ] && [ "$xpass" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$parse_errors" -eq 0 ]
