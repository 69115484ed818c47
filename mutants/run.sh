#!/bin/bash
# applies each deliberate test bug of the table to a copy and runs its test
# a row counts as killed only when its test fails; a build error or a time-out is no kill
set -u
table="$1"
out="$2"
mkdir -p "$out"
sim="$(pwd)/tools/sim.sh"
killed=0
survived=0
pending=0
listed=0
rows=0

while IFS=$'\t' read -r id file line op old new test; do
  [ "$id" = id ] && continue
  rows=$((rows + 1))
  unit=$(basename "$file" .sv)
  if ! grep -q -x "$unit" mutants/joined.txt; then
    echo "mutant $id ($unit) not run: the unit's own tests do not pass yet"
    pending=$((pending + 1))
    continue
  fi
  copy="$out/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git archive HEAD rtl dv tools doc | tar -x -C "$copy"
  if ! (cd "$copy" && python3 "$OLDPWD/mutants/mutate.py" apply "$file" "$line" "$op" "$old"); then
    echo "mutant $id FAIL: line no longer matches the table"
    survived=$((survived + 1))
    continue
  fi
  row=$(grep -E "^$test\s" dv/tests.list)
  if [ -z "$row" ]; then
    echo "mutant $id FAIL: test $test is not in the test list"
    survived=$((survived + 1))
    continue
  fi
  echo "$row" > "$copy/row.list"
  (cd "$copy" && SIM="$sim" JOBS=1 KNOWN=/dev/null dv/run_tests.sh row.list run > result.txt 2>&1)
  log="$copy/run/$test.log"

  # a compile error or a wall-clock time-out is no kill
  if grep -q -E "^[^ ]+:[0-9]+: error:" "$log"; then
    echo "mutant $id FAIL: does not build, so the row must leave the table"
    survived=$((survived + 1))
  elif grep -q "(exit 124" "$copy/result.txt"; then
    echo "mutant $id FAIL: $test ran out of wall-clock time, which is no kill"
    survived=$((survived + 1))
  elif grep -q "^FAIL $test" "$copy/result.txt"; then
    echo "mutant $id killed by $test"
    killed=$((killed + 1))
  elif grep -q "^- mutant \`\`$id\`\`" doc/known_issues.rst; then
    echo "mutant $id survived $test, on the known-issues list"
    listed=$((listed + 1))
  else
    echo "mutant $id SURVIVED $test ($file:$line $op)"
    survived=$((survived + 1))
  fi
done < "$table"

echo "mutants: $rows in the table, $killed killed, $listed survivors listed as known issues, $survived failures, $pending not run yet"
[ "$survived" -eq 0 ]
