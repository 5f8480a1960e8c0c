#!/usr/bin/env bash
# =============================================================================
# run_equiv.sh : one RTL equivalence proof against the release RTL
# =============================================================================
set -euo pipefail

name=$1
work=$2
root=$(cd "$(dirname "$0")/../.." && pwd)
base=${EQUIV_BASE:?}

# Reference and revised RTL side by side
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$base" rtl | tar -x -C "$work/gold"
cp -r "$root/rtl" "$work/gate/"
revised=$(git -C "$root" describe --always --dirty)

cd "$work"
if [ -f "$root/dv/equiv/$name.sby" ]; then
  sed "s|@WORK@|$work|g" "$root/dv/equiv/$name.sby" > "$name.sby"
  if sby -f "$name.sby" > sby.log 2>&1 && grep -q "DONE (PASS" sby.log; then
    echo "PASS equiv-$name: $base against $revised"
    exit 0
  fi
  tail -20 sby.log
elif yosys -q -l yosys.log -s "$root/dv/equiv/$name.ys" > /dev/null 2>&1; then
  echo "PASS equiv-$name: $base against $revised"
  exit 0
else
  tail -20 yosys.log
fi
echo "FAIL equiv-$name: not proved ($base against $revised)"
exit 1
