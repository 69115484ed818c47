#!/bin/bash
# run.sh LIST OUT: every unit and top-level row of LIST under Verilator with line and branch
# coverage of the RTL, merged over the default and the minimal build and reported per file
set -u
list="$1"
out="${2:-build/coverage}"
figures="${FIGURES:-dv/tests.figures}"
start=$(date +%s)
rm -rf "$out"
mkdir -p "$out/data"

# Rows of the single-option builds are left out, because their card libraries would add three
# more builds of about 5 GB each. The model self-test holds no RTL.
grep -v '^\s*#' "$list" | grep -v '^\s*$' | \
  awk '$1 == "top_selftest" || $2 ~ /BF_NO_/ { print $1 }' > "$out/left_out.txt"

# Row order: the first top-level row of the default and of the minimal build, which build the two
# card libraries side by side, then the unit rows, then the other top-level rows, longest first.
# Each row gets the memory of the build it will most likely make, or of its run if that is larger.
# A unit run takes the peak of the row's simulator run in dv/tests.figures with a tenth on top.
# A top-level run takes half of that, because under Verilator with coverage top_partial_commit
# peaked at 486 MB and top_first_cycle_after_reset_minimal at 403 MB, against 2,729 MB and
# 1,422 MB in the simulator. A card library row takes 7 GB and LIBRARY_JOBS compile jobs, because
# Verilator (4.8 GB) exits before its C++ is compiled.
grep -v '^\s*#' "$list" | grep -v '^\s*$' | awk -v data="$out/data" -v left="$out/left_out.txt" \
  -v unit_opt="${UNIT_OPT:--O1}" -v top_opt="${TOP_OPT:--O2}" -v library_jobs="${LIBRARY_JOBS:-2}" '
  FILENAME == left { skip[$1] = 1; next }
  FILENAME != "-" { if ($2 ~ /^[0-9]+$/) { peak[$1] = $2; seconds[$1] = $3 }; next }
  $1 in skip { next }
  {
    sub(/dv\/tb\/tb\.f/, "dv/tb/bf_tb_card.sv,dv/tb/verilator.f")
    name[NR] = $1
    row[NR] = $0 " +verilator+coverage+file+" data "/" $1 ".dat"
    build[NR] = $2 " " $3 " " $4
    minimal[NR] = $2 ~ /BF_MINIMAL/
    top[NR] = $3 == "tb_top"
    one_card[NR] = $2 ~ /BF_TB_ONE_CARD/
    if (!top[NR]) order[++n] = NR
    else if (!minimal[NR] && !first_default) first_default = NR
    else if (minimal[NR] && !first_minimal) first_minimal = NR
    else rest[++r] = NR
  }
  END {
    for (i = 1; i <= r; i++)
      for (j = i; j > 1 && seconds[name[rest[j]]] > seconds[name[rest[j - 1]]]; j--) {
        t = rest[j]; rest[j] = rest[j - 1]; rest[j - 1] = t
      }
    if (first_default) print_row(first_default)
    if (first_minimal) print_row(first_minimal)
    for (i = 1; i <= n; i++) print_row(order[i])
    for (i = 1; i <= r; i++) print_row(rest[i])
  }
  function print_row(k,    gb, opt, jobs, library, run) {
    opt = top_opt
    jobs = 1
    library = minimal[k] ? "minimal" : "default"
    if (!top[k]) {
      opt = unit_opt
      gb = (build[k] in built) ? 1 : (name[k] ~ /acl|mem|build|host|cuckoo/ ? 3 : 2)
    } else if (!(library in libraries)) {
      gb = 7; jobs = library_jobs; libraries[library] = 1
    } else if (!(build[k] in built)) {
      gb = 3.5
    } else {
      gb = one_card[k] ? 1.5 : 3
    }
    run = int(peak[name[k]] * (top[k] ? 0.55 : 1.1) / 1024 + 0.999)
    if (run > gb) gb = run
    built[build[k]] = 1
    print row[k] " +coverage_gb=" gb " +coverage_opt=" opt " +coverage_jobs=" jobs
  }' "$out/left_out.txt" "$figures" - > "$out/rows.list"

# peak of the resident memory of every process of the run, sampled every five seconds
sample() {
  local peak=0 now
  while :; do
    now=$(ps -eo pid=,ppid=,rss= | awk -v root=$$ '
      { parent[$1] = $2; rss[$1] = $3 }
      END {
        for (p in parent) {
          q = p
          while (q > 1 && q != root) q = parent[q]
          if (q == root) sum += rss[p]
        }
        print int(sum / 1024)
      }')
    [ "$now" -gt "$peak" ] && peak=$now && echo "$peak" > "$out/peak_mb.txt"
    sleep 5
  done
}
sample &
sampler=$!

# Every build is made once, by the first row that needs it, and each card library once for its
# build. The rows go through dv/coverage/sim.sh, which takes each row's memory through MEMSLOT.
# Without MEMSLOT the runner fits the rows into TEST_MEMORY (MB) by the same figures, so that the
# whole run can sit in one reservation, and the card libraries are built one at a time.
# The runner starts the rows by the product of memory and time, largest first, so each row is
# given a time that makes that product fall in the order above whatever its memory.
awk '{ gb = $0; sub(/.*\+coverage_gb=/, "", gb); sub(/ .*/, "", gb)
       peak = int(gb * 1024 * 10 / 11); need = peak + int(peak / 10)
       print $1, peak, int((100000 - NR) * 100000 / need) + 1 }' "$out/rows.list" > "$out/rows.figures"
export VERILATOR_OUT="$out/verilator"
export VERILATOR_PRUNE=1
export VERILATOR_LOCK=build
[ -n "${MEMSLOT:-}" ] && export VERILATOR_LOCK=slot
export VERILATOR_FLAGS="${VERILATOR_FLAGS:-} --coverage-line $(pwd)/dv/coverage/exclude.vlt"
export JOBS="${JOBS:-2}"
[ -n "${MEMSLOT:-}" ] && export TEST_MEMORY="${TEST_MEMORY:-1000000}"
export TEST_TIMEOUT="${TEST_TIMEOUT:-5400}"
mkdir -p "$VERILATOR_OUT"
FIGURES="$out/rows.figures" SIM=dv/coverage/sim.sh dv/run_tests.sh "$out/rows.list" "$out/test"
tests=$?
kill "$sampler" 2>/dev/null

# every row must leave its data, or its coverage is unknown
missing=0
while read -r name rest; do
  if [ ! -s "$out/data/$name.dat" ]; then
    echo "coverage: no data from $name"
    missing=$((missing + 1))
  fi
done < "$out/rows.list"

shopt -s nullglob
data=("$out"/data/*.dat)
[ ${#data[@]} -gt 0 ] || { echo "coverage: no row left data"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "coverage: merge failed"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$out/annotate.log" 2>&1
python3 dv/coverage/report.py "$out/merged.dat" --missed "$out/missed.txt" --sources rtl/bf_default.f | tee "$out/report.txt"
report=${PIPESTATUS[0]}
echo "coverage: $(wc -l < "$out/rows.list") rows, $missing without data, $(wc -l < "$out/left_out.txt") left out" \
  "(listed in $out/left_out.txt), $(($(date +%s) - start)) s, peak $(cat "$out/peak_mb.txt" 2>/dev/null || echo 0) MB"
[ "$report" -eq 0 ] && [ "$tests" -eq 0 ] && [ "$missing" -eq 0 ]
