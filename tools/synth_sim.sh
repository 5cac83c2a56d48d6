#!/usr/bin/env bash
set -euo pipefail

out=$1
top=$2
rtl_list=$3
test_names=$4
python=$5
extra_sources=${6:-}

pdk_ref=${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref
seed=${SYNTH_SIM_SEED:-1}
tests=dv/tests/tests.txt

fail() {
  echo "synth-sim: $*" >&2
  exit 1
}

for input in "$out/$top.v" "$out/macros.txt" "$rtl_list" "$tests"; do
  [[ -f $input ]] || fail "missing $input, run make synth first"
done
read -r -a names <<<"$test_names"
((${#names[@]})) || fail "no test named"

# Runs one test of the list on the netlist. Prints why it failed, if it did,
# and returns 1.
run_test() {
  local test_name=$1 entry words bench_top bench_list word work gate_list line macro source
  local models=() generator=() plusargs=() status=0 ended start

  # TEST ENTRY
  # Fields as the test runner reads them: name, top, file list, seeds, then
  # model=, gen=, timeout= and plusargs.
  entry=$(awk -v name="$test_name" '$1 == name' "$tests")
  [[ -n $entry ]] || { echo "synth-sim: no test $test_name in $tests" >&2; return 1; }
  read -r -a words <<<"$entry"
  bench_top=${words[1]}
  bench_list=${words[2]}
  for word in "${words[@]:4}"; do
    case $word in
      model=*) IFS=, read -r -a models <<<"${word#model=}" ;;
      gen=*) IFS=, read -r -a generator <<<"${word#gen=}" ;;
      +*) plusargs+=("$word") ;;
    esac
  done

  # FILE LIST
  # The bench list reads the RTL through a -f line. That line becomes the
  # packages, the netlist, the cell models and the SRAM models.
  work=$out/sim/$test_name
  rm -rf "$work"
  mkdir -p "$work"
  gate_list=$work/gate.f
  while read -r line; do
    if [[ $line == "-f "* ]]; then
      echo "+define+BAT_NETLIST"
      grep '_pkg\.sv$' "$rtl_list"
      echo "$out/$top.v"
      for source in $extra_sources; do
        echo "$source"
      done
      echo "$pdk_ref/sg13g2_stdcell/verilog/sg13g2_udp.v"
      echo "$pdk_ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v"
      while read -r macro; do
        echo "$pdk_ref/sg13g2_sram/verilog/$macro.v"
      done <"$out/macros.txt"
      ls "$pdk_ref"/sg13g2_sram/verilog/RM_IHPSG13_*_core_behavioral*.v
    else
      echo "$line"
    fi
  done <"$bench_list" >"$gate_list"
  grep -qxF "$out/$top.v" "$gate_list" || { echo "synth-sim: $bench_list reads no RTL list" >&2; return 1; }

  # RUN
  start=$SECONDS
  if ((${#generator[@]})); then
    "$python" "${generator[0]}" --out "$work" --seed "$seed" "${generator[@]:1}" >"$work/gen.log" 2>&1 ||
      { echo "synth-sim: input generator of $test_name failed, see $work/gen.log" >&2; return 1; }
  fi
  poppy sim -f "$gate_list" "${models[@]}" --top "$bench_top" --seed "$seed" -nospecify \
    --status "$work/status" --status-ended \
    "${plusargs[@]}" "+seed=$seed" "+data_dir=$(realpath "$work")" >"$work/sim.log" 2>&1 || status=$?
  grep '^RESULT' "$work/sim.log" || true
  ended=$(sed -n '2{s/ .*//;p}' "$work/status" 2>/dev/null || true)
  if ((status != 0)) || [[ $ended != finish ]]; then
    echo "synth-sim: $test_name failed on the netlist (exit $status, ended '${ended:-}'," \
      "$((SECONDS - start)) s), see $work/sim.log" >&2
    return 1
  fi
  echo "synth-sim: $test_name passed on the netlist, seed $seed, $((SECONDS - start)) s"
}

# Every test runs, and the target fails if any of them failed
failed=()
for name in "${names[@]}"; do
  run_test "$name" || failed+=("$name")
done
((${#failed[@]} == 0)) || fail "failed on the netlist: ${failed[*]}"
echo "synth-sim: ${#names[@]} test(s) passed on the netlist"
