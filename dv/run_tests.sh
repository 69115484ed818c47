#!/bin/bash
# runs the rows of a test list in parallel and prints a closing count
# row: name defines top lists random-module [plusargs...]
set -u
list="$1"
out="${2:-build/test}"
sim="${SIM:-tools/sim.sh}"
# a five-card top-level simulation holds up to about 5 GB, so the default job count also keeps to memory
memory_jobs=$(awk '/^MemAvailable:/ {print int($2 / 5242880)}' /proc/meminfo)
[ "${memory_jobs:-0}" -ge 1 ] || memory_jobs=1
cpu_jobs=$(nproc)
jobs="${JOBS:-$((cpu_jobs < memory_jobs ? cpu_jobs : memory_jobs))}"
mkdir -p "$out"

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
  local log="$out/$name.log"
  timeout "${TEST_TIMEOUT:-1800}" "$sim" "${args[@]}" "$@" >"$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one
export out sim

grep -v '^\s*#' "$list" | grep -v '^\s*$' > "$out/rows.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/rows.txt" | tee "$out/summary.txt"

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
