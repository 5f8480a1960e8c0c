#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test targets against the known-failures list
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
known="$root/dv/known_failures.txt"
log_dir="$root/build/test-logs"
parallel=${TEST_PARALLEL:-1}
mkdir -p "$log_dir"

expected_fail() {
  sed -e 's/[[:space:]]*#.*//' -e '/^$/d' "$known" | grep -qx "$1"
}

# Run
# Each target builds and runs in its own folder, so targets may run side by
# side. The verdict is written next to the log.
run_target() {
  local target=$1
  local log="$log_dir/$target.log"
  local start=$SECONDS
  if make -C "$root" --no-print-directory "$target" >"$log" 2>&1 \
      && grep -q '^PASS ' "$log" && ! grep -q '^FAIL ' "$log"; then
    echo pass >"$log_dir/$target.result"
  else
    echo fail >"$log_dir/$target.result"
  fi
  echo "$((SECONDS - start))" >"$log_dir/$target.seconds"
}

for target in "$@"; do
  rm -f "$log_dir/$target.result"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_target "$target" &
done
wait

# Report
unexpected=0
summary=()
for target in "$@"; do
  log="$log_dir/$target.log"
  result=$(cat "$log_dir/$target.result" 2>/dev/null || echo fail)
  if expected_fail "$target"; then
    if [ "$result" = fail ]; then
      verdict="known failure"
    else
      verdict="passes but is listed as failing"
      unexpected=1
    fi
  elif [ "$result" = pass ]; then
    verdict="pass"
  else
    verdict="FAIL"
    unexpected=1
  fi
  grep -E '^(PASS|FAIL|MEASURE) ' "$log" | sort -u | sed "s/^/  [$target] /"
  [ "$verdict" = FAIL ] && tail -n 40 "$log" | sed "s/^/  [$target] /"
  summary+=("$(printf '%-28s %-34s %5s s' "$target" "$verdict" \
    "$(cat "$log_dir/$target.seconds" 2>/dev/null || echo '?')")")
done

echo "Test summary"
printf '  %s\n' "${summary[@]}"
exit $unexpected
