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

# Unit testbenches unroll a loop only while its unrolled body stays within 16,000 statements. That
# still folds the position loops of the SECDED encoders and decoders into constants, which run in
# every cycle when left rolled and kept unit_acl_capacity running for over 45 minutes (205 s with
# them folded), and it keeps the largest function of tb_acl at 158,000 lines.
# tb_build and tb_cuckoo keep unrolling off. Their inlined tasks unroll into initial processes of
# 400,000 and 148,000 lines at that limit, which the compiler cannot split, and it ran out of 5 GB
# on tb_build's even at -O0.
top=""
for ((i = 0; i < ${#args[@]}; i++)); do
  [ "${args[i]}" = -t ] && top="${args[i + 1]}"
done
case "$top" in
  tb_top) ;;
  tb_build | tb_cuckoo) export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} --unroll-count 1 --unroll-stmts 1" ;;
  *) export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} --unroll-stmts 16000" ;;
esac

# MEMSLOT is a command that waits until GB of the machine's memory can be had, then runs the rest
if [ -n "${MEMSLOT:-}" ]; then
  exec $MEMSLOT "$gb" dv/verilator.sh "${args[@]}"
fi
exec dv/verilator.sh "${args[@]}"
