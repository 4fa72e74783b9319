#!/usr/bin/env bash
# Elaborate every shipped build in Yosys and fail on latches, loops, undriven or multiply driven nets.
set -u
out=${1:-build/elab}
root=${DSY_ROOT:?}
mkdir -p "$out"
cd "$root"
export TMPDIR=/tmp
status=0
while read -r name gparams; do
  log="$out/$name.log"
  yosys -q -l "$log" -p "
    read_slang --top dsy_l2_slice -f rtl/dsy_l2_slice.f $gparams
    hierarchy -check -top dsy_l2_slice
    proc
    flatten
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    check -assert -noinit
  " > /dev/null 2>&1
  if [ $? -eq 0 ]; then
    echo "elab $name: no latch, loop, undriven or multiply driven net"
  else
    echo "elab $name: FAILED (see $log)"
    grep -E 'Warning|ERROR|found' "$log" | head -20
    status=1
  fi
done <<'BUILDS'
default
small -GCAPACITY_KIB=128 -GNUM_WAYS=8 -GNUM_PORTS=4 -GNUM_MSHRS=32 -GNUM_PARTS=1
BUILDS
exit $status
