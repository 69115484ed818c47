#!/bin/bash
# Verilator in place of the simulator: verilator.sh -t TOP -s SEED [-r MODULE] [-D NAME]... [-f LIST]... [FILE|+ARG]...
# +build_only makes the build and runs nothing, for a row that builds a card library ahead of its tests.
# Rows with the same top, defines and files share one build in $VERILATOR_OUT. The Makefile
# clears the stamps before a run, so a build is made once a run, and a build that failed fails
# every row that needs it without a second attempt. Builds wait for each other on one lock, or
# with VERILATOR_LOCK=build each on its own, apart from the card libraries, which take turns, or
# with VERILATOR_LOCK=slot each on its own, the card libraries too.
set -u
top=""
seed=1
random_module=""
defines=()
sources=()
plusargs=()
build_only=0
while [ $# -gt 0 ]; do
  case "$1" in
    -t) top="$2"; shift 2 ;;
    -s) seed="$2"; shift 2 ;;
    -r) random_module="$2"; shift 2 ;;
    -D) defines+=("$2"); shift 2 ;;
    -f) sources+=(-f "$2"); shift 2 ;;
    +build_only) build_only=1; shift ;;
    +*) plusargs+=("$1"); shift ;;
    *) sources+=("$1"); shift ;;
  esac
done

# A source file marked as a hierarchical block, its module named after the file, is built first on
# its own with the design's lists (rtl/), into a library that the testbench links in its place.
# Verilator's own --hierarchical would give the block the testbench packages too, and it refuses
# a library whose sources hold delays.
block=""
design=()
testbench=()
for ((i = 0; i < ${#sources[@]}; i++)); do
  s="${sources[i]}"
  if [ "$s" = -f ]; then
    i=$((i + 1))
    [[ "${sources[i]}" == rtl/* ]] && design+=(-f "${sources[i]}")
    testbench+=(-f "${sources[i]}")
  elif [[ "$s" == *.sv ]] && grep -q "verilator hier_block" "$s"; then
    block="$s"
  else
    testbench+=("$s")
  fi
done
[ -n "$top" ] || { echo "verilator.sh: no top given" >&2; exit 2; }
command -v verilator >/dev/null || { echo "verilator.sh: verilator not installed" >&2; exit 2; }

root="${VERILATOR_OUT:-build/verilator}"
name="$top"
for d in "${defines[@]}"; do name="${name}_${d}"; done
name="${name}_$(echo "${sources[*]}" | cksum | cut -d' ' -f1)"
dir="$root/$name"
mkdir -p "$dir"

# The generated C++ is split into small files and functions, so the compiler stays within
# memory. Testbench tasks marked no_inline_task still read and write module variables, which the
# timing scheduler handles, so IMPURE is off.
# Loops of up to 1,024 passes are unrolled, so that the hash matrices and the SECDED position
# functions fold into constants at build time instead of running in every cycle. With this and
# -O2, top_ecc takes 46 s of CPU where it took 354 s.
flags=(--cc --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique -Wno-IMPURE
  --unroll-count 1024 --output-split 20000 --output-split-cfuncs 2000)
opt="${VERILATOR_OPT:--O2}"
jobs="${VERILATOR_JOBS:-4}"

# Verilator exits before the C++ compile starts, because it stays resident with several GB for a
# card library, which would otherwise sit beside every compile job.
verilate() {
  local log="$1"
  shift
  /usr/bin/time -v verilator "$@" >> "$log" 2>&1
}
compile() {
  local obj="$1" prefix="$2" target="$3" log="$4"
  echo "make -C $obj -f $prefix.mk -j $jobs OPT_FAST=$opt $target" >> "$log"
  /usr/bin/time -v make -C "$obj" -f "$prefix.mk" -j "$jobs" OPT_FAST="$opt" "$target" >> "$log" 2>&1
}
testbench_defines=()
block_defines=()
for d in "${defines[@]}"; do
  testbench_defines+=("+define+$d")
  [[ "$d" == BF_TB_* ]] || block_defines+=("+define+$d")
done

# Defines named BF_TB_ shape only the testbench, so the block is built without them, once for
# every row that differs from another only in those.
if [ -n "$block" ]; then
  module=$(basename "$block" .sv)
  block_dir="$root/${module}$(printf '_%s' "${block_defines[@]#+define+}")_$(echo "${design[*]} $block" | cksum | cut -d' ' -f1)"
fi

# The library's final call deletes its model, and with it the coverage counters that the
# testbench's main writes out only after the final blocks, which then reads freed memory and
# crashes. Under coverage the model is kept to the end of the process.
keep_counters() {
  [[ " ${VERILATOR_FLAGS:-} " == *" --coverage"* ]] || return 0
  grep -q '^ *delete handlep__V;$' "$1" || { echo "verilator.sh: no model delete in $1" >&2; return 1; }
  sed -i '/^ *delete handlep__V;$/d' "$1"
}

# With VERILATOR_PRUNE set, a finished build keeps only what later rows run or link (the model,
# the block's library, its wrapper and headers), because the objects and sources of one coverage
# run take about 8 GB of the shared disk.
prune() {
  [ -n "${VERILATOR_PRUNE:-}" ] || return 0
  rm -f "$1"/*.cpp "$1"/*.o "$1"/*.d "$1"/*.gch
}

build_block() {
  [ -e "$block_dir/built" ] && return 0
  [ -e "$block_dir/failed" ] && return 1
  mkdir -p "$block_dir"
  # A card library holds about 4.8 GB while it is verilated, so libraries are built one at a time,
  # unless every row holds its own memory slot (VERILATOR_LOCK=slot).
  if [ "${VERILATOR_LOCK:-}" = build ] || [ "${VERILATOR_LOCK:-}" = slot ]; then
    if [ "$VERILATOR_LOCK" = slot ]; then
      exec 8> "$block_dir.lock"
    else
      exec 8> "$root/block.lock"
    fi
    flock 8
    [ -e "$block_dir/built" ] && return 0
    [ -e "$block_dir/failed" ] && return 1
  fi
  echo "verilator ${flags[*]} ${block_defines[*]} --lib-create $module --top-module $module ${design[*]} $block" \
    > "$block_dir/build.log"
  if verilate "$block_dir/build.log" "${flags[@]}" "${block_defines[@]}" --lib-create "$module" --top-module "$module" \
       -Mdir "$block_dir/obj" "${design[@]}" "$block" ${VERILATOR_FLAGS:-} \
     && keep_counters "$block_dir/obj/$module.cpp" \
     && compile "$block_dir/obj" "V$module" "lib$module.a" "$block_dir/build.log" \
     && [ -e "$block_dir/obj/lib$module.a" ]; then
    prune "$block_dir/obj"
    touch "$block_dir/built"
  else
    touch "$block_dir/failed"
    return 1
  fi
}

build() {
  if [ -n "$block" ] && ! build_block; then
    echo "block $module failed, log in $block_dir/build.log" > "$dir/build.log"
    grep -m 20 -E "^%Error|error:|Killed" "$block_dir/build.log" >> "$dir/build.log"
    return 1
  fi
  if [ -n "$block" ]; then
    testbench+=("$block_dir/obj/$module.sv" "$(realpath "$block_dir/obj/lib$module.a")")
  fi
  echo "verilator ${flags[*]} ${testbench_defines[*]} --exe --main --top-module $top ${testbench[*]}" > "$dir/build.log"
  verilate "$dir/build.log" "${flags[@]}" "${testbench_defines[@]}" --exe --main --top-module "$top" -Mdir "$dir/obj" \
    "${testbench[@]}" ${VERILATOR_FLAGS:-} \
    && compile "$dir/obj" "V$top" default "$dir/build.log"
}

lock="$root/build.lock"
[ "${VERILATOR_LOCK:-}" = build ] || [ "${VERILATOR_LOCK:-}" = slot ] && lock="$dir.lock"

# a row whose build is already made does not wait behind another build
[ -e "$dir/built" ] || (
  flock 9
  if [ -e "$dir/failed" ]; then
    exit 1
  fi
  if [ ! -e "$dir/built" ]; then
    if build && [ -x "$dir/obj/V$top" ]; then
      prune "$dir/obj"
      touch "$dir/built"
    else
      touch "$dir/failed"
      exit 1
    fi
  fi
) 9> "$lock"
if [ $? -ne 0 ]; then
  echo "verilator.sh: build $name failed, log in $dir/build.log"
  grep -m 20 -E "^%Error|error:|Killed" "$dir/build.log" || tail -20 "$dir/build.log"
  exit 2
fi

if [ $build_only -eq 1 ]; then
  echo "RESULT: PASS build $name made"
  exit 0
fi

# random start state of the whole model, drawn from the seed
run=(+verilator+seed+"$seed")
[ -n "$random_module" ] && run+=(+verilator+rand+reset+2)

exec "$dir/obj/V$top" "${run[@]}" "${plusargs[@]}"
