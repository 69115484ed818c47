#!/bin/bash
# simulator wrapper: sim.sh -t TOP -s SEED [-r MODULE] [-c CELLS]... [-D NAME]... [-f LIST]... [FILE|+ARG]...
set -u
top=""
seed=1
random_module=""
cells=()
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    -t) top="$2"; shift 2 ;;
    -s) seed="$2"; shift 2 ;;
    -r) random_module="$2"; shift 2 ;;
    -c) cells+=(-v "$2"); shift 2 ;;
    -D) args+=("+define+$2"); shift 2 ;;
    -f) args+=(-f "$2"); shift 2 ;;
    *) args+=("$1"); shift ;;
  esac
done
[ -n "$top" ] || { echo "sim.sh: no top given" >&2; exit 2; }
command -v poppy >/dev/null || { echo "sim.sh: simulator not installed" >&2; exit 2; }

# random start state of the design under test
init=()
if [ -n "$random_module" ]; then
  init=(--two-state="random:$seed" --two-state-module "$random_module")
fi

# one thread a row unless asked, because the test runner runs rows side by side and a second
# thread gained little and held more memory
threads="${SIM_THREADS:-1}"

# a netlist runs on the cell models as libraries, without their timing
if [ ${#cells[@]} -gt 0 ]; then
  cells+=(-nospecify)
fi

exec poppy sim "${args[@]}" "${cells[@]}" --top "$top" --seed "$seed" "${init[@]}" \
  --threads "$threads" --build-threads "$threads"
