#!/usr/bin/env bash
# Functional coverage of top-level runs, from Verilator's --coverage-user data files (the
# covergroup API returns 0 in this simulator): bins hit over bins defined, per coverpoint and
# cross of the environment's covergroups, summed over the given files.
# With --missing first: one line "<point> <bin>" per bin defined and never hit instead.
# Usage: cov_summary.sh [--missing] <coverage.dat>...
set -euo pipefail
missing=0
[ "${1:-}" = --missing ] && { missing=1; shift; }
[ $# -gt 0 ] || { echo "usage: cov_summary.sh [--missing] <coverage.dat>..." >&2; exit 2; }
awk -v missing="$missing" '
  /covergroup/ {
    # Fields are separated by \001 (key start) and \002 (key/value); the count ends the line.
    line = $0
    count = $NF
    h = line
    sub(/.*\001h\002/, "", h)
    sub(/\047.*/, "", h)
    sub(/^__vlAnonCG_/, "", h)
    hits[h] += count
  }
  END {
    if (missing) {
      for (h in hits) {
        if (hits[h] > 0) continue
        point = h
        bin = h
        sub(/\.[^.]*$/, "", point)
        bin = substr(h, length(point) + 2)
        print point, bin
      }
      exit
    }
    for (h in hits) {
      point = h
      sub(/\.[^.]*$/, "", point)
      total[point]++
      if (hits[h] > 0) hit[point]++
    }
    n = 0
    for (p in total) names[++n] = p
    # Insertion sort for a stable listing.
    for (i = 2; i <= n; i++) {
      v = names[i]
      for (j = i - 1; j >= 1 && names[j] > v; j--) names[j + 1] = names[j]
      names[j + 1] = v
    }
    for (i = 1; i <= n; i++) {
      printf "  %-34s %4d / %-4d bins hit\n", names[i], hit[names[i]] + 0, total[names[i]]
    }
  }
' "$@"
