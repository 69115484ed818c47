#!/bin/bash
# run.sh LIST OUT: every unit and top-level row of LIST under Verilator with line and branch
# coverage of the RTL, merged over both builds and reported per file against the target
set -u
list="$1"
out="${2:-build/coverage}"
start=$(date +%s)
rm -rf "$out"
mkdir -p "$out/data"

# Top-level rows place the card library in place of the card, as in dv/verilator.list. The model
# self-test holds no RTL. The first top-level row of the default build goes first, the unit rows
# next and the first row of the minimal build after them, so that the two card libraries are
# verilated one after the other while the unit rows run.
grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v data="$out/data" '
  $1 == "top_selftest" { next }
  {
    sub(/dv\/tb\/tb\.f/, "dv/tb/bf_tb_card.sv,dv/tb/verilator.f")
    row = $0 " +verilator+coverage+file+" data "/" $1 ".dat"
    build = $2 " " $3 " " $4
    if ($3 != "tb_top") units[++u] = row
    else if (build in seen) rest[++r] = row
    else if ($2 ~ /BF_MINIMAL/) { seen[build] = 1; minimal[++m] = row }
    else { seen[build] = 1; default[++d] = row }
  }
  END {
    for (i = 1; i <= d; i++) print default[i]
    for (i = 1; i <= u; i++) print units[i]
    for (i = 1; i <= m; i++) print minimal[i]
    for (i = 1; i <= r; i++) print rest[i]
  }' > "$out/rows.list"

# Builds take their own lock, so different builds run side by side, but the two card libraries
# are built one after the other.
export VERILATOR_OUT="$out/verilator"
export VERILATOR_LOCK=build
export VERILATOR_JOBS="${VERILATOR_JOBS:-4}"
export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} --coverage-line $(pwd)/dv/coverage/exclude.vlt"
export JOBS="${JOBS:-$(nproc)}"
mkdir -p "$VERILATOR_OUT"
SIM=dv/verilator.sh dv/run_tests.sh "$out/rows.list" "$out/test"
tests=$?

# every row must leave its data, or its coverage is unknown
missing=0
while read -r name rest; do
  if [ ! -s "$out/data/$name.dat" ]; then
    echo "coverage: no data from $name"
    missing=$((missing + 1))
  fi
done < "$out/rows.list"

verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "coverage: merge failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log" 2>&1
python3 dv/coverage/report.py "$out/merged.dat" --missed "$out/missed.txt" | tee "$out/report.txt"
report=${PIPESTATUS[0]}
echo "coverage: $(wc -l < "$out/rows.list") rows, $missing without data, $(($(date +%s) - start)) s," \
  "points never hit in $out/missed.txt, annotated sources in $out/annotated"
[ "$report" -eq 0 ] && [ "$tests" -eq 0 ] && [ "$missing" -eq 0 ]
