#!/usr/bin/env bash
# Builds the top-level testbench for one configuration, once; every top-level test runs as a
# +TEST= plusarg of this binary. A binary built from unchanged sources is kept. The software
# driver (sw/ita_driver.c) is linked in with its DPI-C glue (dv/top/ita_sw_dpi.c).
# Usage: ita_top_build.sh <edge|lab> <build dir> [jobs]; ITA_WAVES=1 builds with FST tracing
# (+define+ITA_WAVES, see ita_tb_top) and the simulation loop of dv/top/ita_tb_main.cpp, which
# writes the waveform's window, instead of Verilator's --main.
# The generated C++ is split into two groups (--output-groups 2, whatever the jobs: every further
# group parses the model's headers again, about 60 s of compiler CPU for the Edge-switch
# coverage testbench; figures in the integration chapter, "Continuous integration"), its
# functions at 1,000 statements (the compiler's time grows faster than a function's size), and
# compiled by make with <jobs> jobs, or, when MAKEFLAGS names a jobserver (dv/run_tests.sh),
# with the jobserver's free slots. ITA_TOP_OPT sets the C++ optimization of the fast-path code,
# default -O2 in the coverage build (its runs take about a quarter less CPU time than with -O1
# in Lab-min and a tenth less in Edge-switch, which outweighs the longer compile over the
# suite's runs; figures in the integration chapter, "Continuous integration") and -O1 otherwise
# (on the Lab-min testbench it compiled in 13 % less CPU time than Verilator's -Os and ran
# random_unicast in 10 to 20 % less), and Verilator's run-time library with -O2 (its scheduler
# and assertion-control calls).
set -euo pipefail
cfg="${1:?configuration: edge or lab}"
out="${2:?build directory}"
jobs="${3:-4}"
root="$(cd "$(dirname "$0")/../.." && pwd)"
case "$cfg" in
  edge) sel=0 ;;
  lab) sel=1 ;;
  *) echo "unknown configuration $cfg" >&2; exit 2 ;;
esac
# The register table generated from the register description (dv/tests/cases), when present;
# without it the registers test reports that its table check could not run.
table=()
if [ -f "$root/dv/tests/cases/ita_reg_table.svh" ]; then
  table=(+incdir+dv/tests/cases +define+ITA_REG_TABLE)
fi
mkdir -p "$out"
cd "$root"
# Nothing to do when no source changed since the last successful build started (the stamp
# file has that build's start time and its options).
stamp="$out/build.stamp"
# Without tracing the simulation loop is Verilator's --main; with it (ITA_WAVES=1), the loop of
# ita_tb_main.cpp, which also ends a failing test (ita_tb_exit) with the waveform closed.
waves=(--main dv/env/ita_tb_exit.c)
[ "${ITA_WAVES:-0}" = 1 ] \
  && waves=(--trace-fst --trace-structs +define+ITA_WAVES dv/top/ita_tb_main.cpp)
# dv/top/ita_top_sched.vlt splits the variables that Verilator would otherwise evaluate as
# circular logic (its comment says which and why).
# ITA_COVERAGE=1 (make coverage) adds line and branch coverage of the RTL only
# (dv/cov/coverage_rtl.vlt, read before the sources: no counters in the testbench's code).
[ "${ITA_COVERAGE:-0}" = 1 ] && waves+=(--coverage-line dv/cov/coverage_rtl.vlt)
opt="${ITA_TOP_OPT:-$([ "${ITA_COVERAGE:-0}" = 1 ] && echo -O2 || echo -O1)}"
options="cfg=$sel table=${table[*]:-none} waves=${ITA_WAVES:-0} cov=${ITA_COVERAGE:-0} opt=$opt"
if [ -x "$out/sim" ] && [ -f "$stamp" ] && [ "$(cat "$stamp")" = "$options" ] \
   && [ -z "$(find rtl dv/env dv/agents dv/model dv/top dv/tests/cases dv/cov sw -newer "$stamp" \
        \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' -o -name '*.cpp' \
        -o -name '*.h' -o -name '*.vlt' \) \
        2> /dev/null \
        | head -1)" ]; then
  exit 0
fi
rm -f "$stamp"
echo "$options" > "$out/build.start"
"${VERILATOR:-/usr/local/bin/verilator}" --cc --exe --timing --assert --coverage-user -O2 \
  -Wno-fatal -Wno-lint -Wno-style --output-groups 2 --output-split-cfuncs 1000 \
  --top-module ita_tb_top +define+ITA_TB_CONFIG=$sel "${waves[@]}" \
  "${table[@]}" dv/top/ita_top_sched.vlt -f dv/top/ita_top.f dv/env/ita_tb_wall.c \
  dv/top/ita_sw_dpi.c sw/ita_driver.c \
  -Mdir "$out" -o sim > "$out/build.log" 2>&1 || {
    tail -40 "$out/build.log" >&2
    echo "FAIL build $cfg: see $out/build.log" >&2
    exit 1
  }
# The C++ goes through ccache when it is on PATH (as in dv/run_tests.sh: CCACHE_DIR, default
# /var/tmp/ita_ccache; ITA_CCACHE=0 turns it off).
objcache=""
if [ "${ITA_CCACHE:-1}" = 1 ] && command -v ccache > /dev/null; then
  export CCACHE_DIR="${CCACHE_DIR:-/var/tmp/ita_ccache}"
  mkdir -p "$CCACHE_DIR" 2> /dev/null && [ -w "$CCACHE_DIR" ] && objcache=ccache
fi
make_jobs=(-j "$jobs")
[[ "${MAKEFLAGS:-}" == *jobserver-auth* ]] && make_jobs=()
make -C "$out" -f Vita_tb_top.mk "${make_jobs[@]}" OPT_FAST="$opt" OPT_GLOBAL=-O2 \
  OBJCACHE="$objcache" >> "$out/build.log" 2>&1 || {
    tail -40 "$out/build.log" >&2
    echo "FAIL build $cfg: see $out/build.log" >&2
    exit 1
  }
mv "$out/build.start" "$stamp"
