#!/bin/bash
# dv/verilator.sh with line and branch coverage of the RTL, for one row of dv/run_tests.sh, which
# writes its data to coverage/NAME.dat in the run's output folder
set -u
name="${TEST_NAME:?sim.sh: TEST_NAME not set, run it from dv/run_tests.sh}"
out="${TEST_OUT:?sim.sh: TEST_OUT not set, run it from dv/run_tests.sh}"
mkdir -p "$out/coverage"
rm -f "$out/coverage/$name.dat"

top=""
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  [ "${args[i]}" = -t ] && top="${args[i + 1]}"
done

# the cores that the runner gave the row, for Verilator and its C++ compile
jobs="${TEST_CORES:-1}"
export VERILATOR_JOBS="$jobs"
flags="--coverage-line $(pwd)/dv/coverage/exclude.vlt --verilate-jobs $jobs"

# Unit rows run for seconds, so their builds are compiled at -O1. The card libraries and the
# top-level testbenches run for minutes and keep -O2.
# Unit testbenches unroll a loop only while its unrolled body stays within 16,000 statements. That
# still folds the position loops of the SECDED encoders and decoders into constants, which run in
# every cycle when left rolled and kept unit_acl_capacity running for over 45 minutes (205 s with
# them folded), and it keeps the largest function of tb_acl at 158,000 lines.
# tb_build and tb_cuckoo keep unrolling off. Their inlined tasks unroll into initial processes of
# 400,000 and 148,000 lines at that limit, which the compiler cannot split, and it ran out of 5 GB
# on tb_build's even at -O0.
case "$top" in
  tb_top | tb_self) export VERILATOR_OPT="${TOP_OPT:--O2}" ;;
  tb_build | tb_cuckoo) export VERILATOR_OPT="${UNIT_OPT:--O1}"; flags="$flags --unroll-count 1 --unroll-stmts 1" ;;
  *) export VERILATOR_OPT="${UNIT_OPT:--O1}"; flags="$flags --unroll-stmts 16000" ;;
esac
export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} $flags"

exec dv/verilator.sh "$@" "+verilator+coverage+file+$out/coverage/$name.dat"
