#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run test targets against the known-failures list
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
known="$root/dv/known_failures.txt"
log_dir="$root/build/test-logs"
parallel=${TEST_PARALLEL:-1}
coverage_data=${COVERAGE_DATA:-}
coverage_skip=" ${COVERAGE_SKIP:-} "
mkdir -p "$log_dir"

# shellcheck source=dv/known_failures.sh
. "$root/dv/known_failures.sh"

# Lines of a log that state a failure: the verdict and the problems under it
failure_lines() {
  grep -E '^(FAIL |[[:space:]]*problem: )' "$1" 2>/dev/null
}

# CPU seconds, user plus system, of the children of the calling shell. The
# builtin writes to a file, because a command substitution would run it in a
# shell of its own that has no children.
cpu_seconds() {
  times >"$1"
  tail -n 1 "$1" | awk '{
    total = 0
    for (i = 1; i <= 2; i++) {
      split($i, part, "m"); sub("s", "", part[2]); total += part[1] * 60 + part[2]
    }
    printf "%.0f", total
  }'
}

# Files a target depends on, read from make's database
prerequisites() {
  make -C "$root" --no-print-directory -pq "$1" 2>/dev/null \
    | sed -n "s|^$1:\([^=]*\)\$|\1|p" | head -n 1
}

# Run
# Each target builds and runs in its own folder, so targets may run side by
# side. The build of the target's prerequisites is timed apart from the run.
# The verdict and the times are written next to the log.
run_target() {
  local target=$1
  local log="$log_dir/$target.log"
  local start=$SECONDS
  local needs built=0 build_cpu=0 status=0
  needs=$(prerequisites "$target")
  : >"$log"
  if [ -n "$needs" ]; then
    # shellcheck disable=SC2086
    make -C "$root" --no-print-directory $needs >>"$log" 2>&1 || status=1
  fi
  built=$((SECONDS - start))
  cpu_seconds "$log_dir/$target.times" >"$log_dir/$target.cpu"
  build_cpu=$(cat "$log_dir/$target.cpu")

  # Coverage data of the run, in a folder of the target's own
  local coverage=""
  if [ -n "$coverage_data" ] && [[ $coverage_skip != *" $target "* ]]; then
    coverage="$coverage_data/$target"
    rm -rf "$coverage"
    mkdir -p "$coverage"
  fi
  if [ $status -eq 0 ] && PRI_COVERAGE_DIR=$coverage make -C "$root" --no-print-directory "$target" \
      >>"$log" 2>&1 && grep -q '^PASS ' "$log" && ! grep -q '^FAIL ' "$log"; then
    echo pass >"$log_dir/$target.result"
  else
    echo fail >"$log_dir/$target.result"
  fi
  cpu_seconds "$log_dir/$target.times" >"$log_dir/$target.cpu"
  echo "$built $((SECONDS - start - built)) $build_cpu $(($(cat "$log_dir/$target.cpu") - build_cpu))" \
    >"$log_dir/$target.seconds"
}

started=$SECONDS
for target in "$@"; do
  rm -f "$log_dir/$target.result" "$log_dir/$target.seconds"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
  run_target "$target" &
done
wait
wall=$((SECONDS - started))

# Report
unexpected=0
unexpected_targets=()
summary=()
cpu_total=0
for target in "$@"; do
  log="$log_dir/$target.log"
  result=$(cat "$log_dir/$target.result" 2>/dev/null || echo fail)
  if pattern=$(known_pattern "$known" "$target"); then
    if [ "$result" != fail ]; then
      verdict="passes but is listed as failing"
      unexpected=1
    elif fails_as_listed "$pattern" "$(failure_lines "$log")"; then
      verdict="known failure"
    else
      verdict="FAIL, not the listed failure"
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
  if [ "$verdict" = "FAIL, not the listed failure" ]; then
    if [ -z "$pattern" ]; then
      echo "  [$target] its entry names no failure pattern"
    else
      { failure_lines "$log" | grep -Ev -- "$pattern" || echo "no failure line"; } \
        | sed "s/^/  [$target] not listed: /"
    fi
  fi
  read -r build_s run_s build_cpu run_cpu < <(cat "$log_dir/$target.seconds" 2>/dev/null \
    || echo "? ? 0 0")
  cpu_total=$((cpu_total + build_cpu + run_cpu))
  summary+=("$(printf '%-26s %-32s %6s %6s %7s' "$target" "$verdict" "$build_s" "$run_s" \
    "$((build_cpu + run_cpu))")")
  case "$verdict" in
    pass | "known failure") ;;
    *) unexpected_targets+=("$target") ;;
  esac
done

echo "Test summary, $parallel target(s) at a time, seconds"
printf '  %-26s %-32s %6s %6s %7s\n' target verdict build run cpu
printf '  %s\n' "${summary[@]}"
printf '  %-26s %-32s %13s %7s\n' total "wall $wall s" "" "$cpu_total"
echo "MEASURE test_wall_seconds $wall"

# Unexpected results again at the end, where a shortened log still shows them
for target in "${unexpected_targets[@]}"; do
  echo "Unexpected: $target"
  tail -n 12 "$log_dir/$target.log" | sed "s/^/  [$target] /"
done
exit $unexpected
