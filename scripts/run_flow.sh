#!/usr/bin/env bash
# Run the OpenROAD flow: synth of the slice (1 MiB unless a size is given), unit, one tile
# from syn/<unit> through route (128 KiB unless a size is given), or pnr, every tile of
# syn/tiles.list
set -u
target=${1:?synth, pnr or unit}
out=$(realpath -m "${2:-build/$target}")
root=${DSY_ROOT:?}
: "${FLOW_HOME:?the OpenROAD flow is not installed}"
export TMPDIR=/tmp
config=$root/syn/config.mk
case $target in
  synth) kib=${3:-1024}; steps=synth; name=${target}_${kib}k ;;
  pnr)
    tiles=$root/syn/tiles.list
    [ -f "$tiles" ] || { echo "pnr: no $tiles"; exit 2; }
    mkdir -p "$out"

    # Two tiles at a time at most, fewer when cores or memory are short
    slots=$(( $(nproc) / 3 ))
    [ "$slots" -gt 2 ] && slots=2
    [ "$slots" -lt 1 ] && slots=1
    memory_gb=$(awk '/^MemTotal/ { print int($2 / 1048576) }' /proc/meminfo)
    declare -A tile_gb=()
    used_gb=0
    while read -r tile gb; do
      while [ ${#tile_gb[@]} -gt 0 ] &&
        { [ ${#tile_gb[@]} -ge "$slots" ] || [ $((used_gb + gb)) -gt "$memory_gb" ]; }; do
        wait -n
        for pid in "${!tile_gb[@]}"; do
          if ! kill -0 "$pid" 2> /dev/null; then
            used_gb=$((used_gb - tile_gb[$pid]))
            unset "tile_gb[$pid]"
          fi
        done
      done
      echo "pnr: $tile started $(date +%T)"
      "$0" unit "$out/$tile" "$tile" 128 > "$out/$tile.log" 2>&1 &
      tile_gb[$!]=$gb
      used_gb=$((used_gb + gb))
    done < <(grep -v '^\s*#' "$tiles" | grep -v '^\s*$')
    wait
    "$root/scripts/pnr_report.py" --tiles "$tiles" "$out" | tee "$out/summary.txt"
    exit "${PIPESTATUS[0]}"
    ;;
  unit)
    unit=${3:?unit name}; kib=${4:-128}; steps=finish; name=${unit}_${kib}k
    config=$root/syn/$unit/config.mk
    [ -f "$config" ] || { echo "unit: no $config"; exit 2; }
    ;;
  *) echo "unknown target $target"; exit 2 ;;
esac
export DSY_CAPACITY_KIB=$kib
work=${DSY_FLOW_DIR:-/tmp/dsy_flow}/$name
mkdir -p "$work" "$out"
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work"
  NUM_CORES="${DSY_FLOW_CORES:-3}")

flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

# Every macro view must be there before we start
for view in $(flow_var ADDITIONAL_LEFS) $(flow_var ADDITIONAL_LIBS); do
  if [ ! -f "$view" ]; then
    echo "$target: macro view $view missing"
    exit 1
  fi
done

cd "$work" || exit 1
"${flow[@]}" clean_all > "$out/flow.log" 2>&1
"${flow[@]}" "$steps" >> "$out/flow.log" 2>&1
rc=$?
reports=$(flow_var REPORTS_DIR)
results=$(flow_var RESULTS_DIR)
mkdir -p "$out/logs"
cp "$reports"/*.txt "$reports"/*.rpt "$out/" 2>/dev/null
cp "$(flow_var LOG_DIR)"/*.log "$out/logs/" 2>/dev/null
if [ $rc -ne 0 ]; then
  echo "$target: flow failed with exit $rc (log $out/flow.log)"
  [ "$target" = synth ] && exit $rc
fi

# Layout runs report the last step reached, whether the flow finished or not
if [ "$target" != synth ]; then
  last=
  for step in 6_final 5_route 5_1_grt 4_cts 3_place 2_floorplan; do
    if [ -f "$results/$step.odb" ]; then
      last=$step
      break
    fi
  done
  if [ -z "$last" ]; then
    echo "$target: no step past synthesis finished"
    exit 1
  fi
  DSY_PNR_STEP=$last DSY_PNR_OUT=$out/pnr_sta.rpt \
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" > "$out/pnr_sta.log" 2>&1
  "$root/scripts/pnr_report.py" "$out" | tee "$out/summary.txt"
  report_rc=${PIPESTATUS[0]}
  [ $rc -ne 0 ] && exit $rc
  exit "$report_rc"
fi

DSY_STA_LIBS=$(flow_var WC_LIB_FILES) DSY_STA_NETLIST="$results/1_2_yosys.v" DSY_STA_OUT="$out" \
  sta -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1 || {
  echo "synth: timing analysis failed (log $out/sta.log)"
  exit 1
}
"$root/scripts/timing_report.py" "$out" | tee "$out/summary.txt"
exit "${PIPESTATUS[0]}"
