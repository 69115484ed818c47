#!/bin/bash
# tools/pnr_unit.sh UNIT OUT [DEFINE or PARAMETER=VALUE..]
set -u

# read whole before running, so that an edit of this file cannot reach a run in progress
main() {
  unit=$1
  out=$(realpath -m "$2")
  rm -rf "$out"
  mkdir -p "$out/eq/in"
  shift 2
  defines=()
  parameters=()
  for word in "$@"; do
    case $word in
      ?*=*) parameters+=("$word") ;;
      *) defines+=("$word") ;;
    esac
  done
  root=$(pwd)
  lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
  macro_libs=$(ls "$lib_dir"/fakeram7_*.lib)
  cell_libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_2*.lib*)
  for tool in gatesyn laypnr eqcheck; do
    if ! command -v $tool > /dev/null; then
      echo "$tool is not installed" | tee "$out/status.txt"
      exit 1
    fi
  done

  # synthesis under the layout's port budgets, with its stages kept as hints
  start=$(date +%s)
  if ! DESIGN_NAME=$unit BF_SYNTH_SDC=pnr/bf_layout.sdc BF_SYNTH_STAGES=$out/eq/in/stages \
    /usr/bin/time -v -o "$out/synth_time.txt" \
    gatesyn tools/synth.tcl "$unit" rtl/bf_default.f "$out/synth" "${defines[@]}" "${parameters[@]}" > "$out/synth.log" 2>&1; then
    echo "synthesis failed" > "$out/status.txt"
    tail -20 "$out/synth.log"
    exit 1
  fi

  # layout
  # The flow's own synthesis steps are kept from running by -o, with the netlist and constraints
  # already in their places.
  flow=$out/flow
  results=$flow/results/asap7/$unit/base
  mkdir -p "$results"
  cp "$out/synth/$unit.v" "$results/1_2_yosys.v"
  cp "$root/pnr/bf_layout.sdc" "$results/1_2_yosys.sdc"
  /usr/bin/time -v -o "$out/layout_time.txt" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" LAYOUT_DIR="$root/pnr" \
    UNIT="$unit" NETLIST="$out/synth/$unit.v" WORK_HOME="$flow" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${NUM_CORES:-4}" \
      POST_FLOORPLAN_TCL="$root/tools/align_clocks.tcl" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" > "$out/layout.log" 2>&1
  echo "layout_exit $?" > "$out/status.txt"
  if [ ${#parameters[@]} -gt 0 ]; then
    echo "parameters $(IFS=,; echo "${parameters[*]}")" >> "$out/status.txt"
  fi
  layout_end=$(date +%s)
  echo "layout_seconds $((layout_end - start))" >> "$out/status.txt"
  grep -h "Maximum resident set size" "$out/layout_time.txt" | sed 's/.*: /layout_peak_kb /' >> "$out/status.txt"
  grep -h "Maximum resident set size" "$out/synth_time.txt" | sed 's/.*: /synth_peak_kb /' >> "$out/status.txt"
  if [ ! -f "$results/6_final.v" ]; then
    tail -30 "$out/layout.log"
    exit 1
  fi

  # equivalence of the routed netlist with the RTL
  # The checker refuses inputs in its working folder and paths through links, so it runs in the
  # real folder with every input one folder below.
  gatesyn ref --top "$unit" $(printf -- '--lib %s ' $macro_libs) $(printf -- '-D %s ' "${defines[@]}") \
    $([ ${#parameters[@]} -gt 0 ] && printf -- '-G %s ' "${parameters[@]}") \
    -f rtl/bf_default.f -o "$out/eq/in/ref.v" --findings "$out/eq/in/findings.txt" > "$out/eq/ref.log" 2>&1 \
    || { echo "equivalence not_run" >> "$out/status.txt"; tail -20 "$out/eq/ref.log"; exit 1; }
  cd "$out/eq"
  cp "$results/6_final.v" in/net.v
  for lib in $cell_libs $macro_libs; do
    case $lib in
      *.gz) gunzip -c "$lib" > "in/$(basename "$lib" .gz)" ;;
      *) cp "$lib" in/ ;;
    esac
  done
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo "liberty_files: [$(cd in && ls *.lib | sed "s|.*|'in/&'|" | paste -sd, | sed 's/,/, /g')]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    # a datapath without a clock input has no clock to name, which the checker would refuse
    if grep -qE '^\s*input\s+clk;' in/ref.v; then
      echo "clock: ['clk']"
    fi
    echo "hints: ['in/stages']"
    echo "report_json: report.json"
    echo "log_file: eq.log"
    echo "budget_wall_s: ${EQ_WALL:-1800}"
  } > in/job.yaml
  eq_start=$(date +%s)
  /usr/bin/time -v -o eq_time.txt eqcheck --config in/job.yaml > eqcheck.out 2>&1
  case $? in
    0) verdict=equal ;;
    1) verdict=different ;;
    2) verdict=undecided ;;
    *) verdict=not_run ;;
  esac
  echo "equivalence $verdict" >> "$out/status.txt"
  echo "equivalence_seconds $(($(date +%s) - eq_start))" >> "$out/status.txt"
  grep -h "Maximum resident set size" eq_time.txt | sed 's/.*: /equivalence_peak_kb /' >> "$out/status.txt"
  exit 0
}

main "$@"
exit
