#!/usr/bin/env bash
# Gate-level check out of reset from X: the netlist that `make synth` (syn/run_synth.sh) wrote
# for one configuration, in Icarus with the ASAP7 platform's standard-cell models (read in
# place from FLOW_HOME) and the macro models of dv/common_cells/macro_models.f, under
# dv/gate/ita_gate_reset_tb.sv. Fails when the netlist is missing, when it does not compile
# (a cell without a model) or unless the testbench ends with "gate_reset PASS".
# Usage: dv/gate/run_gate.sh <lab_min|edge_switch> <synth build dir> <build dir>
set -euo pipefail
config="${1:?configuration: lab_min or edge_switch}"
synth="${2:?build directory of make synth}"
out="$(mkdir -p "${3:?build directory}" && cd "$3" && pwd)"
root="$(cd "$(dirname "$0")/../.." && pwd)"
cells="${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell"
case "$config" in
  lab_min) ports=4 ;;
  edge_switch) ports=8 ;;
  *) echo "gate $config FAIL: unknown configuration"; exit 1 ;;
esac
netlist="$synth/results/asap7/ita_$config/base/1_2_yosys.v"
[ -f "$netlist" ] || { echo "gate $config FAIL: no netlist $netlist (make synth CONFIG=$config)"
                       exit 1; }
# The platform's file models the clock gate ICGx1_ASAP7_75t_R; the project's model is left out.
grep -v '/ICGx1_ASAP7_75t_R\.sv$' "$root/dv/common_cells/macro_models.f" | sed "s|^|$root/|" \
  > "$out/macro_models.f"
cd "$out"
if ! iverilog -g2012 -o gate.vvp -s ita_gate_reset_tb -P "ita_gate_reset_tb.NP=$ports" \
     "$root/dv/gate/ita_gate_reset_tb.sv" "$netlist" -f macro_models.f \
     "$cells"/*RVT*.v "$cells/empty.v" > compile.log 2>&1; then
  grep -v 'sorry: ifnone' compile.log | tail -20
  echo "gate $config FAIL: the netlist does not compile, see $out/compile.log"
  exit 1
fi
vvp -n gate.vvp > gate.log 2>&1 || true
grep '^gate_reset' gate.log
grep -q '^gate_reset PASS' gate.log || { echo "gate $config FAIL: see $out/gate.log"; exit 1; }
echo "gate $config PASS"
