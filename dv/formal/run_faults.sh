#!/usr/bin/env bash
# =============================================================================
# run_faults.sh : planted faults against a table product proof
# =============================================================================
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/formal/faults"
sby_cmd=${SBY:-sby}
mkdir -p "$build"

# Deliberate test bugs, each applied to a copy of the RTL: name, file, sed
# expression and the proof that must fail, with its task after a colon for a
# proof of several tasks. An expression matches a bar with a dot, since the
# bar separates the fields. None of them is ever applied to rtl/.
faults=(
  "no_dropped_one|pri_mont_half_retire.sv|s/carry_o\[j\] = carry_in + CarryW'(nonzero_in);/carry_o[j] = carry_in;/|mont_k2_idle_table"
  "no_final_one|pri_mont_half_retire.sv|s/carry_bump_o\[j\] = place_q\[j\].first \&\& nonzero_in;/carry_bump_o[j] = 1'b0;/|mont_k2_s4_table"
  "select_inverted|pri_mont_half_final.sv|s/final_select_q  <= no_borrow_out;/final_select_q  <= !no_borrow_out;/|mont_k2_idle_table"
  "digit_rotated|pri_mont_half_issue.sv|s/lane_y_d\[c\]\[l\] = digits_i\[c\]\[l%K\];/lane_y_d[c][l] = digits_i[c][(l+1)%K];/|mont_k2_idle_table"
  "tile_majority|pri_mul_tile.sv|s/((x \& y) . (x \& z) . (y \& z)) << 1/((x \& y \& z)) << 1/|mul_tile:level1"
  "pack_shifted|pri_mul64.sv|s/packed_rows\[4\*i+2\]\[OddLow+:4\*TileW\]/packed_rows[4*i+2][EvenLow+:4*TileW]/|mul64:pack"
  "chunk_carry_dropped|pri_mul64.sv|s/chunk_carry = gen_q\[k\] . (prop_q\[k\] \& chunk_carry);/chunk_carry = gen_q[k];/|mul64:registers"
)

# Fault names on the command line run those faults alone
status=0
for entry in "${faults[@]}"; do
  IFS='|' read -r name file expression target <<<"$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  proof=${target%%:*}
  task=""
  [ "$proof" != "$target" ] && task=${target#*:}
  work="$build/$name"
  rm -rf "$work"
  mkdir -p "$work/rtl"
  cp "$root"/rtl/*.sv "$root"/rtl/*.svh "$work/rtl/"
  sed -i "$expression" "$work/rtl/$file"
  if cmp -s "$root/rtl/$file" "$work/rtl/$file"; then
    echo "FAIL fault $name: the expression did not change $file"
    status=1
    continue
  fi

  # The proof's own settings, with its RTL taken from the copy
  names=$(sed -n 's|^rtl/||p' "$root/rtl/pri_mont.f" | tr '\n' ' ')
  files=$(sed -n "s|^rtl/|$work/rtl/|p" "$root/rtl/pri_mont.f" | tr '\n' ' ')
  awk -v root="$root" -v names="$names" -v files="$files" -v copy="$work" \
    '{ gsub("@ROOT@/rtl/", copy "/rtl/"); gsub("@ROOT@", root);
       gsub("@RTL_NAMES@", names) }
     /^@RTL_FILES@$/ { n = split(files, list, " "); for (i = 1; i <= n; i++) print list[i]; next }
     { print }' "$root/dv/formal/$proof.sby" >"$work/$proof.sby"

  # shellcheck disable=SC2086
  (cd "$work" && "$sby_cmd" -d "$work/run" "$work/$proof.sby" $task >"$work/run.log" 2>&1)
  if grep -q 'DONE (FAIL' "$work/run.log" && grep -q 'Assert failed' "$work/run.log"; then
    failed=$(sed -n 's/.*summary: *failed assertion \([^ ]*\) .* step \([0-9]*\).*/\1 at step \2/p' \
      "$work/run.log" | head -n 1)
    # An immediate assertion is named only where it failed
    [ -n "$failed" ] || failed=$(sed -n 's/.*Assert failed in [^:]*: \([^ ]*\).*/\1/p' "$work/run.log" | head -n 1)
    echo "PASS fault $name: caught, $failed"
  else
    result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$work/run.log")
    echo "FAIL fault $name: not caught, run ended with ${result:-no result}"
    status=1
  fi
done
exit $status
