#!/usr/bin/env bash
# Run the OpenROAD flow on the slice: synth at the full 1 MiB, pnr at 128 KiB.
set -u
target=${1:?synth or pnr}
out=${2:-build/$target}
root=${DSY_ROOT:?}
: "${FLOW_HOME:?the OpenROAD flow is not installed}"
export TMPDIR=/tmp
work=${DSY_FLOW_DIR:-/tmp/dsy_flow}/$target
mkdir -p "$work" "$out"
case $target in
  synth) export DSY_CAPACITY_KIB=1024; steps=synth ;;
  pnr) export DSY_CAPACITY_KIB=128; steps=finish ;;
  *) echo "unknown target $target"; exit 2 ;;
esac
cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" NUM_CORES="$(nproc)" "$steps" \
  > "$out/flow.log" 2>&1
rc=$?
find "$work" -path '*reports*' -name '*.rpt' -o -path '*reports*' -name '*.txt' | while read -r report; do
  cp "$report" "$out/" 2>/dev/null
done
echo "$target: flow exit $rc (log $out/flow.log, reports in $out)"
exit $rc
