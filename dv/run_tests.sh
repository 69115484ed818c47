#!/bin/bash
# runs the rows of a test list side by side as memory allows and prints a closing count
# row: name defines top lists random-module [plusargs...]
set -u
list="$1"
out="${2:-build/test}"
sim="${SIM:-tools/sim.sh}"
figures="${FIGURES:-dv/tests.figures}"
mkdir -p "$out"
rm -f "$out"/*.time "$out/figures.txt"
: > "$out/summary.txt"

# memory for the rows: what the machine has free at the start, less a margin for the runner and
# the shell, in MB (TEST_MEMORY overrides the whole budget)
available=$(awk '/^MemAvailable:/ {print int($2 / 1024)}' /proc/meminfo)
margin="${TEST_MEMORY_MARGIN:-1024}"
budget="${TEST_MEMORY:-$((available - margin))}"
[ "$budget" -ge 1 ] 2>/dev/null || budget=1
jobs="${JOBS:-$(nproc)}"
length="${TEST_LENGTH:-ci}"
case "$length" in
  ci | full) ;;
  *) echo "TEST_LENGTH must be ci or full, not $length"; exit 2 ;;
esac

# peak memory of each row from its last measurement in MB, with a tenth on top for other seeds and
# tool versions; a row with no figure is taken as the largest row of the file, and at least as a
# five-card top-level test
declare -A need=()
largest=6144
if [ -r "$figures" ]; then
  while read -r name peak seconds; do
    [[ "$name" =~ ^# || -z "$name" || ! "$peak" =~ ^[0-9]+$ ]] && continue
    need[$name]=$((peak + peak / 10))
    [ "${need[$name]}" -gt "$largest" ] && largest=${need[$name]}
  done < "$figures"
fi

run_one() {
  local name="$1" defines="$2" top="$3" lists="$4" random_module="$5"
  shift 5
  local args=(-t "$top" -s "${SEED:-1}")
  [ "$random_module" != "-" ] && args+=(-r "$random_module")
  [ "$defines" != "-" ] && for d in ${defines//,/ }; do args+=(-D "$d"); done
  for f in ${lists//,/ }; do
    case "$f" in
      *.f) args+=(-f "$f") ;;
      *) args+=("$f") ;;
    esac
  done
  # a plusarg +ci_NAME=VALUE gives a CI length, which the full length (TEST_LENGTH=full) leaves out
  local plusargs=()
  for a in "$@"; do
    case "$a" in
      +ci_*) [ "$length" = ci ] && plusargs+=("+${a#+ci_}") ;;
      *) plusargs+=("$a") ;;
    esac
  done
  local log="$out/$name.log"
  /usr/bin/time -f "%e %M" -o "$out/$name.time" \
    timeout "${TEST_TIMEOUT:-1800}" "$sim" "${args[@]}" "${plusargs[@]}" >"$log" 2>&1
  local rc=$?
  local seconds peak
  read -r seconds peak < <(tail -1 "$out/$name.time" 2>/dev/null)
  echo "$name $((${peak:-0} / 1024)) ${seconds%.*}" >> "$out/figures.txt"

  # a row ended by a signal is never retried, and its reason goes into the summary
  local verdict
  if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    verdict="PASS $name"
  elif [ $rc -eq 124 ]; then
    verdict="FAIL $name (exit $rc, wall-clock time-out, log $log)"
  elif [ $rc -eq 137 ]; then
    verdict="FAIL $name (exit $rc, killed, most likely for memory, peak $((${peak:-0} / 1024)) MB, log $log)"
  elif [ $rc -gt 128 ]; then
    verdict="FAIL $name (exit $rc, killed by signal $((rc - 128)), log $log)"
  else
    verdict="FAIL $name (exit $rc, log $log)"
  fi
  echo "$verdict" | tee -a "$out/summary.txt"
}

grep -v '^\s*#' "$list" | grep -v '^\s*$' > "$out/rows.txt"
echo "test memory: $budget MB for the rows, at most $jobs at once, $length length"

# start a row when its figure and those of the rows running fit the budget; a row larger than
# the budget runs alone
declare -A running=()
used=0
finish_one() {
  local pid
  wait -n -p pid
  used=$((used - running[$pid]))
  unset "running[$pid]"
}
while read -r name rest; do
  size=${need[$name]:-$largest}
  while [ ${#running[@]} -gt 0 ] && { [ $((used + size)) -gt "$budget" ] || [ ${#running[@]} -ge "$jobs" ]; }; do
    finish_one
  done
  # shellcheck disable=SC2086
  run_one "$name" $rest &
  running[$!]=$size
  used=$((used + size))
done < "$out/rows.txt"
while [ ${#running[@]} -gt 0 ]; do
  finish_one
done

# a failing test named in the known-issues list is reported but does not fail the run
known="${KNOWN:-doc/known_issues.rst}"
passed=0
failed=0
expected=0
while read -r verdict name rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
  elif grep -q "^- test \`\`$name\`\`" "$known" 2>/dev/null; then
    expected=$((expected + 1))
    echo "known failure: $name"
  else
    failed=$((failed + 1))
  fi
done < "$out/summary.txt"
rows=$(wc -l < "$out/rows.txt")
missing=$((rows - passed - failed - expected))
failed=$((failed + missing))
echo "$expected failing tests are on the known-issues list"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
