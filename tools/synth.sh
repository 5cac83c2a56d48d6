#!/usr/bin/env bash
set -euo pipefail

out=$1
top=$2
file_list=$3
sdc=$4
params=$5
blackboxes=$6

pdk_ref=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
corner=slow_1p08V_125C
cell_lib=$pdk_ref/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
tech_lef=$pdk_ref/sg13g2_stdcell/lef/sg13g2_tech.lef
goal=${SYNTH_GOAL:-speed}
threads=${SYNTH_THREADS:-$(nproc)}
endpoints=${SYNTH_ENDPOINTS:-100000}
resets=${SYNTH_RESETS:-i_rst_n i_presetn}

fail() {
  echo "synth: $*" >&2
  exit 1
}

for input in "$cell_lib" "$tech_lef" "$file_list" "$sdc"; do
  [[ -f $input ]] || fail "missing $input"
done
mkdir -p "$out"
rm -f "$out"/*.rpt "$out"/*.v "$out"/synth.log "$out"/macros.txt
rm -rf "$out/eq"
mkdir -p "$out/eq/in"

param_flags=()
for param in $params; do
  param_flags+=("-G$param")
done
box_flags=()
for box in $blackboxes; do
  box_flags+=(--blackbox "$box")
done

# MACROS IN USE
# The design is elaborated once against every SRAM model of the corner, and
# only the macros that it instantiates are read for synthesis.
all_macro_libs=("$pdk_ref"/sg13g2_sram/lib/RM_IHPSG13_*_"$corner".lib)
[[ -f ${all_macro_libs[0]} ]] || fail "no SRAM Liberty files in $pdk_ref/sg13g2_sram/lib"
lib_flags=()
for lib in "${all_macro_libs[@]}"; do
  lib_flags+=(--lib "$lib")
done
gatesyn elab --top "$top" "${param_flags[@]}" "${box_flags[@]}" "${lib_flags[@]}" \
  -f "$file_list" -o "$out/elab.sv" >"$out/elab.log" 2>&1 ||
  fail "elaboration failed, see $out/elab.log"
grep -o '^ *RM_IHPSG13_[A-Za-z0-9_]*' "$out/elab.sv" | tr -d ' ' | sort -u >"$out/macros.txt" || true
macro_libs=""
while read -r macro; do
  macro_libs+=" $pdk_ref/sg13g2_sram/lib/${macro}_$corner.lib"
done <"$out/macros.txt"

# SYNTHESIS
gatesyn tools/synth.tcl \
  top "$top" list "$file_list" params "$params" blackboxes "$blackboxes" \
  resets "$resets" lib "$cell_lib" macro_libs "$macro_libs" lef "$tech_lef" \
  sdc "$sdc" goal "$goal" threads "$threads" endpoints "$endpoints" out "$out" \
  stages "$out/eq/in/stages" \
  >"$out/synth.log" 2>&1 || fail "synthesis failed, see $out/synth.log"

# REPORT CHECK
[[ -s $out/$top.v ]] || fail "no netlist in $out"
for report in results slack area cells endpoints paths estimate; do
  [[ -s $out/$report.rpt ]] || fail "report $report.rpt is missing or empty"
done

value() {
  awk -v key="$1" '$1 == key { print $2; found = 1 } END { if (!found) exit 1 }' "$out/results.rpt"
}
cells=$(value cells) || fail "results.rpt has no cell count"
registers=$(value registers) || fail "results.rpt has no register count"
area=$(value area) || fail "results.rpt has no area"
netlist_slack=$(awk '$1 == "worst" && $2 == "slack" { print $3 }' "$out/slack.rpt")
[[ -n $netlist_slack ]] || fail "slack.rpt has no worst slack"
# The result note states the estimate in one of three forms. Under the speed
# goal the period may be freed, and estimate.rpt then times at the period
# found, so the slack against the clock is taken from the note alone.
layout_slack=$(awk '/\[FLOW-040\]/ {
  if (match($0, /is met with [0-9.]+ ns/)) { split(substr($0, RSTART, RLENGTH), w, " "); print w[4] }
  else if (match($0, /is missed by [0-9.]+ ns/)) { split(substr($0, RSTART, RLENGTH), w, " "); print -w[4] }
  else if (match($0, /period comes to [0-9.]+ ns under a clock of [0-9.]+ ns/)) {
    split(substr($0, RSTART, RLENGTH), w, " "); printf "%.2f\n", w[10] - w[4]
  }
}' "$out/synth.log")
[[ -n $layout_slack ]] || fail "synth.log has no result note with a slack"
grep -q '^Endpoint .*, slack ' "$out/endpoints.rpt" || fail "endpoints.rpt lists no endpoint"
macros=$(awk '$3 ~ /^RM_IHPSG13_/ { count += $1 } END { print count + 0 }' "$out/cells.rpt")

# WORST ENDPOINTS BY UNIT
# An endpoint belongs to the first instance on its path whose name starts
# with u_, and ports form a group of their own.
awk '/^Endpoint / {
  name = $2; sub(/,$/, "", name)
  slack = $4; sub(/,$/, "", slack)
  unit = "ports"
  count = split(name, level, ".")
  for (i = 1; i < count; i++) if (level[i] ~ /^u_/) { unit = level[i]; break }
  start = $NF
  if (shown[unit] < 10) { printf "%-12s %10s  %s  from %s\n", unit, slack, name, start; shown[unit]++ }
}' "$out/endpoints.rpt" | sort -s -k1,1 >"$out/units.rpt"

# SUMMARY
printf 'synth: %s, %s cells, %s registers, %s SRAM macros, area %s um2\n' \
  "$top" "$cells" "$registers" "$macros" "$area"
printf 'synth: worst setup slack %s ns by the layout estimate (%s ns in the netlist before repair)\n' \
  "$layout_slack" "$netlist_slack"
awk '{ if (!($1 in worst)) { worst[$1] = $2; order[++n] = $1 } }
  END { for (i = 1; i <= n; i++) printf "synth:   worst in %-12s %10s ns\n", order[i], worst[order[i]] }' "$out/units.rpt"
echo "synth: reports and netlist in $out"

# The gate is the estimate, which sizes and buffers as the router will. The
# netlist as written keeps minimum-size cells and unbuffered high fan-out nets
# on paths that the estimate calls met, so its slack only ranks paths.
if awk -v slack="$layout_slack" 'BEGIN { exit !(slack < 0) }'; then
  fail "setup slack is negative"
fi
