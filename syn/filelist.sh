#!/usr/bin/env bash
# Prints the source files of a Verilator-style file list (one path per line, nested "-f"
# lists, "//" comments), as absolute paths, for flows that take plain file names.
# Usage: syn/filelist.sh <file list> (paths are relative to the repository root).
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
expand() {
  local line
  while read -r line; do
    line="${line%%//*}"
    line="${line//[[:space:]]/}"
    [ -z "$line" ] && continue
    case "$line" in
      -f*) expand "$root/${line#-f}" ;;
      +*|-*) ;;
      *) echo "$root/$line" ;;
    esac
  done < "$1"
}
expand "$1"
