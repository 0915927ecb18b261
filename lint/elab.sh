#!/usr/bin/env bash
# Elaborates one top level with Yosys (read_slang) as synthesis sees it (ITA_USE_ASAP7_MACROS,
# macros and technology cells as black boxes from the Liberty files in ELAB_LIBS) and fails on
# any latch, logic loop, undriven or multiply driven net (check -assert). The slang front end
# ties an undriven variable to x through a buffer, so every buffer of an x constant is
# reported as undriven (the RTL itself never assigns x). Also fails on an array given a
# constant by a register write (a reset): Yosys builds an unpacked array as a memory, writes
# the reset as write ports, and the flops it maps it to keep the reset only inside their data
# logic, which a gate-level run out of X does not resolve; such arrays are packed.
# Usage: lint/elab.sh <log file> <top module> [read_slang arguments...]
set -euo pipefail
log=$1
top=$2
shift 2
script=""
for lib in ${ELAB_LIBS:?ELAB_LIBS is not set}; do
  [ -f "$lib" ] || { echo "elab: missing $lib"; exit 1; }
  script+="read_liberty -lib $lib; "
done
script+="read_slang -DITA_USE_ASAP7_MACROS --top $top $*; hierarchy -check -top $top; "
script+="proc; flatten; opt_clean; check -assert; "
script+="select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr; stat; "
script+="write_rtlil ${log%.log}.il"
if ! TMPDIR=/tmp ${YOSYS:-yosys} -q -l "$log" -p "$script" > /dev/null 2>&1; then
  grep -E -i "error|warning" "$log" | head -n 20
  exit 1
fi
if grep -q -i "latch inferred" "$log"; then
  grep -i "latch inferred" "$log" | head -n 5
  exit 1
fi
undriven=$(awk '/^ *cell /{buf=($2 == "$buf")} /^ *connect \\A .*'"'"'[01]*x/{bad=buf} \
  /^ *connect \\Y /{if (bad) print $3; bad=0} /^ *end$/{bad=0; buf=0}' "${log%.log}.il" | sort -u)
if [ -n "$undriven" ]; then
  echo "elab: undriven (tied to x by the front end):" $undriven | cut -c1-400
  exit 1
fi
const_mem=$(awk '/^ *cell \$memwr_v2 /{wr=1; id=""; data=""} wr && /parameter \\MEMID /{id=$3}
  wr && /connect \\DATA /{data=$3} /^ *end$/{if (wr && data ~ /^[0-9]+.[01]+$/) print id; wr=0}' \
  "${log%.log}.il" | tr -d '"\\' | sort -u)
if [ -n "$const_mem" ]; then
  echo "elab: arrays reset through memory write ports (make them packed):" $const_mem \
    | cut -c1-400
  exit 1
fi
