#!/usr/bin/env bash
set -u

filelist=
top=
seed=1
random_init=
batch=
jobs=1
timeout=300
sources=()
plusargs=()
while (($#)); do
  case $1 in
    -f) filelist=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --random-init) random_init=$2; shift 2 ;;
    --batch) batch=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) sources+=("$1"); shift ;;
  esac
done

# Exit 0 passed, 1 failed, 2 did not build, 3 ended some other way, 4 ran out
# of time. The status file holds "ran N" or "refused", then how the run ended.
# The batch record of a row is "V EXIT status=N", or "V NONE timeout".
verdict() {
  local status=$1 rc=$2 started ended
  read -r started _ < <(sed -n 1p "$status" 2> /dev/null)
  read -r ended _ < <(sed -n 2p "$status" 2> /dev/null)
  if [[ ${started:-} == refused ]]; then
    return 2
  elif [[ $rc == timeout ]]; then
    echo "sim.sh: out of time" >&2
    return 4
  elif [[ ! $rc =~ ^[0-9]+$ ]] || ((rc > 1)) || [[ -z ${ended:-} ]]; then
    echo "sim.sh: simulator exit ${rc:-none}, status '${ended:-none}'" >&2
    return 3
  elif ((rc == 1)) || [[ $ended == fatal ]]; then
    return 1
  elif [[ $ended == finish ]]; then
    return 0
  fi
  echo "sim.sh: the run ended without \$finish (status '$ended')" >&2
  return 3
}

# BATCH
# --batch DIR runs each line of DIR/runs.txt (a folder, a seed, then plusargs)
# in one call of the simulator, which compiles once for all of them unless C
# sources are given. Each run leaves sim.log and sim.exit, its exit code as
# above, in its folder.
if [[ -n $batch ]]; then
  rows=$batch/rows.txt
  out=$batch/out
  folders=()
  : > "$rows"
  while read -r folder row_seed rest; do
    [[ -z ${folder:-} ]] && continue
    folders+=("$folder")
    row="--seed=$row_seed"
    [[ -n $random_init ]] && row+=" --two-state=random:$row_seed --two-state-module=$random_init"
    echo "$row${rest:+ $rest}" >> "$rows"
  done < "$batch/runs.txt"
  if ((${#folders[@]} == 0)); then
    echo "sim.sh: $batch/runs.txt lists no run" >&2
    exit 2
  fi

  # Each row writes its status file somewhere under its own folder in out/rows,
  # and the batch leaves one more at the path given
  options=(--plain --lanes "$rows" --out "$out" -j "$jobs" --timeout "$timeout" --status "$batch/status"
    --status-ended)
  ((${#sources[@]})) && options+=(--calls-out)
  rm -rf "$out"
  poppy batch "${options[@]}" -f "$filelist" "${sources[@]}" --top "$top" > "$batch/batch.log" 2>&1

  # A compile that fails for every row leaves no status files behind
  compiles=$(sed -n 's/^[0-9]* rows, \([0-9]*\) compiles.*/\1/p' "$batch/batch.log")

  for index in "${!folders[@]}"; do
    folder=${folders[index]}
    status=$(find "$out/rows/$index" -type f -name status 2> /dev/null | head -n 1)
    record=$(awk -v row="$index" '$1 == row { print $3, $4 }' "$out/records.txt" 2> /dev/null)
    case $record in
      "EXIT status="*) rc=${record#EXIT status=} ;;
      "NONE timeout") rc=timeout ;;
      *) rc=${record:-none} ;;
    esac
    {
      echo "batch row $index: $(sed -n "$((index + 1))p" "$rows")"
      echo
      cat "$out/rows/$index/stdout" "$out/rows/$index/stderr" 2> /dev/null
      if [[ ${compiles:-} == 0 && -z $status ]]; then
        echo "sim.sh: the sources did not build"
        echo 2 > "$folder/sim.exit"
      else
        verdict "${status:-/dev/null}" "$rc" 2>&1
        echo $? > "$folder/sim.exit"
      fi
    } > "$folder/sim.log"
  done
  exit 0
fi

status=$(mktemp)
trap 'rm -f "$status"' EXIT
options=()
if [[ -n $random_init ]]; then
  options+=("--two-state=random:$seed" --two-state-module "$random_init")
fi
poppy sim -f "$filelist" "${sources[@]}" --top "$top" --seed "$seed" "${options[@]}" \
  --status "$status" --status-ended "${plusargs[@]}"
verdict "$status" $?
