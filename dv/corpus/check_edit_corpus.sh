#!/usr/bin/env bash
# Regenerates the packet-editor corpus with scapy and fails when the committed
# dv/tests/cases/edit_corpus.hex differs. Python without scapy is a FAIL, never a skip.
# Usage: check_edit_corpus.sh [seed, ignored]   (PYTHON selects the interpreter, default python3)
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
py="${PYTHON:-python3}"
cd "$root"
if ! "$py" -c 'import scapy' > /dev/null 2>&1; then
  echo "FAIL edit_corpus_check: $py cannot import scapy"
  exit 1
fi
"$py" dv/corpus/gen_edit_corpus.py --check dv/tests/cases/edit_corpus.hex
