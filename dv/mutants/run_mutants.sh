#!/usr/bin/env bash
# make mutants: applies each deliberate test bug of dv/mutants/mutants.tsv (a one-line fault
# of the RTL) to its own copy of the repository, never to the product, and runs the test the
# table names in the configuration it names. A mutant is killed when that test fails with a
# verdict of its own (an assertion, a check, or the testbench's cycle watchdog); a build error,
# a wall-clock time-out or a line that no longer holds the table's old text is no kill and is
# reported as such. Passes when every mutant is killed, apart from at most two survivors that
# the table waives with a reason.
# Usage: run_mutants.sh <build dir>   Environment: JOBS (default nproc), MUTANTS (id regex).
set -uo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
build="${1:-build}"
case "$build" in /*) ;; *) build="$root/$build" ;; esac
table="$root/dv/mutants/mutants.tsv"
out="$build/mutants"
jobs="${JOBS:-$(nproc)}"
[ -f "$table" ] || { echo "mutants: FAIL no table $table"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# One mutant: copy, apply, run. Writes <out>/<id>.result: killed | survived | invalid <why>.
run_one() {
  local id="$1" file="$2" line="$3" old="$4" new="$5" test="$6" cfg="$7"
  local dir="$out/$id" res="$out/$id.result" text
  mkdir -p "$dir/src"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$dir/src") 2> "$dir/copy.log" \
    || { echo "invalid copy failed" > "$res"; return; }
  text="$(sed -n "${line}p" "$dir/src/$file")"
  if [[ "$text" != *"$old"* ]]; then
    echo "invalid line $line of $file no longer holds the old text" > "$res"
    return
  fi
  MUT_OLD="$old" MUT_NEW="$new" MUT_LINE="$line" python3 - "$dir/src/$file" << 'PY'
import os, sys
path = sys.argv[1]
lines = open(path, encoding="utf-8").read().split("\n")
n = int(os.environ["MUT_LINE"]) - 1
lines[n] = lines[n].replace(os.environ["MUT_OLD"], os.environ["MUT_NEW"], 1)
open(path, "w", encoding="utf-8").write("\n".join(lines))
PY
  # Only the named configuration of the named test runs: a one-line list in the copy.
  grep -E "^$test[[:space:]]" "$root/dv/tests.list" | head -1 \
    | awk -v c="$cfg" '{ $3 = c; print }' > "$dir/src/dv/tests.list"
  [ -s "$dir/src/dv/tests.list" ] || { echo "invalid test $test not in dv/tests.list" > "$res"; return; }
  sed -i 's/ known-fail.*//' "$dir/src/dv/tests.list"
  (cd "$dir/src" && BUILD="$dir/build" JOBS=1 bash dv/run_tests.sh > "$dir/test.log" 2>&1)
  if grep -q "testbench did not build" "$dir/test.log"; then
    echo "invalid the mutant does not build" > "$res"
  elif grep -q "wall-clock limit" "$dir/test.log"; then
    echo "invalid wall-clock time-out" > "$res"
  elif grep -qE '^FAIL ' "$dir/test.log"; then
    echo "killed $(grep -m1 -E '^FAIL ' "$dir/test.log" | cut -c1-160)" > "$res"
  elif grep -qE '^PASS ' "$dir/test.log"; then
    echo "survived" > "$res"
  else
    echo "invalid no verdict" > "$res"
  fi
}

declare -A waiver
n=0
while IFS=$'\t' read -r id file line kind old new test cfg why; do
  case "$id" in '#'* | '' | id) continue ;; esac
  if [ -n "${MUTANTS:-}" ] && ! [[ "$id" =~ $MUTANTS ]]; then continue; fi
  waiver[$id]="${why:-}"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n 2> /dev/null || true; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" "$cfg" &
  n=$((n + 1))
done < "$table"
wait
[ "$n" -gt 0 ] || { echo "mutants: FAIL no mutant in the table"; exit 1; }
killed=0
survived=0
invalid=0
waived=0
for res in "$out"/*.result; do
  id="$(basename "$res" .result)"
  verdict="$(cat "$res")"
  case "$verdict" in
    killed*) killed=$((killed + 1)); echo "KILLED   $id: ${verdict#killed }" ;;
    survived)
      if [ -n "${waiver[$id]}" ]; then
        waived=$((waived + 1)); echo "WAIVED   $id: ${waiver[$id]}"
      else
        survived=$((survived + 1)); echo "SURVIVED $id"
      fi ;;
    *) invalid=$((invalid + 1)); echo "INVALID  $id: ${verdict#invalid }" ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $waived waived survivors, $invalid invalid, of $n"
[ "$survived" -eq 0 ] && [ "$invalid" -eq 0 ] && [ "$waived" -le 2 ]
