#!/bin/bash
# applies each deliberate test bug of the table to a copy and runs its test
# a row counts as killed only when its test fails; a build error or a time-out is no kill
set -u
table=$(realpath "$1")
out="$2"
mkdir -p "$out"
root=$(pwd)
export root out

# every row must name the committed line that holds its text and gives its new text, so that a
# moved line stops the run here instead of being taken as gone
clean="$out/clean"
rm -rf "$clean"
mkdir -p "$clean"
git archive HEAD rtl | tar -x -C "$clean"
if ! (cd "$clean" && python3 "$root/mutants/mutate.py" check "$table"); then
  echo "mutants: the table is stale"
  exit 1
fi

run_row() {
  local id file line op old new test unit copy row
  IFS=$'\t' read -r id file line op old new test <<< "$1"
  unit=$(basename "$file" .sv)
  if ! grep -q -x "$unit" "$root/mutants/joined.txt"; then
    echo "PENDING $id: the unit's own tests do not pass yet"
    return
  fi
  copy="$out/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git archive HEAD rtl dv tools doc) | tar -x -C "$copy"
  if ! (cd "$copy" && python3 "$root/mutants/mutate.py" apply "$file" "$line" "$op" "$old"); then
    echo "NOAPPLY $id: the fault does not apply to the committed line"
    return
  fi
  row=$(grep -E "^$test\s" "$root/dv/tests.list")
  if [ -z "$row" ]; then
    echo "BROKEN $id: test $test is not in the test list"
    return
  fi
  echo "$row" > "$copy/row.list"
  (cd "$copy" && SIM="$root/tools/sim.sh" JOBS=1 KNOWN=/dev/null dv/run_tests.sh row.list run > result.txt 2>&1)
  if grep -q -E "^[^ ]+:[0-9]+: error:" "$copy/run/$test.log"; then
    echo "NOBUILD $id: does not build, so the row must leave the table"
  elif grep -q "(exit 124" "$copy/result.txt"; then
    echo "TIMEOUT $id: $test ran out of wall-clock time, which is no kill"
  elif grep -q "^FAIL $test" "$copy/result.txt"; then
    echo "KILLED $id by $test"
  elif grep -q "^- mutant \`\`$id\`\`" "$root/doc/known_issues.rst"; then
    echo "LISTED $id survived $test, on the known-issues list"
  else
    echo "SURVIVED $id $test ($file:$line $op)"
  fi
}
export -f run_row

tail -n +2 "$table" | xargs -d '\n' -n 1 -P "${JOBS:-$(nproc)}" bash -c 'run_row "$1"' _ \
  | sort -k2 -n | tee "$out/summary.txt"

rows=$(tail -n +2 "$table" | grep -c .)
killed=$(grep -c "^KILLED" "$out/summary.txt")
listed=$(grep -c "^LISTED" "$out/summary.txt")
pending=$(grep -c "^PENDING" "$out/summary.txt")
failures=$((rows - killed - listed - pending))
echo "mutants: $rows in the table, $killed killed, $listed survivors on the known-issues list, $pending not run yet, $failures failures"
[ "$failures" -eq 0 ]
