#!/usr/bin/env bash
# Regenerates a scapy corpus and fails when the committed file differs: the header-parser
# corpus dv/tests/cases/parser_corpus.hex (parser, the default), the packet-editor corpus
# dv/tests/cases/edit_corpus.hex (edit), the 802.1Q bridging cases
# dv/tests/cases/vlan_bridging.hex (vlan), the gate-level top-level test's cases
# dv/tests/cases/gate_top_lab.hex (gate; it also needs systemrdl-compiler) or the acl_driver
# test's frames dv/tests/cases/acl_driver.hex (acl). Python without
# scapy is a FAIL, never a skip.
# Usage: check_corpus.sh [seed, ignored] [parser|edit|vlan|gate|acl]   (PYTHON selects the
# interpreter, default python3)
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
py="${PYTHON:-python3}"
case "${2:-parser}" in
  parser) gen=gen_corpus.py ;;
  edit) gen=gen_edit_corpus.py ;;
  vlan) gen=gen_vlan_cases.py ;;
  gate) gen=gen_gate_cases.py ;;
  acl) gen=gen_acl_cases.py ;;
  *) echo "FAIL corpus_check: unknown corpus '$2'"; exit 1 ;;
esac
name="${2:-parser}_corpus_check"
cd "$root"
if ! "$py" -c 'import scapy' > /dev/null 2>&1; then
  echo "FAIL $name: $py cannot import scapy"
  exit 1
fi
"$py" "dv/corpus/$gen" --check
