#!/usr/bin/env bash
# make mutants: runs each deliberate test bug of dv/mutants/mutants.tsv (a one-line fault of
# the RTL) against the test the table names, in the configuration it names, on the first seed
# of that test's dv/tests.list line. The faults go into a copy of the repository, never into
# the product: in the copy each table line holds both texts (a mutant schema: the old one, and
# the new one selected by +MUTANT=<row> through dv/mutants/ita_mut_pkg.sv), so each testbench
# is built once and each mutant is a run of its own. Every test first runs in the copy without
# +MUTANT (its baseline, which must pass, or fail by its known-fail line's named miss alone:
# XFAIL, the line kept as dv/tests.list has it); a mutant run of a line without a known-fail
# mark ends at its first error (+max_errors=1: the top-level tests and the unit benches of
# dv/common/ita_ub_pkg.sv; the other benches run to their end). A mutant is killed when its test
# fails with a verdict of its own (a check, an assertion, or the testbench's cycle watchdog); a
# build error, a wall-clock time-out, a crash without an error message, a line that no longer
# holds the table's old text, or a failing baseline is no kill and is reported as invalid.
# Passes when every mutant is killed, apart from at most two survivors that the table waives
# with a reason.
# Usage: run_mutants.sh <build dir>   Environment: JOBS (default 2), MUTANTS (id regex),
# MUTANTS_CHECK=1 (only check that every row applies to the tree).
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
table="$root/dv/mutants/mutants.tsv"
out="$build/mutants"
src="$out/src"
jobs="${JOBS:-2}"
[ -f "$table" ] || { echo "mutants: FAIL no table $table"; exit 1; }
rm -rf "$out"
mkdir -p "$src"
start=$(date +%s)
(cd "$root" && git ls-files -z | xargs -0 cp -p --parents -t "$src") \
  || { echo "mutants: FAIL copy of the tree"; exit 1; }

# Rows of the table (row number, id, ...) and the waivers.
declare -A waiver
rows=()
n=0
while IFS=$'\t' read -r id file line kind old new test cfg why; do
  case "$id" in '#'* | '' | id) continue ;; esac
  n=$((n + 1))
  if [ -n "${MUTANTS:-}" ] && ! [[ "$id" =~ $MUTANTS ]]; then continue; fi
  waiver[$id]="${why:-}"
  rows+=("$n	$id	$file	$line	$old	$new	$test	$cfg")
done < "$table"
[ ${#rows[@]} -gt 0 ] || { echo "mutants: FAIL no mutant in the table"; exit 1; }

# Schemata: writes <out>/<id>.result "invalid <why>" for a row that cannot be applied.
printf '%s\n' "${rows[@]}" > "$out/rows.tsv"
applied="$(python3 - "$src" "$out" << 'PY'
import os, re, sys
src, out = sys.argv[1], sys.argv[2]
ON = "ita_mut_pkg::ita_mut_on({})"
ASSIGN = re.compile(r"^(\s*)assign\s+([^=]+?)\s*=(?!=)\s*(.*;)$")
LABEL = re.compile(r"^(\s*)((?:default|[\w']+(?:\s*,\s*[\w']+)*))\s*:(?!:)\s*(\S.*;)$")
STMT = re.compile(r"^(\s*)(\S.*;)$")
files = {}
applied = 0
for row in open(os.path.join(out, "rows.tsv")).read().splitlines():
    num, mid, path, line, old, new = row.split("\t")[:6]
    def invalid(why):
        open(os.path.join(out, mid + ".result"), "w").write("invalid " + why + "\n")
    if path not in files:
        files[path] = open(os.path.join(src, path), encoding="utf-8").read().split("\n")
    lines = files[path]
    k = int(line) - 1
    text = re.sub(r"\s*//.*$", "", lines[k]) if k < len(lines) else ""
    if old not in text:
        invalid(f"line {line} of {path} no longer holds the old text")
        continue
    mutated = text.replace(old, new, 1)
    on = ON.format(num)
    a, b = ASSIGN.match(text), ASSIGN.match(mutated)
    la, lb = LABEL.match(text), LABEL.match(mutated)
    if a and b and a.group(2) == b.group(2):
        rhs_new, rhs_old = b.group(3)[:-1], a.group(3)[:-1]
        schema = f"{a.group(1)}assign {a.group(2)} = {on} ? ({rhs_new}) : ({rhs_old});"
    elif text.lstrip().startswith("assign"):
        invalid("an assign whose left-hand side changes has no schema")
        continue
    elif la and lb and la.group(2) == lb.group(2) and not la.group(3).startswith("begin"):
        schema = (f"{la.group(1)}{la.group(2)}: if ({on}) begin {lb.group(3)} end"
                  f" else begin {la.group(3)} end")
    elif STMT.match(text) and not text.strip().startswith(("end", "begin", "case", "unique")):
        ind = STMT.match(text).group(1)
        schema = f"{ind}if ({on}) begin {mutated.strip()} end else begin {text.strip()} end"
    else:
        invalid(f"line {line} of {path} is not one whole statement")
        continue
    lines[k] = schema
    applied += 1
for path, lines in files.items():
    open(os.path.join(src, path), "w", encoding="utf-8").write("\n".join(lines))
print(applied)
PY
)"
found="$(grep -rho 'ita_mut_pkg::ita_mut_on(' "$src/rtl" | wc -l)"
invalid_rows="$(ls "$out"/*.result 2> /dev/null | wc -l)"
if [ "$applied" != "$found" ] || [ $((applied + invalid_rows)) -ne ${#rows[@]} ]; then
  echo "mutants: FAIL schemata: $applied applied, $found found in the copy, $invalid_rows invalid"
  exit 1
fi

if [ "${MUTANTS_CHECK:-0}" = 1 ]; then
  for f in "$out"/*.result; do
    [ -f "$f" ] && echo "INVALID  $(basename "$f" .result): $(cat "$f")"
  done
  echo "mutants: $applied of ${#rows[@]} rows apply to the tree (nothing run: MUTANTS_CHECK=1)"
  [ "$applied" -eq ${#rows[@]} ]
  exit
fi

# The copy's test list: the baseline of each test and configuration, then one line per mutant
# with +MUTANT=<row>; each on the first seed. Run i of dv/run_tests.sh is line i of this list.
list="$src/dv/tests.list"
declare -A base_run
declare -A mut_run
declare -A flists
runs=0
: > "$list.new"
add_line() {
  local test="$1" cfg="$2" plus="$3" text
  text="$(grep -E "^$test[[:space:]]" "$root/dv/tests.list" | head -1)"
  [ -n "$text" ] || return 1
  echo "$text" \
    | awk -v c="$cfg" -v p="$plus" '{ $3 = c; split($4, s, ","); $4 = s[1];
        if (p != "") { if ($5 == "-") $5 = p; else $5 = $5 " " p } print }' >> "$list.new"
}
for row in "${rows[@]}"; do
  IFS=$'\t' read -r num id file line old new test cfg <<< "$row"
  [ -f "$out/$id.result" ] && continue
  key="$test|$cfg"
  if [ -z "${base_run[$key]:-}" ]; then
    if ! add_line "$test" "$cfg" ""; then
      echo "invalid test $test not in dv/tests.list" > "$out/$id.result"
      continue
    fi
    base_run[$key]=$runs
    runs=$((runs + 1))
    kind="$(grep -E "^$test[[:space:]]" "$root/dv/tests.list" | head -1 | awk '{print $2}')"
    if [ "$kind" = top ]; then
      flists[dv/top/ita_top.f]=1
    else
      f="$(cd "$src" && find dv -name "${test%%.*}.f" | head -1)"
      [ -n "$f" ] && flists[$f]=1
    fi
  fi
  # A mutant run ends at its first error (+max_errors=1: its verdict is that error's, a kill),
  # unless the test's line is a known fail, whose named miss is an error that the baseline has
  # too (the run goes on to its end, as the list line has it). A script gets no +max_errors:
  # its arguments are its own.
  plus="+MUTANT=$num"
  line_text="$(grep -E "^$test[[:space:]]" "$root/dv/tests.list" | head -1)"
  if [ "$(echo "$line_text" | awk '{print $2}')" != script ] \
    && ! echo "$line_text" | grep -qw known-fail; then
    plus+=" +max_errors=1"
  fi
  add_line "$test" "$cfg" "$plus"
  mut_run[$id]=$runs
  runs=$((runs + 1))
done
mv "$list.new" "$list"
for f in "${!flists[@]}"; do
  sed -i '1i dv/mutants/ita_mut_pkg.sv' "$src/$f"
done

if [ "$runs" -gt 0 ]; then
  echo "mutants: $runs runs in $src (log $out/tests.log)"
  (cd "$src" && BUILD="$out/build" JOBS="$jobs" bash dv/run_tests.sh > "$out/tests.log" 2>&1)
fi
results="$out/build/tests/results"
runlogs="$out/build/tests/runs"

# Verdict of run i: pass | fail <line> | invalid <why>.
verdict() {
  local i="$1" line
  line="$(cat "$results/$i" 2> /dev/null)"
  case "$line" in
    "") echo "invalid no result" ;;
    PASS*) echo "pass" ;;
    XFAIL*) echo "xfail" ;;
    *"testbench did not build"*) echo "invalid the testbench does not build" ;;
    *"wall-clock limit"*) echo "invalid wall-clock time-out" ;;
    *"no verdict"*)
      if grep -qE "Assertion failed|%Error:" "$runlogs/$i.log" 2> /dev/null; then
        echo "fail $(grep -m1 -E "Assertion failed|%Error:" "$runlogs/$i.log" | cut -c1-160)"
      else
        echo "invalid crash without an error message: $line"
      fi ;;
    *) echo "fail ${line:0:160}" ;;
  esac
}

killed=0
survived=0
invalid=0
waived=0
for row in "${rows[@]}"; do
  IFS=$'\t' read -r num id file line old new test cfg <<< "$row"
  if [ ! -f "$out/$id.result" ]; then
    base="$(verdict "${base_run[$test|$cfg]}")"
    if [ "$base" != pass ] && [ "$base" != xfail ]; then
      echo "invalid the test fails without the mutant: $base" > "$out/$id.result"
    else
      v="$(verdict "${mut_run[$id]}")"
      case "$v" in
        pass | xfail) echo "survived" ;;
        fail*) echo "killed ${v#fail }" ;;
        *) echo "$v" ;;
      esac > "$out/$id.result"
    fi
  fi
  v="$(cat "$out/$id.result")"
  case "$v" in
    killed*) killed=$((killed + 1)); echo "KILLED   $id: ${v#killed }" ;;
    survived)
      if [ -n "${waiver[$id]}" ]; then
        waived=$((waived + 1)); echo "WAIVED   $id: ${waiver[$id]}"
      else
        survived=$((survived + 1)); echo "SURVIVED $id ($test [$cfg])"
      fi ;;
    *) invalid=$((invalid + 1)); echo "INVALID  $id: ${v#invalid }" ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $waived waived survivors, $invalid invalid," \
  "of ${#rows[@]} ($(($(date +%s) - start)) s)"
[ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$waived" -le 2 ]
