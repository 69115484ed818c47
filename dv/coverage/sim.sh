#!/bin/bash
# verilator.sh for one coverage row, with the memory, optimisation and compile jobs that run.sh
# gives the row as +coverage_gb=, +coverage_opt= and +coverage_jobs=
set -u
gb=2
opt=-O2
jobs=1
args=()
for a in "$@"; do
  case "$a" in
    +coverage_gb=*) gb="${a#*=}" ;;
    +coverage_opt=*) opt="${a#*=}" ;;
    +coverage_jobs=*) jobs="${a#*=}" ;;
    *) args+=("$a") ;;
  esac
done

export VERILATOR_JOBS="$jobs"
export VERILATOR_OPT="$opt"

# MEMSLOT is a command that waits until GB of the machine's memory can be had, then runs the rest
if [ -n "${MEMSLOT:-}" ]; then
  exec $MEMSLOT "$gb" dv/verilator.sh "${args[@]}"
fi
exec dv/verilator.sh "${args[@]}"
