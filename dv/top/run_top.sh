#!/usr/bin/env bash
# =============================================================================
# run_top.sh : run the top-level regression list
# =============================================================================
set -u

binary=$1
build=$2
seed=$3
run_args=$4
shift 4

root=$(cd "$(dirname "$0")/../.." && pwd)
known="$root/dv/known_failures.txt"
logs="$build/logs"
mkdir -p "$logs"

listed() {
  [ -f "$known" ] && grep -qx "test-top-$1" <(sed -e 's/[[:space:]]*#.*//' -e '/^$/d' "$known")
}

failed=()
for name in "$@"; do
  log="$logs/$name.log"
  # shellcheck disable=SC2086
  (cd "$build" && "$binary" "+test=$name" "+seed=$seed" $run_args) >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS top-$name\$" "$log"; then
    grep -E '^(PASS|MEASURE) ' "$log"
    listed "$name" && { echo "  test-top-$name passes but is listed as failing"; failed+=("$name"); }
  else
    grep -E '^MEASURE ' "$log"
    reason=$(grep -m1 '^FAIL ' "$log" || echo "exit status $status without a result line")
    if listed "$name"; then
      echo "  known failure: $reason"
    else
      echo "$reason"
      tail -n 20 "$log" | sed 's/^/    /'
      failed+=("$name")
    fi
  fi
done

if [ ${#failed[@]} -eq 0 ]; then
  echo "PASS test-top"
else
  echo "FAIL test-top: ${failed[*]}"
  exit 1
fi
