#!/usr/bin/env bash
# Gate-level checks of the netlist that `make synth` (syn/run_synth.sh) wrote for one
# configuration, in Icarus with the ASAP7 platform's standard-cell models (read in place from
# FLOW_HOME) and the macro models of dv/common_cells/macro_models.f:
#   reset  out of reset from X, every control output known (dv/gate/ita_gate_reset_tb.sv);
#   top    the top-level test through the block's ports (dv/gate/ita_gate_top_tb.sv) with the
#          cases of dv/tests/cases/gate_top_<cfg>.hex (dv/corpus/gen_gate_cases.py);
#   rtl    the same top-level test on the RTL (Lab-min, behavioural memories) in Verilator,
#          from a random initial state (seed 1), with the RTL's assertions: the reference run
#          of the bench and the cases (about 6 minutes of compile).
# GATE_TESTS selects them (default "reset top"); GATE_PLUSARGS goes to the top-level bench (e.g.
# +max_errors=1 ends a run at its first error). Each is compiled on its own; the compile and
# the run print their wall-clock time and peak memory. Fails when the netlist or the cases are
# missing, when the netlist does not compile (a cell without a model), unless each bench ends
# with its PASS line, or on an assertion error of a macro model in its log. The last line is
# "gate <config> PASS" or "gate <config> FAIL: ...".
# Usage: dv/gate/run_gate.sh <lab_min|edge_switch> <synth build dir> <build dir> [netlist]
# (the netlist defaults to the flow's 1_2_yosys.v in the synth build dir).
set -euo pipefail
config="${1:?configuration: lab_min or edge_switch}"
synth="${2:?build directory of make synth}"
out="$(mkdir -p "${3:?build directory}" && cd "$3" && pwd)"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cells="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell"
tests="${GATE_TESTS:-reset top}"
case "$config" in
  lab_min) ports=4 cases="$root/dv/tests/cases/gate_top_lab.hex" ;;
  edge_switch) ports=8 cases="$root/dv/tests/cases/gate_top_edge.hex" ;;
  *) echo "gate $config FAIL: unknown configuration"; exit 1 ;;
esac
netlist="${4:-$synth/results/asap7/ita_$config/base/1_2_yosys.v}"
[ "$tests" = rtl ] || [ -f "$netlist" ] \
  || { echo "gate $config FAIL: no netlist $netlist (make synth CONFIG=$config)"; exit 1; }
[ ! -f "$netlist" ] || netlist="$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")"
# The platform's file models the clock gate ICGx1_ASAP7_75t_R; the project's model is left out.
grep -v '/ICGx1_ASAP7_75t_R\.sv$' "$root/dv/common_cells/macro_models.f" | sed "s|^|$root/|" \
  > "$out/macro_models.f"
cd "$out"
measure=(/usr/bin/time -f "%e s, %M KB")
# One bench: compile, run, and its verdict from the line "<name> PASS".
run_bench() {
  local name="$1" top="$2"
  shift 2
  if ! "${measure[@]}" -o "$name.compile.time" iverilog -g2012 -o "$name.vvp" -s "$top" \
       -P "$top.NP=$ports" "$root/dv/gate/$top.sv" "$netlist" -f macro_models.f \
       "$cells"/*RVT*.v "$cells/empty.v" > "$name.compile.log" 2>&1; then
    grep -v 'sorry: ifnone' "$name.compile.log" | tail -20
    echo "gate $config FAIL: the netlist does not compile under $top, see $out/$name.compile.log"
    exit 1
  fi
  "${measure[@]}" -o "$name.run.time" vvp -n "$name.vvp" "$@" > "$name.log" 2>&1 || true
  grep "^$name" "$name.log" || true
  echo "gate $config $name: compile $(tail -1 "$name.compile.time")," \
       "run $(tail -1 "$name.run.time")"
  grep -q "^$name PASS" "$name.log" || { echo "gate $config FAIL: $name, see $out/$name.log"
                                         exit 1; }
  # An immediate assertion of a macro model (an access out of range or at an unknown address).
  if grep -q "^ERROR:" "$name.log"; then
    grep -m 3 "^ERROR:" "$name.log"
    echo "gate $config FAIL: $name, $(grep -c "^ERROR:" "$name.log") assertion errors," \
         "see $out/$name.log"
    exit 1
  fi
}
# The top-level bench on the RTL, built by Verilator from the repository root.
run_rtl() {
  [ "$config" = lab_min ] || { echo "gate $config FAIL: the rtl run is built for lab_min"; exit 1; }
  if ! (cd "$root" && "${measure[@]}" -o "$out/gate_rtl.compile.time" \
        "${VERILATOR:-/usr/local/bin/verilator}" --binary --timing --assert -O2 -Wno-fatal \
        -Wno-lint -Wno-style --timescale 1ns/10ps -j "${NUM_CORES:-2}" \
        --output-split-cfuncs 1000 -f rtl/ita.f +define+ITA_GATE_RTL \
        --top-module ita_gate_top_tb dv/gate/ita_gate_top_tb.sv -Mdir "$out/gate_rtl" -o sim) \
       > gate_rtl.compile.log 2>&1; then
    tail -20 gate_rtl.compile.log
    echo "gate $config FAIL: the RTL bench does not build, see $out/gate_rtl.compile.log"
    exit 1
  fi
  "${measure[@]}" -o gate_rtl.run.time gate_rtl/sim "+cases=$cases" +verilator+rand+reset+2 \
    +verilator+seed+1 > gate_rtl.log 2>&1 || true
  grep "^gate_top" gate_rtl.log || true
  echo "gate $config rtl: compile $(tail -1 gate_rtl.compile.time)," \
       "run $(tail -1 gate_rtl.run.time)"
  grep -q "^gate_top PASS" gate_rtl.log || { echo "gate $config FAIL: rtl, see $out/gate_rtl.log"
                                             exit 1; }
}
for test in $tests; do
  case "$test" in
    rtl)
      [ -f "$cases" ] || { echo "gate $config FAIL: no cases file $cases"; exit 1; }
      run_rtl ;;
    reset) run_bench gate_reset ita_gate_reset_tb ;;
    top)
      [ -f "$cases" ] || { echo "gate $config FAIL: no cases file $cases"; exit 1; }
      # shellcheck disable=SC2086
      run_bench gate_top ita_gate_top_tb "+cases=$cases" ${GATE_PLUSARGS:-} ;;
    *) echo "gate $config FAIL: unknown test $test"; exit 1 ;;
  esac
done
echo "gate $config PASS"
