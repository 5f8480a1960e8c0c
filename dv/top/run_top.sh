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
mkdir -p "$build/logs"
build=$(cd "$build" && pwd)
logs="$build/logs"
parallel=${TOP_PARALLEL:-1}
resume=${TOP_RESUME:-0}

# shellcheck source=dv/known_failures.sh
. "$root/dv/known_failures.sh"

# Arguments: binary, its tests, then "--" before the next binary and its
# tests. NAME/N runs test NAME as N shards, one process each.
tests=()
test_shards=()
runs=()
run_binary=()
run_args_extra=()
binary=""
for word in "$@"; do
  if [ "$word" = "--" ]; then
    binary=""
  elif [ -z "$binary" ]; then
    binary=$word
  else
    name=${word%%/*}
    shards=1
    [ "$word" != "$name" ] && shards=${word#*/}
    tests+=("$name")
    test_shards+=("$shards")
    if [ "$shards" -eq 1 ] && [ "$word" = "$name" ]; then
      runs+=("$name")
      run_binary+=("$binary")
      run_args_extra+=("")
    else
      for ((k = 0; k < shards; k++)); do
        runs+=("$name.$k")
        run_binary+=("$binary")
        run_args_extra+=("+shards=$shards +shard=$k")
      done
    fi
  fi
done

# Run
# With TOP_RESUME=1 a shard that passed with the same binary and seed is
# not run again, and with TOP_REPORT=1 nothing runs and the logs there are reported.
# A test's result is printed as soon as its last run has ended.
start=$SECONDS
report_only=${TOP_REPORT:-0}
kept=()
for i in "${!runs[@]}"; do
  run=${runs[$i]}
  log="$logs/$run.log"
  kept[$i]=0
  [ "$report_only" = 1 ] && continue
  if [ "$resume" = 1 ] && [ "$log" -nt "${run_binary[$i]}" ] &&
    [ "$(cat "$logs/$run.status" 2>/dev/null)" = 0 ] && grep -qx "seed $seed" "$log"; then
    kept[$i]=1
  else
    rm -f "$logs/$run.status"
  fi
done

# =============================================================================
# Report
# =============================================================================

# Combines the shard logs of one test: every shard passed and agrees on the
# unit count, every unit ran exactly once, tallies summed, one value for each
# ONE name, and every FLOOR met
combine() {
  local name=$1 shards=$2
  shift 2
  awk -v name="$name" -v shards="$shards" '
    FNR == 1 { count = split(FILENAME, parts, "."); file_shard = parts[count - 1] }
    $1 == "SHARD" {
      if ($2 != file_shard || $3 != shards) problem = problem sprintf(" shard %d of %d printed %s of %s;", file_shard, shards, $2, $3)
      if (total != "" && total != $5) problem = problem " shards disagree on the unit count;"
      total = $5
      announced[file_shard] = 1
    }
    $1 == "UNIT" { ran[$2]++ }
    $1 == "TALLY" { if (!($2 in tally)) order[++names] = $2; tally[$2] += $3 }
    $1 == "ONE" { key = $2 SUBSEP $3; if (!(key in one)) { one[key] = 1; distinct[$2]++; values[$2] = values[$2] " " $3 } jobs[$2]++ }
    $1 == "FLOOR" { floor_percent[$2] = $3; floor_total[$2] = $4 }
    $1 == "NEED" { need[$2] = 1 }
    $1 == "MISS" { print "  " $0 }
    END {
      for (k = 0; k < shards; k++) if (!(k in announced)) problem = problem sprintf(" shard %d printed no SHARD line;", k)
      missing = 0; twice = 0
      for (u = 0; u < total; u++) { if (!(u in ran)) missing++; else if (ran[u] > 1) twice++ }
      for (u in ran) if (u + 0 < 0 || u + 0 >= total + 0) problem = problem " unit " u " out of range;"
      if (total == "" ) problem = problem " no unit count;"
      else if (missing || twice) problem = problem sprintf(" %d of %d units missing, %d run twice;", missing, total, twice)
      for (i = 1; i <= names; i++) printf "  total %s %d\n", order[i], tally[order[i]]
      for (n in distinct) {
        printf "  %s: %d jobs, %d compute cycle count%s:%s\n", n, jobs[n], distinct[n], distinct[n] == 1 ? "" : "s", values[n]
        if (distinct[n] != 1) problem = problem " " n " has " distinct[n] " cycle counts;"
      }
      for (f in floor_percent) {
        over = floor_total[f]
        share = tally[over] ? 100.0 * tally[f] / tally[over] : 0
        printf "  %s %d of %d %s (%.2f%%), at least %d%% required\n", f, tally[f], tally[over], over, share, floor_percent[f]
        if (tally[f] * 100 < floor_percent[f] * tally[over]) problem = problem " " f " below " floor_percent[f] "%;"
      }
      for (n in need) if (!tally[n]) problem = problem " no " n " in any shard;"
      if (problem != "") { print "FAIL top-" name ":" problem; exit 1 }
    }' "$@"
}

failed=()
cycles=0
seconds=0
reported=()

# Prints the result of test t, whose runs start at index first
report_test() {
  local t=$1 first=$2
  local name=${tests[$t]}
  local shards=${test_shards[$t]}
  local members=("${runs[@]:$first:$shards}")
  local reason="" fail_lines="" shard_logs=() run log status line lines combined pattern listed=0
  for run in "${members[@]}"; do
    log="$logs/$run.log"
    [ -f "$log" ] && shard_logs+=("$log")
    status=$(cat "$logs/$run.status" 2>/dev/null || echo 99)
    if read -r _ _ test_cycles _ test_seconds _ < <(grep -m1 '^SPEED ' "$log" 2>/dev/null); then
      cycles=$((cycles + test_cycles))
      seconds=$(awk -v a="$seconds" -v b="$test_seconds" 'BEGIN { print a + b }')
    fi
    grep -E '^(MEASURE|SPEED) ' "$log" 2>/dev/null
    if [ "$status" -eq 0 ] && grep -q "^PASS top-$name\$" "$log"; then
      [ "$run" != "$name" ] && echo "  shard $run passed"
    else
      lines=$(grep '^FAIL ' "$log" 2>/dev/null || echo "FAIL top-$run: exit status $status without a result line")
      line=$(head -n 1 <<<"$lines")
      [ -z "$reason" ] && reason=$line
      fail_lines+="$lines"$'\n'
      echo "  $line"
      tail -n 20 "$log" 2>/dev/null | sed 's/^/    /'
    fi
  done
  if [ "${members[0]}" != "$name" ]; then
    if ! combined=$(combine "$name" "$shards" "${shard_logs[@]}" </dev/null); then
      line=$(echo "$combined" | grep '^FAIL ')
      [ -z "$reason" ] && reason=$line
      fail_lines+="$line"$'\n'
    fi
    echo "$combined" | grep -v '^FAIL '
  fi
  pattern=$(known_pattern "$known" "test-top-$name") && listed=1
  if [ -z "$reason" ]; then
    if [ "$shards" -gt 1 ] || [ "${members[0]}" != "$name" ]; then
      echo "PASS top-$name ($shards shards)"
    else
      echo "PASS top-$name"
    fi
    [ "$listed" = 1 ] && { echo "  test-top-$name passes but is listed as failing"; failed+=("$name"); }
  elif [ "$listed" = 1 ] && fails_as_listed "$pattern" "$(grep . <<<"$fail_lines")"; then
    echo "  known failure: $reason"
  else
    [ "$listed" = 1 ] && echo "  test-top-$name is listed as failing, but not with this failure"
    echo "$reason"
    failed+=("$name")
  fi
  [ "$report_only" = 1 ] || echo "  top-$name ended $((SECONDS - start)) s after the start"
}

# Reports every test not yet reported whose runs have all ended, or with
# "all" every test not yet reported
report_finished() {
  local t index=0 run done
  for t in "${!tests[@]}"; do
    local shards=${test_shards[$t]}
    if [ -z "${reported[$t]:-}" ]; then
      done=1
      if [ "${1:-}" != all ]; then
        for run in "${runs[@]:$index:$shards}"; do
          [ -f "$logs/$run.status" ] || done=0
        done
      fi
      if [ "$done" = 1 ]; then
        reported[$t]=1
        report_test "$t" "$index"
      fi
    fi
    index=$((index + shards))
  done
}

for i in "${!runs[@]}"; do
  run=${runs[$i]}
  log="$logs/$run.log"
  [ "$report_only" = 1 ] && continue
  if [ "${kept[$i]}" = 1 ]; then
    echo "  $run passed with this binary, kept"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
    report_finished
  done
  # shellcheck disable=SC2086
  (cd "$build" && "${run_binary[$i]}" "+test=${run%%.*}" "+seed=$seed" $run_args \
     ${run_args_extra[$i]} >"$log" 2>&1
   echo $? >"$logs/$run.status") &
done
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n
  report_finished
done
report_finished all

rate=$(awk -v c="$cycles" -v s="$seconds" 'BEGIN { if (s > 0) printf "%.0f", c / s; else print 0 }')
echo "SPEED top-level $cycles cycles in $seconds s of simulation, $rate cycles/s per process," \
  "$((SECONDS - start)) s wall time with $parallel side by side"

if [ ${#failed[@]} -eq 0 ]; then
  echo "PASS test-top"
else
  echo "FAIL test-top: ${failed[*]}"
  exit 1
fi
