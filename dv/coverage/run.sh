#!/bin/bash
# run.sh RUN: merges the line and branch coverage that the rows of one test run left in
# RUN/coverage, reports it per file of rtl/ and for the whole RTL, and counts the test plan's
# cover bins in the run's logs
set -u
run="${1:?usage: run.sh RUN}"
out="$run/coverage"
waivers=dv/coverage/waivers.txt
start=$(date +%s)
[ -r "$run/rows.txt" ] || { echo "coverage: no rows.txt in $run, so no test run to read"; exit 1; }
mkdir -p "$out"

# every row run with coverage must leave its data, or its coverage is unknown
rows=0
missing=0
data=()
while read -r sim name rest; do
  [[ "$sim" == *coverage/sim.sh ]] || continue
  [[ " $rest " == *" +build_only "* ]] && continue
  rows=$((rows + 1))
  if [ -s "$out/$name.dat" ]; then
    data+=("$out/$name.dat")
  else
    echo "coverage: no data from $name"
    missing=$((missing + 1))
  fi
done < "$run/rows.txt"
[ "$rows" -gt 0 ] || { echo "coverage: no row of $run ran with coverage"; exit 1; }
[ ${#data[@]} -gt 0 ] || { echo "coverage: no row left data"; exit 1; }

verilator_coverage --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "coverage: merge failed"; exit 1; }
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log" 2>&1 \
  || { cat "$out/annotate.log"; echo "coverage: annotation failed"; exit 1; }
python3 dv/coverage/report.py "$out/merged.dat" --waivers "$waivers" --missed "$out/missed.txt" \
  --sources rtl/bf_default.f | tee "$out/report.txt"
report=${PIPESTATUS[0]}

python3 dv/coverage/bins.py dv/tests.list "$run" "$out/bins.txt" --waivers "$waivers"
bins=$?

echo "coverage: ${#data[@]} of $rows rows with data, $missing without, merged and checked in $(($(date +%s) - start)) s"
[ "$report" -eq 0 ] && [ "$bins" -eq 0 ] && [ "$missing" -eq 0 ]
