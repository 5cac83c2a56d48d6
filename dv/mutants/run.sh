#!/usr/bin/env bash
set -euo pipefail

table=dv/mutants/mutants.tsv
folder=${BUILD:-build}/mutants
python=${PYTHON:-python3}
: "${SIM:?run this through make mutants}"

rows() {
  grep -v -e '^#' -e '^id' "$table" || true
}

test_of() {
  rows | awk -F'\t' -v id="$1" '$1 == id { print $8 }'
}

listed() {
  sed -e 's/#.*//' "$1" | awk 'NF { print $1 }'
}

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r rtl dv sw formal "$1"/
}

# Exit 0 when the test passes, 1 when it fails and 2 when it cannot run. More
# arguments go to the test runner.
run_test() {
  local dir=$1 test=$2 code=0
  shift 2
  (cd "$dir" && "$python" dv/tests/run.py --only "$test" --build build "$@" > "run_$test.log" 2>&1) || code=$?
  return "$code"
}

finish() {
  echo "$2" > "$folder/$1/result"
  echo "$2"
  exit 0
}

# MUTATION
# Writes mutant $2 into the RTL copy under $1 and sets label. An edit above
# the line moves it: take the one line that still holds the old text, and
# report the row as gone when none or several do.
trim() {
  local value=${1#"${1%%[![:space:]]*}"}
  printf '%s' "${value%"${value##*[![:space:]]}"}"
}

mutate() {
  local dir=$1 id=$2 unit file line old new test text matches current indent index
  IFS=$'\t' read -r _ unit file line _ old new test < <(rows | awk -F'\t' -v id="$id" '$1 == id') || true
  label="$id $unit $file:$line ($test)"
  if [[ $file != rtl/* || $file == *..* || ! -f $dir/$file ]]; then
    problem="no such RTL file"
    return 1
  fi
  mapfile -t text < "$dir/$file"
  if [[ $(trim "${text[line - 1]:-}") != "$old" ]]; then
    matches=()
    for index in "${!text[@]}"; do
      [[ $(trim "${text[index]}") == "$old" ]] && matches+=($((index + 1)))
    done
    if ((${#matches[@]} != 1)); then
      problem="the line no longer holds the old text"
      return 1
    fi
    line=${matches[0]}
  fi
  current=${text[line - 1]}
  indent=${current%%[![:space:]]*}
  text[line - 1]=$indent$new
  printf '%s\n' "${text[@]}" > "$dir/$file"
}

# ONE MUTANT
# The seeds run one at a time and the first failing seed kills the mutant.
# Generated inputs depend only on the seed, so they are copied from the
# baseline run rather than generated again.
if [[ ${1:-} == --one ]]; then
  id=$2
  dir=$folder/$id
  copy_tree "$dir"
  mutate "$dir" "$id" || finish "$id" "ERROR    $label: $problem"
  test=$(test_of "$id")
  code=0
  run_test "$dir" "$test" --first-failure --inputs "$(realpath "$folder")/base/build/test/$test" || code=$?
  case $code in
    0) finish "$id" "SURVIVED $label" ;;
    1) finish "$id" "KILLED   $label" ;;
    *) finish "$id" "ERROR    $label: the test did not run, see $dir/run_$test.log" ;;
  esac
fi

# EQUIVALENCE PROOF
# The proof of a mutant listed in equivalent.txt runs in $folder/proof_ID on
# an unchanged copy of rtl/ (gold) and a mutated one (gate), and leaves its
# verdict in $folder/proof_ID/result. Its job file is either
# dv/mutants/equiv_ID.eqy, an equivalence check from any state, or
# dv/mutants/equiv_ID.sby, a miter of the two copies proved from reset, whose
# wrappers (dv/mutants/bat_mut_*.sv) are copied beside it. Only a run that
# ends in PASS proves the mutant equivalent. A failed, undecided, timed-out or
# crashed run does not. A proof holds one job of the pool and an equivalence
# check still runs up to JOBS partitions at once, so that the longest proof
# ends early and its time-out is not spent waiting for a core.
if [[ ${1:-} == --prove ]]; then
  id=$2
  dir=$folder/proof_$id
  verdict() {
    echo "$1" > "$dir/result"
    echo "$1"
    exit 0
  }
  rm -rf "$dir"
  mkdir -p "$dir/gold" "$dir/gate"
  cp -r rtl "$dir/gold/"
  cp -r rtl "$dir/gate/"
  if [[ -f dv/mutants/equiv_$id.sby ]]; then
    job=dv/mutants/equiv_$id.sby
    command=(sby -f proof.sby)
    cp dv/mutants/bat_mut_*.sv "$dir/"
  else
    job=dv/mutants/equiv_$id.eqy
    command=(eqy -f -j "${JOBS:-1}" proof.eqy)
  fi
  [[ -f $job ]] || verdict "NOPROOF  $id: $job is missing"
  mutate "$dir/gate" "$id" || verdict "NOPROOF  $label: $problem"
  cp "$job" "$dir/proof.${job##*.}"
  start=$SECONDS
  code=0
  (cd "$dir" && timeout "${PROOF_TIMEOUT:-900}" "${command[@]}" > proof.log 2>&1) || code=$?
  seconds=$((SECONDS - start))
  if ((code == 0)) && tail -n 1 "$dir/proof.log" | grep -q 'DONE (PASS, rc=0)$'; then
    verdict "PROVED   $label in $seconds s"
  fi
  case $code in
    0) reason="the run did not end in PASS after $seconds s" ;;
    124) reason="timed out after ${PROOF_TIMEOUT:-900} s" ;;
    *) reason="exit $code after $seconds s" ;;
  esac
  verdict "NOPROOF  $label: $reason, see $dir/proof.log"
fi

# SELECTION
if (($#)); then
  ids=("$@")
else
  mapfile -t units < <(listed dv/mutants/ci_units.txt)
  ids=()
  for unit in "${units[@]}"; do
    mapfile -t found < <(rows | awk -F'\t' -v unit="$unit" '$2 == unit { print $1 }')
    if ((${#found[@]} == 0)); then
      echo "mutants: $unit is in dv/mutants/ci_units.txt but has no rows in $table"
      exit 1
    fi
    ids+=("${found[@]}")
  done
  if ((${#ids[@]} == 0)); then
    echo "mutants: no unit is listed in dv/mutants/ci_units.txt yet"
    exit 0
  fi
fi

if awk '!/^#/ && NF == 1 { bad = 1 } END { exit !bad }' dv/mutants/waived.txt; then
  echo "mutants: every waiver in dv/mutants/waived.txt needs a reason"
  exit 1
fi
if (($(listed dv/mutants/waived.txt | wc -l) > 2)); then
  echo "mutants: at most two mutants may be waived"
  exit 1
fi

# BASELINE
# Each named test must pass on an unchanged copy, or its kills prove nothing.
mkdir -p "$folder"
copy_tree "$folder/base"
mapfile -t tests < <(for id in "${ids[@]}"; do test_of "$id"; done | sort -u)
for test in "${tests[@]}"; do
  while (($(jobs -rp | wc -l) >= ${JOBS:-1})); do
    wait -n || true
  done
  (
    code=0
    run_test "$folder/base" "$test" || code=$?
    echo "$code" > "$folder/base/code_$test"
  ) &
done
wait
runnable=()
for test in "${tests[@]}"; do
  if [[ $(cat "$folder/base/code_$test" 2> /dev/null) != 0 ]] \
    || listed dv/tests/known_fail.txt | grep -qx -- "$test"; then
    echo "mutants: $test does not pass without a mutant, see $folder/base/run_$test.log"
  else
    runnable+=("$test")
  fi
done

# MUTANTS
# The proofs of the mutants listed as equivalent take longest, so they go
# first into the same pool as the mutant runs. A proof counts only for a
# mutant that its test leaves alive.
proofs=()
queue=()
for id in "${ids[@]}"; do
  rm -rf "${folder:?}/$id" "${folder:?}/proof_$id"
  if [[ " ${runnable[*]} " == *" $(test_of "$id") "* ]]; then
    queue+=("--one $id")
    if listed dv/mutants/equivalent.txt | grep -qx -- "$id"; then
      proofs+=("--prove $id")
    fi
  fi
done
if ((${#queue[@]})); then
  printf '%s\n' "${proofs[@]}" "${queue[@]}" | xargs -P "${JOBS:-$(nproc)}" -L 1 "$0"
fi

killed=0
survived=0
waived=0
equivalent=0
errors=0
for id in "${ids[@]}"; do
  status=ERROR
  if [[ -f $folder/$id/result ]]; then
    read -r status _ < "$folder/$id/result"
  fi
  listed_equivalent=$(listed dv/mutants/equivalent.txt | grep -cx -- "$id" || true)
  case $status in
    KILLED)
      killed=$((killed + 1))
      if ((listed_equivalent)); then
        echo "mutants: $id is killed but listed in dv/mutants/equivalent.txt"
        errors=$((errors + 1))
      fi
      ;;
    SURVIVED)
      if ((listed_equivalent)); then
        proof=NOPROOF
        if [[ -f $folder/proof_$id/result ]]; then
          read -r proof _ < "$folder/proof_$id/result"
        else
          echo "mutants: $id has no proof result in $folder/proof_$id"
        fi
        if [[ $proof == PROVED ]]; then
          equivalent=$((equivalent + 1))
        else
          survived=$((survived + 1))
        fi
      elif listed dv/mutants/waived.txt | grep -qx -- "$id"; then
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) errors=$((errors + 1)) ;;
  esac
done
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived survivors, $errors errors"
((survived == 0 && errors == 0))
