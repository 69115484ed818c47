#!/bin/bash
# runs the rows of one or more test lists side by side as memory and cores allow, largest first,
# and prints a closing count
# usage: run_tests.sh LIST[=SIM][,LIST[=SIM]]... [OUT]
# row: name defines top lists random-module [plusargs...]
# a row whose top is make runs make on the targets in its lists field, with its plusargs as
# make variables, and passes when make exits 0
# a row with +after=PATTERN[,PATTERN]... starts only once every other row whose name matches one of
# the patterns has ended
set -u
lists="$1"
out="${2:-build/test}"
default_sim="${SIM:-tools/sim.sh}"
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
cores="${JOBS:-$(nproc)}"
length="${TEST_LENGTH:-ci}"
case "$length" in
  ci | full) ;;
  *) echo "TEST_LENGTH must be ci or full, not $length"; exit 2 ;;
esac

# peak memory (MB), time (s) and cores of each row from its last measurement, with a tenth on top
# of the peak for other seeds and tool versions; a row with no figure is taken as the largest row
# of the file, at least as a five-card top-level test, and is started first
declare -A need=() seconds_of=() cores_of=()
largest=6144
if [ -r "$figures" ]; then
  while read -r name peak seconds threads; do
    [[ "$name" =~ ^# || -z "$name" || ! "$peak" =~ ^[0-9]+$ ]] && continue
    need[$name]=$((peak + peak / 10))
    seconds_of[$name]=${seconds:-0}
    [[ "${threads:-}" =~ ^[0-9]+$ ]] && cores_of[$name]=$threads
    [ "${need[$name]}" -gt "$largest" ] && largest=${need[$name]}
  done < "$figures"
fi

run_one() {
  local width="$1" sim="$2" name="$3" defines="$4" top="$5" list_field="$6" random_module="$7"
  shift 7
  local log="$out/$name.log"
  local command=() kept=()
  for a in "$@"; do
    [[ "$a" == +after=* ]] || kept+=("$a")
  done
  set -- "${kept[@]}"
  if [ "$top" = make ]; then
    command=(make --no-print-directory BUILD="${BUILD:-build}" ${list_field//,/ } "$@")
  else
    local args=(-t "$top" -s "${SEED:-1}")
    [ "$random_module" != "-" ] && args+=(-r "$random_module")
    [ "$defines" != "-" ] && for d in ${defines//,/ }; do args+=(-D "$d"); done
    for f in ${list_field//,/ }; do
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
    command=("$sim" "${args[@]}" "${plusargs[@]}")
  fi
  # the simulator wrapper learns the row's name, its output folder and the cores the runner gave it
  TEST_NAME="$name" TEST_OUT="$out" TEST_CORES="$width" /usr/bin/time -f "%e %M" -o "$out/$name.time" \
    timeout "${TEST_TIMEOUT:-3600}" "${command[@]}" >"$log" 2>&1
  local rc=$?
  local seconds peak
  read -r seconds peak < <(tail -1 "$out/$name.time" 2>/dev/null)
  echo "$name $((${peak:-0} / 1024)) ${seconds%.*}" >> "$out/figures.txt"

  # a row ended by a signal is never retried, and its reason goes into the summary
  local verdict passed=0
  if [ "$top" = make ]; then
    [ $rc -eq 0 ] && passed=1
  elif [ $rc -eq 0 ] && grep -q "^RESULT: PASS" "$log"; then
    passed=1
  fi
  if [ $passed -eq 1 ]; then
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

# rows of every list, each with the simulator of its list
: > "$out/rows.txt"
for entry in ${lists//,/ }; do
  list="${entry%%=*}"
  sim="$default_sim"
  [ "$entry" != "$list" ] && sim="${entry#*=}"
  [ -r "$list" ] || { echo "run_tests.sh: no list $list"; echo "0 passed, 1 failed"; exit 1; }
  grep -v '^\s*#' "$list" | grep -v '^\s*$' | sed "s|^|$sim |" >> "$out/rows.txt"
done

# the largest product of memory and time first, so the large rows do not wait for the end, and
# rows without a figure ahead of all; a row that others wait for adds the largest product of those
declare -A after_of=() product_of=()
while read -r sim name rest; do
  product_of[$name]=$(( ${need[$name]:-$largest} * ${seconds_of[$name]:-999999} ))
  for word in $rest; do
    [[ "$word" == +after=* ]] && after_of[$name]="${word#+after=}"
  done
done < "$out/rows.txt"
declare -A waiting=()
for other in "${!after_of[@]}"; do
  IFS=, read -r -a patterns <<< "${after_of[$other]}"
  for name in "${!product_of[@]}"; do
    for pattern in "${patterns[@]}"; do
      # shellcheck disable=SC2053
      if [ "$name" != "$other" ] && [[ "$name" == $pattern ]]; then
        [ "${product_of[$other]}" -gt "${waiting[$name]:-0}" ] && waiting[$name]=${product_of[$other]}
        break
      fi
    done
  done
done
pending=()
while read -r sim name rest; do
  pending+=("$(( product_of[$name] + ${waiting[$name]:-0} )) $sim $name $rest")
done < "$out/rows.txt"
mapfile -t pending < <(printf '%s\n' "${pending[@]}" | sort -s -k1,1 -n -r)
echo "test memory: $budget MB for the rows, $cores cores, $length length, ${#pending[@]} rows"

# start the first pending row whose memory and cores fit beside the rows running and whose
# rows to wait for have ended; a row larger than the budget runs alone
# The simulator's code builder can take a row well past its figure, so a row also waits until the
# machine has its memory free at that moment.
free_now() {
  awk '/^MemAvailable:/ {print int($2 / 1024)}' /proc/meminfo
}
declare -A running=() running_cores=() running_name=()
used=0
busy=0
finish_one() {
  local pid
  wait -n -p pid
  used=$((used - running[$pid]))
  busy=$((busy - running_cores[$pid]))
  unset "running[$pid]" "running_cores[$pid]" "running_name[$pid]"
}
ready() {
  local pattern patterns entry other
  [ -n "${after_of[$1]:-}" ] || return 0
  IFS=, read -r -a patterns <<< "${after_of[$1]}"
  for pattern in "${patterns[@]}"; do
    for entry in "${pending[@]}" "${running_name[@]}"; do
      other="$entry"
      [[ "$entry" == *" "* ]] && { read -r _ _ other _ <<< "$entry"; }
      # shellcheck disable=SC2053
      [ "$other" != "$1" ] && [[ "$other" == $pattern ]] && return 1
    done
  done
  return 0
}
while [ ${#pending[@]} -gt 0 ]; do
  started=0
  for i in "${!pending[@]}"; do
    read -r _ sim name rest <<< "${pending[i]}"
    size=${need[$name]:-$largest}
    width=${cores_of[$name]:-1}
    ready "$name" || continue
    if [ ${#running[@]} -eq 0 ] || { [ $((used + size)) -le "$budget" ] && [ $((busy + width)) -le "$cores" ] \
         && [ $(($(free_now) - size)) -ge "$margin" ]; }; then
      # shellcheck disable=SC2086
      run_one "$width" "$sim" "$name" $rest &
      running[$!]=$size
      running_cores[$!]=$width
      running_name[$!]=$name
      used=$((used + size))
      busy=$((busy + width))
      unset "pending[i]"
      pending=("${pending[@]}")
      started=1
      break
    fi
  done
  if [ $started -eq 0 ]; then
    # rows that wait only for each other never start, and count as failed below
    if [ ${#running[@]} -eq 0 ]; then
      for entry in "${pending[@]}"; do
        read -r _ _ name _ <<< "$entry"
        echo "FAIL $name (waits for rows that never end)" | tee -a "$out/summary.txt"
      done
      break
    fi
    finish_one
  fi
done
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
