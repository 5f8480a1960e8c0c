#!/usr/bin/env bash
# =============================================================================
# run_chain.sh : pri_malu chain runs judged against the known failures
# =============================================================================
set -u

binary=$1
seed=$2
shift 2

root=$(cd "$(dirname "$0")/../../.." && pwd)
known="$root/dv/known_failures.txt"
logs="$(dirname "$binary")/../logs"
mkdir -p "$logs"
logs=$(cd "$logs" && pwd)
parallel=${MALU_CHAIN_PARALLEL:-2}

# shellcheck source=dv/known_failures.sh
. "$root/dv/known_failures.sh"

# The failure pattern of a listed run, or status 1
listed() {
  known_pattern "$known" "test-pri_malu-chain-$1"
}

# Each argument is NAME:PLUSARGS, the plusargs separated by spaces
names=()
for run in "$@"; do
  name=${run%%:*}
  args=${run#*:}
  names+=("$name")
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  rm -f "$logs/$name-$seed.status"
  # shellcheck disable=SC2086
  ("$binary" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" $args \
     >"$logs/$name-$seed.log" 2>&1
   echo $? >"$logs/$name-$seed.status") &
done
wait

# Report
# A run passes when it exits 0, prints a PASS line and no FAIL line. The
# lines of a listed run are indented, so that only an unexpected result
# shows as a FAIL line of the target.
failed=()
for name in "${names[@]}"; do
  log="$logs/$name-$seed.log"
  status=$(cat "$logs/$name-$seed.status" 2>/dev/null || echo 99)
  reason=""
  if [ "$status" -ne 0 ]; then
    reason=$(grep -m1 '^FAIL ' "$log" || echo "FAIL pri_malu-chain-$name: exit status $status without a FAIL line")
  elif grep -q '^FAIL ' "$log"; then
    reason=$(grep -m1 '^FAIL ' "$log")
  elif ! grep -q '^PASS ' "$log"; then
    reason="FAIL pri_malu-chain-$name: no PASS line"
  fi
  if [ -z "$reason" ]; then
    grep -E '^(PASS|MEASURE) ' "$log"
    echo "PASS pri_malu-chain-$name seed $seed"
    if listed "$name" >/dev/null; then
      echo "FAIL pri_malu-chain-$name passes but is listed as failing"
      failed+=("$name")
    fi
  elif pattern=$(listed "$name") &&
    fails_as_listed "$pattern" "$(grep '^FAIL ' "$log" 2>/dev/null || echo "$reason")"; then
    sed 's/^/  /' "$log" | grep -E '^  (PASS|FAIL|MEASURE) ' | head -n 40
    echo "  known failure pri_malu-chain-$name: $reason"
  else
    listed "$name" >/dev/null && echo "test-pri_malu-chain-$name is listed as failing, but not with this failure"
    grep -E '^(PASS|FAIL|MEASURE) ' "$log" | head -n 60
    tail -n 20 "$log" | sed 's/^/    /'
    echo "$reason"
    failed+=("$name")
  fi
done

if [ ${#failed[@]} -ne 0 ]; then
  echo "FAIL test-pri_malu-chain seed $seed: ${failed[*]}"
  exit 1
fi
