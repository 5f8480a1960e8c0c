#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run top-level test lists side by side
# =============================================================================
set -u

build=$1
seed=$2
run_args=$3
shift 3

root=$(cd "$(dirname "$0")/../.." && pwd)
known="$root/dv/known_failures.txt"
logs="$build/logs"
parallel=${TOP_PARALLEL:-1}
mkdir -p "$logs"

listed() {
  [ -f "$known" ] && grep -qx "test-top-$1" <(sed -e 's/[[:space:]]*#.*//' -e '/^$/d' "$known")
}

# Arguments: binary, its tests, then "--" before the next binary and its tests
binaries=()
names=()
binary=""
for word in "$@"; do
  if [ "$word" = "--" ]; then
    binary=""
  elif [ -z "$binary" ]; then
    binary=$word
  else
    binaries+=("$binary")
    names+=("$word")
  fi
done

# Run
start=$SECONDS
for i in "${!names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  name=${names[$i]}
  # shellcheck disable=SC2086
  (cd "$build" && "${binaries[$i]}" "+test=$name" "+seed=$seed" $run_args >"$logs/$name.log" 2>&1
   echo $? >"$logs/$name.status") &
done
wait

# Report
failed=()
cycles=0
seconds=0
for name in "${names[@]}"; do
  log="$logs/$name.log"
  status=$(cat "$logs/$name.status" 2>/dev/null || echo 99)
  if read -r _ _ test_cycles _ test_seconds _ < <(grep -m1 '^SPEED ' "$log"); then
    cycles=$((cycles + test_cycles))
    seconds=$(awk -v a="$seconds" -v b="$test_seconds" 'BEGIN { print a + b }')
  fi
  if [ "$status" -eq 0 ] && grep -q "^PASS top-$name\$" "$log"; then
    grep -E '^(PASS|MEASURE|SPEED) ' "$log"
    listed "$name" && { echo "  test-top-$name passes but is listed as failing"; failed+=("$name"); }
  else
    grep -E '^(MEASURE|SPEED) ' "$log"
    reason=$(grep -m1 '^FAIL ' "$log" || echo "FAIL top-$name: exit status $status without a result line")
    if listed "$name"; then
      echo "  known failure: $reason"
    else
      echo "$reason"
      tail -n 20 "$log" | sed 's/^/    /'
      failed+=("$name")
    fi
  fi
done

rate=$(awk -v c="$cycles" -v s="$seconds" 'BEGIN { if (s > 0) printf "%.0f", c / s; else print 0 }')
echo "SPEED top-level $cycles cycles in $seconds s of simulation, $rate cycles/s per process," \
  "$((SECONDS - start)) s wall time with $parallel side by side"

if [ ${#failed[@]} -eq 0 ]; then
  echo "PASS test-top"
else
  echo "FAIL test-top: ${failed[*]}"
  exit 1
fi
