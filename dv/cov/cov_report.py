#!/usr/bin/env python3
"""RTL line and branch coverage of make coverage, from an lcov file of verilator_coverage.

  cov_report.py <coverage.info> <exclusions file> <target percent> <report file>

Counts the line (DA) and branch (BRDA) points of every file under rtl/, less the excluded
ones, and fails (exit 1) when either figure is below the target. An exclusion line is
"<path>[:<first>-<last>] <reason>", or "checks-off-synthesis <reason>" for every line between
"`ifndef SYNTHESIS" and its "`endif" (the assertions at the end of each module: checks, not
logic, whose failure branches a passing run never takes); a line without a reason, or one that
matches no point, is an error. The report lists each file's figures and its uncovered lines.
"""

import collections
import os
import sys


def read_info(path):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(path, encoding="utf-8") as fin:
        for raw in fin:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = raw[3:]
            elif raw.startswith("DA:") and current:
                num, count = raw[3:].split(",")[:2]
                lines[current][int(num)] = max(lines[current].get(int(num), 0), int(count))
            elif raw.startswith("BRDA:") and current:
                num, block, branch, count = raw[5:].split(",")
                key = (int(num), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = max(branches[current].get(key, 0), hits)
    return lines, branches


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as fin:
        for num, raw in enumerate(fin, 1):
            raw = raw.strip()
            if not raw or raw.startswith("#"):
                continue
            parts = raw.split(None, 1)
            if len(parts) < 2:
                raise ValueError(f"{path}:{num}: exclusion without a reason")
            where = parts[0]
            first, last = 1, 10**9
            if ":" in where:
                where, span = where.split(":", 1)
                first, last = (int(x) for x in span.split("-"))
            rules.append([where, first, last, parts[1], 0, num])
    return rules


def checks_regions(path):
    """Line ranges between `ifndef SYNTHESIS and its `endif in one source file."""
    regions = []
    depth = 0
    start = None
    try:
        with open(path, encoding="utf-8") as fin:
            text = fin.read().splitlines()
    except OSError:
        return regions
    for num, line in enumerate(text, 1):
        word = line.strip().split()[0] if line.strip() else ""
        if start is None:
            if word == "`ifndef" and line.split()[1:2] == ["SYNTHESIS"]:
                start, depth = num, 1
            continue
        if word in ("`ifdef", "`ifndef"):
            depth += 1
        elif word == "`endif":
            depth -= 1
            if depth == 0:
                regions.append((start, num))
                start = None
    return regions


REGIONS = {}


def excluded(rules, path, line, source):
    for rule in rules:
        if rule[0] == "checks-off-synthesis":
            if source not in REGIONS:
                REGIONS[source] = checks_regions(source)
            if any(a <= line <= b for a, b in REGIONS[source]):
                rule[4] += 1
                return True
            continue
        if path.endswith(rule[0]) and rule[1] <= line <= rule[2]:
            rule[4] += 1
            return True
    return False


def main(argv):
    if len(argv) != 5:
        sys.stderr.write(__doc__)
        return 2
    lines, branches = read_info(argv[1])
    rules = read_exclusions(argv[2])
    target = float(argv[3])
    report = []
    tot = {"line": [0, 0], "branch": [0, 0]}
    for path in sorted(set(lines) | set(branches)):
        rel = path[path.find("rtl/"):] if "rtl/" in path else None
        if rel is None or not rel.startswith("rtl/"):
            continue
        f_lines = [0, 0]
        uncovered = []
        for num, count in sorted(lines[path].items()):
            if excluded(rules, rel, num, path):
                continue
            f_lines[1] += 1
            if count > 0:
                f_lines[0] += 1
            else:
                uncovered.append(num)
        f_br = [0, 0]
        for (num, _b, _r), count in sorted(branches[path].items()):
            if excluded(rules, rel, num, path):
                continue
            f_br[1] += 1
            if count > 0:
                f_br[0] += 1
        for kind, fig in (("line", f_lines), ("branch", f_br)):
            tot[kind][0] += fig[0]
            tot[kind][1] += fig[1]
        report.append(f"{rel}: lines {f_lines[0]}/{f_lines[1]}, branches {f_br[0]}/{f_br[1]}"
                      + (f"; uncovered lines {uncovered[:40]}" if uncovered else ""))
    unused = [r for r in rules if r[4] == 0]
    with open(argv[4], "w", encoding="utf-8") as fout:
        fout.write("\n".join(report) + "\n")
        for rule in rules:
            fout.write(f"excluded {rule[0]}:{rule[1]}-{rule[2]} ({rule[4]} points): {rule[3]}\n")
    ok = True
    for kind in ("line", "branch"):
        hit, total = tot[kind]
        if total == 0:
            print(f"coverage: FAIL no {kind} points found under rtl/")
            ok = False
            continue
        pct = 100.0 * hit / total
        verdict = "PASS" if pct >= target else "FAIL"
        ok = ok and pct >= target
        print(f"coverage: rtl {kind} {hit}/{total} = {pct:.1f} % target {target:.0f} % {verdict}")
    for rule in unused:
        print(f"coverage: FAIL exclusion line {rule[5]} ({rule[0]}) matches no point")
        ok = False
    print(f"coverage: per-file figures and uncovered lines in {os.path.abspath(argv[4])}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
