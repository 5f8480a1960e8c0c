#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test targets against the known-failures list
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
known="$root/dv/known_failures.txt"
log_dir="$root/build/test-logs"
mkdir -p "$log_dir"

expected_fail() {
  grep -qx "$1" <(sed -e 's/[[:space:]]*#.*//' -e '/^$/d' "$known")
}

unexpected=0
summary=()
for target in "$@"; do
  log="$log_dir/$target.log"
  if make -C "$root" --no-print-directory "$target" >"$log" 2>&1 && grep -q '^PASS ' "$log" \
      && ! grep -q '^FAIL ' "$log"; then
    result=pass
  else
    result=fail
  fi
  if expected_fail "$target"; then
    [ "$result" = fail ] && verdict="known failure" || { verdict="passes but is listed as failing"; unexpected=1; }
  else
    [ "$result" = pass ] && verdict="pass" || { verdict="FAIL"; unexpected=1; }
  fi
  grep -E '^(PASS|FAIL|MEASURE) ' "$log" | sed "s/^/  [$target] /"
  summary+=("$(printf '%-28s %s' "$target" "$verdict")")
  [ "$verdict" = FAIL ] && tail -n 40 "$log" | sed "s/^/  [$target] /"
done

echo "Test summary"
printf '  %s\n' "${summary[@]}"
exit $unexpected
