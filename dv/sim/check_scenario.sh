#!/usr/bin/env bash
# Regenerates the command file of every committed scenario (dv/tests/cases/scenario_*.json)
# with dv/sim/ita_scenario.py and fails when a committed scenario_*.cmd differs or is missing.
# Usage: check_scenario.sh [seed, ignored]   (PYTHON selects the interpreter, default python3)
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
py="${PYTHON:-python3}"
cd "$root"
tmp="$(mktemp -d)"
trap 'rm -rf "$tmp"' EXIT
n=0
for json in dv/tests/cases/scenario_*.json; do
  [ -f "$json" ] || { echo "FAIL scenario_check: no scenario in dv/tests/cases"; exit 1; }
  cmd="${json%.json}.cmd"
  if ! "$py" dv/sim/ita_scenario.py "$json" "$tmp/out.cmd" "$tmp"; then
    echo "FAIL scenario_check: $json does not convert"
    exit 1
  fi
  if ! diff -q "$tmp/out.cmd" "$cmd" > /dev/null 2>&1; then
    echo "FAIL scenario_check: $cmd is not the generator's output for $json"
    exit 1
  fi
  n=$((n + 1))
done
echo "$n scenarios match their command files"
echo "PASS scenario_check"
