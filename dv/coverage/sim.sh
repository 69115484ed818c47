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

# Unit testbenches are verilated with loop unrolling off. With the usual count of 1,024 the loops
# of their tasks, which Verilator inlines into the initial process, unrolled into one coroutine of
# 486,000 lines in tb_build (214,000 in tb_cuckoo, 157,000 in tb_acl), and GCC ran out of 5 GB on
# tb_build's even at -O0.
top=""
for ((i = 0; i < ${#args[@]}; i++)); do
  [ "${args[i]}" = -t ] && top="${args[i + 1]}"
done
[ "$top" != tb_top ] && export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} --unroll-count 1 --unroll-stmts 1"

# MEMSLOT is a command that waits until GB of the machine's memory can be had, then runs the rest
if [ -n "${MEMSLOT:-}" ]; then
  exec $MEMSLOT "$gb" dv/verilator.sh "${args[@]}"
fi
exec dv/verilator.sh "${args[@]}"
