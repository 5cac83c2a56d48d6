#!/usr/bin/env bash
set -euo pipefail

out=$1
top=$2
file_list=$3
params=$4
blackboxes=$5

pdk_ref=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
corner=slow_1p08V_125C
cell_lib=$pdk_ref/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib
threads=${SYNTH_THREADS:-$(nproc)}
budget=${EQ_BUDGET_S:-1800}

fail() {
  echo "synth-eq: $*" >&2
  exit 1
}

# eqcheck refuses inputs in its working folder and paths through links, so
# it runs in the real folder eq with every input copied one level below.
work=$(realpath -m "$out/eq")
for input in "$out/$top.v" "$out/macros.txt" "$work/in/stages"; do
  [[ -e $input ]] || fail "missing $input, run make synth first"
done
rm -f "$work"/in/*.v "$work"/in/*.boxes "$work"/*.yaml "$work"/*.json "$work"/*.log
cp "$out/$top.v" "$work/in/$top.v"

param_flags=()
for param in $params; do
  param_flags+=("-G$param")
done
box_flags=()
for box in $blackboxes; do
  box_flags+=(--blackbox "$box")
done
libs=("$cell_lib")
while read -r macro; do
  libs+=("$pdk_ref/sg13g2_sram/lib/${macro}_$corner.lib")
done <"$out/macros.txt"
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# REFERENCE
gatesyn ref --top "$top" "${param_flags[@]}" "${box_flags[@]}" "${lib_flags[@]}" \
  -f "$file_list" -o "$work/in/ref.v" --findings "$work/findings.txt" >"$work/ref.log" 2>&1 ||
  fail "reference failed, see $work/ref.log"

# The job keeps golden_x: free, so the netlist must agree whatever value an x
# of the reference takes. Such findings are listed because they are the first
# place to look when the proof fails.
if grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/findings.txt" >"$work/x_findings.txt"; then
  echo "synth-eq: unknown values in the reference: $(paste -sd, "$work/x_findings.txt")"
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/$top.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  quoted=$(printf "'%s', " "${libs[@]}")
  echo "liberty_files: [${quoted%, }]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

# CHECK
status=0
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1) || status=$?
verdict=$(grep -o 'Verdict: [A-Z_]*' "$work/eqcheck.log" 2>/dev/null | tail -1 || true)
echo "synth-eq: eqcheck exit $status, ${verdict:-no verdict}, log in $work/eqcheck.log"
((status == 0)) || fail "netlist not proved equal to the RTL"
