#!/usr/bin/env bash
# Synthesizes ita_switch_top, or one unit alone, in one configuration with the OpenROAD flow's
# synthesis for ASAP7 (syn/config.mk, hierarchical), then times the netlist with OpenROAD's
# timer at the slow corner (syn/sta_synth.tcl).
# Usage: syn/run_synth.sh <edge_switch|lab_min> <build dir> [unit module]
# (a unit takes its CFG parameter from the configuration, or ITA_UNIT_PARAMS="NAME VALUE ...").
# Prints the "synth ..." lines of sta_synth.tcl; the worst paths go to <build dir>/timing.rpt.
set -euo pipefail
config="${1:?configuration: edge_switch or lab_min}"
out="$(mkdir -p "${2:?build directory}" && cd "$2" && pwd)"
root="$(cd "$(dirname "$0")/.." && pwd)"
flow="${FLOW_HOME:?FLOW_HOME is not set}"
export TMPDIR=/tmp
unit="${3:-}"
cores="${NUM_CORES:-$(nproc)}"
top="${unit:-ita_switch_top}"
nickname="ita_$config${unit:+_$unit}"
sdc="$root/syn/ita_switch_top.sdc"
[ -z "$unit" ] || sdc="$root/syn/ita_unit.sdc"
cd "$out"
if ! make -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" ITA_CONFIG="$config" \
     ITA_UNIT="$unit" NUM_CORES="$cores" SYNTH_HIERARCHICAL=1 synth > synth.log 2>&1; then
  tail -20 synth.log
  echo "synth $config error: synthesis failed, see $out/synth.log"
  exit 1
fi
netlist="$out/results/asap7/$nickname/base/1_2_yosys.v"
[ -f "$netlist" ] || { echo "synth $config error: no netlist in $out/results"; exit 1; }
# The slow-corner Liberty files of the standard cells and of every RAM macro, unpacked.
mkdir -p lib
libs=""
for lib in "$flow"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib* \
           "$flow"/platforms/asap7/lib/NLDM/fake{ram,ram7,regfile}_*.lib; do
  name="$(basename "$lib" .gz)"
  case "$lib" in
    *.gz) gunzip -c "$lib" > "lib/$name" ;;
    *) cp "$lib" "lib/$name" ;;
  esac
  libs+=" $out/lib/$name"
done
lefs="$flow/platforms/asap7/lef/asap7_tech_1x_201209.lef"
lefs+=" $flow/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef"
lefs+=" $(ls "$flow"/platforms/asap7/lef/fake*.lef | tr '\n' ' ')"
ITA_CONFIG="$config" ITA_TOP="$top" ITA_NETLIST="$netlist" ITA_SDC="$sdc" \
  ITA_LIBS="$libs" ITA_LEFS="$lefs" ITA_REPORT="$out/timing.rpt" \
  openroad -no_init -exit "$root/syn/sta_synth.tcl" > sta.log 2>&1 || true
grep -E '^synth |Error' sta.log
grep -q "^synth $config cells " sta.log || { echo "synth $config error: timing incomplete"; exit 1; }
