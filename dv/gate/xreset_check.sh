#!/usr/bin/env bash
# Out of reset from X at gate level, for the dual-clock FIFO alone: ita_async_fifo (WIDTH 16,
# DEPTH 16; packet mode with and without the output register, stream mode) synthesized by
# Yosys onto the ASAP7 standard cells of FLOW_HOME (the slow-corner Liberty files, flops as
# DFFHQx4 with the reset in their data logic, as in make synth), then run in Icarus with the
# platform's cell models under dv/gate/ita_xreset_fifo_tb.sv: every register and memory starts
# at X; the read and write sides' valid, ready, counts and in-reset flags must be known from
# the reset release on, and one entry written after it must be read back.
# A missing tool or Liberty file is a FAIL, never a skip.
# Usage: dv/gate/xreset_check.sh [seed, ignored] [plusargs, ignored]
set -uo pipefail
name=gate_xreset_fifo
root="$(cd "$(dirname "$0")/../.." && pwd)"
flow="${FLOW_HOME:-/opt/orfs/flow}"
lib_dir="$flow/platforms/asap7/lib/NLDM"
cells="$flow/platforms/asap7/verilog/stdcell"
for tool in "${YOSYS:-yosys}" iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "FAIL $name: $tool not found"; exit 1; }
done
work="$(mktemp -d "${TMPDIR:-/tmp}/xreset.XXXXXX")"
trap 'rm -rf "$work"' EXIT
libs=""
for kind in SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
            AO_RVT_SS_nldm_211120 OA_RVT_SS_nldm_211120; do
  lib="$lib_dir/asap7sc7p5t_$kind.lib"
  if [ -f "$lib.gz" ]; then
    gunzip -c "$lib.gz" > "$work/$kind.lib"
  elif [ -f "$lib" ]; then
    cp "$lib" "$work/$kind.lib"
  else
    echo "FAIL $name: no Liberty file $lib"
    exit 1
  fi
  libs+=" $work/$kind.lib"
done
abc_libs=""
for lib in $libs; do
  case "$lib" in *SEQ*) ;; *) abc_libs+=" -liberty $lib" ;; esac
done
rtl=""
for cell in ita_ram_pkg ita_sync_2ff ita_cdc_bus ita_skid_buffer ita_ram_1r1w_macro ita_ram_1r1w \
            ita_async_fifo; do
  rtl+=" $root/rtl/common/$cell.sv"
done
failed=0
for mode in "1 1" "1 0" "0 1"; do
  read -r packet out_reg <<< "$mode"
  tag="packet$packet.out_reg$out_reg"
  if ! TMPDIR=/tmp "${YOSYS:-yosys}" -q -l "$work/$tag.yosys.log" -p "read_slang -DSYNTHESIS \
       $rtl --top ita_async_fifo -G WIDTH=16 -G DEPTH=16 -G PACKET_MODE=$packet \
       -G OUT_REG=$out_reg; synth -flatten -top ita_async_fifo; dfflegalize -cell \$_DFF_P_ 01; \
       dfflibmap -liberty $work/SEQ_RVT_SS_nldm_220123.lib; abc $abc_libs; opt_clean; \
       write_verilog -noattr $work/$tag.v" > /dev/null 2>&1; then
    tail -5 "$work/$tag.yosys.log"
    echo "FAIL $name: synthesis of ita_async_fifo ($tag)"
    exit 1
  fi
  if ! iverilog -g2012 -o "$work/$tag.vvp" -s ita_xreset_fifo_tb \
       -P "ita_xreset_fifo_tb.PACKET_MODE=$packet" -P "ita_xreset_fifo_tb.OUT_REG=$out_reg" \
       "$root/dv/gate/ita_xreset_fifo_tb.sv" "$work/$tag.v" "$cells"/*RVT*.v "$cells/empty.v" \
       > "$work/$tag.compile.log" 2>&1; then
    grep -v 'sorry: ifnone' "$work/$tag.compile.log" | tail -5
    echo "FAIL $name: the netlist does not compile ($tag)"
    exit 1
  fi
  vvp -n "$work/$tag.vvp" > "$work/$tag.log" 2>&1
  grep '^ita_xreset_fifo_tb' "$work/$tag.log"
  grep -q '^ita_xreset_fifo_tb PASS' "$work/$tag.log" || failed=1
done
[ "$failed" = 0 ] || { echo "FAIL $name: an output unknown out of reset or the entry lost"; exit 1; }
echo "PASS $name"
