#!/usr/bin/env bash
set -uo pipefail

out=$1
layouts=$2
file_list=$3
units=$4
unit_params=$5

top=bat_olt
params="DBA_EN=1 STATS_EN=1 US1G_EN=1"
cores=${PNR_CORES:-4}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
pdk_ref=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
platform_lib=$flow_home/platforms/ihp-sg13g2/lib
sdc=syn/bat_olt.sdc
script=syn/block_timing.tcl

fail() {
  echo "pnr-block: $*"
  exit 1
}

# LAYOUTS OF THE UNITS
# Each unit's routed netlist and parasitics come from the last make pnr.
mkdir -p "$out/glue" "$out/reports"
block_units=""
macros=""
missing=()
for unit in $units; do
  results=$layouts/$unit/flow/results/ihp-sg13g2/$unit/base
  for file in "$results/6_final.v" "$results/6_final.spef"; do
    [[ -s $file ]] || missing+=("$file")
  done
  [[ -f $layouts/$unit/synth/macros.txt ]] || missing+=("$layouts/$unit/synth/macros.txt")
  block_units+="$unit $(realpath -m "$results/6_final.v") $(realpath -m "$results/6_final.spef") "
  macros+=" $(cat "$layouts/$unit/synth/macros.txt" 2>/dev/null)"
done
((${#missing[@]} == 0)) || fail "missing ${missing[*]}"
for input in "$file_list" "$sdc" "$script"; do
  [[ -f $input ]] || fail "missing $input"
done

# GLUE
# The top is synthesized with every unit kept as a black box.
param_flags=()
for param in $params; do
  param_flags+=("-G$param")
done
box_flags=()
for unit in $units; do
  box_flags+=(--blackbox "$unit")
done
gatesyn --top "$top" "${param_flags[@]}" "${box_flags[@]}" \
  --lib "$pdk_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib" \
  --lef "$pdk_ref/sg13g2_stdcell/lef/sg13g2_tech.lef" --sdc "$sdc" --threads "$cores" \
  -o "$out/glue/$top.boxes.v" -f "$file_list" >"$out/glue/synth.log" 2>&1 ||
  fail "synthesis of the glue failed, see $out/glue/synth.log"

# gatesyn writes each black box with the parameters that the top gives it
# (OUT-019), which the timer refuses. Each must equal the value that the unit
# was laid out with, from PNR_PARAMS or else the default in its RTL, and is
# then dropped.
laid_out() {
  local module=$1 name=$2 entry pair
  for entry in $unit_params; do
    [[ ${entry%%:*} == "$module" ]] || continue
    for pair in $(echo "${entry#*:}" | tr ',' ' '); do
      [[ ${pair%%=*} == "$name" ]] && { echo "${pair#*=}"; return; }
    done
  done
  sed -nE "s/^ *parameter +[a-z]* *$name *= *([^,/ ]+).*/\1/p" "rtl/$module.sv" | head -1
}
while read -r module values; do
  for pair in $values; do
    name=${pair%%=*}
    given=${pair#*=}
    expected=$(laid_out "$module" "$name")
    [[ ${given#*\'[bdh]} == "${expected#*\'[bdh]}" ]] ||
      fail "the top gives $module $name=$given, the unit was laid out with ${expected:-no value}"
  done
done < <(sed -nE 's/^ *([A-Za-z0-9_]+) #\((.*)\) +[^ ]+ +\($/\1 \2/p' "$out/glue/$top.boxes.v" |
  sed -E 's/\.([A-Za-z0-9_]+)\(([^()]*)\),?/\1=\2/g')
sed -E 's/ #\((\.[A-Za-z0-9_]+\([^()]*\)(, )?)+\)//' "$out/glue/$top.boxes.v" >"$out/glue/$top.v"
! grep -q ' #(' "$out/glue/$top.v" || fail "parameters left in $out/glue/$top.v"

# LIBRARIES
slow_libs=$platform_lib/sg13g2_stdcell_slow_1p08V_125C.lib
fast_libs=$platform_lib/sg13g2_stdcell_fast_1p32V_m40C.lib
for macro in $(echo "$macros" | tr ' ' '\n' | sort -u); do
  slow_libs+=" $pdk_ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib"
  fast_libs+=" $pdk_ref/sg13g2_sram/lib/${macro}_fast_1p32V_m55C.lib"
done
for lib in $slow_libs $fast_libs; do
  [[ -f $lib ]] || fail "missing $lib"
done

# TIMING
report=$out/reports/block_timing.rpt
rm -f "$out"/reports/*
start=$(date +%s)
CORNERS="slow fast" SLOW_LIB_FILES="$slow_libs" FAST_LIB_FILES="$fast_libs" DESIGN_NAME=$top \
  SDC_FILE=$(realpath "$sdc") REPORTS_DIR=$(realpath "$out/reports") \
  BLOCK_NETLIST=$(realpath "$out/glue/$top.v") BLOCK_UNITS="$block_units" \
  /usr/bin/time -f '%e %M' -o "$out/usage.txt" \
  laypnr -exit -no_init -no_splash -threads "$cores" "$script" >"$out/timing.log" 2>&1
status=$?
read -r _ peak_kb <"$out/usage.txt" || true
echo "pnr-block: timing exit $status after $(($(date +%s) - start)) s, peak memory $((${peak_kb:-0} / 1024)) MB, log in $out/timing.log"
((status == 0)) || fail "the timer failed, see $out/timing.log"
[[ -s $report ]] || fail "no report $report"

# REPORT CHECK
awk -v expected="$(echo $units | wc -w)" '
  $1 == "fault" { print "pnr-block: " $0; bad = 1; next }
  $1 == "unit" && NF == 4 { units++; next }
  $1 == "uncertainty" && NF == 4 && $4 ~ /^[0-9]+\.[0-9]+$/ { next }
  $1 == "failing_between" && NF == 4 && $4 ~ /^[0-9]+$/ {
    printf "pnr-block: %s endpoints between units fail %s at %s\n", $4, $2, $3
    next
  }
  $1 ~ /^(setup|hold)_slack(_between)?$/ && NF == 3 && $3 ~ /^-?[0-9]+\.[0-9]+$/ {
    figure[$1 " " $2] = $3
    printf "pnr-block: %-19s %s %8s ns\n", $1, $2, $3
    if ($3 < 0) bad = 1
    next
  }
  $1 == "path" && NF == 6 && $4 ~ /^-?[0-9]+\.[0-9]+$/ {
    if (shown[$2 $3]++ < 3) printf "pnr-block:   %s %s %8s  %s -> %s\n", $2, $3, $4, $5, $6
    next
  }
  { print "pnr-block: line " NR " not parsed: " $0; bad = 1 }
  END {
    if (units != expected) { print "pnr-block: " units + 0 " units in the report, not " expected; bad = 1 }
    split("setup_slack hold_slack setup_slack_between hold_slack_between", kinds, " ")
    split("slow fast", corners, " ")
    for (c in corners) for (k in kinds) if (!((kinds[k] " " corners[c]) in figure)) {
      print "pnr-block: no " kinds[k] " at " corners[c]; bad = 1
    }
    exit bad
  }' "$report" || fail "negative slack or a fault, see $report"
echo "pnr-block: every slack is met, reports in $out/reports"
