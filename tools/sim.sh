#!/bin/bash
# simulator wrapper: sim.sh -t TOP -s SEED [-r MODULE] [-D NAME]... [-f LIST]... [FILE|+ARG]...
set -u
top=""
seed=1
random_module=""
args=()
while [ $# -gt 0 ]; do
  case "$1" in
    -t) top="$2"; shift 2 ;;
    -s) seed="$2"; shift 2 ;;
    -r) random_module="$2"; shift 2 ;;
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

exec poppy sim "${args[@]}" --top "$top" --seed "$seed" "${init[@]}"
