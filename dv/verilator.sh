#!/bin/bash
# Verilator in place of the simulator: verilator.sh -t TOP -s SEED [-r MODULE] [-D NAME]... [-f LIST]... [FILE|+ARG]...
# Rows with the same top, defines and files share one build in $VERILATOR_OUT. The Makefile
# clears the stamps before a run, so a build is made once a run, and a build that failed fails
# every row that needs it without a second attempt.
set -u
top=""
seed=1
random_module=""
defines=()
sources=()
plusargs=()
while [ $# -gt 0 ]; do
  case "$1" in
    -t) top="$2"; shift 2 ;;
    -s) seed="$2"; shift 2 ;;
    -r) random_module="$2"; shift 2 ;;
    -D) defines+=("$2"); shift 2 ;;
    -f) sources+=(-f "$2"); shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) sources+=("$1"); shift ;;
  esac
done
[ -n "$top" ] || { echo "verilator.sh: no top given" >&2; exit 2; }
command -v verilator >/dev/null || { echo "verilator.sh: verilator not installed" >&2; exit 2; }

root="${VERILATOR_OUT:-build/verilator}"
name="$top"
for d in "${defines[@]}"; do name="${name}_${d}"; done
name="${name}_$(echo "${sources[*]}" | cksum | cut -d' ' -f1)"
dir="$root/$name"
mkdir -p "$dir"

# The generated C++ is split into small files and functions and compiled two at a time, so the
# compiler stays within memory on the five-card testbench. Testbench tasks marked no_inline_task
# still read and write module variables, which the timing scheduler handles, so IMPURE is off.
flags=(--cc --exe --main --timing --assert --top-module "$top" -Wno-fatal -Wno-lint -Wno-style
  --x-assign unique --x-initial unique -Wno-IMPURE --output-split 20000 --output-split-cfuncs 2000
  --build --build-jobs "${VERILATOR_JOBS:-2}" -Mdir "$dir/obj")
for d in "${defines[@]}"; do flags+=("+define+$d"); done

build() {
  echo "verilator ${flags[*]} ${sources[*]}" > "$dir/build.log"
  /usr/bin/time -v verilator "${flags[@]}" "${sources[@]}" ${VERILATOR_FLAGS:-} >> "$dir/build.log" 2>&1
}

(
  flock 9
  if [ -e "$dir/failed" ]; then
    exit 1
  fi
  if [ ! -e "$dir/built" ]; then
    if build && [ -x "$dir/obj/V$top" ]; then
      touch "$dir/built"
    else
      touch "$dir/failed"
      exit 1
    fi
  fi
) 9> "$root/build.lock"
if [ $? -ne 0 ]; then
  echo "verilator.sh: build $name failed, log in $dir/build.log"
  grep -m 20 -E "^%Error|error:|Killed" "$dir/build.log" || tail -20 "$dir/build.log"
  exit 2
fi

# random start state of the whole model, drawn from the seed
run=(+verilator+seed+"$seed")
[ -n "$random_module" ] && run+=(+verilator+rand+reset+2)

exec "$dir/obj/V$top" "${run[@]}" "${plusargs[@]}"
