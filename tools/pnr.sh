#!/usr/bin/env bash
set -uo pipefail

out=$1
file_list=$2
units=$3
unit_params=$4

repo=$(pwd)
cores=${PNR_CORES:-4}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pdk_root=${PDK_ROOT:-/opt/pdk}
pdk_ref=$pdk_root/ihp-sg13g2/libs.ref
corner=slow_1p08V_125C
cell_lib=$pdk_ref/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
eq_budget=${PNR_EQ_BUDGET_S:-3600}
config=$repo/syn/config.mk
check=$repo/syn/check_layout.py

log() {
  echo "pnr: $*"
}

for input in "$flow_home/Makefile" "$config" "$check" "$file_list" "$cell_lib"; do
  [[ -f $input ]] || { log "missing $input"; exit 1; }
done
[[ -n $units ]] || { log "no unit named"; exit 1; }
mkdir -p "$out"

params_of() {
  local entry
  for entry in $unit_params; do
    [[ ${entry%%:*} == "$1" ]] && echo "${entry#*:}" | tr ',' ' '
  done
  return 0
}

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so it
# runs in the real folder eq with every input one level below.
equivalence() {
  local unit=$1 dir=$2 netlist=$3 params=$4
  local work param_flags=() lib_flags=() libs=("$cell_lib") quoted
  work=$(realpath -m "$dir/eq")
  rm -rf "$work"
  mkdir -p "$work/in"
  cp "$netlist" "$work/in/$unit.v"
  cp -r "$dir/synth/eq/in/stages" "$work/in/stages"
  for param in $params; do
    param_flags+=("-G$param")
  done
  while read -r macro; do
    libs+=("$pdk_ref/sg13g2_sram/lib/${macro}_$corner.lib")
  done <"$dir/synth/macros.txt"
  for lib in "${libs[@]}"; do
    lib_flags+=(--lib "$lib")
  done
  gatesyn ref --top "$unit" "${param_flags[@]}" "${lib_flags[@]}" -f "$file_list" \
    -o "$work/in/ref.v" --findings "$work/findings.txt" >"$work/ref.log" 2>&1 || {
    log "$unit: reference failed, see $work/ref.log"
    return 1
  }
  quoted=$(printf "'%s', " "${libs[@]}")
  cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$unit.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${quoted%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: $eq_budget
threads: $cores
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF
  local status=0 verdict
  (cd "$work" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
  verdict=$(grep -o 'Verdict: [A-Z_]*' "$work/eqcheck.log" 2>/dev/null | tail -1 || true)
  log "$unit: eqcheck exit $status, ${verdict:-no verdict}"
  return "$status"
}

# ONE UNIT
layout() {
  local unit=$1 dir=$out/$1 params macros flow results start status
  params=$(params_of "$unit")
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir"

  SYNTH_THREADS=$cores SYNTH_RESETS="i_rst_n i_presetn" \
    tools/synth.sh "$dir/synth" "$unit" "$file_list" syn/bat_olt.sdc "$params" "" \
    >"$dir/synth.out" 2>&1
  status=$?
  cat "$dir/synth.out"
  ((status == 0)) || { log "$unit: synthesis failed"; return 1; }
  macros=$(tr '\n' ' ' <"$dir/synth/macros.txt")

  # The netlist and constraints go straight into the flow's results, and make
  # is told with -o that they are current, so that it does not synthesize.
  flow=$(realpath -m "$dir/flow")
  results=$flow/results/ihp-sg13g2/$unit/base
  mkdir -p "$results"
  cp "$dir/synth/$unit.v" "$results/1_2_yosys.v"
  cp syn/bat_olt.sdc "$results/1_2_yosys.sdc"
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$flow" \
    FLOW_HOME="$flow_home" PDK_ROOT="$pdk_root" PNR_UNIT="$unit" PNR_NETLIST="$results/1_2_yosys.v" \
    PNR_MACROS="$macros" OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$cores" \
    PRE_FLOORPLAN_TCL="$repo/tools/pnr_floorplan.tcl" POST_FLOORPLAN_TCL="$repo/tools/pnr_floorplan.tcl" \
    POST_FINAL_REPORT_TCL="$repo/tools/pnr_signoff.tcl" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >"$dir/flow.log" 2>&1
  status=$?
  log "$unit: flow exit $status after $(( ($(date +%s) - start) / 60 )) min, log in $dir/flow.log"

  local failed=0
  ((status == 0)) || failed=1
  python3 "$check" "$flow" "$unit" || failed=1
  if [[ -s $results/6_final.v ]]; then
    equivalence "$unit" "$dir" "$results/6_final.v" "$params" || failed=1
  else
    log "$unit: no routed netlist"
    failed=1
  fi
  log "$unit: done in $(( ($(date +%s) - start) / 60 )) min"
  return $failed
}

failed=()
for unit in $units; do
  layout "$unit" 2>&1 | tee "$out/$unit.log"
  ((${PIPESTATUS[0]} == 0)) || failed+=("$unit")
done

# SUMMARY
for unit in $units; do
  grep -h '^\(synth: [a-z_]*, \|layout \|pnr: .*\(eqcheck\|done\)\)' "$out/$unit.log" || true
done
if ((${#failed[@]})); then
  log "failed: ${failed[*]}"
  exit 1
fi
log "every unit passed: $units"
