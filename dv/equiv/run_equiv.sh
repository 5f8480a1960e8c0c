#!/usr/bin/env bash
# =============================================================================
# run_equiv.sh : one RTL equivalence proof against the release RTL
# =============================================================================
set -euo pipefail

name=$1
work=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
base=${EQUIV_BASE:?}

fail() {
  echo "FAIL equiv-$name: $1 ($base against ${revised:-?})"
  exit 1
}

# Reference and revised RTL side by side
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$base" rtl | tar -x -C "$work/gold"
cp -r "$root/rtl" "$work/gate/"
revised=$(git -C "$root" describe --always --dirty)

cd "$work"
if [ -f "$root/dv/equiv/$name.sby" ]; then
  # A bounded run is no proof, so only an unbounded mode counts
  mode=$(sed -n 's/^mode[[:space:]]*//p' "$root/dv/equiv/$name.sby")
  [ "$mode" = prove ] || fail "mode is '${mode:-none}', not prove"
  sed "s|@WORK@|$work|g" "$root/dv/equiv/$name.sby" > "$name.sby"
  if ! sby -f "$name.sby" > sby.log 2>&1 || ! grep -q "DONE (PASS" sby.log; then
    tail -20 sby.log
    fail "not proved"
  fi
elif [ -f "$root/dv/equiv/$name.ys" ]; then
  # The script must end in the status check that fails on an unproven cell,
  # and the log must show that cells were compared and all were proven
  last=$(sed -e 's/#.*//' -e 's/[[:space:]]*$//' -e '/^[[:space:]]*$/d' "$root/dv/equiv/$name.ys" | tail -n 1)
  [ "$last" = "equiv_status -assert" ] || fail "the script ends in '$last', not 'equiv_status -assert'"
  if ! yosys -q -l yosys.log -s "$root/dv/equiv/$name.ys" > /dev/null 2>&1; then
    tail -20 yosys.log
    fail "not proved"
  fi
  cells=$(sed -n 's/^Found \([0-9]*\) \$equiv cells in .*/\1/p' yosys.log | tail -n 1)
  [ "${cells:-0}" -gt 0 ] || fail "no \$equiv cell was compared"
  grep -q "Equivalence successfully proven!" yosys.log || fail "no proof line in the log"
  echo "MEASURE equiv_${name}_cells $cells"
else
  fail "no script $name.ys or $name.sby"
fi
echo "PASS equiv-$name: $base against $revised"
