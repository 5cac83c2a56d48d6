#!/usr/bin/env bash
set -u

filelist=
top=
seed=1
random_init=
sources=()
plusargs=()
while (($#)); do
  case $1 in
    -f) filelist=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --random-init) random_init=$2; shift 2 ;;
    +*) plusargs+=("$1"); shift ;;
    *) sources+=("$1"); shift ;;
  esac
done

options=()
if [[ -n $random_init ]]; then
  options+=("--two-state=random:$seed" --two-state-module "$random_init")
fi

status=$(mktemp)
trap 'rm -f "$status"' EXIT
poppy sim -f "$filelist" "${sources[@]}" --top "$top" --seed "$seed" "${options[@]}" \
  --status "$status" --status-ended "${plusargs[@]}"
rc=$?

# Exit 0 passed, 1 failed, 2 did not build, 3 ended some other way. The status
# file holds "ran N" or "refused", then how the run ended.
read -r started _ < <(sed -n 1p "$status")
read -r ended _ < <(sed -n 2p "$status")
if [[ ${started:-} == refused ]]; then
  exit 2
elif ((rc > 1)) || [[ -z ${ended:-} ]]; then
  echo "sim.sh: simulator exit $rc, status '${ended:-none}'" >&2
  exit 3
elif ((rc == 1)) || [[ $ended == fatal ]]; then
  exit 1
elif [[ $ended == finish ]]; then
  exit 0
fi
echo "sim.sh: the run ended without \$finish (status '$ended')" >&2
exit 3
