#!/usr/bin/env bash
# =============================================================================
# trace_compare.sh : port traces of two RTL builds, run and compared
# =============================================================================
set -u

seed=$1
run_args=$2
base_dir=$3
work_dir=$4
shift 4
tests=("$@")

here=$(cd "$(dirname "$0")" && pwd)
parallel=${TRACE_PARALLEL:-2}
base_label=${TRACE_BASE_LABEL:-base}
work_label=${TRACE_WORK_LABEL:-work}
start=$SECONDS

if [ ${#tests[@]} -eq 0 ]; then
  echo "FAIL trace-compare: no tests given"
  exit 1
fi
for dir in "$base_dir" "$work_dir"; do
  if [ ! -x "$dir/obj/Vprimrose_pka" ]; then
    echo "FAIL trace-compare: no harness built in $dir"
    exit 1
  fi
done

# Runs
# A base run is kept when it passed at this seed with the binary it was
# made with. Work runs are always made afresh.
base_runs=$base_dir/runs-seed$seed
work_runs=$work_dir/runs-seed$seed
mkdir -p "$base_runs" "$work_runs"
rm -f "$work_runs"/*

queue=()
for name in "${tests[@]}"; do
  log=$base_runs/$name.log
  if [ "$log" -nt "$base_dir/obj/Vprimrose_pka" ] &&
    [ "$(cat "$base_runs/$name.status" 2>/dev/null)" = 0 ] && grep -q "^PASS top-$name\$" "$log"; then
    echo "  base top-$name kept from an earlier run"
  else
    rm -f "$base_runs/$name".*
    queue+=("$base_dir $base_runs $name")
  fi
  queue+=("$work_dir $work_runs $name")
done

for entry in "${queue[@]}"; do
  read -r dir runs name <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  # shellcheck disable=SC2086
  (cd "$runs" && "$dir/obj/Vprimrose_pka" "+test=$name" "+seed=$seed" $run_args \
     "+trace=$runs/$name.trace" >"$runs/$name.log" 2>&1
   echo $? >"$runs/$name.status") &
done
wait

# =============================================================================
# Compare
# =============================================================================

# Prints why the run of a test failed, or nothing when it passed
run_problem() {
  local runs=$1 name=$2 status
  status=$(cat "$runs/$name.status" 2>/dev/null || echo none)
  if [ "$status" = 0 ] && grep -q "^PASS top-$name\$" "$runs/$name.log"; then
    return
  fi
  grep -m1 '^FAIL ' "$runs/$name.log" 2>/dev/null ||
    echo "exit status $status without a result line"
}

failed=()
for name in "${tests[@]}"; do
  problems=""
  for side in base work; do
    if [ "$side" = base ]; then runs=$base_runs; label=$base_label; else runs=$work_runs; label=$work_label; fi
    problem=$(run_problem "$runs" "$name")
    [ -n "$problem" ] && problems+="; $label run failed: $problem"
  done
  if result=$("$here/trace_diff.py" --labels "$base_label,$work_label" \
      "$base_runs/$name.trace" "$work_runs/$name.trace"); then
    read -r _ cycles changes <<<"$result"
    [ -z "$problems" ] && echo "PASS trace top-$name seed $seed: $cycles cycles, $changes port changes equal"
  else
    problems="; $result$problems"
  fi
  if [ -n "$problems" ]; then
    echo "FAIL trace top-$name seed $seed${problems/;/:}"
    failed+=("$name")
  fi
done

echo "trace-compare: ${#tests[@]} tests in $((SECONDS - start)) s, $parallel side by side"
if [ ${#failed[@]} -eq 0 ]; then
  echo "PASS trace-compare"
else
  echo "FAIL trace-compare: ${failed[*]}"
  exit 1
fi
